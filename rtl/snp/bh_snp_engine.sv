// =============================================================================
// bh_snp_engine.sv : snoop multicast and response collection
// =============================================================================

module bh_snp_engine
  import bh_pkg::*;
#(
    parameter int NUM_RNF = FULL_NUM_RNF,
    parameter int ENTRIES = FULL_TRACKERS + FULL_BI_ENTRIES,
    parameter int IDX_W   = 7
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic              [NODEID_W-1:0] node_id,
          bh_snp_if.engine                  snp,
          bh_snp_chan_if.src                txsnp,
          bh_rsp_chan_if.mon                rxrsp0,
          // verilator lint_off UNUSEDSIGNAL
          bh_rsp_chan_if.mon                rxrsp1,
          // verilator lint_on UNUSEDSIGNAL
          bh_dat_chan_if.mon                rxdat,
          bh_err_if.src                     err
);

  localparam int RNF_W = $clog2(NUM_RNF);
  localparam int OUT_W = $clog2(NUM_RNF + 1);
  localparam int JOB_DEPTH = 8;
  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int DONE_DEPTH = 2 ** IDX_W;
  localparam int ERRQ_DEPTH = 4;
  localparam int ERRQ_PTR_W = $clog2(ERRQ_DEPTH);

  typedef struct packed {
    logic [IDX_W-1:0]       idx;
    snp_opcode_e            opcode;
    logic [NUM_RNF-1:0]     targets;
    logic [LINE_ADDR_W-1:0] line;
    logic [NODEID_W-1:0]    fwd_nid;
    logic [TXNID_W-1:0]     fwd_txn_id;
    logic                   ret_to_src;
    logic                   dngtsd;
    logic [QOS_W-1:0]       qos;
  } job_t;

  typedef struct packed {
    logic [NODEID_W-1:0] src_id;
    logic                fwded;
    logic                data;
    logic                ptl;
    logic [RESP_W-1:0]   resp;
    logic [RESP_W-1:0]   fwd_state;
    resp_err_e           resp_err;
  } resp_t;

  typedef struct packed {
    logic                valid;
    logic [NODEID_W-1:0] src_id;
  } err_event_t;

  // ===========================================================================
  // Job queue
  // ===========================================================================
  job_t                 job_q        [JOB_DEPTH];
  logic [JOB_PTR_W-1:0] job_head_q;
  logic [JOB_PTR_W-1:0] job_tail_q;
  logic [  JOB_PTR_W:0] job_count_q;
  job_t                 job_in;
  job_t                 job_cur;
  logic                 job_empty;
  logic                 job_accept;
  logic                 job_push;
  logic                 job_pop;
  logic [  NUM_RNF-1:0] push_targets;

  assign job_in.idx        = snp.job_idx;
  assign job_in.opcode     = snp.job_opcode;
  assign job_in.targets    = snp.job_targets;
  assign job_in.line       = snp.job_line;
  assign job_in.fwd_nid    = snp.job_fwd_nid;
  assign job_in.fwd_txn_id = snp.job_fwd_txn_id;
  assign job_in.ret_to_src = snp.job_ret_to_src;
  assign job_in.dngtsd     = snp.job_dngtsd;
  assign job_in.qos        = snp.job_qos;

  assign job_empty         = job_count_q == '0;
  assign snp.job_ready     = rst_n && (job_count_q != (JOB_PTR_W + 1)'(JOB_DEPTH));
  assign job_accept        = snp.job_valid && snp.job_ready;

  // An empty queue passes the arriving job straight to TXSNP
  assign job_cur           = job_empty ? job_in : job_q[job_head_q];

  // ===========================================================================
  // Multicast
  // ===========================================================================
  logic      [NUM_RNF-1:0] lowest;
  logic      [NUM_RNF-1:0] remaining;
  logic      [NUM_RNF-1:0] below_in;
  logic      [NUM_RNF-1:0] remaining_in;
  logic      [NUM_RNF-1:0] many_in;
  logic      [NUM_RNF-1:0] any_in;
  logic      [  RNF_W-1:0] target;
  logic                    snp_fire;
  snp_flit_t               snp_flit;

  always_comb begin
    lowest = job_cur.targets & (~job_cur.targets + NUM_RNF'(1));
    target = '0;
    for (int rnf = 0; rnf < NUM_RNF; rnf++) begin
      if (lowest[rnf]) target |= RNF_W'(rnf);
    end
    remaining = job_cur.targets & ~lowest;
  end

  // The bypass decision for an arriving job is taken from its own targets,
  // by a prefix OR and a pair tree, to keep the increment above off the path
  // from the tracker decision to the queue write.
  always_comb begin
    below_in = job_in.targets;
    for (int shift = 1; shift < NUM_RNF; shift *= 2) below_in |= below_in << shift;
    below_in     = below_in << 1;
    remaining_in = job_in.targets & below_in;

    any_in       = job_in.targets;
    many_in      = '0;
    for (int width = NUM_RNF; width > 1; width = (width + 1) / 2) begin
      for (int pair = 0; pair < (width + 1) / 2; pair++) begin
        if (2 * pair + 1 < width) begin
          many_in[pair] = many_in[2*pair] || many_in[2*pair+1]
                       || (any_in[2*pair] && any_in[2*pair+1]);
          any_in[pair] = any_in[2*pair] || any_in[2*pair+1];
        end else begin
          many_in[pair] = many_in[2*pair];
          any_in[pair]  = any_in[2*pair];
        end
      end
    end
  end

  always_comb begin
    snp_flit                 = '0;
    snp_flit.qos             = job_cur.qos;
    snp_flit.tgt_id          = NODEID_W'(target);
    snp_flit.src_id          = node_id;
    snp_flit.txn_id          = TXNID_W'(job_cur.idx);
    snp_flit.fwd_nid         = job_cur.fwd_nid;
    snp_flit.fwd_txn_id      = job_cur.fwd_txn_id;
    snp_flit.opcode          = job_cur.opcode;
    snp_flit.addr            = {job_cur.line, LINE_OFFSET_W'(0)};
    snp_flit.ret_to_src      = job_cur.ret_to_src;
    snp_flit.do_not_go_to_sd = job_cur.dngtsd;
  end

  assign txsnp.valid = rst_n && (job_empty ? (snp.job_valid && |snp.job_targets) : 1'b1);
  assign txsnp.flit = snp_flit;
  assign snp_fire = txsnp.valid && txsnp.ready;

  assign job_pop = !job_empty && snp_fire && remaining == '0;
  assign job_push = job_accept && any_in[0] && !(job_empty && snp_fire && !many_in[0]);
  assign push_targets = (job_empty && snp_fire) ? remaining_in : snp.job_targets;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_head_q  <= '0;
      job_tail_q  <= '0;
      job_count_q <= '0;
    end else begin
      if (job_push) job_tail_q <= job_tail_q + 1'b1;
      if (job_pop) job_head_q <= job_head_q + 1'b1;
      job_count_q <= job_count_q + (JOB_PTR_W + 1)'(job_push) - (JOB_PTR_W + 1)'(job_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!job_empty && snp_fire && remaining != '0) job_q[job_head_q].targets <= remaining;
    if (job_push) begin
      job_q[job_tail_q]         <= job_in;
      job_q[job_tail_q].targets <= push_targets;
    end
  end

  // ===========================================================================
  // Response capture
  // ===========================================================================
  // Both channels always sink, so each flit is registered here and applied
  // to its context in the next cycle.
  logic              rsp_valid_q;
  logic  [IDX_W-1:0] rsp_idx_q;
  resp_t             rsp_q;
  logic              dat_valid_q;
  logic  [IDX_W-1:0] dat_idx_q;
  resp_t             dat_q;
  logic              rsp_high_q;
  logic              dat_high_q;
  logic              rsp_mine;
  logic              dat_mine;

  assign rsp_mine = rxrsp0.valid && rxrsp0.ready
                 && (rxrsp0.flit.opcode == RSP_SNP_RESP || rxrsp0.flit.opcode == RSP_SNP_RESP_FWDED);
  assign dat_mine = rxdat.valid && rxdat.ready
                 && (rxdat.flit.opcode == DAT_SNP_RESP_DATA
                     || rxdat.flit.opcode == DAT_SNP_RESP_DATA_PTL
                     || rxdat.flit.opcode == DAT_SNP_RESP_DATA_FWDED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      dat_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_mine;
      dat_valid_q <= dat_mine;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_mine) begin
      rsp_idx_q <= rxrsp0.flit.txn_id[IDX_W-1:0];
      rsp_q.src_id <= rxrsp0.flit.src_id;
      rsp_q.fwded <= rxrsp0.flit.opcode == RSP_SNP_RESP_FWDED;
      rsp_q.data <= 1'b0;
      rsp_q.ptl <= 1'b0;
      rsp_q.resp <= rxrsp0.flit.resp;
      rsp_q.fwd_state <= rxrsp0.flit.fwd_state;
      rsp_q.resp_err <= resp_err_e'(rxrsp0.flit.resp_err);
      rsp_high_q <= (rxrsp0.flit.txn_id >> IDX_W) != '0;
    end
    if (dat_mine) begin
      dat_idx_q <= rxdat.flit.txn_id[IDX_W-1:0];
      dat_q.src_id <= rxdat.flit.src_id;
      dat_q.fwded <= rxdat.flit.opcode == DAT_SNP_RESP_DATA_FWDED;
      dat_q.data <= rxdat.flit.opcode != DAT_SNP_RESP_DATA_PTL;
      dat_q.ptl <= rxdat.flit.opcode == DAT_SNP_RESP_DATA_PTL;
      dat_q.resp <= rxdat.flit.resp;
      dat_q.fwd_state <= rxdat.flit.fwd_state;
      dat_q.resp_err <= resp_err_e'(rxdat.flit.resp_err);
      dat_high_q <= (rxdat.flit.txn_id >> IDX_W) != '0;
    end
  end

  // ===========================================================================
  // Response contexts
  // ===========================================================================
  typedef struct packed {
    logic [NUM_RNF-1:0] holders;
    logic               owner_valid;
    logic [RNF_W-1:0]   owner;
    logic               data;
    logic               dirty;
    logic               ptl;
    logic               fwded;
    logic [RESP_W-1:0]  fwd_state;
    resp_err_e          resp_err;
  } summary_t;

  function automatic summary_t absorb(input summary_t sum, input resp_t hit);
    summary_t next;
    next = sum;
    if (hit.resp[1:0] != RESP_I[1:0] && int'(hit.src_id) < NUM_RNF) begin
      next.holders[hit.src_id[RNF_W-1:0]] = 1'b1;
    end
    if (hit.resp[1:0] == RESP_SD[1:0] || hit.resp[1:0] == RESP_UC[1:0]) begin
      next.owner_valid = 1'b1;
      next.owner       = hit.src_id[RNF_W-1:0];
    end
    next.data  = sum.data | hit.data;
    next.ptl   = sum.ptl | hit.ptl;
    next.dirty = sum.dirty | ((hit.data || hit.ptl) && resp_pass_dirty(hit.resp));
    if (hit.fwded) begin
      next.fwded     = 1'b1;
      next.fwd_state = hit.fwd_state;
    end
    if (hit.resp_err > sum.resp_err) next.resp_err = hit.resp_err;
    return next;
  endfunction

  logic     [ENTRIES-1:0] live_q;
  logic     [  OUT_W-1:0] outstanding_q   [ENTRIES];
  logic     [ENTRIES-1:0] odd_flit_q;
  summary_t               summary_q       [ENTRIES];

  logic                   rsp_live;
  logic                   dat_live;
  logic                   dat_odd;
  summary_t               pop_summary;
  logic                   rsp_accept;
  logic                   dat_accept;
  logic                   dat_second;
  logic                   same_idx;
  logic     [  OUT_W-1:0] rsp_out;
  logic     [  OUT_W-1:0] dat_out;
  logic     [  OUT_W-1:0] job_popcount;
  logic                   rsp_last;
  logic                   dat_last;
  logic                   zero_job;
  logic     [  IDX_W-1:0] done_pop_idx;
  logic                   done_pop;
  logic                   start_q;
  logic     [  IDX_W-1:0] start_idx_q;
  logic     [NUM_RNF-1:0] start_targets_q;

  // Contexts start one cycle after the job is accepted, to keep the target
  // count off the tracker decision path. The first response can only be
  // applied two cycles after its snoop, so it still finds the context loaded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= job_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      start_idx_q     <= snp.job_idx;
      start_targets_q <= snp.job_targets;
    end
  end

  always_comb begin
    job_popcount = '0;
    for (int rnf = 0; rnf < NUM_RNF; rnf++) job_popcount += OUT_W'(start_targets_q[rnf]);
  end

  assign zero_job = start_q && start_targets_q == '0;

  // Context reads, with indices past the last entry reading as idle
  always_comb begin
    rsp_out     = '0;
    dat_out     = '0;
    rsp_live    = 1'b0;
    dat_live    = 1'b0;
    dat_odd     = 1'b0;
    pop_summary = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      rsp_out |= outstanding_q[entry] & {OUT_W{rsp_idx_q == IDX_W'(entry)}};
      dat_out |= outstanding_q[entry] & {OUT_W{dat_idx_q == IDX_W'(entry)}};
      rsp_live |= live_q[entry] && rsp_idx_q == IDX_W'(entry);
      dat_live |= live_q[entry] && dat_idx_q == IDX_W'(entry);
      dat_odd |= odd_flit_q[entry] && dat_idx_q == IDX_W'(entry);
      pop_summary |= summary_q[entry] & {$bits(summary_t) {done_pop_idx == IDX_W'(entry)}};
    end
  end

  // A response is taken only by a live context that still waits for one
  always_comb begin
    rsp_accept = rsp_valid_q && !rsp_high_q && rsp_live && rsp_out != '0;
    same_idx   = rsp_accept && rsp_idx_q == dat_idx_q;
    dat_accept = dat_valid_q && !dat_high_q && dat_live && (dat_out - OUT_W'(same_idx)) != '0;
    dat_second = dat_accept && dat_odd;
    rsp_last   = rsp_accept && (rsp_out - 1'b1 - OUT_W'(same_idx && dat_second)) == '0;
    dat_last   = dat_second && !same_idx && dat_out == OUT_W'(1);
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_context
    logic     start;
    logic     rsp_hit;
    logic     dat_hit;
    logic     finish;
    summary_t summary_next;

    assign start   = start_q && start_idx_q == IDX_W'(entry);
    assign rsp_hit = rsp_accept && rsp_idx_q == IDX_W'(entry);
    assign dat_hit = dat_accept && dat_idx_q == IDX_W'(entry);
    assign finish  = done_pop && done_pop_idx == IDX_W'(entry);

    always_comb begin
      summary_next = summary_q[entry];
      if (rsp_hit) summary_next = absorb(summary_next, rsp_q);
      if (dat_hit) summary_next = absorb(summary_next, dat_q);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        live_q[entry] <= 1'b0;
      end else if (start) begin
        live_q[entry] <= 1'b1;
      end else if (finish) begin
        live_q[entry] <= 1'b0;
      end
    end

    // Counts and summary load at job start and are read only while live,
    // so they carry no reset.
    always_ff @(posedge clk) begin
      if (start) begin
        outstanding_q[entry] <= job_popcount;
        odd_flit_q[entry]    <= 1'b0;
        summary_q[entry]     <= '0;
      end else begin
        outstanding_q[entry] <= outstanding_q[entry] - OUT_W'(rsp_hit)
                              - OUT_W'(dat_hit && odd_flit_q[entry]);
        if (dat_hit) odd_flit_q[entry] <= !odd_flit_q[entry];
        summary_q[entry] <= summary_next;
      end
    end
  end

  // ===========================================================================
  // Done queue
  // ===========================================================================
  // Every live context is queued at most once, so a queue as deep as the
  // index space never overflows.
  logic [IDX_W-1:0] done_fifo_q  [DONE_DEPTH];
  logic [IDX_W-1:0] done_head_q;
  logic [IDX_W-1:0] done_tail_q;
  logic [  IDX_W:0] done_count_q;
  logic [      1:0] done_pushes;
  logic [IDX_W-1:0] push_idx     [         3];
  logic             push_valid   [         3];

  assign push_valid[0] = rsp_last;
  assign push_idx[0]   = rsp_idx_q;
  assign push_valid[1] = dat_last;
  assign push_idx[1]   = dat_idx_q;
  assign push_valid[2] = zero_job;
  assign push_idx[2]   = start_idx_q;

  assign done_pushes   = 2'(push_valid[0]) + 2'(push_valid[1]) + 2'(push_valid[2]);
  assign done_pop      = done_count_q != '0;
  assign done_pop_idx  = done_fifo_q[done_head_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_head_q  <= '0;
      done_tail_q  <= '0;
      done_count_q <= '0;
    end else begin
      done_tail_q  <= done_tail_q + IDX_W'(done_pushes);
      done_head_q  <= done_head_q + IDX_W'(done_pop);
      done_count_q <= done_count_q + (IDX_W + 1)'(done_pushes) - (IDX_W + 1)'(done_pop);
    end
  end

  always_ff @(posedge clk) begin
    logic [IDX_W-1:0] slot;
    slot = done_tail_q;
    for (int port = 0; port < 3; port++) begin
      if (push_valid[port]) begin
        done_fifo_q[slot] <= push_idx[port];
        slot = slot + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Summary
  // ===========================================================================
  logic                 done_valid_q;
  logic     [IDX_W-1:0] done_idx_q;
  summary_t             done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (done_pop) begin
      done_idx_q <= done_pop_idx;
      done_q     <= pop_summary;
    end
  end

  assign snp.done_valid       = done_valid_q;
  assign snp.done_idx         = done_idx_q;
  assign snp.done_holders     = done_q.holders;
  assign snp.done_owner_valid = done_q.owner_valid;
  assign snp.done_owner       = done_q.owner;
  assign snp.done_data        = done_q.data;
  assign snp.done_dirty       = done_q.dirty;
  assign snp.done_ptl         = done_q.ptl;
  assign snp.done_fwded       = done_q.fwded;
  assign snp.done_fwd_state   = done_q.fwd_state;
  assign snp.done_resp_err    = done_q.resp_err;

  // ===========================================================================
  // Unknown index errors
  // ===========================================================================
  // Both channels can miss in one cycle, so misses wait in a short queue.
  // A miss that finds the queue full is lost from the log only.
  err_event_t                  errq_q       [ERRQ_DEPTH];
  logic       [ERRQ_PTR_W-1:0] errq_head_q;
  logic       [ERRQ_PTR_W-1:0] errq_tail_q;
  logic       [  ERRQ_PTR_W:0] errq_count_q;
  err_event_t                  miss         [         2];
  logic       [           1:0] miss_pushes;
  logic                        errq_pop;

  assign miss[0].valid  = rsp_valid_q && !rsp_accept;
  assign miss[0].src_id = rsp_q.src_id;
  assign miss[1].valid  = dat_valid_q && !dat_accept;
  assign miss[1].src_id = dat_q.src_id;

  always_comb begin
    logic [ERRQ_PTR_W:0] room;
    room        = (ERRQ_PTR_W + 1)'(ERRQ_DEPTH) - errq_count_q;
    miss_pushes = '0;
    for (int port = 0; port < 2; port++) begin
      if (miss[port].valid && (ERRQ_PTR_W + 1)'(miss_pushes) < room) miss_pushes += 1'b1;
    end
  end

  assign errq_pop = errq_count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      errq_head_q  <= '0;
      errq_tail_q  <= '0;
      errq_count_q <= '0;
    end else begin
      errq_tail_q  <= errq_tail_q + ERRQ_PTR_W'(miss_pushes);
      errq_head_q  <= errq_head_q + ERRQ_PTR_W'(errq_pop);
      errq_count_q <= errq_count_q + (ERRQ_PTR_W + 1)'(miss_pushes) - (ERRQ_PTR_W + 1)'(errq_pop);
    end
  end

  always_ff @(posedge clk) begin
    logic [ERRQ_PTR_W-1:0] slot;
    logic [           1:0] written;
    slot    = errq_tail_q;
    written = '0;
    for (int port = 0; port < 2; port++) begin
      if (miss[port].valid && written < miss_pushes) begin
        errq_q[slot] <= miss[port];
        slot = slot + 1'b1;
        written += 1'b1;
      end
    end
  end

  logic                err_valid_q;
  logic [NODEID_W-1:0] err_src_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= errq_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (errq_pop) err_src_q <= errq_q[errq_head_q].src_id;
  end

  assign err.valid    = err_valid_q;
  assign err.err_type = ERR_UNKNOWN_DBID;
  assign err.addr     = '0;
  assign err.src_id   = err_src_q;
  assign err.count     = ERR_EVENTS_W'(err.valid);
  assign err.type_mask = err_type_bit(err.valid, err.err_type);

endmodule
