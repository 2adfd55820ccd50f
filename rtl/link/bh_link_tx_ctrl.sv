// =============================================================================
// bh_link_tx_ctrl.sv : LINKACTIVE state machine of a transmit link
// =============================================================================

module bh_link_tx_ctrl
  import bh_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tx_deact,
    output logic        linkactivereq,
    input  logic        linkactiveack,
    output logic        take_en,
    output logic        return_en,
    output logic        pend_en,
    output link_state_e state
);

  link_state_e state_q;
  link_state_e state_d;
  logic        req_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LINK_STOP: begin
        if (!tx_deact) begin
          state_d = LINK_ACTIVATE;
        end
      end
      LINK_ACTIVATE: begin
        if (linkactiveack) begin
          state_d = LINK_RUN;
        end
      end
      LINK_RUN: begin
        if (tx_deact) begin
          state_d = LINK_DEACTIVATE;
        end
      end
      LINK_DEACTIVATE: begin
        if (!linkactiveack) begin
          state_d = LINK_STOP;
        end
      end
      default: state_d = LINK_STOP;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LINK_STOP;
      req_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      req_q   <= (state_d == LINK_ACTIVATE) || (state_d == LINK_RUN);
    end
  end

  // No new flit is taken in the cycle that sees tx_deact, so every protocol
  // flit leaves while LINKACTIVEREQ is still high.
  assign take_en       = (state_q == LINK_RUN) && !tx_deact;
  assign return_en     = (state_q == LINK_DEACTIVATE);
  assign linkactivereq = req_q;

  // The channels may send in the next cycle
  assign pend_en       = (state_d == LINK_RUN) || (state_d == LINK_DEACTIVATE);
  assign state         = state_q;

endmodule
