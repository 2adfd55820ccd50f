// =============================================================================
// bh_fv_link_sva.sv : link proof properties as concurrent SVA
// =============================================================================

module bh_fv_link_rx_sva
  import bh_pkg::*;
#(
    parameter int FLIT_W   = 4,
    parameter int DEPTH    = 4,
    parameter int COUNT_W  = 6,
    parameter int CHANNELS = 3
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             partner_req,
    input logic                             ack,
    input logic                             chan_on_q,
    input logic [CHANNELS-1:0]              lcrdv,
    input logic [CHANNELS-1:0]              dropped,
    input logic                             pop,
    input logic [  FLIT_W-1:0]              out_flit,
    input logic [CHANNELS-1:0][COUNT_W-1:0] partner_credits,
    input logic [CHANNELS-1:0][COUNT_W-1:0] buffered,
    input logic [CHANNELS-1:0][COUNT_W-1:0] held,
    input logic [CHANNELS-1:0][ LCRD_W-1:0] outstanding,
    input logic [CHANNELS-1:0]              lcrdv_pending,
    input logic                             tracking,
    input logic [ COUNT_W-1:0]              track_ahead,
    input logic [  FLIT_W-1:0]              track_flit
);

  // Checks start two cycles after the harness reset has been applied, so that
  // $past never reaches back to the outputs of the reset cycle, which are
  // left from before the reset edge
  logic ready_q = 1'b0;
  logic live_q = 1'b0;

  always_ff @(posedge clk) begin
    ready_q <= rst_n === 1'b1;
    live_q  <= ready_q;
  end

  logic [CHANNELS-1:0] partner_home;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      partner_home[channel] = partner_credits[channel] == '0;
    end
  end

  // verilog_format: off
  // Credits and buffer of each channel
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    a_credit_balance :
    assert property (@(posedge clk) disable iff (!live_q)
        COUNT_W'(outstanding[channel])
        == partner_credits[channel] + COUNT_W'(lcrdv_pending[channel]));

    a_credit_room :
    assert property (@(posedge clk) disable iff (!live_q)
        partner_credits[channel] + buffered[channel] <= COUNT_W'(DEPTH));

    a_credit_max :
    assert property (@(posedge clk) disable iff (!live_q)
        partner_credits[channel] <= COUNT_W'(MAX_LCRD));

    a_held_count :
    assert property (@(posedge clk) disable iff (!live_q) buffered[channel] == held[channel]);

    a_fifo_bound :
    assert property (@(posedge clk) disable iff (!live_q) buffered[channel] <= COUNT_W'(DEPTH));
  end

  a_no_drop :
  assert property (@(posedge clk) disable iff (!live_q) dropped == '0);

  // A credit may be given in the partner's first DEACTIVATE cycle, never later
  a_lcrdv_run :
  assert property (@(posedge clk) disable iff (!live_q)
      lcrdv != '0 |-> ack && $past(ack) && $past(partner_req));

  a_stop_no_credit :
  assert property (@(posedge clk) disable iff (!live_q)
      !partner_req && !ack |-> &partner_home);

  a_off_quiet :
  assert property (@(posedge clk) disable iff (!live_q)
      !chan_on_q |-> !lcrdv[1] && partner_home[1]);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !ack && lcrdv == '0);

  // LINKACTIVEACK
  a_ack_rise :
  assert property (@(posedge clk) disable iff (!live_q) $rose(ack) |-> $past(partner_req));

  a_ack_fall :
  assert property (@(posedge clk) disable iff (!live_q)
      $fell(ack) |-> $past(!partner_req) && &partner_home);

  // Tracked flit of channel 0
  a_track_held :
  assert property (@(posedge clk) disable iff (!live_q) tracking |-> track_ahead < held[0]);

  a_track_order :
  assert property (@(posedge clk) disable iff (!live_q)
      tracking && pop && track_ahead == '0 |-> out_flit == track_flit);
  // verilog_format: on

endmodule

module bh_fv_link_tx_sva
  import bh_pkg::*;
#(
    parameter int FLIT_W  = 4,
    parameter int COUNT_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               req,
    input logic               ack,
    input logic               flitpend,
    input logic               flitv,
    input logic [ FLIT_W-1:0] flit,
    input logic               in_fire,
    input logic [ FLIT_W-1:0] in_flit,
    input logic               excess_credit,
    input logic [ LCRD_W-1:0] credits,
    input logic [COUNT_W-1:0] partner_owed,
    input logic               can_send
);

  // Checks start two cycles after the harness reset has been applied, so that
  // $past never reaches back to the outputs of the reset cycle, which are
  // left from before the reset edge
  logic ready_q = 1'b0;
  logic live_q = 1'b0;

  always_ff @(posedge clk) begin
    ready_q <= rst_n === 1'b1;
    live_q  <= ready_q;
  end

  localparam logic [FLIT_W-1:0] LCRD_RETURN = '0;

  // verilog_format: off
  // Credits
  a_credit_balance :
  assert property (@(posedge clk) disable iff (!live_q)
      partner_owed == COUNT_W'(credits) + COUNT_W'(flitv));

  a_credit_max :
  assert property (@(posedge clk) disable iff (!live_q) partner_owed <= COUNT_W'(MAX_LCRD));

  a_flit_credit :
  assert property (@(posedge clk) disable iff (!live_q) flitv |-> partner_owed != '0);

  a_no_excess :
  assert property (@(posedge clk) disable iff (!live_q) !excess_credit);

  a_stop_no_credit :
  assert property (@(posedge clk) disable iff (!live_q) !req && !ack |-> partner_owed == '0);

  // Flits
  a_flitpend :
  assert property (@(posedge clk) disable iff (!live_q) flitv |-> $past(flitpend));

  a_flit_run :
  assert property (@(posedge clk) disable iff (!live_q)
      flitv && flit != LCRD_RETURN |-> req && ack);

  a_lcrd_deactivate :
  assert property (@(posedge clk) disable iff (!live_q)
      flitv && flit == LCRD_RETURN |-> !req && ack);

  a_flit_passed :
  assert property (@(posedge clk) disable iff (!live_q)
      in_fire |=> flitv && flit == $past(in_flit));

  a_flit_source :
  assert property (@(posedge clk) disable iff (!live_q)
      flitv && flit != LCRD_RETURN |-> $past(in_fire));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !flitv && !flitpend && !req);

  a_flitpend_exact :
  assert property (@(posedge clk) disable iff (!live_q)
      flitpend == (credits != '0 && can_send));

  // LINKACTIVEREQ
  a_req_rise :
  assert property (@(posedge clk) disable iff (!live_q) $rose(req) |-> $past(!ack));

  a_req_fall :
  assert property (@(posedge clk) disable iff (!live_q) $fell(req) |-> $past(ack));
  // verilog_format: on

endmodule

module bh_fv_rsp_arb_sva
  import bh_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      a_valid,
    input logic      a_ready,
    input rsp_flit_t a_flit,
    input logic      b_valid,
    input logic      b_ready,
    input rsp_flit_t b_flit,
    input logic      out_valid,
    input logic      out_ready,
    input rsp_flit_t out_flit,
    input logic [1:0] a_passed,
    input logic [1:0] b_passed
);

  // Checks start one cycle after the harness reset has been applied
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= rst_n === 1'b1;

  logic a_fire;
  logic b_fire;
  logic out_fire;

  assign a_fire   = a_valid && a_ready;
  assign b_fire   = b_valid && b_ready;
  assign out_fire = out_valid && out_ready;

  // verilog_format: off
  a_one_source :
  assert property (@(posedge clk) disable iff (!live_q)
      out_fire == (a_fire || b_fire) && !(a_fire && b_fire));

  a_flit_source :
  assert property (@(posedge clk) disable iff (!live_q)
      out_fire |-> out_flit == (a_fire ? a_flit : b_flit));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!live_q)
      out_valid && !out_ready |=> out_valid && $stable(out_flit));

  a_out_valid :
  assert property (@(posedge clk) out_valid == (a_valid || b_valid));

  a_turns :
  assert property (@(posedge clk) disable iff (!live_q) a_passed <= 2'd1 && b_passed <= 2'd1);
  // verilog_format: on

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_fv_link_rx bh_fv_link_rx_sva #(
    .FLIT_W  (FLIT_W),
    .DEPTH   (DEPTH),
    .COUNT_W (COUNT_W),
    .CHANNELS(CHANNELS)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .partner_req    (partner_req),
    .ack            (ack),
    .chan_on_q      (chan_on_q),
    .lcrdv          (lcrdv),
    .dropped        (dropped),
    .pop            (pop[0]),
    .out_flit       (out_flit[0]),
    .partner_credits(partner_credits_q),
    .buffered       (buffered),
    .held           (held_q),
    .outstanding    (outstanding),
    .lcrdv_pending  (lcrdv_q),
    .tracking       (tracking_q),
    .track_ahead    (track_ahead_q),
    .track_flit     (track_flit_q)
);

bind bh_fv_link_tx bh_fv_link_tx_sva #(
    .FLIT_W (FLIT_W),
    .COUNT_W(COUNT_W)
) u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .req          (req),
    .ack          (ack),
    .flitpend     (flitpend),
    .flitv        (flitv),
    .flit         (flit),
    .in_fire      (in_valid && in_ready),
    .in_flit      (in_flit),
    .excess_credit(excess_credit),
    .credits      (u_tx.credits),
    .partner_owed (partner_owed_q),
    .can_send     (state == LINK_RUN || state == LINK_DEACTIVATE)
);

bind bh_fv_rsp_arb bh_fv_rsp_arb_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .a_valid  (in_a.valid),
    .a_ready  (in_a.ready),
    .a_flit   (in_a.flit),
    .b_valid  (in_b.valid),
    .b_ready  (in_b.ready),
    .b_flit   (in_b.flit),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_flit (out.flit),
    .a_passed (a_passed_q),
    .b_passed (b_passed_q)
);
