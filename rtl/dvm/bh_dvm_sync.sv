// =============================================================================
// bh_dvm_sync.sv : DVM Sync groups, barrier and sticky errors
// =============================================================================

module bh_dvm_sync
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = FULL_DVM_ENTRIES,
    parameter int ENTRY_W     = $clog2(DVM_ENTRIES),
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [DVM_NODES-1:0] sync_members,

    // Sync whose payload is in
    input logic                join_valid,
    input logic [ ENTRY_W-1:0] join_entry,
    input logic [NODEID_W-1:0] join_src,
    input logic [   QOS_W-1:0] join_qos,

    // Entry state
    input logic [DVM_ENTRIES-1:0] live_ops,
    input logic [DVM_ENTRIES-1:0] free_entries,
    input logic [DVM_ENTRIES-1:0] comp_done,
    input logic                   sticky_valid,
    input logic [   NODEID_W-1:0] sticky_src,

    // Answers to the Sync context
    input logic             answer_valid,
    input logic [CTX_W-1:0] answer_ctx,
    input logic             answer_error,
    input logic             answer_last,
    input logic             empty_valid,
    input logic [CTX_W-1:0] empty_ctx,

    // Sync broadcast into the queue
    output logic                sync_push,
    output logic                sync_exclude,
    output logic [NODEID_W-1:0] sync_src,
    output logic [   QOS_W-1:0] sync_qos,

    // Group completion
    output logic                   group_done,
    output logic [DVM_ENTRIES-1:0] group_entries,
    output logic                   group_error,
    output logic [  DVM_NODES-1:0] group_sampled,

    output logic sync_open,
    output logic in_flight
);

  localparam int E = DVM_ENTRIES;
  localparam logic [CTX_W-1:0] SYNC_CTX = CTX_W'(DVM_ENTRIES);

  // ===========================================================================
  // Open group
  // ===========================================================================
  logic [        E-1:0] open_q;
  logic [ NODEID_W-1:0] open_src_q;
  logic                 open_mixed_q;
  logic [DVM_NODES-1:0] open_req_q;
  logic [    QOS_W-1:0] open_qos_q;

  logic [        E-1:0] join_onehot;
  logic [DVM_NODES-1:0] join_node;
  logic                 close;
  logic                 open_fresh;

  assign join_onehot = join_valid ? (E'(1) << join_entry) : '0;
  assign join_node   = join_valid ? (DVM_NODES'(1) << join_src) : '0;

  // A Sync that joins in the cycle of a close starts the next group
  assign close       = !in_flight && (open_q != '0);
  assign open_fresh  = close || (open_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= '0;
      open_src_q   <= '0;
      open_mixed_q <= 1'b0;
      open_req_q   <= '0;
      open_qos_q   <= '0;
    end else if (open_fresh) begin
      open_q       <= join_onehot;
      open_src_q   <= join_src;
      open_mixed_q <= 1'b0;
      open_req_q   <= join_node;
      open_qos_q   <= join_valid ? join_qos : '0;
    end else if (join_valid) begin
      open_q     <= open_q | join_onehot;
      open_req_q <= open_req_q | join_node;
      if (join_src != open_src_q) open_mixed_q <= 1'b1;
      if (join_qos > open_qos_q) open_qos_q <= join_qos;
    end
  end

  // ===========================================================================
  // Closed group and barrier
  // ===========================================================================
  // The snapshot holds every allocated non-sync entry at the close. A bit
  // clears only when its entry frees, so a later use of the index is never
  // waited on.
  logic [        E-1:0] closed_q;
  logic [        E-1:0] snap_q;
  logic                 barrier_q;
  logic                 exclude_q;
  logic [ NODEID_W-1:0] group_src_q;
  logic [DVM_NODES-1:0] group_req_q;
  logic [    QOS_W-1:0] group_qos_q;
  logic                 group_err_q;

  logic                 barrier_clear;
  logic [DVM_NODES-1:0] targets;
  logic                 no_target;
  logic                 sync_answer;

  assign in_flight     = (closed_q & ~comp_done) != '0;
  assign barrier_clear = barrier_q && (snap_q == '0);

  always_comb begin
    targets = sync_members;
    if (exclude_q) targets[group_src_q] = 1'b0;
  end

  assign no_target = targets == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_q    <= '0;
      snap_q      <= '0;
      barrier_q   <= 1'b0;
      exclude_q   <= 1'b0;
      group_src_q <= '0;
      group_req_q <= '0;
      group_qos_q <= '0;
      group_err_q <= 1'b0;
    end else if (close) begin
      closed_q    <= open_q;
      snap_q      <= live_ops & ~free_entries;
      barrier_q   <= 1'b1;
      exclude_q   <= !open_mixed_q;
      group_src_q <= open_src_q;
      group_req_q <= open_req_q;
      group_qos_q <= open_qos_q;
      group_err_q <= 1'b0;
    end else begin
      closed_q <= closed_q & ~free_entries;
      snap_q   <= snap_q & ~free_entries;
      if (barrier_clear) barrier_q <= 1'b0;
      if (sync_answer && answer_error) group_err_q <= 1'b1;
    end
  end

  assign sync_push = barrier_clear && !no_target;
  assign sync_exclude = exclude_q;
  assign sync_src = group_src_q;
  assign sync_qos = group_qos_q;

  // ===========================================================================
  // Completion
  // ===========================================================================
  assign sync_answer = answer_valid && (answer_ctx == SYNC_CTX);

  assign group_done    = (barrier_clear && no_target) || (sync_answer && answer_last)
                      || (empty_valid && (empty_ctx == SYNC_CTX));
  assign group_entries = closed_q;
  assign group_error = group_err_q || (sync_answer && answer_error);

  // ===========================================================================
  // Sticky errors
  // ===========================================================================
  // The group samples its requesters' bits when the barrier clears and
  // holds the sample until its last Comp has left. An operation that frees
  // while the barrier is pending and is outside the snapshot was allocated
  // after the close, so its bit is held aside and joins the others only when
  // the barrier clears. A bit set in that cycle also waits for the next group.
  logic [DVM_NODES-1:0] sticky_q;
  logic [DVM_NODES-1:0] late_q;
  logic [DVM_NODES-1:0] sampled_q;
  logic [DVM_NODES-1:0] sticky_set;
  logic                 free_late;

  assign sticky_set = sticky_valid ? (DVM_NODES'(1) << sticky_src) : '0;
  assign free_late  = barrier_q && ((free_entries & live_ops & ~snap_q) != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q  <= '0;
      late_q    <= '0;
      sampled_q <= '0;
    end else begin
      if (barrier_clear) begin
        sampled_q <= sticky_q & group_req_q;
        sticky_q  <= (sticky_q & ~group_req_q) | late_q | sticky_set;
        late_q    <= '0;
      end else if (free_late) begin
        late_q <= late_q | sticky_set;
      end else begin
        sticky_q <= sticky_q | sticky_set;
      end
    end
  end

  assign group_sampled = sampled_q;

  assign sync_open     = open_q != '0;

endmodule
