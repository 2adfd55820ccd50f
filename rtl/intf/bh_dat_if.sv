// =============================================================================
// bh_dat_if.sv : tracker to data buffer and requester data
// =============================================================================

interface bh_dat_if #(
    parameter int IDX_W = 7
);
  import bh_pkg::*;

  // Data line allocation for an entry, transfer on la_valid && la_ready
  logic                 la_valid;
  logic                 la_ready;
  logic [IDX_W-1:0]     la_idx;
  logic                 la_reserved;
  logic                 la_pair;

  // Second ordinary allocation in the same cycle, never beside a pair,
  // transfer on la_second_valid && la_second_ready
  logic                 la_second_valid;
  logic                 la_second_ready;
  logic [IDX_W-1:0]     la_second_idx;

  // At least half of the data lines free, registered
  logic                 lines_spare;

  // Data line release, and a second one in the same cycle for another entry
  logic                 lf_valid;
  logic [IDX_W-1:0]     lf_idx;
  logic                 lf_second_valid;
  logic [IDX_W-1:0]     lf_second_idx;

  // CompData from the buffer, transfer on cd_valid && cd_ready
  logic                 cd_valid;
  logic                 cd_ready;
  logic [IDX_W-1:0]     cd_idx;
  logic [NODEID_W-1:0]  cd_tgt_id;
  logic [TXNID_W-1:0]   cd_txn_id;
  logic [RESP_W-1:0]    cd_resp;
  resp_err_e            cd_resp_err;
  logic [QOS_W-1:0]     cd_qos;

  // Both CompData flits sent
  logic                 cd_done_valid;
  logic [IDX_W-1:0]     cd_done_idx;

  // Atomic operation on an entry's line and operand, transfer on
  // at_valid && at_ready
  logic                     at_valid;
  logic                     at_ready;
  logic [IDX_W-1:0]         at_idx;
  logic [REQ_OPCODE_W-1:0]  at_opcode;
  logic [SIZE_W-1:0]        at_size;
  logic [LINE_OFFSET_W-1:0] at_offset;
  logic                     at_endian;

  // Atomic result written back to the buffer
  logic                 at_done_valid;
  logic [IDX_W-1:0]     at_done_idx;

  // Requester write data complete in the buffer
  logic                 wd_valid;
  logic [IDX_W-1:0]     wd_idx;
  dat_opcode_e          wd_opcode;
  logic [RESP_W-1:0]    wd_resp;
  resp_err_e            wd_resp_err;

  // Every byte of the entry's line valid after a flit, no later than its
  // write data event
  logic                 full_valid;
  logic [IDX_W-1:0]     full_idx;

  // Line address of the entry named by a data path error event
  logic [IDX_W-1:0]       ea_idx;
  logic [LINE_ADDR_W-1:0] ea_line;

  modport tracker(
      output la_valid,
      input la_ready,
      output la_idx,
      output la_reserved,
      output la_pair,
      output la_second_valid,
      input la_second_ready,
      output la_second_idx,
      input lines_spare,
      output lf_valid,
      output lf_idx,
      output lf_second_valid,
      output lf_second_idx,
      output cd_valid,
      input cd_ready,
      output cd_idx,
      output cd_tgt_id,
      output cd_txn_id,
      output cd_resp,
      output cd_resp_err,
      output cd_qos,
      input cd_done_valid,
      input cd_done_idx,
      output at_valid,
      input at_ready,
      output at_idx,
      output at_opcode,
      output at_size,
      output at_offset,
      output at_endian,
      input at_done_valid,
      input at_done_idx,
      input wd_valid,
      input wd_idx,
      input wd_opcode,
      input wd_resp,
      input wd_resp_err,
      input full_valid,
      input full_idx,
      input ea_idx,
      output ea_line
  );

  modport datapath(
      input la_valid,
      output la_ready,
      input la_idx,
      input la_reserved,
      input la_pair,
      input la_second_valid,
      output la_second_ready,
      input la_second_idx,
      output lines_spare,
      input lf_valid,
      input lf_idx,
      input lf_second_valid,
      input lf_second_idx,
      input cd_valid,
      output cd_ready,
      input cd_idx,
      input cd_tgt_id,
      input cd_txn_id,
      input cd_resp,
      input cd_resp_err,
      input cd_qos,
      output cd_done_valid,
      output cd_done_idx,
      input at_valid,
      output at_ready,
      input at_idx,
      input at_opcode,
      input at_size,
      input at_offset,
      input at_endian,
      output at_done_valid,
      output at_done_idx,
      output wd_valid,
      output wd_idx,
      output wd_opcode,
      output wd_resp,
      output wd_resp_err,
      output full_valid,
      output full_idx,
      output ea_idx,
      input ea_line
  );
endinterface
