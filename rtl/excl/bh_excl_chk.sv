// =============================================================================
// bh_excl_chk.sv : exclusive monitor assertions
// =============================================================================

module bh_excl_chk
  import bh_pkg::*;
#(
    parameter int NUM_LP = FULL_NUM_RNF * LP_PER_RNF,
    parameter int LP_W   = $clog2(NUM_LP)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    set_valid,
    input logic [       LP_W-1:0]                  set_lp,
    input logic [LINE_ADDR_W-1:0]                  set_line,
    input logic                                    clear_valid,
    input logic [       LP_W-1:0]                  clear_lp,
    input logic                                    clear_keep_lp,
    input logic [LINE_ADDR_W-1:0]                  clear_line,
    input logic [       LP_W-1:0]                  check_lp,
    input logic [LINE_ADDR_W-1:0]                  check_line,
    input logic                                    check_pass,
    input logic [     NUM_LP-1:0]                  entry_valid,
    input logic [     NUM_LP-1:0][LINE_ADDR_W-1:0] entry_line
);

  // SVA is kept out of the formatter, which splits $past and $rose calls
  // verilog_format: off
  // A set writes its entry one cycle later, whatever the clear of the same
  // cycle does
  a_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && set_valid |=> ##1 entry_valid[$past(set_lp, 2)] && entry_line[$past(set_lp, 2)] == $past(set_line, 2));

  // The kept entry survives its own clear
  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && clear_valid && clear_keep_lp ##1 entry_valid[$past(clear_lp)] |=> entry_valid[$past(clear_lp, 2)]);

  // No other entry holds the cleared line once the clear is applied
  for (genvar lp = 0; lp < NUM_LP; lp++) begin : g_entry
    a_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && clear_valid && !(clear_keep_lp && clear_lp == LP_W'(lp))
        && !(set_valid && set_lp == LP_W'(lp))
        |=> ##1 !(entry_valid[lp] && entry_line[lp] == $past(clear_line, 2)));
  end

  // A check in the cycle after a set sees it
  a_set_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 $past(rst_n) && $past(set_valid) && $past(set_lp) == check_lp |-> check_pass == ($past(set_line) == check_line));

  // verilog_format: on
endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_excl_monitor bh_excl_chk #(
    .NUM_LP(NUM_LP),
    .LP_W  (LP_W)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .set_valid    (excl.set_valid),
    .set_lp       (excl.set_lp),
    .set_line     (excl.set_line),
    .clear_valid  (excl.clear_valid),
    .clear_lp     (excl.clear_lp),
    .clear_keep_lp(excl.clear_keep_lp),
    .clear_line   (excl.clear_line),
    .check_lp     (excl.check_lp),
    .check_line   (excl.check_line),
    .check_pass   (excl.check_pass),
    .entry_valid  (entry_valid),
    .entry_line   (entry_line)
);
