// =============================================================================
// tb_fv_link.sv : random legal partners for the link proof harnesses
// =============================================================================

module tb_fv_link;
  import bh_pkg::*;

  localparam int FLIT_W = 8;
  localparam int RX_DEPTH = 8;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 100;
  localparam logic [FLIT_W-1:0] LCRD_RETURN = '0;

  logic clk = 1'b0;

  // The first edge comes late so that every harness register is initialized
  initial begin
    #20;
    forever #5 clk = ~clk;
  end

  int unsigned cycle = 0;
  int unsigned rx_pops = 0;
  int unsigned tx_flits = 0;
  int unsigned tx_returns = 0;
  int unsigned arb_flits = 0;
  int unsigned rx_stops = 0;

  // ===========================================================================
  // Receive link
  // ===========================================================================
  localparam int CHANNELS = 3;

  logic                         rx_partner_req = 1'b0;
  logic                         rx_credit_en = 1'b0;
  logic                         rx_chan_on = 1'b1;
  logic [         CHANNELS-1:0] rx_flitv = '0;
  logic [CHANNELS*FLIT_W-1:0]   rx_flit = '0;
  logic [         CHANNELS-1:0] rx_flit_is_lcrd = '0;
  logic [         CHANNELS-1:0] rx_out_ready = '0;
  logic                         rx_track_start = 1'b0;
  int unsigned                  rx_deact_credits = 0;
  int unsigned                  rx_off_stops = 0;

  bh_fv_link_rx #(
      .FLIT_W(FLIT_W),
      .DEPTH (RX_DEPTH)
  ) u_rx (
      .clk         (clk),
      .partner_req (rx_partner_req),
      .credit_en   (rx_credit_en),
      .chan_on     (rx_chan_on),
      .flitv       (rx_flitv),
      .flit        (rx_flit),
      .flit_is_lcrd(rx_flit_is_lcrd),
      .out_ready   (rx_out_ready),
      .track_start (rx_track_start)
  );

  // The partner sends on its own credits and returns them all in DEACTIVATE.
  // The second channel is turned on and off only in STOP.
  always @(negedge clk) begin
    if (!u_rx.rst_n) begin
      rx_partner_req = 1'b0;
      rx_flitv       = '0;
    end else begin
      if (!u_rx.partner_req_q && !u_rx.ack_q && $urandom_range(15) == 0) rx_partner_req = 1'b1;
      else if (u_rx.partner_req_q && u_rx.ack_q && $urandom_range(400) == 0) rx_partner_req = 1'b0;

      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic has_credit;
        has_credit = u_rx.partner_credits_q[channel] != '0;
        if (!rx_partner_req && u_rx.ack_q) begin
          rx_flitv[channel]        = has_credit && $urandom_range(1) == 0;
          rx_flit_is_lcrd[channel] = $urandom_range(2) != 0;
        end else begin
          rx_flitv[channel]        = has_credit && $urandom_range(3) != 0;
          rx_flit_is_lcrd[channel] = $urandom_range(19) == 0;
        end
        rx_flit[channel*FLIT_W+:FLIT_W] = FLIT_W'($urandom);
        rx_out_ready[channel]           = $urandom_range(3) != 0;
      end
    end
    if (u_rx.state == LINK_STOP && $urandom_range(7) == 0) rx_chan_on = !rx_chan_on;
    rx_credit_en   = $urandom_range(7) != 0;
    rx_track_start = $urandom_range(5) == 0;
  end

  always @(posedge clk) begin
    if (u_rx.pop[0]) rx_pops++;
    if (u_rx.u_ctrl.state_q == LINK_DEACTIVATE && u_rx.u_ctrl.state_d == LINK_STOP) begin
      rx_stops++;
      if (!u_rx.chan_on_q) rx_off_stops++;
    end
    if (u_rx.partner_req_q && !u_rx.partner_req && u_rx.lcrdv != '0) rx_deact_credits++;
  end

  // ===========================================================================
  // Transmit link
  // ===========================================================================
  logic              tx_deact = 1'b0;
  logic              tx_ack = 1'b0;
  logic              tx_lcrdv = 1'b0;
  logic              tx_in_valid = 1'b0;
  logic [FLIT_W-1:0] tx_in_flit = 8'h01;

  bh_fv_link_tx #(
      .FLIT_W(FLIT_W)
  ) u_tx (
      .clk     (clk),
      .tx_deact(tx_deact),
      .ack     (tx_ack),
      .lcrdv   (tx_lcrdv),
      .in_valid(tx_in_valid),
      .in_flit (tx_in_flit)
  );

  // The partner gives credits in RUN and drops ACK once all are back
  always @(negedge clk) begin
    if (!u_tx.rst_n) begin
      tx_ack   = 1'b0;
      tx_lcrdv = 1'b0;
    end else begin
      if (u_tx.req_q && !u_tx.ack_q && $urandom_range(3) == 0) tx_ack = 1'b1;
      else if (!u_tx.req_q && u_tx.ack_q && u_tx.partner_owed_q == '0) tx_ack = 1'b0;
      else tx_ack = u_tx.ack_q;
      tx_lcrdv = u_tx.req_q && tx_ack && u_tx.ack_q
          && int'(u_tx.partner_owed_q) - int'(u_tx.flitv) < 15 && $urandom_range(2) != 0;
    end

    if ($urandom_range(299) == 0) tx_deact = !tx_deact;

    if (!(u_tx.in_valid_q && !u_tx.in_ready_q) || !u_tx.rst_n) begin
      tx_in_valid = $urandom_range(3) != 0;
      tx_in_flit  = FLIT_W'($urandom_range(255, 1));
    end
  end

  always @(posedge clk) begin
    if (u_tx.flitv && u_tx.flit != LCRD_RETURN) tx_flits++;
    if (u_tx.flitv && u_tx.flit == LCRD_RETURN) tx_returns++;
  end

  // ===========================================================================
  // TXRSP merge
  // ===========================================================================
  logic      arb_a_valid = 1'b0;
  rsp_flit_t arb_a_flit = '0;
  logic      arb_b_valid = 1'b0;
  rsp_flit_t arb_b_flit = '0;
  logic      arb_out_ready = 1'b0;

  bh_fv_rsp_arb u_arb (
      .clk      (clk),
      .a_valid  (arb_a_valid),
      .a_flit   (arb_a_flit),
      .b_valid  (arb_b_valid),
      .b_flit   (arb_b_flit),
      .out_ready(arb_out_ready)
  );

  always @(negedge clk) begin
    if (!u_arb.a_wait_q) begin
      arb_a_valid = $urandom_range(2) != 0;
      arb_a_flit  = rsp_flit_t'({$urandom, $urandom, $urandom});
    end
    if (!u_arb.b_wait_q) begin
      arb_b_valid = $urandom_range(2) != 0;
      arb_b_flit  = rsp_flit_t'({$urandom, $urandom, $urandom});
    end
    arb_out_ready = $urandom_range(3) != 0;
  end

  always @(posedge clk) begin
    if (u_arb.out_fire) arb_flits++;
  end

  // ===========================================================================
  // Run and result
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("rx pops %0d, rx stops %0d (%0d with a channel off), first DEACTIVATE credits %0d",
             rx_pops, rx_stops, rx_off_stops, rx_deact_credits);
    $display("tx flits %0d, tx returns %0d, arb flits %0d", tx_flits, tx_returns, arb_flits);
    if (rx_pops < 1000 || rx_stops < 5 || rx_off_stops < 1 || rx_deact_credits < 3
        || tx_flits < 1000 || tx_returns < 5 || arb_flits < 1000) begin
      $error("stimulus did not reach every case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
