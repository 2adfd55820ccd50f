// =============================================================================
// bh_regs_chk.sv : APB and error log assertions
// =============================================================================

module bh_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic irq_pending,
    input logic log_valid,
    input logic log_overflow
);

  // SVA is kept out of the formatter, which splits $past and $rose calls
  // verilog_format: off
  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_pready_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && psel && !penable |=> pready);

  a_pslverr_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && !irq);

  // ---------------------------------------------------------------------------
  // Error log and interrupt
  // ---------------------------------------------------------------------------
  a_overflow_valid :
  assert property (@(posedge clk) disable iff (!rst_n) log_overflow |-> log_valid);

  a_irq_follows :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ($past(rst_n) && $past(irq_pending)));

  // verilog_format: on
endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_regs bh_regs_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .irq_pending (|(irq_status_q & irq_enable_q)),
    .log_valid   (log_valid_q),
    .log_overflow(log_overflow_q)
);
