// =============================================================================
// bh_ref_pkg.sv : reference home model classes
// =============================================================================

package bh_ref_pkg;

  import bh_pkg::*;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [GRANULES-1:0] granule_t;
  typedef logic [127:0] nodes_t;

  typedef enum int {
    CH_TXSNP,
    CH_MEM_TXREQ,
    CH_MEM_TXDAT,
    CH_TXRSP,
    CH_TXDAT,
    CH_CTRL,
    CH_MEM_RXRSP,
    CH_MEM_RXDAT,
    CH_RXRSP,
    CH_RXDAT,
    CH_RXREQ,
    CH_RESET
  } chan_e;

  typedef enum int {
    RQ_PENDING,
    RQ_RETRIED,
    RQ_REJECTED,
    RQ_ACCEPTED,
    RQ_DONE
  } req_status_e;

  typedef enum int {
    K_READ,
    K_CLEAN_UNIQUE,
    K_MAKE_UNIQUE,
    K_EVICT,
    K_CMO,
    K_COPY_BACK,
    K_WRITE_UNIQUE,
    K_ATOMIC,
    K_BACK_INVAL
  } kind_e;

  typedef enum int {
    SRC_NONE,
    SRC_MEM,
    SRC_SNOOP,
    SRC_MERGE,
    SRC_DCT
  } source_e;

  // Cache state masks, one bit per cache_state_e value
  localparam logic [6:0] HS_I = 7'b1 << CS_I;
  localparam logic [6:0] HS_UC = 7'b1 << CS_UC;
  localparam logic [6:0] HS_UCE = 7'b1 << CS_UCE;
  localparam logic [6:0] HS_UD = 7'b1 << CS_UD;
  localparam logic [6:0] HS_UDP = 7'b1 << CS_UDP;
  localparam logic [6:0] HS_SC = 7'b1 << CS_SC;
  localparam logic [6:0] HS_SD = 7'b1 << CS_SD;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [1:0] worse_err(input logic [1:0] a, input logic [1:0] b);
    if (a == RESP_ERR_NDERR || b == RESP_ERR_NDERR) return RESP_ERR_NDERR;
    if (a == RESP_ERR_DERR || b == RESP_ERR_DERR) return RESP_ERR_DERR;
    return RESP_ERR_OK;
  endfunction

  function automatic string state_name(input logic [2:0] resp);
    case (resp)
      3'b000:  return "I";
      3'b001:  return "SC";
      3'b010:  return "UC";
      3'b011:  return "SD";
      3'b100:  return "I_PD";
      3'b101:  return "SC_PD";
      3'b110:  return "UD_PD";
      default: return "SD_PD";
    endcase
  endfunction

  function automatic string err_name(input logic [1:0] err);
    case (err)
      2'b00:   return "OK";
      2'b01:   return "EXOK";
      2'b10:   return "DERR";
      default: return "NDERR";
    endcase
  endfunction

  // Possible holder states after a Resp value, with the silent transitions
  function automatic logic [6:0] states_after(input logic [2:0] resp, input bit unique_clean_empty);
    case (resp[1:0])
      2'b00: return HS_I;
      2'b01: return HS_SC | HS_I;
      2'b10:
      return unique_clean_empty ? (HS_UCE | HS_UDP | HS_UD | HS_I)
                                         : (resp[2] ? HS_UD : (HS_UC | HS_UD | HS_I));
      default: return HS_SD;
    endcase
  endfunction

  function automatic granule_t granules_of(input line_mask_t mask);
    granule_t g;
    for (int i = 0; i < GRANULES; i++) g[i] = |mask[i*8+:8];
    return g;
  endfunction

  // Classes of the model share this package with their helpers. Their members are
  // reached through handles, which the unused and undriven checks do not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  // ---------------------------------------------------------------------------
  // One flit seen at the ports
  // ---------------------------------------------------------------------------
  class ref_msg;
    chan_e            chan;
    longint           cycle;
    req_flit_t        req;
    rsp_flit_t        rsp;
    snp_flit_t        snp;
    dat_flit_t        dat;
    logic      [31:0] ctrl;

    function new(chan_e channel, longint at);
      chan  = channel;
      cycle = at;
    endfunction

    function string text();
      case (chan)
        CH_RXREQ, CH_MEM_TXREQ:
        return $sformatf(
            "%s REQ op=0x%02h src=%0d tgt=%0d txn=%0d addr=0x%013h",
            chan.name(),
            req.opcode,
            req.src_id,
            req.tgt_id,
            req.txn_id,
            req.addr
        );
        CH_RXRSP, CH_TXRSP, CH_MEM_RXRSP:
        return $sformatf(
            "%s RSP op=0x%02h src=%0d tgt=%0d txn=%0d dbid=%0d resp=%s err=%s",
            chan.name(),
            rsp.opcode,
            rsp.src_id,
            rsp.tgt_id,
            rsp.txn_id,
            rsp.dbid,
            state_name(
                rsp.resp
            ),
            err_name(
                rsp.resp_err
            )
        );
        CH_TXSNP:
        return $sformatf(
            "TXSNP op=0x%02h tgt=%0d txn=%0d addr=0x%013h",
            snp.opcode,
            snp.tgt_id,
            snp.txn_id,
            snp.addr
        );
        CH_RXDAT, CH_TXDAT, CH_MEM_TXDAT, CH_MEM_RXDAT:
        return $sformatf(
            "%s DAT op=0x%0h src=%0d tgt=%0d txn=%0d dbid=%0d id=%0d resp=%s err=%s",
            chan.name(),
            dat.opcode,
            dat.src_id,
            dat.tgt_id,
            dat.txn_id,
            dat.dbid,
            dat.data_id,
            state_name(
                dat.resp
            ),
            err_name(
                dat.resp_err
            )
        );
        default: return chan.name();
      endcase
    endfunction
  endclass

  typedef ref_msg msg_queue_t[$];

  // ---------------------------------------------------------------------------
  // Two data flits gathered into one line
  // ---------------------------------------------------------------------------
  class ref_buf;
    line_data_t       data;
    line_mask_t       be;
    granule_t         poison;
    logic       [1:0] halves;
    logic       [2:0] resp;
    logic       [1:0] err;
    logic       [3:0] opcode;
    bit               duplicate;

    function new();
      data      = '0;
      be        = '0;
      poison    = '0;
      halves    = '0;
      resp      = '0;
      err       = RESP_ERR_OK;
      opcode    = '0;
      duplicate = 0;
    endfunction

    // Received flits: a DataCheck mismatch poisons the granule of the byte,
    // and DERR poisons every granule that the flit writes
    function bit add(dat_flit_t f, bit every_byte);
      int half = int'(f.data_id[1]);
      logic [DATA_CHECK_W-1:0] check = data_check_gen(f.data);
      logic [POISON_W-1:0] bad = f.poison;

      for (int k = 0; k < DATA_CHECK_W; k++) begin
        if ((every_byte || f.be[k]) && check[k] != f.data_check[k]) bad[k/8] = 1'b1;
        if (f.resp_err == RESP_ERR_DERR && f.be[k]) bad[k/8] = 1'b1;
      end

      if (halves[half]) duplicate = 1;
      halves[half]                    = 1'b1;
      data[half*DATA_W+:DATA_W]       = f.data;
      be[half*BE_W+:BE_W]             = f.be;
      poison[half*POISON_W+:POISON_W] = bad;
      resp                            = f.resp;
      opcode                          = f.opcode;
      if (f.resp_err != RESP_ERR_EXOK) err = worse_err(err, f.resp_err);
      return halves == 2'b11;
    endfunction

    function bit complete();
      return halves == 2'b11;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Expected line content, with a mask of the bytes that can be checked
  // ---------------------------------------------------------------------------
  class ref_expect;
    line_data_t       data;
    line_mask_t       known;
    line_mask_t       be;
    granule_t         poison_min;
    granule_t         poison_max;
    logic       [1:0] err;
    bit               ready;

    function new();
      data       = '0;
      known      = '0;
      be         = '1;
      poison_min = '0;
      poison_max = '0;
      err        = RESP_ERR_OK;
      ready      = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One request seen on RXREQ
  // ---------------------------------------------------------------------------
  typedef class ref_ctx;

  class ref_req;
    int          serial;
    longint      cycle;
    req_flit_t   f;
    line_t       line;
    int          credit_type;
    bit          bad;
    req_status_e status;
    ref_ctx      ctx;
    longint      start_cycle;
    longint      done_cycle;

    function new(int number, longint at, req_flit_t flit);
      serial      = number;
      cycle       = at;
      f           = flit;
      line        = flit.addr[ADDR_W-1:LINE_OFFSET_W];
      status      = RQ_PENDING;
      ctx         = null;
      start_cycle = -1;
      done_cycle  = -1;
    endfunction

    function string text();
      return $sformatf(
          "req#%0d op=0x%02h R=%0d T=%0d line=0x%012h off=0x%02h size=%0d qos=%0d ar=%0d excl=%0d",
          serial,
          f.opcode,
          f.src_id,
          f.txn_id,
          line,
          f.addr[LINE_OFFSET_W-1:0],
          f.size,
          f.qos,
          f.allow_retry,
          f.excl
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One line: filter view, holders and memory image
  // ---------------------------------------------------------------------------
  class ref_line;
    line_t            addr;
    bit               sf_valid;
    nodes_t           present;
    bit               owner_valid;
    int               owner;
    bit               dirty;
    logic       [6:0] holder[int];
    line_data_t       mem_data;
    line_mask_t       mem_known;
    ref_req           queue       [$];
    ref_ctx           active;

    function new(line_t line_addr);
      addr        = line_addr;
      sf_valid    = 0;
      present     = '0;
      owner_valid = 0;
      owner       = 0;
      dirty       = 0;
      mem_data    = '0;
      mem_known   = '0;
      active      = null;
    endfunction

    function string text();
      return $sformatf(
          "line 0x%012h sf=%0d P=0x%0h owner=%s dirty=%0d",
          addr,
          sf_valid,
          present,
          owner_valid ? $sformatf(
              "%0d", owner
          ) : "-",
          dirty
      );
    endfunction

    function void set_holder(int node, logic [6:0] states);
      if (states == HS_I) holder.delete(node);
      else holder[node] = states;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One tracker entry as seen at the ports (keyed by DBID)
  // ---------------------------------------------------------------------------
  class ref_ctx;
    int              dbid;
    bit              back_inval;
    ref_req          req;
    line_t           line;
    longint          start_cycle;
    bit              planned;
    ref_msg          pending            [$];
    kind_e           kind;

    // Snoops
    nodes_t          targets;
    nodes_t          sent;
    nodes_t          answered;
    logic      [4:0] snp_op_main;
    logic      [4:0] snp_op_alt;
    bit              snp_op_fixed;
    logic      [4:0] snp_op;
    logic      [2:0] snp_resp[int];
    logic      [2:0] snp_fwd_state[int];
    bit              snp_fwded[int];
    ref_buf          snp_data[int];

    // Decision after the snoops
    bit              decided;
    source_e         source;
    logic      [2:0] grant;
    logic      [1:0] grant_err;
    bit              dmt_ok;
    bit              home_ok;

    // Memory read
    bit              read_sent;
    bit              read_dmt;
    bit              receipt_exp;
    bit              receipt_got;
    ref_buf          read_data;

    // Responses to the requester
    bit              data_exp;
    ref_buf          data_sent;
    bit              comp_exp;
    bit              comp_sent;
    logic      [2:0] comp_resp;
    logic      [1:0] comp_err;
    bit              comp_after_write;
    bit              dbid_exp;
    bit              dbid_sent;
    bit              wdata_exp;
    ref_buf          wdata;
    bit              ack_exp;
    bit              ack_got;

    // Memory write
    bit              write_exp;
    bit              write_sent;
    bit              write_full;
    int              write_dbid;
    bit              write_dbid_got;
    bit              write_comp;
    logic      [1:0] write_err;
    ref_buf          write_data;
    ref_expect       write_expect;

    // Filter after
    bit              final_set;
    bit              final_valid;
    nodes_t          final_present;
    bit              final_owner_valid;
    int              final_owner;
    bit              final_dirty;

    // Lookup facts
    bit              listed;
    bit              excl_fail;

    // Early home-bound read and the back-invalidation of its victim
    int              set_index;
    longint          first_cycle;
    ref_ctx          victim;
    bit              victim_alt;
    ref_ctx          reader;
    longint          early_data_cycle;
    bit              done;

    function new(int id, bit bi);
      dbid          = id;
      back_inval    = bi;
      start_cycle   = -1;
      req           = null;
      set_index     = -1;
      first_cycle   = -1;
      victim        = null;
      reader        = null;
      early_data_cycle = -1;
      read_data     = new();
      data_sent     = new();
      wdata         = new();
      write_data    = new();
      write_expect  = new();
      snp_op_fixed  = 0;
      write_err     = RESP_ERR_OK;
      targets       = '0;
      sent          = '0;
      answered      = '0;
      snp_op_main   = '0;
      snp_op_alt    = '0;
      snp_op        = '0;
      grant         = RESP_I;
      grant_err     = RESP_ERR_OK;
      comp_resp     = RESP_I;
      comp_err      = RESP_ERR_OK;
      final_present = '0;
    endfunction

    function string text();
      if (back_inval) return $sformatf("BI dbid=%0d line=0x%012h", dbid, line);
      if (req == null) return $sformatf("dbid=%0d (not yet bound) line=0x%012h", dbid, line);
      return $sformatf("dbid=%0d %s", dbid, req.text());
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

  `include "bh_ref_alu.svh"
  `include "bh_ref_home.svh"
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
