// =============================================================================
// bh_link_rx_ctrl.sv : LINKACTIVE state machine of a receive link
// =============================================================================

module bh_link_rx_ctrl
  import bh_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        linkactivereq,
    output logic        linkactiveack,
    input  logic        credits_home,
    output logic        grant_en,
    output logic        accept_en,
    output link_state_e state
);

  link_state_e state_q;
  link_state_e state_d;
  logic        ack_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LINK_STOP: begin
        if (linkactivereq) begin
          state_d = LINK_ACTIVATE;
        end
      end
      LINK_ACTIVATE: begin
        state_d = LINK_RUN;
      end
      LINK_RUN: begin
        if (!linkactivereq) begin
          state_d = LINK_DEACTIVATE;
        end
      end
      LINK_DEACTIVATE: begin
        if (credits_home) begin
          state_d = LINK_STOP;
        end
      end
      default: state_d = LINK_STOP;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= LINK_STOP;
      ack_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      ack_q   <= (state_d == LINK_RUN) || (state_d == LINK_DEACTIVATE);
    end
  end

  // No credit is decided in a cycle that sees the partner's request low, so
  // LCRDV is quiet from the cycle after.
  assign grant_en      = (state_q == LINK_RUN) && linkactivereq;
  assign accept_en     = ack_q;
  assign linkactiveack = ack_q;
  assign state         = state_q;

endmodule
