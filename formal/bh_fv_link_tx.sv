// =============================================================================
// bh_fv_link_tx.sv : proof harness of one transmit link
// =============================================================================

module bh_fv_link_tx
  import bh_pkg::*;
#(
    parameter int FLIT_W = 4
) (
    input logic              clk,
    input logic              tx_deact,
    input logic              ack,
    input logic              lcrdv,
    input logic              in_valid,
    input logic [FLIT_W-1:0] in_flit
);

  localparam int COUNT_W = LCRD_W + 2;
  localparam logic [FLIT_W-1:0] LCRD_RETURN = '0;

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
  logic              req;
  logic              take_en;
  logic              return_en;
  logic              pend_en;
  link_state_e       state;
  logic              in_ready;
  logic              flitpend;
  logic              flitv;
  logic [FLIT_W-1:0] flit;
  logic              excess_credit;

  bh_link_tx_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_deact     (tx_deact),
      .linkactivereq(req),
      .linkactiveack(ack),
      .take_en      (take_en),
      .return_en    (return_en),
      .pend_en      (pend_en),
      .state        (state)
  );

  bh_link_tx #(
      .FLIT_W(FLIT_W)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_en      (take_en),
      .return_en    (return_en),
      .pend_en      (pend_en),
      .in_valid     (in_valid),
      .in_flit      (in_flit),
      .in_ready     (in_ready),
      .flitpend     (flitpend),
      .flitv        (flitv),
      .flit         (flit),
      .lcrdv        (lcrdv),
      .excess_credit(excess_credit)
  );

  // ===========================================================================
  // Partner receiver and unit stream
  // ===========================================================================
  logic [COUNT_W-1:0] partner_owed_q;
  logic               req_q;
  logic               ack_q;
  logic               in_valid_q;
  logic               in_ready_q;
  logic [ FLIT_W-1:0] in_flit_q;
  logic               flitpend_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      partner_owed_q <= '0;
      req_q          <= 1'b0;
      ack_q          <= 1'b0;
      in_valid_q     <= 1'b0;
      in_ready_q     <= 1'b0;
      flitpend_q     <= 1'b0;
    end else begin
      partner_owed_q <= partner_owed_q + COUNT_W'(lcrdv) - COUNT_W'(flitv);
      req_q          <= req;
      ack_q          <= ack;
      in_valid_q     <= in_valid;
      in_ready_q     <= in_ready;
      flitpend_q     <= flitpend;
    end
  end

  always_ff @(posedge clk) begin
    in_flit_q <= in_flit;
  end

  // Legal partner: credits in RUN and in the first DEACTIVATE cycle, at most
  // 15 out once the flit of the cycle has come back, ACK follows REQ
  m_lcrdv_run :
  assume property (@(posedge clk) !lcrdv || (rst_n && req_q && ack && ack_q));

  m_lcrdv_max :
  assume property (@(posedge clk)
      !lcrdv || partner_owed_q - COUNT_W'(flitv) < COUNT_W'(MAX_LCRD));

  m_ack_rise :
  assume property (@(posedge clk) !rst_n || ack_q || !ack || req_q);

  m_ack_fall :
  assume property (@(posedge clk)
      !rst_n || !ack_q || ack || (!req_q && partner_owed_q == '0));

  m_ack_reset :
  assume property (@(posedge clk) rst_n || !ack);

  // The unit holds a flit until it is taken and never sends LCrdReturn
  m_in_hold :
  assume property (@(posedge clk)
      !rst_n || !(in_valid_q && !in_ready_q) || (in_valid && in_flit == in_flit_q));

  m_in_opcode :
  assume property (@(posedge clk) !in_valid || in_flit != LCRD_RETURN);

  // ===========================================================================
  // Credits
  // ===========================================================================
  a_credit_balance :
  assert property (@(posedge clk)
      !rst_n || partner_owed_q == COUNT_W'(u_tx.credits) + COUNT_W'(flitv));

  a_credit_max :
  assert property (@(posedge clk) !rst_n || partner_owed_q <= COUNT_W'(MAX_LCRD));

  a_flit_credit :
  assert property (@(posedge clk) !rst_n || !flitv || partner_owed_q != '0);

  a_no_excess :
  assert property (@(posedge clk) !rst_n || !excess_credit);

  a_stop_no_credit :
  assert property (@(posedge clk) !rst_n || req || ack || partner_owed_q == '0);

  // ===========================================================================
  // Flits
  // ===========================================================================
  a_flitpend :
  assert property (@(posedge clk) !rst_n || !flitv || flitpend_q);

  a_flit_run :
  assert property (@(posedge clk) !rst_n || !flitv || flit == LCRD_RETURN || (req && ack));

  a_lcrd_deactivate :
  assert property (@(posedge clk) !rst_n || !flitv || flit != LCRD_RETURN || (!req && ack));

  a_flit_passed :
  assert property (@(posedge clk)
      !rst_n || !(in_valid_q && in_ready_q) || (flitv && flit == in_flit_q));

  a_flit_source :
  assert property (@(posedge clk)
      !rst_n || !flitv || flit == LCRD_RETURN || (in_valid_q && in_ready_q));

  // Outputs are low after the reset edge
  a_reset_quiet :
  assert property (@(posedge clk) !(reset_count_q == 2'd1) || (!flitv && !flitpend && !req));

  // FLITPEND is high exactly in the cycles that start with a credit in RUN or
  // DEACTIVATE
  a_flitpend_exact :
  assert property (@(posedge clk)
      !rst_n
      || flitpend == (u_tx.credits != '0 && (state == LINK_RUN || state == LINK_DEACTIVATE)));

  // ===========================================================================
  // LINKACTIVEREQ
  // ===========================================================================
  a_req_rise :
  assert property (@(posedge clk) !rst_n || req_q || !req || !ack_q);

  a_req_fall :
  assert property (@(posedge clk) !rst_n || !req_q || req || ack_q);

  a_run_state :
  assert property (@(posedge clk)
      !rst_n || (state == LINK_RUN) == (req && ack) || (state == LINK_ACTIVATE && ack));

  c_deactivate_credit :
  cover property (@(posedge clk) rst_n && req_q && !req && lcrdv);

  c_return_all :
  cover property (@(posedge clk) rst_n && ack_q && !ack && !req && partner_owed_q == '0);

endmodule
