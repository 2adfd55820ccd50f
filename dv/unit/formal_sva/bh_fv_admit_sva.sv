// =============================================================================
// bh_fv_admit_sva.sv : admission proof properties as concurrent SVA
// =============================================================================

module bh_fv_admit_sva
  import bh_pkg::*;
#(
    parameter int NODES    = 8,
    parameter int TRACKERS = 8,
    parameter int COUNT_W  = 5,
    parameter int WAIT_W   = 4,
    parameter int WAIT_MAX = 12
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic [NUM_POOLS-1:0][COUNT_W-1:0]            used,
    input logic [NUM_POOLS-1:0][COUNT_W-1:0]            promised,
    input logic [NUM_POOLS-1:0][COUNT_W-1:0]            pool_size,
    input logic [NUM_POOLS-1:0][COUNT_W-1:0]            pool_free,
    input logic                                         grant_room,
    input logic [COUNT_W-1:0]                           promised_sum,
    input logic                                         port_use,
    input logic                                         alloc_fire,
    input logic                                         alloc_busy,
    input logic                                         grant,
    input logic                                         grant_owed,
    input logic                                         credit_use,
    input logic                                         use_granted,
    input logic                                         rsp_grant,
    input logic                                         rsp_seen_owed,
    input logic                                         rsp_valid,
    input logic                                         rsp_ready,
    input rsp_flit_t                                    rsp_flit,
    input logic [WAIT_W-1:0]                            wait_count
);

  // Checks start one cycle after the harness reset has been applied
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= rst_n === 1'b1;

  // verilog_format: off
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    a_pool_bound :
    assert property (@(posedge clk) disable iff (!live_q) used[p] + promised[p] <= pool_size[p]);
  end

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_account
    a_pool_account :
    assert property (@(posedge clk) disable iff (!live_q)
        used[p] + promised[p] + pool_free[p] == pool_size[p]);
  end

  a_grant_room :
  assert property (@(posedge clk) disable iff (!live_q) grant |-> grant_room);

  a_credit_one :
  assert property (@(posedge clk) disable iff (!live_q)
      1'b1 |=> promised_sum == $past(promised_sum) + COUNT_W'($past(grant))
                               - COUNT_W'($past(port_use)));

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!live_q) alloc_fire |-> !alloc_busy);

  a_grant_owed :
  assert property (@(posedge clk) disable iff (!live_q) grant |-> grant_owed);

  a_use_granted :
  assert property (@(posedge clk) disable iff (!live_q) credit_use |-> use_granted);

  a_grant_after_retry :
  assert property (@(posedge clk) disable iff (!live_q) rsp_grant |-> rsp_seen_owed);

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!live_q)
      rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_flit));

  a_grant_bound :
  assert property (@(posedge clk) disable iff (!live_q) int'(wait_count) <= WAIT_MAX);
  // verilog_format: on

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_fv_admit bh_fv_admit_sva #(
    .NODES   (NODES),
    .TRACKERS(TRACKERS),
    .COUNT_W (COUNT_W),
    .WAIT_W  (WAIT_W),
    .WAIT_MAX(WAIT_MAX)
) u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .used         (used_q),
    .promised     (promised_q),
    .pool_size    ({POOL_SIZE[2], POOL_SIZE[1], POOL_SIZE[0]}),
    .pool_free    ({COUNT_W'(u_admit.pool_free[2]), COUNT_W'(u_admit.pool_free[1]),
                    COUNT_W'(u_admit.pool_free[0])}),
    .grant_room   (used_q[u_admit.grant_pool] + promised_q[u_admit.grant_pool]
                   + COUNT_W'(alloc_fire && req_allow_retry
                              && admit.alloc_pool == u_admit.grant_pool)
                   < POOL_SIZE[u_admit.grant_pool]),
    .promised_sum (promised_sum),
    .port_use     (port_use),
    .alloc_fire   (alloc_fire),
    .alloc_busy   (busy_q[free_pick]),
    .grant        (grant),
    .grant_owed   (owed_q[grant_node][grant_type] != '0),
    .credit_use   (credit_use),
    .use_granted  (granted_q[req_src][u_admit.use_type] != '0),
    .rsp_grant    (rsp_fire && rsp_is_grant),
    .rsp_seen_owed(seen_owed_q[rsp_node][rsp_type] != '0),
    .rsp_valid    (txrsp.valid),
    .rsp_ready    (txrsp.ready),
    .rsp_flit     (txrsp.flit),
    .wait_count   (wait_q)
);
