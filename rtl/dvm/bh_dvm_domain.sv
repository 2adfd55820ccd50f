// =============================================================================
// bh_dvm_domain.sv : SYSCOREQ/SYSCOACK handshakes and member vector
// =============================================================================

module bh_dvm_domain
  import bh_pkg::*;
  import bh_dvm_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [DVM_NODES-1:0] rn_strap,
    input  logic [DVM_NODES-1:0] enable,
    input  logic [DVM_NODES-1:0] syscoreq,
    output logic [DVM_NODES-1:0] syscoack,

    bh_dvm_dom_if.domain dom
);

  // Request as the handshake sees it. It follows the pin only while it equals
  // the acknowledge, so a request that changes early is held until the
  // acknowledge catches up and every phase is acknowledged in order.
  logic [DVM_NODES-1:0] request_q;
  logic [DVM_NODES-1:0] request_d;
  logic [DVM_NODES-1:0] ack_q;
  logic [DVM_NODES-1:0] ack_d;
  logic [DVM_NODES-1:0] member_q;
  logic [DVM_NODES-1:0] member_d;
  logic [DVM_NODES-1:0] connected_q;
  logic [DVM_NODES-1:0] connected_d;
  logic [DVM_NODES-1:0] was_out_q;
  logic [DVM_NODES-1:0] ack_fall;

  // ===========================================================================
  // Handshake
  // ===========================================================================
  // A node leaves the connected vector as soon as its request falls. Its
  // acknowledge falls once that vector has shown it out for two cycles, so no
  // broadcast, Sync or other, can still capture it, and no captured broadcast
  // owes it a part or waits on its answer.
  assign ack_fall = ack_q & ~request_q & ~connected_q & was_out_q & ~dom.owed;
  assign ack_d = (ack_q | request_q) & ~ack_fall;

  assign request_d = ((request_q ~^ ack_q) & syscoreq & rn_strap)
                   | ((request_q ^ ack_q) & request_q);

  // The vector rises with the acknowledge, so a broadcast that starts once
  // SYSCOACK is high can capture the node. A request that fell before its
  // acknowledge rose goes straight to the fall and never makes a member.
  assign connected_d = ack_d & request_d & syscoreq & rn_strap;
  assign member_d = connected_d & enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q   <= '0;
      ack_q       <= '0;
      member_q    <= '0;
      connected_q <= '0;
      was_out_q   <= '0;
    end else begin
      request_q   <= request_d;
      ack_q       <= ack_d;
      member_q    <= member_d;
      connected_q <= connected_d;
      was_out_q   <= ~connected_q;
    end
  end

  assign syscoack      = ack_q;
  assign dom.members   = member_q;
  assign dom.connected = connected_q;

endmodule
