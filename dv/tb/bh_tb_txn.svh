// =============================================================================
// bh_tb_txn.svh : one requester transaction and its progress
// =============================================================================

class bh_tb_txn;
  logic [REQ_OPCODE_W-1:0] opcode;
  line_t                   line;
  int                      src;
  int                      txn_id;
  req_flit_t               flit;
  bit                      exp_comp_ack;
  longint unsigned         start_cycle;
  longint unsigned         issue_cycle;
  int unsigned             version_at_send;
  bit                      waiting_grant;

  // Read data
  int                      beats;
  bit [1:0]                halves_seen;
  line_data_t              data;
  line_poison_t            poison;
  logic [RESP_W-1:0]       resp;
  logic [RESP_ERR_W-1:0]   resp_err;
  int                      dbid;
  int                      home_nid;
  int                      data_src;

  bit                      got_response;

  // Writes, exclusives and bad requests
  line_data_t              write_data;
  line_mask_t              write_mask;
  line_poison_t            write_poison = '0;
  bit                      data_sent;
  bit                      comp_seen;
  logic [RESP_W-1:0]       comp_resp;
  bit                      expect_bad;
  longint unsigned         done_at;

  function string describe();
    return $sformatf("node %0d %s%s line %h txn %0d", src, opcode_name(opcode),
                     flit.excl ? $sformatf(" excl LP%0d", flit.lpid) : "", line, txn_id);
  endfunction

endclass

// -----------------------------------------------------------------------------
// Line held by an RN-F model
// -----------------------------------------------------------------------------
class bh_tb_line;
  cache_state_e state = CS_I;
  line_data_t   data   = '0;
  line_mask_t   valid  = '0;
  line_poison_t poison = '0;
  bh_tb_txn     txn;
endclass
