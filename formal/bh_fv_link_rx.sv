// =============================================================================
// bh_fv_link_rx.sv : proof harness of three receive channels
// =============================================================================

module bh_fv_link_rx
  import bh_pkg::*;
#(
    parameter  int FLIT_W   = 4,
    parameter  int DEPTH    = 4,
    localparam int CHANNELS = 3
) (
    input logic                       clk,
    input logic                       partner_req,
    input logic                       credit_en,
    input logic                       chan_on,
    input logic [       CHANNELS-1:0] flitv,
    input logic [CHANNELS*FLIT_W-1:0] flit,
    input logic [       CHANNELS-1:0] flit_is_lcrd,
    input logic [       CHANNELS-1:0] out_ready,
    input logic                       track_start
);

  // Channel 0 has its credits held back like RXREQ, channel 1 can be turned
  // off like RXRSP1, and channel 2 always runs. Channel 0 carries the tracked
  // flit.
  localparam int COUNT_W = LCRD_W + 2;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_n = reset_count_q != 2'd0;

  // ===========================================================================
  // Design
  // ===========================================================================
  logic                                   ack;
  logic                                   credits_home;
  logic                                   grant_en;
  logic                                   accept_en;
  link_state_e                            state;
  logic        [CHANNELS-1:0]             chan_grant;
  logic        [CHANNELS-1:0]             home;
  logic        [CHANNELS-1:0]             dropped;
  logic        [CHANNELS-1:0]             lcrdv;
  logic        [CHANNELS-1:0]             out_valid;
  logic        [CHANNELS-1:0][FLIT_W-1:0] out_flit;
  logic        [CHANNELS-1:0][LCRD_W-1:0] outstanding;
  logic        [CHANNELS-1:0]             lcrdv_q;
  logic        [CHANNELS-1:0]             head_valid;
  logic        [CHANNELS-1:0][LCRD_W-1:0] fifo_count;

  bh_link_rx_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .linkactivereq(partner_req),
      .linkactiveack(ack),
      .credits_home (credits_home),
      .grant_en     (grant_en),
      .accept_en    (accept_en),
      .state        (state)
  );

  assign credits_home = &home;
  assign chan_grant   = {grant_en, grant_en && chan_on, grant_en && credit_en};

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    bh_link_rx #(
        .FLIT_W(FLIT_W),
        .DEPTH (DEPTH)
    ) u_rx (
        .clk         (clk),
        .rst_n       (rst_n),
        .grant_en    (chan_grant[channel]),
        .accept_en   (accept_en),
        .credits_home(home[channel]),
        .dropped     (dropped[channel]),
        .flitv       (flitv[channel]),
        .flit        (flit[channel*FLIT_W+:FLIT_W]),
        .flit_is_lcrd(flit_is_lcrd[channel]),
        .lcrdv       (lcrdv[channel]),
        .out_valid   (out_valid[channel]),
        .out_flit    (out_flit[channel]),
        .out_ready   (out_ready[channel])
    );

    assign outstanding[channel] = u_rx.outstanding;
    assign lcrdv_q[channel]     = u_rx.lcrdv_q;
    assign head_valid[channel]  = u_rx.head_valid;
    assign fifo_count[channel]  = u_rx.fifo_count;
  end

  // ===========================================================================
  // Partner transmitter
  // ===========================================================================
  // The partner counts every LCRDV, the one in its first DEACTIVATE cycle too
  logic [CHANNELS-1:0][COUNT_W-1:0] partner_credits_q;
  logic                             partner_req_q;
  logic                             ack_q;
  logic                             chan_on_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        partner_credits_q[channel] <= '0;
      end
      partner_req_q <= 1'b0;
      ack_q         <= 1'b0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        partner_credits_q[channel] <= partner_credits_q[channel] + COUNT_W'(lcrdv[channel])
                                    - COUNT_W'(flitv[channel]);
      end
      partner_req_q <= partner_req;
      ack_q         <= ack;
    end
  end

  always_ff @(posedge clk) begin
    chan_on_q <= chan_on;
  end

  // Legal partner: a flit spends a credit, and the request follows the handshake
  logic [CHANNELS-1:0] flit_has_credit;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      flit_has_credit[channel] = !flitv[channel] || partner_credits_q[channel] != '0;
    end
  end

  m_flit_credit :
  assume property (@(posedge clk) &flit_has_credit);

  m_req_rise :
  assume property (@(posedge clk) !rst_n || partner_req_q || !partner_req || !ack_q);

  m_req_fall :
  assume property (@(posedge clk) !rst_n || !partner_req_q || partner_req || ack_q);

  m_reset_quiet :
  assume property (@(posedge clk) rst_n || !partner_req);

  // The channel enable is taken only in STOP, as the requester port does
  m_chan_on_stop :
  assume property (@(posedge clk) !rst_n || state == LINK_STOP || chan_on == chan_on_q);

  // ===========================================================================
  // Flit count and tracked flit of channel 0
  // ===========================================================================
  logic [CHANNELS-1:0]              store;
  logic [CHANNELS-1:0]              pop;
  logic [CHANNELS-1:0][COUNT_W-1:0] held_q;
  logic [CHANNELS-1:0][COUNT_W-1:0] buffered;
  logic                             tracking_q;
  logic [  FLIT_W-1:0]              track_flit_q;
  logic [ COUNT_W-1:0]              track_ahead_q;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      store[channel]    = flitv[channel] && accept_en && !flit_is_lcrd[channel];
      pop[channel]      = out_valid[channel] && out_ready[channel];
      buffered[channel] = COUNT_W'(head_valid[channel]) + COUNT_W'(fifo_count[channel]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        held_q[channel] <= '0;
      end
      tracking_q <= 1'b0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        held_q[channel] <= held_q[channel] + COUNT_W'(store[channel]) - COUNT_W'(pop[channel]);
      end
      if (tracking_q && pop[0] && track_ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else if (!tracking_q && store[0] && track_start) begin
        tracking_q <= 1'b1;
      end
    end
  end

  // The tracked flit has every flit held before it ahead of it
  always_ff @(posedge clk) begin
    if (!tracking_q && store[0] && track_start) begin
      track_flit_q  <= flit[FLIT_W-1:0];
      track_ahead_q <= held_q[0] - COUNT_W'(pop[0]);
    end else if (tracking_q && pop[0]) begin
      track_ahead_q <= track_ahead_q - COUNT_W'(1);
    end
  end

  // ===========================================================================
  // Per-channel checks
  // ===========================================================================
  logic [CHANNELS-1:0] balance_ok;
  logic [CHANNELS-1:0] room_ok;
  logic [CHANNELS-1:0] max_ok;
  logic [CHANNELS-1:0] held_ok;
  logic [CHANNELS-1:0] fifo_ok;
  logic [CHANNELS-1:0] partner_home;

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      balance_ok[channel] = COUNT_W'(outstanding[channel])
          == partner_credits_q[channel] + COUNT_W'(lcrdv_q[channel]);
      room_ok[channel] = partner_credits_q[channel] + buffered[channel] <= COUNT_W'(DEPTH);
      max_ok[channel] = partner_credits_q[channel] <= COUNT_W'(MAX_LCRD);
      held_ok[channel] = buffered[channel] == held_q[channel];
      fifo_ok[channel] = int'(fifo_count[channel]) <= DEPTH - 1;
      partner_home[channel] = partner_credits_q[channel] == '0;
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================
  a_credit_balance :
  assert property (@(posedge clk) !rst_n || &balance_ok);

  a_credit_room :
  assert property (@(posedge clk) !rst_n || &room_ok);

  a_credit_max :
  assert property (@(posedge clk) !rst_n || &max_ok);

  a_no_drop :
  assert property (@(posedge clk) !rst_n || dropped == '0);

  // A credit may be given in the partner's first DEACTIVATE cycle, never later
  a_lcrdv_run :
  assert property (@(posedge clk) !rst_n || lcrdv == '0 || (ack && ack_q && partner_req_q));

  a_stop_no_credit :
  assert property (@(posedge clk) !rst_n || partner_req || ack || &partner_home);

  // A channel that is off gives no credit and holds none
  a_off_quiet :
  assert property (@(posedge clk) !rst_n || chan_on_q || (!lcrdv[1] && partner_home[1]));

  // ===========================================================================
  // LINKACTIVEACK
  // ===========================================================================
  a_ack_rise :
  assert property (@(posedge clk) !rst_n || ack_q || !ack || partner_req_q);

  a_ack_fall :
  assert property (@(posedge clk) !rst_n || !ack_q || ack || (!partner_req_q && &partner_home));

  a_ack_reset :
  assert property (@(posedge clk) !(reset_count_q == 2'd1) || (!ack && lcrdv == '0));

  // ===========================================================================
  // Buffer
  // ===========================================================================
  a_held_count :
  assert property (@(posedge clk) !rst_n || &held_ok);

  a_fifo_bound :
  assert property (@(posedge clk) !rst_n || &fifo_ok);

  a_track_held :
  assert property (@(posedge clk) !rst_n || !tracking_q || track_ahead_q < held_q[0]);

  a_track_order :
  assert property (@(posedge clk)
      !rst_n || !(tracking_q && pop[0] && track_ahead_q == '0) || out_flit[0] == track_flit_q);

  c_track_out :
  cover property (@(posedge clk) rst_n && tracking_q && pop[0] && track_ahead_q == COUNT_W'(2));

  c_deactivate_credit :
  cover property (@(posedge clk) rst_n && partner_req_q && !partner_req && lcrdv == 3'b111);

  c_stop_after_credit :
  cover property (@(posedge clk) rst_n && ack_q && !ack && !chan_on_q);

endmodule
