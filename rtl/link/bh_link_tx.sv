// =============================================================================
// bh_link_tx.sv : transmit channel with credit counter
// =============================================================================

module bh_link_tx
  import bh_pkg::*;
#(
    parameter int FLIT_W = 64
) (
    input  logic              clk,
    input  logic              rst_n,

    // Link control
    input  logic              take_en,
    input  logic              return_en,
    input  logic              pend_en,

    // Stream from the unit
    input  logic              in_valid,
    input  logic [FLIT_W-1:0] in_flit,
    output logic              in_ready,

    // Pins
    output logic              flitpend,
    output logic              flitv,
    output logic [FLIT_W-1:0] flit,
    input  logic              lcrdv,
    output logic              excess_credit
);

  // Opcode 0 is LCrdReturn on every channel, and the other fields are unused
  localparam logic [FLIT_W-1:0] LCRD_RETURN_FLIT = '0;

  logic [LCRD_W-1:0] credits;
  logic              credit_in;
  logic              has_credit;
  logic              send_flit;
  logic              send_lcrd;
  logic              flitv_q;
  logic              flitpend_q;
  logic [FLIT_W-1:0] flit_q;

  assign has_credit    = (credits != '0);
  assign in_ready      = take_en && has_credit;
  assign send_flit     = in_valid && in_ready;
  assign send_lcrd     = return_en && has_credit;

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  // A credit that arrives while 15 are held is a partner error. It is dropped
  // so the counter cannot wrap.
  assign excess_credit = lcrdv && (credits == LCRD_W'(MAX_LCRD));
  assign credit_in     = lcrdv && !excess_credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= '0;
    end else begin
      credits <= credits + LCRD_W'(credit_in) - LCRD_W'(send_flit || send_lcrd);
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  // FLITPEND is registered, so it cannot wait for the unit's valid. It is
  // high in every cycle that starts with a credit in a state that can send,
  // that is when a credit arrives or one is left after this cycle's flit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flitv_q    <= 1'b0;
      flitpend_q <= 1'b0;
    end else begin
      flitv_q    <= send_flit || send_lcrd;
      flitpend_q <= pend_en && (credit_in || credits > LCRD_W'(send_flit || send_lcrd));
    end
  end

  always_ff @(posedge clk) begin
    if (send_flit) begin
      flit_q <= in_flit;
    end else if (send_lcrd) begin
      flit_q <= LCRD_RETURN_FLIT;
    end
  end

  assign flitpend = flitpend_q;
  assign flitv    = flitv_q;
  assign flit     = flit_q;

endmodule
