// =============================================================================
// bh_trk_pins.sv : filter way pins, busy masks and way waiters
// =============================================================================

module bh_trk_pins
  import bh_pkg::*;
#(
    parameter int ENTRIES = 120,
    parameter int IDX_W   = 7,
    parameter int SF_SETS = 4096,
    parameter int SF_WAYS = 16,
    parameter int SET_W   = $clog2(SF_SETS),
    parameter int WAY_W   = $clog2(SF_WAYS)
) (
    input logic clk,
    input logic rst_n,

    // Stage 1 allocation
    input logic             alloc_valid,
    input logic [IDX_W-1:0] alloc_idx,
    input logic [SET_W-1:0] alloc_set,

    // Stage 4 outcome
    input  logic             s4_valid,
    input  logic [IDX_W-1:0] s4_idx,
    input  logic [SET_W-1:0] s4_set,
    input  logic [WAY_W-1:0] s4_way,
    input  logic             s4_pin,
    input  logic             s4_unpin,
    input  logic             s4_wait_pin,
    input  logic             s4_wait_set,
    output logic             s4_way_dropped,
    output logic             s4_set_released,

    // Back-invalidation allocation
    input logic             bi_valid,
    input logic [IDX_W-1:0] bi_idx,

    // Retirement
    input logic             req_retire_valid,
    input logic [IDX_W-1:0] req_retire_idx,
    input logic [IDX_W-1:0] bi_pick_owner,
    input logic             req_pick_valid,
    input logic [IDX_W-1:0] req_pick_idx,
    input logic             bi_pick_valid,
    input logic [IDX_W-1:0] bi_pick_idx,

    // Busy-way queries
    input  logic [  SET_W-1:0] query_set [3],
    input  logic [  IDX_W-1:0] query_self[3],
    output logic [SF_WAYS-1:0] query_busy[3],

    // Waiters released
    output logic [ENTRIES-1:0] wake_pin,
    output logic [ENTRIES-1:0] wake_set,

    output logic [ENTRIES-1:0] pin_valid,
    output logic [  WAY_W-1:0] pin_way  [ENTRIES],
    output logic [  SET_W-1:0] set      [ENTRIES]
);

  logic [ENTRIES-1:0] set_waiting;
  logic [ENTRIES-1:0] pin_wait;
  logic [  WAY_W-1:0] wait_way      [ENTRIES];
  logic [ENTRIES-1:0] list_head;
  logic [ENTRIES-1:0] list_tail;
  logic [  IDX_W-1:0] list_pred     [ENTRIES];

  logic               release_valid;
  logic [  SET_W-1:0] release_set;
  logic [  WAY_W-1:0] release_way;
  logic               pass_valid;
  logic [  SET_W-1:0] pass_set;
  logic [  WAY_W-1:0] pass_way;
  logic [ENTRIES-1:0] head_hit;
  logic               head_found;
  logic [  IDX_W-1:0] head_idx;
  logic [ENTRIES-1:0] join_tail;
  logic [  IDX_W-1:0] join_pred;

  // ===========================================================================
  // Busy masks
  // ===========================================================================
  for (genvar q = 0; q < 3; q++) begin : g_query
    always_comb begin
      query_busy[q] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (pin_valid[e] && (set[e] == query_set[q]) && (IDX_W'(e) != query_self[q])) begin
          query_busy[q][pin_way[e]] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Index-addressed copies
  // ===========================================================================
  // Padded to a power of two so that reads by an index stay in range
  localparam int SLOTS = 2 ** IDX_W;

  logic [SLOTS-1:0] pin_valid_slot;
  logic [SET_W-1:0] set_slot       [SLOTS];
  logic [WAY_W-1:0] pin_way_slot   [SLOTS];

  for (genvar e = 0; e < SLOTS; e++) begin : g_slot
    if (e < ENTRIES) begin : g_used
      assign pin_valid_slot[e] = pin_valid[e];
      assign set_slot[e]       = set[e];
      assign pin_way_slot[e]   = pin_way[e];
    end else begin : g_spare
      assign pin_valid_slot[e] = 1'b0;
      assign set_slot[e]       = '0;
      assign pin_way_slot[e]   = '0;
    end
  end

  // ===========================================================================
  // Pin release and pass events
  // ===========================================================================
  // The pin of a picked entry cannot change before it retires, so the event
  // is read out a cycle early and kept off the retire path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      pass_valid    <= 1'b0;
    end else begin
      release_valid <= req_pick_valid && pin_valid_slot[req_pick_idx];
      pass_valid    <= bi_pick_valid && pin_valid_slot[bi_pick_idx];
    end
  end

  always_ff @(posedge clk) begin
    release_set <= set_slot[req_pick_idx];
    release_way <= pin_way_slot[req_pick_idx];
    pass_set    <= set_slot[bi_pick_idx];
    pass_way    <= pin_way_slot[bi_pick_idx];
  end

  // Oldest waiter on the released set takes the way
  for (genvar e = 0; e < ENTRIES; e++) begin : g_head
    assign head_hit[e] = set_waiting[e] && list_head[e] && (set[e] == release_set);
  end

  // A set has one list head, so the lowest hit is the only one
  logic head_any;

  bh_trk_first #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_head (
      .bits (head_hit),
      .valid(head_any),
      .idx  (head_idx)
  );

  assign head_found = release_valid && head_any;

  assign wake_set   = release_valid ? head_hit : '0;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_wake_pin
    assign wake_pin[e] = pin_wait[e]
        && ((release_valid && (set[e] == release_set) && (wait_way[e] == release_way))
         || (pass_valid && (set[e] == pass_set) && (wait_way[e] == pass_way)));
  end

  // A stage 4 wait that meets one of these events this cycle replays instead
  assign s4_way_dropped  = (release_valid && (release_set == s4_set) && (release_way == s4_way))
                        || (pass_valid && (pass_set == s4_set) && (pass_way == s4_way));
  assign s4_set_released = release_valid && (release_set == s4_set);

  // ===========================================================================
  // Set wait list join
  // ===========================================================================
  for (genvar e = 0; e < ENTRIES; e++) begin : g_join
    assign join_tail[e] = set_waiting[e] && list_tail[e] && (set[e] == s4_set);
  end

  // A set has one list tail, so the lowest hit is the only one
  // verilator lint_off UNUSEDSIGNAL
  logic join_found;
  // verilator lint_on UNUSEDSIGNAL

  bh_trk_first #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_join (
      .bits (join_tail),
      .valid(join_found),
      .idx  (join_pred)
  );

  // ===========================================================================
  // State
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_valid   <= '0;
      pin_wait    <= '0;
      set_waiting <= '0;
      list_head   <= '0;
      list_tail   <= '0;
    end else begin
      pin_wait <= pin_wait & ~wake_pin;

      // Retirement
      if (req_retire_valid) begin
        pin_valid[req_retire_idx] <= 1'b0;
      end
      // A back-invalidation hands its pin over in the pick cycle
      if (bi_pick_valid) begin
        pin_valid[bi_pick_idx] <= 1'b0;
        if (pin_valid_slot[bi_pick_idx]) begin
          pin_valid[bi_pick_owner] <= 1'b1;
        end
      end

      // Set list pop
      for (int e = 0; e < ENTRIES; e++) begin
        if (wake_set[e]) begin
          pin_valid[e]   <= 1'b1;
          set_waiting[e] <= 1'b0;
          list_head[e]   <= 1'b0;
          list_tail[e]   <= 1'b0;
        end
        if (head_found && set_waiting[e] && (list_pred[e] == head_idx) && !list_head[e]) begin
          list_head[e] <= 1'b1;
        end
      end

      // Stage 4
      if (s4_valid) begin
        if (s4_pin) begin
          pin_valid[s4_idx] <= 1'b1;
        end
        if (s4_unpin) begin
          pin_valid[s4_idx] <= 1'b0;
        end
        if (s4_wait_pin) begin
          pin_wait[s4_idx] <= 1'b1;
        end
        if (s4_wait_set) begin
          for (int e = 0; e < ENTRIES; e++) begin
            if (join_tail[e]) begin
              list_tail[e] <= 1'b0;
            end
          end
          set_waiting[s4_idx] <= 1'b1;
          list_tail[s4_idx]   <= 1'b1;
          list_head[s4_idx]   <= !(|join_tail);
        end
      end

      if (bi_valid) begin
        pin_valid[bi_idx] <= 1'b1;
      end
      if (alloc_valid) begin
        pin_valid[alloc_idx]   <= 1'b0;
        pin_wait[alloc_idx]    <= 1'b0;
        set_waiting[alloc_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      set[alloc_idx] <= alloc_set;
    end
    if (bi_valid) begin
      set[bi_idx]     <= s4_set;
      pin_way[bi_idx] <= s4_way;
    end
    if (s4_valid && (s4_pin || bi_valid)) begin
      pin_way[s4_idx] <= s4_way;
    end
    if (s4_valid && s4_wait_pin) begin
      wait_way[s4_idx] <= s4_way;
    end
    if (s4_valid && s4_wait_set) begin
      list_pred[s4_idx] <= join_pred;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (wake_set[e]) begin
        pin_way[e] <= release_way;
      end
    end
  end

endmodule
