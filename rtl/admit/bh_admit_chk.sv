// =============================================================================
// bh_admit_chk.sv : admission assertions
// =============================================================================

module bh_admit_chk
  import bh_pkg::*;
#(
    parameter int NUM_RNF = FULL_NUM_RNF,
    parameter int POOL_W  = 7,
    parameter int OWED_W  = 13,
    parameter int GRANT_W = 7,
    parameter int SPACE_W = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic      [  POOL_W-1:0] used               [  NUM_POOLS],
    input logic      [  POOL_W-1:0] promised           [  NUM_POOLS],
    input logic      [  POOL_W-1:0] pool_size          [  NUM_POOLS],
    input logic      [  OWED_W-1:0] owed               [2**NODEID_W][NUM_POOLS],
    input logic      [ GRANT_W-1:0] granted            [2**NODEID_W][NUM_POOLS],
    input logic                     retry_apply,
    input logic      [NODEID_W-1:0] retry_apply_node,
    input pool_e                    retry_apply_type,
    input logic                     use_apply,
    input logic      [NODEID_W-1:0] use_apply_node,
    input pool_e                    use_apply_type,
    input logic                     grant_apply,
    input logic      [NODEID_W-1:0] grant_apply_node,
    input pool_e                    grant_apply_type,
    input logic                     grant_owed,
    input logic                     retry_valid,
    input logic      [NODEID_W-1:0] retry_node,
    input pool_e                    retry_type,
    input logic                     credit_use_valid,
    input logic                     credit_use_promised,
    input logic                     release_valid,
    input logic                     release_used,
    input logic                     rspq_push,
    input logic                     grant_take,
    input logic      [ SPACE_W-1:0] rspq_space,
    input logic                     rxreq_valid,
    input logic                     rxreq_ready,
    input req_flit_t                rxreq_flit,
    input logic                     alloc_valid,
    input logic                     alloc_ready,
    input req_flit_t                alloc_req,
    input pool_e                    alloc_pool,
    input logic                     txrsp_valid,
    input logic                     txrsp_ready,
    input rsp_flit_t                txrsp_flit
);

  // ===========================================================================
  // Pool bounds
  // ===========================================================================
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    a_pool_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        (int'(used[p]) + int'(promised[p])) <= int'(pool_size[p]))
    else $error("pool %0d over its size: used %0d promised %0d", p, used[p], promised[p]);
  end

  a_credit_promised :
  assert property (@(posedge clk) disable iff (!rst_n) credit_use_valid |-> credit_use_promised)
  else $error("credit used without a promised entry");

  a_release_used :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> release_used)
  else $error("release of a pool with no entry in use");

  // ===========================================================================
  // Ledger counts
  // ===========================================================================
  logic owed_up_alone;
  logic owed_down_alone;
  logic granted_up_alone;
  logic granted_down_alone;

  assign owed_up_alone = retry_apply && !(grant_apply && grant_apply_node == retry_apply_node
                                           && grant_apply_type == retry_apply_type);
  assign owed_down_alone = grant_apply && !(retry_apply && retry_apply_node == grant_apply_node
                                            && retry_apply_type == grant_apply_type);
  assign granted_up_alone = grant_apply && !(use_apply && use_apply_node == grant_apply_node
                                             && use_apply_type == grant_apply_type);
  assign granted_down_alone = use_apply && !(grant_apply && grant_apply_node == use_apply_node
                                             && grant_apply_type == use_apply_type);

  a_owed_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_up_alone |-> !(&owed[retry_apply_node][retry_apply_type]))
  else $error("owed count overflow at node %0d", retry_apply_node);

  a_owed_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_down_alone |-> owed[grant_apply_node][grant_apply_type] != '0)
  else $error("grant to node %0d with no credit owed", grant_apply_node);

  a_granted_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_up_alone |-> !(&granted[grant_apply_node][grant_apply_type]))
  else $error("granted count overflow at node %0d", grant_apply_node);

  a_granted_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted_down_alone |-> granted[use_apply_node][use_apply_type] != '0)
  else $error("credit of node %0d used with none granted", use_apply_node);

  a_grant_owed :
  assert property (@(posedge clk) disable iff (!rst_n) grant_take |-> grant_owed)
  else $error("P-credit granted to a record that is owed none");

  a_io_copy_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      retry_valid && retry_type == POOL_COPY_BACK |-> int'(retry_node) < NUM_RNF)
  else $error("CopyBack credit owed to I/O-coherent node %0d", retry_node);

  // Every granted credit holds one promised entry, counting the pending update
  int granted_sum;
  int promised_sum;

  always_comb begin
    granted_sum = int'(grant_apply) - int'(use_apply);
    for (int node = 0; node < 2 ** NODEID_W; node++) begin
      for (int t = 0; t < NUM_POOLS; t++) granted_sum += int'(granted[node][t]);
    end
    promised_sum = 0;
    for (int p = 0; p < NUM_POOLS; p++) promised_sum += int'(promised[p]);
  end

  a_granted_promised :
  assert property (@(posedge clk) disable iff (!rst_n) granted_sum == promised_sum)
  else $error("%0d credits granted but %0d entries promised", granted_sum, promised_sum);

  // ===========================================================================
  // Response queue
  // ===========================================================================
  a_rspq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(rspq_push) + int'(grant_take)) <= int'(rspq_space))
  else $error("response queue overflow");

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  // verilog_format: off
  property held_while_stalled(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_rxreq_stable :
  assert property (held_while_stalled(rxreq_valid, rxreq_ready, rxreq_flit))
  else $error("RXREQ head changed while stalled");

  a_alloc_stable :
  assert property (held_while_stalled(alloc_valid, alloc_ready, {alloc_req, alloc_pool}))
  else $error("allocation dropped or changed while stalled");

  a_txrsp_stable :
  assert property (held_while_stalled(txrsp_valid, txrsp_ready, txrsp_flit))
  else $error("TXRSP flit changed while stalled");

endmodule

bind bh_admit bh_admit_chk #(
    .NUM_RNF(NUM_RNF),
    .POOL_W (POOL_W),
    .OWED_W (LEDGER_OWED_W),
    .GRANT_W(LEDGER_GRANT_W),
    .SPACE_W(RSPQ_PTR_W + 1)
) u_admit_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .used               (used_q),
    .promised           (promised_q),
    .pool_size          (POOL_SIZE),
    .owed               (u_ledger.owed_q),
    .granted            (u_ledger.granted_q),
    .retry_apply        (u_ledger.retry_q),
    .retry_apply_node   (u_ledger.retry_node_q),
    .retry_apply_type   (u_ledger.retry_type_q),
    .use_apply          (u_ledger.use_q),
    .use_apply_node     (u_ledger.use_node_q),
    .use_apply_type     (u_ledger.use_type_q),
    .grant_apply        (u_ledger.grant_q),
    .grant_apply_node   (u_ledger.grant_node_q),
    .grant_apply_type   (u_ledger.grant_type_q),
    .grant_owed         (u_ledger.owed_nz[cand_node][cand_type]),
    .retry_valid        (fire && action == ACT_RETRY),
    .retry_node         (req.src_id),
    .retry_type         (credit_type),
    .credit_use_valid   (fire && uses_credit),
    .credit_use_promised(promised_q[accept_pool] != '0),
    .release_valid      (admit.release_valid),
    .release_used       (used_q[admit.release_pool] != '0),
    .rspq_push          (rspq_push),
    .grant_take         (grant_take),
    .rspq_space         (rspq_space),
    .rxreq_valid        (rxreq.valid),
    .rxreq_ready        (rxreq.ready),
    .rxreq_flit         (rxreq.flit),
    .alloc_valid        (admit.alloc_valid),
    .alloc_ready        (admit.alloc_ready),
    .alloc_req          (admit.alloc_req),
    .alloc_pool         (admit.alloc_pool),
    .txrsp_valid        (txrsp.valid),
    .txrsp_ready        (txrsp.ready),
    .txrsp_flit         (txrsp.flit)
);
