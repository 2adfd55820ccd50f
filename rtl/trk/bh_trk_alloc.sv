// =============================================================================
// bh_trk_alloc.sv : free entry pick, release and BI wait queue
// =============================================================================

module bh_trk_alloc
  import bh_pkg::*;
#(
    parameter int TRACKERS   = 96,
    parameter int BI_ENTRIES = 24,
    parameter int IDX_W      = 7,
    parameter int ENTRIES    = TRACKERS + BI_ENTRIES
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ENTRIES-1:0] live,

    // Request entries
    output logic  [IDX_W-1:0] alloc_idx,
    input  logic              req_retire_valid,
    input  logic  [IDX_W-1:0] req_retire_idx,
    input  pool_e             req_retire_pool,
    output logic              release_valid,
    output pool_e             release_pool,

    // Back-invalidation entries
    input  logic             bi_valid,
    output logic             bi_free_valid,
    output logic [IDX_W-1:0] bi_free_idx,
    input  logic             bi_retire_valid,
    input  logic [IDX_W-1:0] bi_retire_idx,

    // Requests waiting for a BI entry
    input  logic               s4_valid,
    input  logic [  IDX_W-1:0] s4_idx,
    input  logic               s4_replay,
    input  logic               bi_wait_push,
    output logic               bi_open,
    output logic               bi_reserved,
    output logic [ENTRIES-1:0] wake_bi_free
);

  localparam int Q_W = $clog2(TRACKERS + 1);
  localparam int PTR_W = $clog2(TRACKERS);

  logic [ENTRIES-1:0] live_next;
  logic [  IDX_W-1:0] req_pick;
  logic               bi_pick_valid;
  logic [  IDX_W-1:0] bi_pick;

  logic [  IDX_W-1:0] queue         [TRACKERS];
  logic [  PTR_W-1:0] queue_head;
  logic [  PTR_W-1:0] queue_tail;
  logic [    Q_W-1:0] queue_count;
  logic               queue_pop;
  logic [  IDX_W-1:0] queue_front;

  localparam int BI_W = $clog2(BI_ENTRIES + 1);

  logic [TRACKERS-1:0] reserved;
  // Padded to a power of two so that a read by any index stays in range
  logic [2**IDX_W-1:0] reserved_slot;
  logic [    BI_W-1:0] free_count;
  logic [    BI_W-1:0] free_next;
  logic [    BI_W-1:0] held_count;
  logic [    BI_W-1:0] held_next;
  logic                spare;
  logic                s4_held;
  logic                s4_drop;
  logic [     Q_W-1:0] queue_next;
  logic [    BI_W-1:0] free_keep;
  logic [    BI_W-1:0] free_take;
  logic [    BI_W-1:0] held_keep;
  logic [    BI_W-1:0] held_drop;
  logic [         3:0] spare_case;
  logic                spare_next;
  logic                empty_stay;
  logic                empty_push;

  // ===========================================================================
  // Free entry pick for the next cycle
  // ===========================================================================
  // The entries offered this cycle are skipped whether or not they are taken,
  // which keeps the allocation strobes out of the priority search. An offered
  // entry is offered again only when no other entry is free.
  logic                req_other;
  logic [   IDX_W-1:0] req_other_idx;
  logic                bi_other;
  logic [   IDX_W-1:0] bi_other_idx;
  logic [   IDX_W-1:0] bi_offset;
  logic                bi_offer_left;

  always_comb begin
    live_next = live;
    if (req_retire_valid) begin
      live_next[req_retire_idx] = 1'b0;
    end
    if (bi_retire_valid) begin
      live_next[bi_retire_idx] = 1'b0;
    end
    live_next[alloc_idx]   = 1'b1;
    live_next[bi_free_idx] = 1'b1;
  end

  bh_trk_first #(
      .N    (TRACKERS),
      .IDX_W(IDX_W)
  ) u_req_first (
      .bits (~live_next[TRACKERS-1:0]),
      .valid(req_other),
      .idx  (req_other_idx)
  );

  bh_trk_first #(
      .N    (BI_ENTRIES),
      .IDX_W(IDX_W)
  ) u_bi_first (
      .bits (~live_next[ENTRIES-1:TRACKERS]),
      .valid(bi_other),
      .idx  (bi_offset)
  );

  assign bi_other_idx = IDX_W'(TRACKERS) + bi_offset;

  assign bi_offer_left = bi_free_valid && !bi_valid;
  assign req_pick = req_other ? req_other_idx : alloc_idx;
  assign bi_pick = bi_other ? bi_other_idx : bi_free_idx;
  assign bi_pick_valid = bi_other || bi_offer_left
                      || (bi_retire_valid && (bi_retire_idx == bi_free_idx));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_idx     <= '0;
      bi_free_valid <= 1'b1;
      bi_free_idx   <= IDX_W'(TRACKERS);
      release_valid <= 1'b0;
      release_pool  <= POOL_SHARED;
    end else begin
      alloc_idx     <= req_pick;
      bi_free_valid <= bi_pick_valid;
      bi_free_idx   <= bi_pick;
      release_valid <= req_retire_valid;
      release_pool  <= req_retire_pool;
    end
  end

  // ===========================================================================
  // BI wait queue
  // ===========================================================================
  // A free entry is held for each woken waiter until its lookup comes back
  // to stage 4, so a newer miss cannot take it first. A newer miss may only
  // use an entry that is neither held nor wanted by the queue.
  assign reserved_slot = (2 ** IDX_W)'(reserved);
  assign s4_held = s4_valid && reserved_slot[s4_idx];
  assign s4_drop = s4_held && !s4_replay;
  assign queue_pop = spare && (queue_count != '0);

  always_comb begin
    queue_front = '0;
    for (int q = 0; q < TRACKERS; q++) begin
      if (queue_head == PTR_W'(q)) begin
        queue_front = queue[q];
      end
    end
  end

  always_comb begin
    wake_bi_free = '0;
    if (queue_pop) begin
      wake_bi_free[queue_front] = 1'b1;
    end
  end

  assign bi_reserved = s4_held;
  assign free_next = bi_valid ? free_take : free_keep;
  assign held_next = s4_drop ? held_drop : held_keep;
  assign queue_next = queue_count + Q_W'(bi_wait_push) - Q_W'(queue_pop);

  // The back-invalidation start, the drop of a held entry and the queue push
  // come from the stage 4 decision late in the cycle, so the spare and empty
  // tests are formed for both values of each and the result is picked last.
  assign free_keep = free_count + BI_W'(bi_retire_valid);
  assign free_take = free_keep - BI_W'(1);
  assign held_keep = held_count + BI_W'(queue_pop);
  assign held_drop = held_keep - BI_W'(1);
  assign spare_case = {
    free_take > held_drop, free_take > held_keep, free_keep > held_drop, free_keep > held_keep
  };
  assign spare_next = spare_case[{bi_valid, s4_drop}];
  assign empty_stay = (queue_count - Q_W'(queue_pop)) == '0;
  assign empty_push = (queue_count + Q_W'(1) - Q_W'(queue_pop)) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      free_count  <= BI_W'(BI_ENTRIES);
      held_count  <= '0;
      spare       <= 1'b1;
      bi_open     <= 1'b1;
      reserved    <= '0;
    end else begin
      if (bi_wait_push) begin
        queue_tail <= (queue_tail == PTR_W'(TRACKERS - 1)) ? '0 : queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= (queue_head == PTR_W'(TRACKERS - 1)) ? '0 : queue_head + 1'b1;
      end
      queue_count <= queue_next;
      free_count  <= free_next;
      held_count  <= held_next;
      spare       <= spare_next;
      bi_open     <= spare_next && (bi_wait_push ? empty_push : empty_stay);
      if (s4_drop) begin
        reserved[PTR_W'(s4_idx)] <= 1'b0;
      end
      if (queue_pop) begin
        reserved[PTR_W'(queue_front)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bi_wait_push) begin
      queue[queue_tail] <= s4_idx;
    end
  end

endmodule
