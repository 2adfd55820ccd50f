// =============================================================================
// bh_sf_chk.sv : snoop filter assertions
// =============================================================================

module bh_sf_chk
  import bh_pkg::*;
#(
    parameter int NUM_RNF  = FULL_NUM_RNF,
    parameter int SF_SETS  = FULL_SF_SETS,
    parameter int SF_WAYS  = FULL_SF_WAYS,
    parameter int SF_BANKS = FULL_SF_BANKS,
    parameter int PIN_LAG  = 2
) (
    input logic clk,
    input logic rst_n,

    // Interface
    input logic                       lk_valid,
    input logic                       lk_ready,
    input logic [    LINE_ADDR_W-1:0] lk_line,
    input logic                       lk_alloc,
    input logic [        SF_WAYS-1:0] lk_busy_ways,
    input logic                       rs_valid,
    input logic [$clog2(SF_SETS)-1:0] rs_set,
    input logic                       rs_hit,
    input logic [$clog2(SF_WAYS)-1:0] rs_hit_way,
    input logic                       rs_alloc_ok,
    input logic [$clog2(SF_WAYS)-1:0] rs_alloc_way,
    input logic                       up_valid,
    input logic                       up_ready,
    input logic [$clog2(SF_SETS)-1:0] up_set,
    input logic [$clog2(SF_WAYS)-1:0] up_way,
    input logic                       up_entry_valid,
    input logic [    LINE_ADDR_W-1:0] up_line,
    input logic                       clear_done,

    // Stage 3 view of the set
    input logic [SF_WAYS-1:0]                                  way_valid,
    input logic [SF_WAYS-1:0][LINE_ADDR_W-$clog2(SF_SETS)-1:0] way_tag,
    input logic [SF_WAYS-1:0]                                  way_busy,

    // Write queues
    input logic [SF_BANKS-1:0] wq_push,
    input logic [SF_BANKS-1:0] wq_pop,
    input logic [SF_BANKS-1:0] wq_full,
    input logic [SF_BANKS-1:0] wq_empty
);

  localparam int SET_W = $clog2(SF_SETS);
  localparam int TAG_W = LINE_ADDR_W - SET_W;
  localparam int WAY_W = $clog2(SF_WAYS);

  logic               lk_fire;
  logic               up_fire;
  logic [  SET_W-1:0] up_line_set;
  // The tag half of the index split is not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  TAG_W-1:0] up_line_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               duplicate;
  logic               alloc_q;
  logic [SF_WAYS-1:0] busy_pins_q;
  logic               chose;
  logic [  WAY_W-1:0] chosen_way;

  assign lk_fire = lk_valid && lk_ready;
  assign up_fire = up_valid && up_ready;

  bh_sf_index #(
      .SF_SETS(SF_SETS)
  ) u_up_index (
      .line(up_line),
      .set (up_line_set),
      .tag (up_line_tag)
  );

  // Lookup fields as stage 3 sees them
  always_ff @(posedge clk) begin
    if (lk_fire) begin
      alloc_q     <= lk_alloc;
      busy_pins_q <= lk_busy_ways;
    end
  end

  assign chose      = rs_valid && (rs_hit || (alloc_q && rs_alloc_ok));
  assign chosen_way = rs_hit ? rs_hit_way : rs_alloc_way;

  // Edges out of reset, up to PIN_LAG. A choice made before a reset edge is
  // not compared with a result after it, because reset clears the pins.
  localparam int LIVE_W = $clog2(PIN_LAG + 1);

  logic [LIVE_W-1:0] live_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_cycles_q <= '0;
    end else if (live_cycles_q != LIVE_W'(PIN_LAG)) begin
      live_cycles_q <= live_cycles_q + 1'b1;
    end
  end

  // Two valid ways of one set with one tag
  always_comb begin
    duplicate = 1'b0;
    for (int first = 0; first < SF_WAYS; first++) begin
      for (int second = first + 1; second < SF_WAYS; second++) begin
        if (way_valid[first] && way_valid[second] && way_tag[first] == way_tag[second]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_lk_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && lk_valid && !lk_ready |=> lk_valid && $stable(
      lk_line
  ))
  else $error("lookup dropped or changed while stalled");

  a_up_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && up_valid && !up_ready |=> up_valid && $stable(
      up_set
  ) && $stable(
      up_way
  ))
  else $error("update dropped or changed while stalled");

  a_up_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    up_fire && up_entry_valid |-> up_set == up_line_set)
  else $error("update set %0h does not match its line", up_set);

  // ===========================================================================
  // Result timing
  // ===========================================================================
  a_rs_after_lk :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && lk_fire |=> rs_valid)
  else $error("no result one cycle after a lookup");

  a_rs_only_after_lk :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid |-> $past(rst_n) && $past(lk_fire))
  else $error("result without a lookup");

  // ===========================================================================
  // Set contents and victim choice
  // ===========================================================================
  a_unique_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rs_valid |-> !duplicate)
  else $error("set %0h holds one tag in two valid ways", rs_set);

  a_alloc_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_valid && rs_alloc_ok |-> !way_busy[rs_alloc_way] && !busy_pins_q[rs_alloc_way])
  else $error("set %0h allocates busy way %0d", rs_set, rs_alloc_way);

  a_alloc_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_valid && !rs_hit && !rs_alloc_ok |-> &way_busy)
  else $error("set %0h refuses to allocate with a free way", rs_set);

  for (genvar lag = 1; lag <= PIN_LAG; lag++) begin : gen_lag
    a_no_reuse :
    assert property (@(posedge clk) disable iff (!rst_n)
      live_cycles_q >= LIVE_W'(lag) && rs_valid && !rs_hit && rs_alloc_ok && $past(
        chose, lag
    ) && $past(
        rs_set, lag
    ) == rs_set |-> rs_alloc_way != $past(
        chosen_way, lag
    ))
    else $error("set %0h allocates way %0d chosen %0d cycles before", rs_set, rs_alloc_way, lag);
  end

  // ===========================================================================
  // Write queues and clear
  // ===========================================================================
  a_wq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (wq_push & wq_full) == '0)
  else $error("write queue overflow");

  a_wq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) (wq_pop & wq_empty) == '0)
  else $error("write queue underflow");

  a_closed_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) !clear_done |-> !lk_ready && !up_ready)
  else $error("transfer offered before the clear ended");

  a_clear_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && clear_done |=> clear_done)
  else $error("clear_done fell");

endmodule
