// =============================================================================
// bh_dvm_chk.sv : DVM node domain, admission and credit assertions
// =============================================================================

module bh_dvm_chk
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int COUNT_W = 6,
    parameter int GRANT_W = 6,
    parameter int SPACE_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Domain
    input logic [DVM_NODES-1:0] rn_strap,
    // Mask as written this cycle, which the member vector follows a cycle later
    input logic [DVM_NODES-1:0] enable,
    input logic [DVM_NODES-1:0] syscoreq,
    input logic [DVM_NODES-1:0] syscoack,
    input logic [DVM_NODES-1:0] members,
    input logic [DVM_NODES-1:0] connected,
    input logic [DVM_NODES-1:0] owed,

    // Admission
    input logic                    rxreq_valid,
    input logic                    rxreq_ready,
    input req_flit_t               rxreq_flit,
    input logic                    alloc_valid,
    input logic                    new_entry,
    input logic      [COUNT_W-1:0] free_count,
    input logic      [COUNT_W-1:0] release_count,
    input logic      [COUNT_W-1:0] promised,
    input logic                    credit_use,
    input logic      [GRANT_W-1:0] granted      [DVM_NODES][NUM_POOLS],
    input logic                    grant_apply,
    input logic                    use_apply,
    input logic                    cand_valid,
    input pool_e                   cand_type,
    input logic                    grant_take,
    input logic                    rspq_push,
    input logic      [SPACE_W-1:0] rspq_space,

    // TXRSP sources and merge
    input logic      admit_rsp_valid,
    input logic      admit_rsp_ready,
    input rsp_flit_t admit_rsp_flit,
    input logic      core_rsp_valid,
    input logic      core_rsp_ready,
    input rsp_flit_t core_rsp_flit,
    input logic      txrsp_valid,
    input logic      txrsp_ready,

    // APB and interrupt
    input logic                  pready,
    input logic                  pslverr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  irq
);

  // ===========================================================================
  // Handshake history
  // ===========================================================================
  // Each node records whether its request has been seen high since its
  // acknowledge last fell, and low since it last rose.
  logic [DVM_NODES-1:0] req_high_seen_q;
  logic [DVM_NODES-1:0] req_low_seen_q;
  logic [DVM_NODES-1:0] ack_rose;
  logic [DVM_NODES-1:0] ack_fell;
  logic [DVM_NODES-1:0] ack_prev_q;
  logic [DVM_NODES-1:0] connected_prev_q;
  logic [DVM_NODES-1:0] connected_prev2_q;
  logic [DVM_NODES-1:0] owed_prev_q;
  logic [DVM_NODES-1:0] enable_prev_q;
  logic                 rst_prev_q;

  assign ack_rose = syscoack & ~ack_prev_q;
  assign ack_fell = ~syscoack & ack_prev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_high_seen_q   <= '0;
      req_low_seen_q    <= '0;
      ack_prev_q        <= '0;
      connected_prev_q  <= '0;
      connected_prev2_q <= '0;
      owed_prev_q       <= '0;
      enable_prev_q     <= '1;
    end else begin
      req_high_seen_q   <= (req_high_seen_q & ~ack_rose) | (syscoreq & rn_strap & ~syscoack);
      req_low_seen_q    <= (req_low_seen_q & ~ack_fell) | (~(syscoreq & rn_strap) & syscoack);
      ack_prev_q        <= syscoack;
      connected_prev_q  <= connected;
      connected_prev2_q <= connected_prev_q;
      owed_prev_q       <= owed;
      enable_prev_q     <= enable;
    end
  end

  always_ff @(posedge clk) rst_prev_q <= rst_n;

  // SVA is kept out of the formatter, which splits $past and $stable calls
  // verilog_format: off
  // ===========================================================================
  // System coherency handshake
  // ===========================================================================
  a_reset_ack_low :
  assert property (@(posedge clk) !rst_n |=> syscoack == '0)
  else $error("SYSCOACK high after reset");

  a_ack_rise_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_q |-> (ack_rose & ~(req_high_seen_q & rn_strap)) == '0)
  else $error("SYSCOACK rose without SYSCOREQ: %h", ack_rose & ~req_high_seen_q);

  a_ack_fall_needs_req_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_q |-> (ack_fell & ~req_low_seen_q) == '0)
  else $error("SYSCOACK fell without SYSCOREQ falling: %h", ack_fell & ~req_low_seen_q);

  a_ack_fall_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_q |-> (ack_fell & owed_prev_q) == '0)
  else $error("SYSCOACK fell while a broadcast owed the node: %h", ack_fell & owed_prev_q);

  // The connected vector holds every member, so this covers membership too
  a_ack_fall_out_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_q |-> (ack_fell & (connected_prev_q | connected_prev2_q)) == '0)
  else $error("SYSCOACK fell within two cycles of being connected");

  a_member_acked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (members & ~(syscoack & enable_prev_q & rn_strap)) == '0)
  else $error("member without SYSCOACK, enable or strap: %h", members & ~syscoack);

  a_member_connected :
  assert property (@(posedge clk) disable iff (!rst_n)
      (members & ~connected) == '0 && (connected & ~(syscoack & rn_strap)) == '0)
  else $error("member not connected, or connected without SYSCOACK or strap");

  a_outside_strap :
  assert property (@(posedge clk) disable iff (!rst_n) (syscoack & ~rn_strap & ~ack_prev_q) == '0)
  else $error("SYSCOACK raised for a NodeID outside the strap");

  // ===========================================================================
  // Registers
  // ===========================================================================
  a_reset_apb_quiet :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0 && !irq)
  else $error("APB or interrupt output active after a reset cycle");

  // ===========================================================================
  // Admission
  // ===========================================================================
  a_alloc_fires :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> rxreq_valid && rxreq_ready)
  else $error("allocation without an accepted request");

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_count != '0)
  else $error("allocation with no free entry");

  a_new_entry_unpromised :
  assert property (@(posedge clk) disable iff (!rst_n) new_entry |-> free_count > promised)
  else $error("new entry taken from the promised entries");

  a_promised_bound :
  assert property (@(posedge clk) disable iff (!rst_n) promised <= free_count)
  else $error("%0d entries promised but %0d free", promised, free_count);

  a_credit_promised :
  assert property (@(posedge clk) disable iff (!rst_n) credit_use |-> promised != '0)
  else $error("credit used with no promised entry");

  a_free_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=>
      free_count == $past(free_count) - COUNT_W'($past(alloc_valid)) + $past(release_count))
  else $error("free entry count does not follow allocations and releases");

  a_single_type :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> cand_type == POOL_SHARED)
  else $error("grant candidate of a type other than the shared one");

  a_rspq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(rspq_push) + int'(grant_take)) <= int'(rspq_space))
  else $error("admission response queue overflow");

  // Every granted credit holds one promised entry, counting the pending update
  int granted_sum;

  always_comb begin
    granted_sum = int'(grant_apply) - int'(use_apply);
    for (int node = 0; node < DVM_NODES; node++) begin
      for (int t = 0; t < NUM_POOLS; t++) granted_sum += int'(granted[node][t]);
    end
  end

  a_granted_promised :
  assert property (@(posedge clk) disable iff (!rst_n) granted_sum == int'(promised))
  else $error("%0d credits granted but %0d entries promised", granted_sum, promised);

  // ===========================================================================
  // Streams
  // ===========================================================================
  property held_while_stalled(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> valid && $stable(payload);
  endproperty

  a_rxreq_stable :
  assert property (held_while_stalled(rxreq_valid, rxreq_ready, rxreq_flit))
  else $error("RXREQ head changed while stalled");

  a_admit_rsp_stable :
  assert property (held_while_stalled(admit_rsp_valid, admit_rsp_ready, admit_rsp_flit))
  else $error("admission response changed while stalled");

  a_core_rsp_stable :
  assert property (held_while_stalled(core_rsp_valid, core_rsp_ready, core_rsp_flit))
  else $error("core response changed while stalled");

  a_txrsp_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(admit_rsp_valid && admit_rsp_ready && core_rsp_valid && core_rsp_ready))
  else $error("two TXRSP flits taken in one cycle");

  a_txrsp_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      txrsp_valid && txrsp_ready |-> (admit_rsp_valid && admit_rsp_ready)
                                     || (core_rsp_valid && core_rsp_ready))
  else $error("TXRSP flit sent with no source taken");

  // verilog_format: on
endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_dvm bh_dvm_chk #(
    .COUNT_W($clog2(DVM_ENTRIES + 1)),
    .GRANT_W($clog2(DVM_ENTRIES + 1)),
    .SPACE_W(3)
) u_dvm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rn_strap       (rn_strap),
    .enable         (enable),
    .syscoreq       (syscoreq),
    .syscoack       (syscoack),
    .members        (dom.members),
    .connected      (dom.connected),
    .owed           (dom.owed),
    .rxreq_valid    (rxreq.valid),
    .rxreq_ready    (rxreq.ready),
    .rxreq_flit     (rxreq.flit),
    .alloc_valid    (alloc.alloc_valid),
    .new_entry      (u_admit.new_entry),
    .free_count     (alloc.free_count),
    .release_count  (alloc.release_count),
    .promised       (u_admit.promised_q),
    .credit_use     (u_admit.fire && u_admit.uses_credit),
    .granted        (u_admit.u_ledger.granted_q),
    .grant_apply    (u_admit.u_ledger.grant_q),
    .use_apply      (u_admit.u_ledger.use_q),
    .cand_valid     (u_admit.cand_valid),
    .cand_type      (u_admit.cand_type),
    .grant_take     (u_admit.grant_take),
    .rspq_push      (u_admit.rspq_push),
    .rspq_space     (u_admit.rspq_space),
    .admit_rsp_valid(txrsp_admit.valid),
    .admit_rsp_ready(txrsp_admit.ready),
    .admit_rsp_flit (txrsp_admit.flit),
    .core_rsp_valid (txrsp_core.valid),
    .core_rsp_ready (txrsp_core.ready),
    .core_rsp_flit  (txrsp_core.flit),
    .txrsp_valid    (txrsp.valid),
    .txrsp_ready    (txrsp.ready),
    .pready         (pready),
    .pslverr        (pslverr),
    .prdata         (prdata),
    .irq            (irq)
);

bind bh_dvm_link bh_link_chk #(
    .FLIT_W(bh_pkg::REQ_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxreq (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxreq_flitpend),
    .flitv        (rxreq_flitv),
    .lcrdv        (rxreq_lcrdv),
    .stream_valid (rxreq.valid),
    .stream_ready (rxreq.ready),
    .stream_flit  (rxreq.flit),
    .chan_on      (1'b1),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);

bind bh_dvm_link bh_link_chk #(
    .FLIT_W(bh_pkg::RSP_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxrsp (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxrsp_flitpend),
    .flitv        (rxrsp_flitv),
    .lcrdv        (rxrsp_lcrdv),
    .stream_valid (rxrsp.valid),
    .stream_ready (rxrsp.ready),
    .stream_flit  (rxrsp.flit),
    .chan_on      (1'b1),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);

bind bh_dvm_link bh_link_chk #(
    .FLIT_W(bh_pkg::DAT_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxdat (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxdat_flitpend),
    .flitv        (rxdat_flitv),
    .lcrdv        (rxdat_lcrdv),
    .stream_valid (rxdat.valid),
    .stream_ready (rxdat.ready),
    .stream_flit  (rxdat.flit),
    .chan_on      (1'b1),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);

bind bh_dvm_link bh_link_chk #(
    .FLIT_W(bh_pkg::RSP_FLIT_W),
    .IS_TX (1'b1)
) u_chk_txrsp (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(tx_linkactivereq),
    .linkactiveack(tx_linkactiveack),
    .flitpend     (txrsp_flitpend),
    .flitv        (txrsp_flitv),
    .lcrdv        (txrsp_lcrdv),
    .stream_valid (txrsp.valid),
    .stream_ready (txrsp.ready),
    .stream_flit  (txrsp.flit),
    .chan_on      (1'b1),
    .link_stop    (1'b0)
);

bind bh_dvm_link bh_link_chk #(
    .FLIT_W(bh_pkg::SNP_FLIT_W),
    .IS_TX (1'b1)
) u_chk_txsnp (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(tx_linkactivereq),
    .linkactiveack(tx_linkactiveack),
    .flitpend     (txsnp_flitpend),
    .flitv        (txsnp_flitv),
    .lcrdv        (txsnp_lcrdv),
    .stream_valid (txsnp.valid),
    .stream_ready (txsnp.ready),
    .stream_flit  (txsnp.flit),
    .chan_on      (1'b1),
    .link_stop    (1'b0)
);
