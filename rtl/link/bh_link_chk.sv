// =============================================================================
// bh_link_chk.sv : link channel protocol assertions
// =============================================================================

module bh_link_chk
  import bh_pkg::*;
#(
    parameter int FLIT_W = 64,
    parameter bit IS_TX  = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              linkactivereq,
    input logic              linkactiveack,
    // FLITPEND of a receive channel is the partner's and is not checked
    // verilator lint_off UNUSEDSIGNAL
    input logic              flitpend,
    // verilator lint_on UNUSEDSIGNAL
    input logic              flitv,
    input logic              lcrdv,
    input logic              stream_valid,
    input logic              stream_ready,
    input logic [FLIT_W-1:0] stream_flit,
    input logic              chan_on,
    input logic              link_stop
);

  localparam int COUNT_W = LCRD_W + 1;

  // Credits held by the transmitter, as seen on the pins. The slice drops a
  // flit sent without a credit and, as a transmitter, a credit beyond 15, so
  // neither is counted here. A credit given with FLITV high is a 16th only if
  // 15 are still held once that flit has taken its own.
  logic [COUNT_W-1:0] credits;
  logic [COUNT_W-1:0] credits_left;
  logic               credit_in;
  logic               credit_used;

  assign credit_used  = flitv && (credits != '0);
  assign credits_left = credits - COUNT_W'(credit_used);
  assign credit_in    = lcrdv && !(IS_TX && credits_left == COUNT_W'(MAX_LCRD));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= '0;
    end else begin
      credits <= credits_left + COUNT_W'(credit_in);
    end
  end

  // Terms that look a cycle back are checked only when that cycle was out of
  // reset, because values sampled at the reset edge still come from before it
  logic rst_prev_q;

  always_ff @(posedge clk) rst_prev_q <= rst_n;

  // SVA is kept out of the formatter, which splits $past and $rose calls
  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  a_credit_max :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= COUNT_W'(MAX_LCRD));

  a_stop_no_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !linkactivereq && !linkactiveack |-> credits == '0);

  // ---------------------------------------------------------------------------
  // LINKACTIVE handshake
  // ---------------------------------------------------------------------------
  a_req_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_q && $rose(linkactivereq) |-> $past(!linkactiveack));

  a_req_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_q && $fell(linkactivereq) |-> $past(linkactiveack));

  a_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_q && $rose(linkactiveack) |-> $past(linkactivereq));

  a_ack_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_prev_q && $fell(linkactiveack) |-> $past(!linkactivereq));

  // ---------------------------------------------------------------------------
  // Unit stream
  // ---------------------------------------------------------------------------
  a_stream_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && stream_valid && !stream_ready |=> stream_valid && $stable(stream_flit));

  // ---------------------------------------------------------------------------
  // Side owned by the slice
  // ---------------------------------------------------------------------------
  if (IS_TX) begin : g_tx
    a_flitv_credit :
    assert property (@(posedge clk) disable iff (!rst_n) flitv |-> credits != '0);

    a_flitpend :
    assert property (@(posedge clk) disable iff (!rst_n) rst_prev_q && flitv |-> $past(flitpend));

    a_flitv_ack :
    assert property (@(posedge clk) disable iff (!rst_n) flitv |-> linkactiveack);

    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |=> !flitv && !flitpend && !linkactivereq);
  end else begin : g_rx
    // A credit may be seen in the partner's first DEACTIVATE cycle, never later
    a_lcrdv_run :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_prev_q && lcrdv |-> linkactiveack && $past(linkactivereq) && $past(linkactiveack));

    a_reset_quiet :
    assert property (@(posedge clk) !rst_n |=> !lcrdv && !linkactiveack);

    // A channel that is off gives no credit, and it turns on or off only in STOP
    a_off_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n) !chan_on |-> !lcrdv && credits == '0);

    a_on_in_stop :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_prev_q && chan_on != $past(chan_on) |-> $past(link_stop));
  end

  // verilog_format: on
endmodule
