// =============================================================================
// bh_fv_snp_sva.sv : snoop engine proof properties as concurrent SVA
// =============================================================================

module bh_fv_snp_sva
  import bh_pkg::*;
#(
    parameter int NUM_RNF = 4,
    parameter int IDX_W   = 3,
    parameter int ENTRIES = 8,
    parameter int SETTLE  = 12,
    parameter int OPEN_W  = 4,
    parameter int AGE_W   = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 snp_fire,
    input logic                                 snoop_expected,
    input logic                                 done_valid,
    input logic [       IDX_W-1:0]              done_idx,
    input logic [     NUM_RNF-1:0]              done_holders,
    input logic [     ENTRIES-1:0]              busy,
    input logic [     ENTRIES-1:0][NUM_RNF-1:0] unsent,
    input logic [     ENTRIES-1:0][ OPEN_W-1:0] open,
    input logic [     ENTRIES-1:0][NUM_RNF-1:0] holders,
    input logic                                 done_data,
    input logic                                 done_ptl,
    input logic                                 done_dirty,
    input logic [     ENTRIES-1:0]              data,
    input logic [     ENTRIES-1:0]              ptl,
    input logic [     ENTRIES-1:0]              dirty,
    input logic [     ENTRIES-1:0][  AGE_W-1:0] settled,
    input logic                                 err_valid,
    input logic [ERR_EVENTS_W-1:0]              err_count,
    input logic [    NODEID_W-1:0]              err_src,
    input logic [             1:0]              unknown_count,
    input logic [    NODEID_W-1:0]              unknown_src
);

  // Checks start one cycle after the harness reset has been applied
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= rst_n === 1'b1;

  // The error check looks two cycles back, so it starts a cycle later
  logic history_q = 1'b0;

  always_ff @(posedge clk) history_q <= live_q;

  // verilog_format: off
  a_snoop_target :
  assert property (@(posedge clk) disable iff (!live_q) snp_fire |-> snoop_expected);

  a_done_live :
  assert property (@(posedge clk) disable iff (!live_q) done_valid |-> busy[done_idx]);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!live_q)
      done_valid |-> unsent[done_idx] == '0 && open[done_idx] == '0);

  a_done_holders :
  assert property (@(posedge clk) disable iff (!live_q)
      done_valid |-> done_holders == holders[done_idx]);

  a_done_data :
  assert property (@(posedge clk) disable iff (!live_q)
      done_valid |-> done_data == data[done_idx] && done_ptl == ptl[done_idx]
                     && done_dirty == dirty[done_idx]);

  for (genvar idx = 0; idx < ENTRIES; idx++) begin : g_settle
    a_done_bound :
    assert property (@(posedge clk) disable iff (!live_q) int'(settled[idx]) <= SETTLE);
  end

  a_err_count :
  assert property (@(posedge clk) disable iff (!history_q)
      int'(err_count) == int'($past(unknown_count, 2))
      && err_valid == ($past(unknown_count, 2) != '0)
      && (!err_valid || err_src == $past(unknown_src, 2)));
  // verilog_format: on

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_fv_snp bh_fv_snp_sva #(
    .NUM_RNF(NUM_RNF),
    .IDX_W  (IDX_W),
    .ENTRIES(ENTRIES),
    .SETTLE (SETTLE),
    .OPEN_W (OPEN_W),
    .AGE_W  (AGE_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .snp_fire(snp_fire),
    .snoop_expected(int'(txsnp.flit.txn_id) < ENTRIES && int'(txsnp.flit.tgt_id) < NUM_RNF
                    && (unsent_q[snp_idx][snp_tgt]
                        || (job_fire && job_idx == snp_idx && job_targets[snp_tgt]))),
    .done_valid(snp.done_valid),
    .done_idx(snp.done_idx),
    .done_holders(snp.done_holders),
    .busy(busy_q),
    .unsent(unsent_q),
    .open(open_q),
    .holders(holders_q),
    .done_data(snp.done_data),
    .done_ptl(snp.done_ptl),
    .done_dirty(snp.done_dirty),
    .data(data_q),
    .ptl(ptl_q),
    .dirty(dirty_q),
    .settled(settled_q),
    .err_valid(err.valid),
    .err_count(err.count),
    .err_src(err.src_id),
    .unknown_count(unknown_count),
    .unknown_src(unknown_src)
);
