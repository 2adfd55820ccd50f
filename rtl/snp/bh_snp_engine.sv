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
          bh_rsp_chan_if.mon                rxrsp1,
          bh_dat_chan_if.mon                rxdat,
          bh_err_if.src                     err
);

  localparam int RNF_W = $clog2(NUM_RNF);
  localparam int OUT_W = $clog2(NUM_RNF + 1);
  localparam int JOB_DEPTH = 8;
  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int DONE_DEPTH = 2 ** IDX_W;

  // Update channels, in the order they are applied to one context
  localparam int CHANNELS = 3;
  localparam int CH_RSP0 = 0;
  localparam int CH_RSP1 = 1;
  localparam int CH_DAT = 2;
  localparam int PUSH_PORTS = CHANNELS + 1;
  localparam int PUSH_W = $clog2(PUSH_PORTS + 1);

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

  // What one snoop response flit adds to its context
  typedef struct packed {
    logic [NUM_RNF-1:0] holder;
    logic               owner;
    logic [RNF_W-1:0]   owner_id;
    logic               data;
    logic               ptl;
    logic               dirty;
    logic               fwded;
    logic [RESP_W-1:0]  fwd_state;
    resp_err_e          resp_err;
  } delta_t;

  typedef struct packed {
    logic [IDX_W-1:0]    idx;
    logic [NODEID_W-1:0] src_id;
    delta_t              delta;
  } update_t;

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
  logic      [NUM_RNF-1:0] head_targets;
  logic      [NUM_RNF-1:0] head_remaining;
  logic      [NUM_RNF-1:0] remaining_in;
  logic      [NUM_RNF-1:0] many_in;
  logic      [NUM_RNF-1:0] any_in;
  logic      [  RNF_W-1:0] target;
  logic                    snp_fire;
  snp_flit_t               snp_flit;

  // Bits above the lowest set bit, by a prefix OR. An increment would
  // ripple through every target bit.
  function automatic logic [NUM_RNF-1:0] above_lowest(input logic [NUM_RNF-1:0] targets);
    logic [NUM_RNF-1:0] spread;
    spread = targets;
    for (int shift = 1; shift < NUM_RNF; shift *= 2) spread |= spread << shift;
    return spread << 1;
  endfunction

  always_comb begin
    lowest = job_cur.targets & ~above_lowest(job_cur.targets);
    target = '0;
    for (int rnf = 0; rnf < NUM_RNF; rnf++) begin
      if (lowest[rnf]) target |= RNF_W'(rnf);
    end
  end

  // The queue head and an arriving job each get their own remaining
  // targets, so no path runs from the tracker through the bypass mux into
  // the queue.
  assign head_targets   = job_q[job_head_q].targets;
  assign head_remaining = head_targets & above_lowest(head_targets);
  assign remaining_in   = job_in.targets & above_lowest(job_in.targets);

  always_comb begin
    any_in  = job_in.targets;
    many_in = '0;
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

  // A queued head is always offered, so only TXSNP ready moves it
  assign job_pop = !job_empty && txsnp.ready && head_remaining == '0;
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

  // The free slot at the tail is written in every cycle and kept only when
  // the job is pushed, so the tracker decision reaches no write enable.
  always_ff @(posedge clk) begin
    if (!job_empty && txsnp.ready && head_remaining != '0) begin
      job_q[job_head_q].targets <= head_remaining;
    end
    if (job_count_q != (JOB_PTR_W + 1)'(JOB_DEPTH)) begin
      job_q[job_tail_q]         <= job_in;
      job_q[job_tail_q].targets <= push_targets;
    end
  end

  // ===========================================================================
  // Response capture
  // ===========================================================================
  // Both RSP channels and RXDAT always sink. Each flit is decoded and
  // registered here and applied to its context in the next cycle.
  function automatic update_t decode(
      input logic [NODEID_W-1:0] src_id, input logic [IDX_W-1:0] idx, input logic data,
      input logic ptl, input logic fwded, input logic [RESP_W-1:0] resp,
      input logic [RESP_W-1:0] fwd_state, input logic [RESP_ERR_W-1:0] resp_err);
    update_t update;
    update.idx          = idx;
    update.src_id       = src_id;
    update.delta.holder = '0;
    if (resp[1:0] != RESP_I[1:0] && int'(src_id) < NUM_RNF) begin
      update.delta.holder[src_id[RNF_W-1:0]] = 1'b1;
    end
    update.delta.owner     = resp[1:0] == RESP_SD[1:0] || resp[1:0] == RESP_UC[1:0];
    update.delta.owner_id  = src_id[RNF_W-1:0];
    update.delta.data      = data;
    update.delta.ptl       = ptl;
    update.delta.dirty     = (data || ptl) && resp_pass_dirty(resp);
    update.delta.fwded     = fwded;
    update.delta.fwd_state = fwd_state;
    update.delta.resp_err  = resp_err_e'(resp_err);
    return update;
  endfunction

  function automatic logic is_snoop_rsp(input logic [RSP_OPCODE_W-1:0] opcode);
    return opcode == RSP_SNP_RESP || opcode == RSP_SNP_RESP_FWDED;
  endfunction

  logic    [CHANNELS-1:0]            arrive;
  logic    [CHANNELS-1:0]            in_range;
  update_t                           arrival     [CHANNELS];
  logic    [CHANNELS-1:0]            upd_valid_q;
  logic    [ ENTRIES-1:0]            upd_hit_q   [CHANNELS];
  update_t                           upd_q       [CHANNELS];
  logic    [CHANNELS-1:0][IDX_W-1:0] update_idx;

  assign arrive[CH_RSP0] = rxrsp0.valid && rxrsp0.ready && is_snoop_rsp(rxrsp0.flit.opcode);
  assign arrive[CH_RSP1] = rxrsp1.valid && rxrsp1.ready && is_snoop_rsp(rxrsp1.flit.opcode);
  assign arrive[CH_DAT]  = rxdat.valid && rxdat.ready
                        && (rxdat.flit.opcode == DAT_SNP_RESP_DATA
                            || rxdat.flit.opcode == DAT_SNP_RESP_DATA_PTL
                            || rxdat.flit.opcode == DAT_SNP_RESP_DATA_FWDED);

  assign in_range[CH_RSP0] = (rxrsp0.flit.txn_id >> IDX_W) == '0;
  assign in_range[CH_RSP1] = (rxrsp1.flit.txn_id >> IDX_W) == '0;
  assign in_range[CH_DAT] = (rxdat.flit.txn_id >> IDX_W) == '0;

  assign arrival[CH_RSP0] = decode(
      rxrsp0.flit.src_id,
      rxrsp0.flit.txn_id[IDX_W-1:0],
      1'b0,
      1'b0,
      rxrsp0.flit.opcode == RSP_SNP_RESP_FWDED,
      rxrsp0.flit.resp,
      rxrsp0.flit.fwd_state,
      rxrsp0.flit.resp_err
  );
  assign arrival[CH_RSP1] = decode(
      rxrsp1.flit.src_id,
      rxrsp1.flit.txn_id[IDX_W-1:0],
      1'b0,
      1'b0,
      rxrsp1.flit.opcode == RSP_SNP_RESP_FWDED,
      rxrsp1.flit.resp,
      rxrsp1.flit.fwd_state,
      rxrsp1.flit.resp_err
  );
  assign arrival[CH_DAT] = decode(
      rxdat.flit.src_id,
      rxdat.flit.txn_id[IDX_W-1:0],
      rxdat.flit.opcode != DAT_SNP_RESP_DATA_PTL,
      rxdat.flit.opcode == DAT_SNP_RESP_DATA_PTL,
      rxdat.flit.opcode == DAT_SNP_RESP_DATA_FWDED,
      rxdat.flit.resp,
      rxdat.flit.fwd_state,
      rxdat.flit.resp_err
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_valid_q <= '0;
    end else begin
      upd_valid_q <= arrive;
    end
  end

  // The context each flit addresses is decoded before the register, to
  // keep the index compare off the context update.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) upd_hit_q[channel] <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        for (int entry = 0; entry < ENTRIES; entry++) begin
          upd_hit_q[channel][entry] <= arrive[channel] && in_range[channel]
                                    && arrival[channel].idx == IDX_W'(entry);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < CHANNELS; channel++) upd_q[channel] <= arrival[channel];
  end

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) update_idx[channel] = upd_q[channel].idx;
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

  function automatic summary_t absorb(input summary_t sum, input delta_t update);
    summary_t next;
    next         = sum;
    next.holders = sum.holders | update.holder;
    if (update.owner) begin
      next.owner_valid = 1'b1;
      next.owner       = update.owner_id;
    end
    next.data  = sum.data | update.data;
    next.ptl   = sum.ptl | update.ptl;
    next.dirty = sum.dirty | update.dirty;
    if (update.fwded) begin
      next.fwded     = 1'b1;
      next.fwd_state = update.fwd_state;
    end
    if (update.resp_err > sum.resp_err) next.resp_err = update.resp_err;
    return next;
  endfunction

  logic     [   OUT_W-1:0] outstanding_q   [ ENTRIES];
  logic     [ ENTRIES-1:0] odd_flit_q;
  summary_t                summary_q       [ ENTRIES];

  logic     [ ENTRIES-1:0] taken_by        [CHANNELS];
  logic     [ ENTRIES-1:0] closed_by       [CHANNELS];
  logic     [CHANNELS-1:0] taken;
  logic     [CHANNELS-1:0] closed;
  summary_t                pop_summary;
  logic     [   OUT_W-1:0] job_popcount;
  logic                    zero_job;
  logic     [   IDX_W-1:0] done_pop_idx;
  logic                    done_pop;
  logic                    start_q;
  logic     [   IDX_W-1:0] start_idx_q;
  logic     [ NUM_RNF-1:0] start_targets_q;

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

  // Every context applies all of its updates of the cycle at once, in
  // channel order. An update is taken only while a response is still
  // outstanding after the ones ahead of it, and a data flit holds its
  // response until its second half.
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_context
    logic     [CHANNELS-1:0] hit;
    logic     [CHANNELS-1:0] take;
    logic     [         1:0] spent;
    logic                    finish;
    logic                    start;
    summary_t                merged;

    always_comb begin
      for (int channel = 0; channel < CHANNELS; channel++) hit[channel] = upd_hit_q[channel][entry];
    end

    assign take[CH_RSP0] = hit[CH_RSP0] && outstanding_q[entry] != '0;
    assign take[CH_RSP1] = hit[CH_RSP1] && outstanding_q[entry] > OUT_W'(take[CH_RSP0]);
    assign take[CH_DAT] = hit[CH_DAT]
        && outstanding_q[entry] > OUT_W'(take[CH_RSP0]) + OUT_W'(take[CH_RSP1]);

    assign spent = 2'(take[CH_RSP0]) + 2'(take[CH_RSP1]) + 2'(take[CH_DAT] && odd_flit_q[entry]);
    assign finish = spent != '0 && outstanding_q[entry] == OUT_W'(spent);
    assign start = start_q && start_idx_q == IDX_W'(entry);

    // The first channel that takes an update reports the completion
    assign taken_by[CH_RSP0][entry] = take[CH_RSP0];
    assign taken_by[CH_RSP1][entry] = take[CH_RSP1];
    assign taken_by[CH_DAT][entry] = take[CH_DAT];
    assign closed_by[CH_RSP0][entry] = finish && take[CH_RSP0];
    assign closed_by[CH_RSP1][entry] = finish && take[CH_RSP1] && !take[CH_RSP0];
    assign closed_by[CH_DAT][entry] = finish && take[CH_DAT] && !take[CH_RSP0] && !take[CH_RSP1];

    always_comb begin
      merged = summary_q[entry];
      for (int channel = 0; channel < CHANNELS; channel++) begin
        if (take[channel]) merged = absorb(merged, upd_q[channel].delta);
      end
    end

    // A context with nothing outstanding takes no update, so only the count
    // carries a reset.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding_q[entry] <= '0;
      end else if (start) begin
        outstanding_q[entry] <= job_popcount;
      end else begin
        outstanding_q[entry] <= outstanding_q[entry] - OUT_W'(spent);
      end
    end

    always_ff @(posedge clk) begin
      if (start) begin
        odd_flit_q[entry] <= 1'b0;
        summary_q[entry]  <= '0;
      end else begin
        odd_flit_q[entry] <= odd_flit_q[entry] ^ take[CH_DAT];
        summary_q[entry]  <= merged;
      end
    end
  end

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      taken[channel]  = |taken_by[channel];
      closed[channel] = |closed_by[channel];
    end
  end

  always_comb begin
    pop_summary = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      pop_summary |= summary_q[entry] & {$bits(summary_t) {done_pop_idx == IDX_W'(entry)}};
    end
  end

  // ===========================================================================
  // Done queue
  // ===========================================================================
  // Every context is queued at most once per job, so a queue as deep as the
  // index space never overflows.
  logic [ IDX_W-1:0] done_fifo_q  [DONE_DEPTH];
  logic [ IDX_W-1:0] done_head_q;
  logic [ IDX_W-1:0] done_tail_q;
  logic [   IDX_W:0] done_count_q;
  logic [PUSH_W-1:0] done_pushes;
  logic [ IDX_W-1:0] push_idx     [PUSH_PORTS];
  logic              push_valid   [PUSH_PORTS];

  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      push_valid[channel] = closed[channel];
      push_idx[channel]   = update_idx[channel];
    end
    push_valid[CHANNELS] = zero_job;
    push_idx[CHANNELS] = start_idx_q;

    done_pushes = '0;
    for (int port = 0; port < PUSH_PORTS; port++) done_pushes += PUSH_W'(push_valid[port]);
  end

  assign done_pop     = done_count_q != '0;
  assign done_pop_idx = done_fifo_q[done_head_q];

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
    for (int port = 0; port < PUSH_PORTS; port++) begin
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
  // Every flit that no context takes is one event. All of a cycle's events
  // are reported together, with the source of the first in channel order.
  logic [    CHANNELS-1:0] miss;
  logic [ERR_EVENTS_W-1:0] miss_count;
  logic [    NODEID_W-1:0] miss_src;
  logic                    err_valid_q;
  logic [ERR_EVENTS_W-1:0] err_count_q;
  logic [    NODEID_W-1:0] err_src_q;

  always_comb begin
    miss_count = '0;
    miss_src   = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      miss[channel] = upd_valid_q[channel] && !taken[channel];
      miss_count += ERR_EVENTS_W'(miss[channel]);
      if (miss[channel]) miss_src = upd_q[channel].src_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_count_q <= '0;
    end else begin
      err_valid_q <= miss != '0;
      err_count_q <= miss_count;
    end
  end

  always_ff @(posedge clk) begin
    if (miss != '0) err_src_q <= miss_src;
  end

  assign err.valid     = err_valid_q;
  assign err.count     = err_count_q;
  assign err.type_mask = err_type_bit(err_valid_q, ERR_UNKNOWN_DBID);
  assign err.err_type  = ERR_UNKNOWN_DBID;
  assign err.addr      = '0;
  assign err.src_id    = err_src_q;

endmodule
