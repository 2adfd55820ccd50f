// =============================================================================
// bh_sva_dvm_sysco.sv : DVM domain handshake proof properties as SVA
// =============================================================================

module bh_sva_dvm_sysco
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = 32,
    parameter int RISE_MAX    = 3,
    parameter int FALL_MAX    = 5,
    parameter int ANSWER_MAX  = 3,
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [DVM_NODES-1:0] rn_strap,
    input logic [DVM_NODES-1:0] syscoreq,
    input logic [DVM_NODES-1:0] syscoack,
    input logic [DVM_NODES-1:0] members,
    input logic [DVM_NODES-1:0] connected,

    // Broadcast start, snoops and answers at the operation core
    input logic                      capture_valid,
    input logic      [    CTX_W-1:0] capture_ctx,
    input logic      [DVM_NODES-1:0] capture_targets,
    input logic                      txsnp_valid,
    input logic                      txsnp_ready,
    input snp_flit_t                 txsnp_flit,
    input logic                      rxrsp_valid,
    input rsp_flit_t                 rxrsp_flit
);

  localparam int CONTEXTS = DVM_ENTRIES + 1;
  localparam int WAIT_W = $clog2(FALL_MAX + 2);

  // ===========================================================================
  // Shadow of owed answers and handshake history
  // ===========================================================================
  logic [ CONTEXTS-1:0][DVM_NODES-1:0] owed_q;
  logic [DVM_NODES-1:0]                owed_any;
  logic [DVM_NODES-1:0]                owed_prev_q;
  logic [DVM_NODES-1:0]                ack_prev_q;
  logic [DVM_NODES-1:0]                members_prev_q;
  logic [DVM_NODES-1:0]                members_prev2_q;
  logic [DVM_NODES-1:0]                connected_prev_q;
  logic [DVM_NODES-1:0]                connected_prev2_q;
  logic [DVM_NODES-1:0]                high_seen_q;
  logic [DVM_NODES-1:0]                low_seen_q;
  logic [DVM_NODES-1:0]                request;
  logic [DVM_NODES-1:0]                rose;
  logic [DVM_NODES-1:0]                fell;
  logic [   WAIT_W-1:0]                rise_wait_q       [DVM_NODES];
  logic [   WAIT_W-1:0]                fall_wait_q       [DVM_NODES];
  logic [   WAIT_W-1:0]                answer_wait_q     [DVM_NODES];
  logic                                answer;

  assign request = syscoreq & rn_strap;
  assign rose = syscoack & ~ack_prev_q;
  assign fell = ~syscoack & ack_prev_q;
  assign answer  = rxrsp_valid && rxrsp_flit.opcode == RSP_SNP_RESP
                && rxrsp_flit.txn_id < TXNID_W'(CONTEXTS);

  always_comb begin
    owed_any = '0;
    for (int c = 0; c < CONTEXTS; c++) owed_any |= owed_q[c];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q            <= '0;
      owed_prev_q       <= '0;
      ack_prev_q        <= '0;
      members_prev_q    <= '0;
      members_prev2_q   <= '0;
      connected_prev_q  <= '0;
      connected_prev2_q <= '0;
      high_seen_q       <= '0;
      low_seen_q        <= '0;
      for (int n = 0; n < DVM_NODES; n++) begin
        rise_wait_q[n]   <= '0;
        fall_wait_q[n]   <= '0;
        answer_wait_q[n] <= '0;
      end
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (capture_valid && capture_ctx == CTX_W'(c)) begin
          owed_q[c] <= capture_targets;
        end else if (answer && rxrsp_flit.txn_id == TXNID_W'(c)) begin
          owed_q[c][rxrsp_flit.src_id] <= 1'b0;
        end
      end
      owed_prev_q <= owed_any;
      ack_prev_q <= syscoack;
      members_prev_q <= members;
      members_prev2_q <= members_prev_q;
      connected_prev_q <= connected;
      connected_prev2_q <= connected_prev_q;
      high_seen_q <= (high_seen_q & ~(rose | fell)) | request;
      low_seen_q <= (low_seen_q & ~(rose | fell)) | ~request;

      for (int n = 0; n < DVM_NODES; n++) begin
        if (!syscoack[n] && (high_seen_q[n] || request[n])) begin
          if (rise_wait_q[n] != '1) rise_wait_q[n] <= rise_wait_q[n] + 1'b1;
        end else begin
          rise_wait_q[n] <= '0;
        end
        if (syscoack[n] && (low_seen_q[n] || !request[n])) begin
          if (fall_wait_q[n] != '1) fall_wait_q[n] <= fall_wait_q[n] + 1'b1;
        end else begin
          fall_wait_q[n] <= '0;
        end
        if (syscoack[n] && !owed_any[n]) begin
          if (answer_wait_q[n] != '1) answer_wait_q[n] <= answer_wait_q[n] + 1'b1;
        end else begin
          answer_wait_q[n] <= '0;
        end
      end
    end
  end

  // Checks start one cycle after a reset has been applied
  logic live_q;

  always_ff @(posedge clk) live_q <= rst_n === 1'b1;

  // verilog_format: off
  // ===========================================================================
  // Owed answers
  // ===========================================================================
  a_fall_owed :
  assert property (@(posedge clk) disable iff (!live_q) (fell & (owed_prev_q | owed_any)) == '0)
  else $error("SYSCOACK fell while an answer was owed: %h", fell & (owed_prev_q | owed_any));

  a_fall_out_two :
  assert property (@(posedge clk) disable iff (!live_q)
      (fell & (members_prev_q | members_prev2_q)) == '0)
  else $error("SYSCOACK fell within two cycles of membership: %h", fell & members_prev_q);

  a_fall_out_two_connected :
  assert property (@(posedge clk) disable iff (!live_q)
      (fell & (connected_prev_q | connected_prev2_q)) == '0)
  else $error("SYSCOACK fell within two cycles of being connected: %h", fell & connected_prev_q);

  a_capture_ack :
  assert property (@(posedge clk) disable iff (!live_q)
      capture_valid |-> (capture_targets & ~syscoack) == '0)
  else $error("broadcast captured a node with SYSCOACK low");

  a_snoop_ack :
  assert property (@(posedge clk) disable iff (!live_q)
      txsnp_valid && txsnp_ready |-> syscoack[txsnp_flit.tgt_id])
  else $error("SnpDVMOp to NodeID %0d with SYSCOACK low", txsnp_flit.tgt_id);

  // ===========================================================================
  // Four-phase handshake
  // ===========================================================================
  a_rise_request :
  assert property (@(posedge clk) disable iff (!live_q) (rose & ~high_seen_q) == '0)
  else $error("SYSCOACK rose without SYSCOREQ seen high: %h", rose & ~high_seen_q);

  a_fall_request :
  assert property (@(posedge clk) disable iff (!live_q) (fell & ~low_seen_q) == '0)
  else $error("SYSCOACK fell without SYSCOREQ seen low: %h", fell & ~low_seen_q);

  a_strap :
  assert property (@(posedge clk) disable iff (!live_q) ((syscoack | members) & ~rn_strap) == '0)
  else $error("SYSCOACK or membership outside the strap");

  a_member_ack :
  assert property (@(posedge clk) disable iff (!live_q) (members & ~syscoack) == '0)
  else $error("member with SYSCOACK low");

  a_member_connected :
  assert property (@(posedge clk) disable iff (!live_q) (members & ~connected) == '0)
  else $error("member outside the connected vector");

  a_connected_ack :
  assert property (@(posedge clk) disable iff (!live_q) (connected & ~(syscoack & rn_strap)) == '0)
  else $error("connected node with SYSCOACK low or outside the strap");

  for (genvar n = 0; n < DVM_NODES; n++) begin : g_bound
    a_rise_bound :
    assert property (@(posedge clk) disable iff (!live_q) int'(rise_wait_q[n]) <= RISE_MAX)
    else $error("SYSCOACK of NodeID %0d late to rise", n);

    a_fall_bound :
    assert property (@(posedge clk) disable iff (!live_q)
        int'(fall_wait_q[n]) <= FALL_MAX || int'(answer_wait_q[n]) <= ANSWER_MAX)
    else $error("SYSCOACK of NodeID %0d late to fall", n);
  end
  // verilog_format: on

endmodule
