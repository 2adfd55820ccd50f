// =============================================================================
// bh_dvm_bcast.sv : DVM broadcast queue and target walker
// =============================================================================

module bh_dvm_bcast
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = FULL_DVM_ENTRIES,
    parameter int ENTRY_W     = $clog2(DVM_ENTRIES),
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [ NODEID_W-1:0] node_id,
    input logic [DVM_NODES-1:0] members,
    input logic [DVM_NODES-1:0] sync_members,

    // Operations in payload order
    input logic                push_valid,
    input logic [ ENTRY_W-1:0] push_entry,
    input logic [NODEID_W-1:0] push_src,

    // Sync broadcast
    input logic                sync_push,
    input logic                sync_exclude,
    input logic [NODEID_W-1:0] sync_src,
    input logic [   QOS_W-1:0] sync_qos,

    // Operation fields
    output logic [   ENTRY_W-1:0] snoop_entry,
    input  logic [DVM_PART_W-1:0] snoop_part1,
    input  logic [DVM_PART_W-1:0] snoop_part2,
    input  logic [     QOS_W-1:0] snoop_qos,

    // Capture of the targets
    output logic                 capture_valid,
    output logic [    CTX_W-1:0] capture_ctx,
    output logic [DVM_NODES-1:0] capture_targets,
    output logic                 empty_valid,
    output logic [    CTX_W-1:0] empty_ctx,

    output logic sync_started,

    bh_snp_chan_if.src txsnp
);

  localparam int QUEUE_PTR_W = $clog2(DVM_ENTRIES + 1);
  localparam int QUEUE_DEPTH = 2 ** QUEUE_PTR_W;
  localparam logic [CTX_W-1:0] SYNC_CTX = CTX_W'(DVM_ENTRIES);
  localparam logic [DVM_PART_W-1:0] SYNC_PART1 = DVM_PART_W'(DVM_SYNC);

  typedef struct packed {
    logic [CTX_W-1:0]    ctx;
    logic exclude;
    logic [NODEID_W-1:0] src;
  } job_t;

  function automatic logic [DVM_NODES-1:0] lowest_one(input logic [DVM_NODES-1:0] vector);
    logic [DVM_NODES-1:0] below;
    below = vector;
    for (int shift = 1; shift < DVM_NODES; shift *= 2) below |= below << shift;
    return vector & ~(below << 1);
  endfunction

  function automatic logic [NODEID_W-1:0] node_of(input logic [DVM_NODES-1:0] onehot);
    logic [NODEID_W-1:0] node;
    node = '0;
    for (int index = 0; index < DVM_NODES; index++) begin
      if (onehot[index]) node |= NODEID_W'(index);
    end
    return node;
  endfunction

  // ===========================================================================
  // Broadcast queue
  // ===========================================================================
  // Every context is queued at most once at a time, so the queue cannot
  // overflow. An operation and the Sync broadcast can arrive together, and
  // the operation goes first.
  job_t                   queue_q  [QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] head_q;
  logic [QUEUE_PTR_W-1:0] tail_q;
  logic [  QUEUE_PTR_W:0] count_q;
  logic [            1:0] pushes;
  logic                   pop;
  job_t                   op_job;
  job_t                   sync_job;
  job_t                   head;

  assign op_job.ctx       = CTX_W'(push_entry);
  assign op_job.exclude   = 1'b1;
  assign op_job.src       = push_src;
  assign sync_job.ctx     = SYNC_CTX;
  assign sync_job.exclude = sync_exclude;
  assign sync_job.src     = sync_src;

  assign pushes           = 2'(push_valid) + 2'(sync_push);
  assign head             = queue_q[head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + QUEUE_PTR_W'(pop);
      tail_q  <= tail_q + QUEUE_PTR_W'(pushes);
      count_q <= count_q + (QUEUE_PTR_W + 1)'(pushes) - (QUEUE_PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) queue_q[tail_q] <= op_job;
    if (sync_push) queue_q[tail_q+QUEUE_PTR_W'(push_valid)] <= sync_job;
  end

  // ===========================================================================
  // Capture
  // ===========================================================================
  logic [DVM_NODES-1:0] head_targets;
  logic                 head_any;

  always_comb begin
    head_targets = (head.ctx == SYNC_CTX) ? sync_members : members;
    if (head.exclude) head_targets[head.src] = 1'b0;
  end

  assign head_any        = head_targets != '0;

  assign capture_valid   = pop;
  assign capture_ctx     = head.ctx;
  assign capture_targets = head_targets;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      empty_valid <= 1'b0;
    end else begin
      empty_valid <= pop && !head_any;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) empty_ctx <= head.ctx;
  end

  // ===========================================================================
  // Walker
  // ===========================================================================
  // The current broadcast sends P1 and P2 to one target in two cycles while
  // the next one waits captured behind it, so the next P1 follows the last
  // P2 without a gap.
  logic                 cur_valid_q;
  logic [    CTX_W-1:0] cur_ctx_q;
  logic [DVM_NODES-1:0] cur_vec_q;
  logic                 cur_p2_q;
  logic                 cur_first_q;
  logic                 cur_more_q;
  logic [ NODEID_W-1:0] cur_target_q;
  logic                 next_valid_q;
  logic [    CTX_W-1:0] next_ctx_q;
  logic [DVM_NODES-1:0] next_vec_q;

  logic [DVM_NODES-1:0] lowest;
  logic [DVM_NODES-1:0] rest;
  logic [ NODEID_W-1:0] target;
  logic                 fire;
  logic                 cur_end;
  logic                 load;

  assign lowest  = lowest_one(cur_vec_q);
  assign rest    = cur_vec_q & ~lowest;
  assign target  = cur_p2_q ? cur_target_q : node_of(lowest);

  assign fire    = txsnp.valid && txsnp.ready;
  assign cur_end = !cur_valid_q || (fire && cur_p2_q && !cur_more_q);
  assign pop     = (count_q != '0) && (cur_end || !next_valid_q);
  assign load    = pop && head_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      cur_p2_q     <= 1'b0;
      cur_first_q  <= 1'b0;
      cur_more_q   <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (cur_end) begin
        cur_p2_q    <= 1'b0;
        cur_first_q <= 1'b1;
        if (next_valid_q) begin
          cur_valid_q  <= 1'b1;
          next_valid_q <= load;
        end else begin
          cur_valid_q <= load;
        end
      end else begin
        if (fire) begin
          cur_p2_q    <= !cur_p2_q;
          cur_first_q <= 1'b0;
          if (!cur_p2_q) cur_more_q <= rest != '0;
        end
        if (!next_valid_q) next_valid_q <= load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cur_end) begin
      if (next_valid_q) begin
        cur_ctx_q <= next_ctx_q;
        cur_vec_q <= next_vec_q;
      end else begin
        cur_ctx_q <= head.ctx;
        cur_vec_q <= head_targets;
      end
    end else if (fire && !cur_p2_q) begin
      cur_vec_q    <= rest;
      cur_target_q <= target;
    end
    if (load && !(cur_end && !next_valid_q)) begin
      next_ctx_q <= head.ctx;
      next_vec_q <= head_targets;
    end
  end

  // ===========================================================================
  // TXSNP
  // ===========================================================================
  logic      sync_ctx;
  snp_flit_t snp_flit;

  assign sync_ctx    = cur_ctx_q == SYNC_CTX;
  assign snoop_entry = cur_ctx_q[ENTRY_W-1:0];

  always_comb begin
    snp_flit        = '0;
    snp_flit.qos    = sync_ctx ? sync_qos : snoop_qos;
    snp_flit.tgt_id = target;
    snp_flit.src_id = node_id;
    snp_flit.txn_id = TXNID_W'(cur_ctx_q);
    snp_flit.opcode = cur_p2_q ? SNP_DVM_OP_P2 : SNP_DVM_OP_P1;
    if (sync_ctx) begin
      snp_flit.addr = cur_p2_q ? '0 : SYNC_PART1;
    end else begin
      snp_flit.addr = cur_p2_q ? snoop_part2 : snoop_part1;
    end
  end

  assign txsnp.valid  = cur_valid_q;
  assign txsnp.flit   = snp_flit;

  assign sync_started = fire && cur_first_q && sync_ctx;

endmodule
