// =============================================================================
// tb_trk_env.sv : tracker unit testbench with behavioral neighbours
// =============================================================================

module tb_trk_env
  import bh_pkg::*;
#(
    parameter int NUM_RNF    = RED_NUM_RNF,
    parameter int SF_SETS    = RED_SF_SETS,
    parameter int SF_WAYS    = RED_SF_WAYS,
    parameter int TRACKERS   = RED_TRACKERS,
    parameter int BI_ENTRIES = RED_BI_ENTRIES
);

  localparam int ENTRIES = TRACKERS + BI_ENTRIES;
  localparam int IDX_W = $clog2(ENTRIES);
  localparam int SET_W = $clog2(SF_SETS);
  localparam int WAY_W = $clog2(SF_WAYS);
  localparam int RNF_W = $clog2(NUM_RNF);
  localparam int DATA_LINES = 32;
  localparam int BI_LINES = 2;
  localparam int WATCHDOG = 200000;
  localparam logic [NODEID_W-1:0] HOME_ID = 7'd100;
  localparam logic [NODEID_W-1:0] SNF_ID = 7'd101;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  bh_admit_if #(.IDX_W(IDX_W)) admit ();
  bh_sf_if #(
      .NUM_RNF(NUM_RNF),
      .SF_SETS(SF_SETS),
      .SF_WAYS(SF_WAYS),
      .IDX_W  (IDX_W)
  ) sf ();
  bh_snp_if #(
      .NUM_RNF(NUM_RNF),
      .IDX_W  (IDX_W)
  ) snp ();
  bh_mem_if #(.IDX_W(IDX_W)) mem ();
  bh_dat_if #(.IDX_W(IDX_W)) dat ();
  bh_excl_if #(.NUM_RNF(NUM_RNF)) excl ();
  bh_rsp_chan_if rxrsp ();
  bh_rsp_chan_if rxrsp1 ();
  bh_rsp_chan_if txrsp ();
  bh_cfg_if cfg ();
  bh_err_if err ();

  bh_tracker #(
      .NUM_RNF   (NUM_RNF),
      .SF_SETS   (SF_SETS),
      .SF_WAYS   (SF_WAYS),
      .TRACKERS  (TRACKERS),
      .BI_ENTRIES(BI_ENTRIES),
      .IDX_W     (IDX_W)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (HOME_ID),
      .snf_node_id(SNF_ID),
      .admit      (admit.tracker),
      .sf         (sf.tracker),
      .snp        (snp.tracker),
      .mem        (mem.tracker),
      .dat        (dat.tracker),
      .excl       (excl.tracker),
      .rxrsp0     (rxrsp.mon),
      .rxrsp1     (rxrsp1.mon),
      .txrsp      (txrsp.src),
      .cfg        (cfg.user),
      .err        (err.src)
  );

  // ===========================================================================
  // Shared bookkeeping
  // ===========================================================================
  int errors;
  bit trace;

  initial begin
    trace = $test$plusargs("TRACE");
  end

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  // Requester cache model
  cache_state_e cache[int][line_t];

  function automatic cache_state_e state_of(input int rnf, input line_t line);
    if (cache.exists(rnf) && cache[rnf].exists(line)) begin
      return cache[rnf][line];
    end
    return CS_I;
  endfunction

  // Transactions seen from the requester side
  typedef struct {
    int                      src;
    int                      txn;
    logic [REQ_OPCODE_W-1:0] opcode;
    line_t                   line;
    bit                      exp_ack;
    bit                      hold_ack;
    int                      idx;
    int                      alloc_cycle;
    bit                      got_data;
    logic [RESP_W-1:0]       data_resp;
    resp_err_e               data_err;
    int                      data_cycle;
    int                      data_from;
    bit                      got_comp;
    logic [RESP_W-1:0]       comp_resp;
    resp_err_e               comp_err;
    bit                      got_dbid;
    bit                      ack_sent;
  } txn_t;

  txn_t txns[int];
  bit la_owned[ENTRIES];
  int txn_next;
  int released;
  int accepted;

  // A line allocated in this same cycle counts
  function automatic bit line_owned(input int idx);
    return la_owned[idx] || (dat.la_valid && dat.la_ready && (int'(dat.la_idx) == idx))
        || (dat.la_second_valid && dat.la_second_ready && (int'(dat.la_second_idx) == idx));
  endfunction

  function automatic int txn_key(input int src, input int txn);
    return src * 4096 + txn;
  endfunction

  // ===========================================================================
  // Set hash, written from the filter description
  // ===========================================================================
  function automatic int set_of(input line_t line);
    logic [SET_W-1:0] folded;
    folded = line[SET_W-1:0];
    for (int bit_pos = SET_W; bit_pos < LINE_ADDR_W; bit_pos += SET_W) begin
      for (int b = 0; b < SET_W; b++) begin
        if (bit_pos + b < LINE_ADDR_W) begin
          folded[b] = folded[b] ^ line[bit_pos+b];
        end
      end
    end
    return int'(folded);
  endfunction

  // ===========================================================================
  // Filter model
  // ===========================================================================
  typedef struct {
    bit                 valid;
    line_t              line;
    logic [NUM_RNF-1:0] presence;
    bit                 owner_valid;
    int                 owner;
    bit                 dirty;
  } sf_entry_t;

  sf_entry_t               sfm         [SF_SETS] [SF_WAYS];
  int                      victim_ptr  [SF_SETS];
  logic      [SF_WAYS-1:0] sf_hold_busy[int];
  int                      recent_set  [      $];
  int                      recent_way  [      $];
  int                      recent_cycle[      $];
  bit                      sf_stall;
  bit                      up_stall;
  int                      lookups     [int];
  int                      up_count;

  typedef struct {
    bit        valid;
    int        idx;
    int        set;
    bit        hit;
    int        hit_way;
    sf_entry_t entry;
    bit        alloc_ok;
    int        alloc_way;
    bit        victim_valid;
    sf_entry_t victim;
  } sf_result_t;

  sf_result_t rs_next;

  function automatic int find_way(input line_t line);
    int set;
    set = set_of(line);
    for (int w = 0; w < SF_WAYS; w++) begin
      if (sfm[set][w].valid && (sfm[set][w].line == line)) begin
        return w;
      end
    end
    return -1;
  endfunction

  task automatic sf_preload(input line_t line, input logic [NUM_RNF-1:0] presence,
                            input bit owner_valid, input int owner, input bit dirty);
    int set;
    int way;
    set = set_of(line);
    way = find_way(line);
    if (way < 0) begin
      for (int w = SF_WAYS - 1; w >= 0; w--) begin
        if (!sfm[set][w].valid) begin
          way = w;
        end
      end
    end
    if (way < 0) begin
      fail($sformatf("preload: set %0d full", set));
      return;
    end
    sfm[set][way].valid       = 1'b1;
    sfm[set][way].line        = line;
    sfm[set][way].presence    = presence;
    sfm[set][way].owner_valid = owner_valid;
    sfm[set][way].owner       = owner;
    sfm[set][way].dirty       = dirty;
  endtask

  function automatic sf_result_t sf_lookup(input int idx, input line_t line, input bit alloc,
                                           input logic [SF_WAYS-1:0] busy_in);
    sf_result_t               r;
    logic       [SF_WAYS-1:0] busy;
    int                       set;
    r    = '{default: 0};
    set  = set_of(line);
    busy = busy_in;
    if (sf_hold_busy.exists(set)) begin
      busy |= sf_hold_busy[set];
    end
    foreach (recent_set[i]) begin
      if ((recent_set[i] == set) && (cycle - recent_cycle[i] <= 2)) begin
        busy[recent_way[i]] = 1'b1;
      end
    end
    r.valid = 1'b1;
    r.idx = idx;
    r.set = set;
    r.hit_way = find_way(line);
    r.hit = (r.hit_way >= 0);
    if (r.hit) begin
      r.entry = sfm[set][r.hit_way];
    end else begin
      r.hit_way = 0;
      if (alloc) begin
        // Invalid ways first, then round-robin among free ways
        for (int w = SF_WAYS - 1; w >= 0; w--) begin
          if (!busy[w] && !sfm[set][w].valid) begin
            r.alloc_ok  = 1'b1;
            r.alloc_way = w;
          end
        end
        if (!r.alloc_ok) begin
          for (int k = 0; k < SF_WAYS; k++) begin
            int w;
            w = (victim_ptr[set] + k) % SF_WAYS;
            if (!r.alloc_ok && !busy[w]) begin
              r.alloc_ok     = 1'b1;
              r.alloc_way    = w;
              r.victim_valid = 1'b1;
              r.victim       = sfm[set][w];
            end
          end
          if (r.alloc_ok) begin
            victim_ptr[set] = (r.alloc_way + 1) % SF_WAYS;
          end
        end
      end
    end
    return r;
  endfunction

  assign sf.lk_ready   = !sf_stall;
  assign sf.up_ready   = !up_stall;
  assign sf.clear_done = 1'b1;

  always @(negedge clk) begin
    sf.rs_valid              <= rs_next.valid;
    sf.rs_idx                <= IDX_W'(rs_next.idx);
    sf.rs_set                <= SET_W'(rs_next.set);
    sf.rs_hit                <= rs_next.hit;
    sf.rs_hit_way            <= WAY_W'(rs_next.hit_way);
    sf.rs_presence           <= rs_next.entry.presence;
    sf.rs_owner_valid        <= rs_next.entry.owner_valid;
    sf.rs_owner              <= RNF_W'(rs_next.entry.owner);
    sf.rs_dirty              <= rs_next.entry.dirty;
    sf.rs_alloc_ok           <= rs_next.alloc_ok;
    sf.rs_alloc_way          <= WAY_W'(rs_next.alloc_way);
    sf.rs_victim_valid       <= rs_next.victim_valid;
    sf.rs_victim_line        <= rs_next.victim.line;
    sf.rs_victim_presence    <= rs_next.victim.presence;
    sf.rs_victim_owner_valid <= rs_next.victim.owner_valid;
    sf.rs_victim_owner       <= RNF_W'(rs_next.victim.owner);
    sf.rs_victim_dirty       <= rs_next.victim.dirty;
    if (rs_next.valid && (rs_next.hit || rs_next.alloc_ok)) begin
      recent_set.push_back(rs_next.set);
      recent_way.push_back(rs_next.hit ? rs_next.hit_way : rs_next.alloc_way);
      recent_cycle.push_back(cycle);
    end
    while ((recent_cycle.size() > 0) && (cycle - recent_cycle[0] > 2)) begin
      void'(recent_set.pop_front());
      void'(recent_way.pop_front());
      void'(recent_cycle.pop_front());
    end
  end

  int outcomes[string];

  always @(posedge clk) begin
    if (rst_n && dut.s4_valid) begin
      string what;
      what = dut.d_phase.name();
      if (dut.d_bi_start) begin
        what = "BI";
      end
      if (outcomes.exists(what)) begin
        outcomes[what]++;
      end else begin
        outcomes[what] = 1;
      end
    end
  end

  // Writes accepted in a cycle are seen by the lookup of that same cycle
  always @(posedge clk) begin
    if (rst_n && sf.up_valid && sf.up_ready) begin
      up_count++;
      if (trace) begin
        $display("[%0d] UP idx %0d set %0d way %0d v%0d line %h P=%h OV%0d O%0d D%0d", cycle,
                 dut.u_issue.up_idx, sf.up_set, sf.up_way, sf.up_entry_valid, sf.up_line,
                 sf.up_presence, sf.up_owner_valid, sf.up_owner, sf.up_dirty);
      end
      sfm[sf.up_set][sf.up_way].valid       = sf.up_entry_valid;
      sfm[sf.up_set][sf.up_way].line        = sf.up_line;
      sfm[sf.up_set][sf.up_way].presence    = sf.up_presence;
      sfm[sf.up_set][sf.up_way].owner_valid = sf.up_owner_valid;
      sfm[sf.up_set][sf.up_way].owner       = int'(sf.up_owner);
      sfm[sf.up_set][sf.up_way].dirty       = sf.up_dirty;
      if (sf.up_entry_valid && (set_of(sf.up_line) != int'(sf.up_set))) begin
        fail($sformatf("filter write of line %h to set %0d", sf.up_line, sf.up_set));
      end
    end
    if (rst_n && sf.lk_valid && sf.lk_ready) begin
      rs_next <= sf_lookup(int'(sf.lk_idx), sf.lk_line, sf.lk_alloc, sf.lk_busy_ways);
      if (trace) begin
        $display("[%0d] LK idx %0d line %h", cycle, sf.lk_idx, sf.lk_line);
      end
      if (lookups.exists(int'(sf.lk_idx))) begin
        lookups[int'(sf.lk_idx)]++;
      end else begin
        lookups[int'(sf.lk_idx)] = 1;
      end
    end else begin
      rs_next.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Snoop engine model
  // ===========================================================================
  typedef struct {
    int                 ready_cycle;
    int                 idx;
    logic [NUM_RNF-1:0] holders;
    bit                 owner_valid;
    int                 owner;
    bit                 data;
    bit                 dirty;
    bit                 ptl;
    bit                 fwded;
    logic [RESP_W-1:0]  fwd_state;
  } snp_done_t;

  typedef struct {
    int                 cycle;
    int                 idx;
    snp_opcode_e        opcode;
    logic [NUM_RNF-1:0] targets;
    line_t              line;
    int                 fwd_nid;
    int                 fwd_txn;
  } snp_job_t;

  snp_done_t snp_pending     [$];
  snp_job_t  snp_jobs        [$];
  bit        snp_stall;
  int        snp_latency = 6;
  bit        random_latency;
  bit        snp_hold;
  int        done_cycle      [int];

  // Answer of one RN-F, from the requester obligations
  task automatic rnf_snoop(input int rnf, input line_t line, input snp_opcode_e opcode,
                           inout snp_done_t summary, input int fwd_nid, input int fwd_txn,
                           input int idx);
    cache_state_e              st;
    cache_state_e              next;
    bit                        data;
    bit                        dirty;
    bit                        ptl;
    bit                        fwd;
    logic         [RESP_W-1:0] fwd_state;
    st        = state_of(rnf, line);
    next      = st;
    data      = 0;
    dirty     = 0;
    ptl       = 0;
    fwd       = 0;
    fwd_state = RESP_I;
    case (st)
      CS_I, CS_UCE: next = CS_I;
      CS_SC: begin
        case (opcode)
          SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID: next = CS_I;
          SNP_SHARED_FWD: begin
            fwd = 1;
            fwd_state = RESP_SC;
          end
          SNP_UNIQUE_FWD: begin
            fwd = 1;
            fwd_state = RESP_UC;
            next = CS_I;
          end
          default: next = CS_SC;
        endcase
      end
      CS_UC: begin
        case (opcode)
          SNP_SHARED, SNP_CLEAN: next = CS_SC;
          SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID: next = CS_I;
          SNP_SHARED_FWD: begin
            fwd = 1;
            fwd_state = RESP_SC;
            next = CS_SC;
          end
          SNP_UNIQUE_FWD: begin
            fwd = 1;
            fwd_state = RESP_UC;
            next = CS_I;
          end
          default: next = CS_UC;
        endcase
      end
      CS_UD, CS_SD: begin
        case (opcode)
          SNP_SHARED, SNP_CLEAN: begin
            data = 1;
            next = CS_SD;
          end
          SNP_ONCE: begin
            data = 1;
          end
          SNP_UNIQUE, SNP_CLEAN_INVALID: begin
            data  = 1;
            dirty = 1;
            next  = CS_I;
          end
          SNP_MAKE_INVALID: next = CS_I;
          SNP_CLEAN_SHARED: begin
            data  = 1;
            dirty = 1;
            next  = (st == CS_UD) ? CS_UC : CS_SC;
          end
          SNP_SHARED_FWD: begin
            fwd = 1;
            fwd_state = RESP_SC;
            next = CS_SD;
          end
          SNP_UNIQUE_FWD: begin
            fwd = 1;
            fwd_state = RESP_UD_PD;
            next = CS_I;
          end
          default: ;
        endcase
      end
      CS_UDP: begin
        next = CS_I;
        if (opcode != SNP_MAKE_INVALID) begin
          ptl   = 1;
          dirty = 1;
        end
      end
      default: ;
    endcase

    cache[rnf][line] = next;
    if (next != CS_I) begin
      summary.holders[rnf] = 1'b1;
    end
    // A holder left in SD or a Unique state answers with that state and
    // stays owner
    if (next inside {CS_SD, CS_UC, CS_UCE, CS_UD}) begin
      summary.owner_valid = 1'b1;
      summary.owner       = rnf;
    end
    summary.data |= data;
    summary.dirty |= dirty;
    summary.ptl |= ptl;
    if (fwd) begin
      summary.fwded     = 1'b1;
      summary.fwd_state = fwd_state;
      deliver_data(fwd_nid, fwd_txn, idx, fwd_state, RESP_ERR_OK, 2);
    end
  endtask

  // Only dirty or Unique copies can come back as data
  function automatic bit data_possible(input logic [NUM_RNF-1:0] targets, input line_t line);
    for (int t = 0; t < NUM_RNF; t++) begin
      if (targets[t] && (state_of(t, line) inside {CS_UD, CS_SD, CS_UDP})) begin
        return 1;
      end
    end
    return 0;
  endfunction

  assign snp.job_ready = !snp_stall;

  always @(posedge clk) begin
    if (rst_n && snp.job_valid && snp.job_ready) begin
      snp_job_t  job;
      snp_done_t summary;
      job.cycle   = cycle;
      job.idx     = int'(snp.job_idx);
      job.opcode  = snp.job_opcode;
      job.targets = snp.job_targets;
      job.line    = snp.job_line;
      job.fwd_nid = int'(snp.job_fwd_nid);
      job.fwd_txn = int'(snp.job_fwd_txn_id);
      snp_jobs.push_back(job);
      if (trace) begin
        $display("[%0d] SNP idx %0d %s T=%h line %h", cycle, job.idx, job.opcode.name(),
                 job.targets, job.line);
      end
      if (snp.job_targets == '0) begin
        fail($sformatf("snoop job for entry %0d with no target", job.idx));
      end
      if (((snp.job_opcode == SNP_SHARED_FWD) || (snp.job_opcode == SNP_UNIQUE_FWD)) && ($countones(
              snp.job_targets
          ) != 1)) begin
        fail("forwarding snoop to more than one target");
      end
      if ((snp.job_opcode != SNP_MAKE_INVALID) && data_possible(
              snp.job_targets, job.line
          ) && !line_owned(
              job.idx
          )) begin
        fail($sformatf("snoop that can return data sent by entry %0d without a data line", job.idx
             ));
      end
      summary = '{default: 0};
      summary.idx = job.idx;
      for (int t = 0; t < NUM_RNF; t++) begin
        if (snp.job_targets[t]) begin
          rnf_snoop(t, job.line, job.opcode, summary, job.fwd_nid, job.fwd_txn, job.idx);
        end
      end
      summary.ready_cycle = cycle + (random_latency ? $urandom_range(2, 24) : snp_latency);
      snp_pending.push_back(summary);
    end
  end

  always @(negedge clk) begin
    snp.done_valid <= 1'b0;
    for (int i = 0; i < snp_pending.size(); i++) begin
      snp_done_t d;
      if ((snp_pending[i].ready_cycle > cycle) || snp_hold) begin
        continue;
      end
      d = snp_pending[i];
      snp_pending.delete(i);
      snp.done_valid       <= 1'b1;
      snp.done_idx         <= IDX_W'(d.idx);
      snp.done_holders     <= d.holders;
      snp.done_owner_valid <= d.owner_valid;
      snp.done_owner       <= RNF_W'(d.owner);
      snp.done_data        <= d.data;
      snp.done_dirty       <= d.dirty;
      snp.done_ptl         <= d.ptl;
      snp.done_fwded       <= d.fwded;
      snp.done_fwd_state   <= d.fwd_state;
      snp.done_resp_err    <= RESP_ERR_OK;
      done_cycle[d.idx] = cycle;
      if (trace) begin
        $display("[%0d] DONE idx %0d H=%h OV%0d O%0d data%0d dirty%0d ptl%0d fwd%0d", cycle, d.idx,
                 d.holders, d.owner_valid, d.owner, d.data, d.dirty, d.ptl, d.fwded);
      end
      break;
    end
  end

  // ===========================================================================
  // Memory model
  // ===========================================================================
  typedef struct {
    int                cycle;
    mem_kind_e         kind;
    int                idx;
    line_t             line;
    int                return_nid;
    int                return_txn;
    logic [RESP_W-1:0] resp;
    resp_err_e         resp_err;
    bit                receipt;
  } mem_req_t;

  typedef struct {
    int ready_cycle;
    int idx;
  } mem_event_t;

  mem_req_t   mem_reqs         [     $];
  mem_event_t rd_pending       [     $];
  mem_event_t rc_pending       [     $];
  mem_event_t wc_pending       [     $];
  bit         mem_stall;
  int         mem_latency = 10;
  resp_err_e  wr_comp_err = RESP_ERR_OK;
  resp_err_e  rd_done_err = RESP_ERR_OK;
  int         mem_writes       [line_t];

  assign mem.req_ready = !mem_stall;

  always @(posedge clk) begin
    if (rst_n && mem.req_valid && mem.req_ready) begin
      mem_req_t   r;
      mem_event_t ev;
      r.cycle      = cycle;
      r.kind       = mem.req_kind;
      r.idx        = int'(mem.req_idx);
      r.line       = mem.req_line;
      r.return_nid = int'(mem.req_return_nid);
      r.return_txn = int'(mem.req_return_txn_id);
      r.resp       = mem.req_resp;
      r.resp_err   = mem.req_resp_err;
      r.receipt    = mem.req_receipt;
      mem_reqs.push_back(r);
      if (trace) begin
        $display("[%0d] MEM idx %0d %s line %h ret %0d resp %0d", cycle, r.idx, r.kind.name(),
                 r.line, r.return_nid, r.resp);
      end
      ev.ready_cycle = cycle + (random_latency ? $urandom_range(5, 40) : mem_latency);
      ev.idx         = r.idx;
      case (r.kind)
        MEM_READ_DMT: begin
          deliver_data(r.return_nid, r.return_txn, r.idx, r.resp, r.resp_err,
                       ev.ready_cycle - cycle);
          if (r.receipt) begin
            rc_pending.push_back(ev);
          end
        end
        MEM_READ_HOME: begin
          if (!line_owned(r.idx)) begin
            fail($sformatf("home-bound read by entry %0d without a data line", r.idx));
          end
          if ((r.return_nid != int'(HOME_ID)) || (r.return_txn != r.idx)) begin
            fail("home-bound read with wrong return fields");
          end
          rd_pending.push_back(ev);
        end
        default: begin
          if (!la_owned[r.idx]) begin
            fail($sformatf("memory write by entry %0d without a data line", r.idx));
          end
          if (mem_writes.exists(r.line)) begin
            mem_writes[r.line]++;
          end else begin
            mem_writes[r.line] = 1;
          end
          wc_pending.push_back(ev);
        end
      endcase
    end
  end

  always @(negedge clk) begin
    mem.rd_done_valid <= 1'b0;
    mem.receipt_valid <= 1'b0;
    mem.wr_comp_valid <= 1'b0;
    mem.rd_done_resp_err <= RESP_ERR_OK;
    mem.wr_comp_resp_err <= RESP_ERR_OK;
    for (int i = 0; i < rd_pending.size(); i++) begin
      if (rd_pending[i].ready_cycle <= cycle) begin
        mem.rd_done_valid    <= 1'b1;
        mem.rd_done_idx      <= IDX_W'(rd_pending[i].idx);
        mem.rd_done_resp_err <= rd_done_err;
        rd_pending.delete(i);
        break;
      end
    end
    for (int i = 0; i < rc_pending.size(); i++) begin
      if (rc_pending[i].ready_cycle <= cycle) begin
        mem.receipt_valid <= 1'b1;
        mem.receipt_idx   <= IDX_W'(rc_pending[i].idx);
        rc_pending.delete(i);
        break;
      end
    end
    for (int i = 0; i < wc_pending.size(); i++) begin
      if (wc_pending[i].ready_cycle <= cycle) begin
        mem.wr_comp_valid    <= 1'b1;
        mem.wr_comp_idx      <= IDX_W'(wc_pending[i].idx);
        mem.wr_comp_resp_err <= wr_comp_err;
        wc_pending.delete(i);
        break;
      end
    end
  end

  // ===========================================================================
  // Data path model
  // ===========================================================================
  int free_lines;
  int la_count;
  bit cd_stall;
  bit second_stall;
  int spare_force = -1;

  typedef struct {
    int                ready_cycle;
    int                idx;
    int                tgt;
    int                txn;
    logic [RESP_W-1:0] resp;
    resp_err_e         resp_err;
  } cd_event_t;

  cd_event_t cd_pending[$];

  typedef struct {
    int ready_cycle;
    int idx;
  } at_event_t;

  at_event_t at_pending[$];
  bit        la_paired [ENTRIES];
  int        at_count;

  assign dat.la_ready = dat.la_reserved ? (free_lines > 0)
                      : dat.la_pair ? (free_lines > BI_LINES + 1) : (free_lines > BI_LINES);
  assign dat.la_second_ready = !second_stall && (free_lines > BI_LINES + 1);
  assign dat.cd_ready = !cd_stall;
  assign dat.at_ready = 1'b1;

  // Half the lines free, seen a cycle late as the data path registers it
  always @(posedge clk) begin
    if (!rst_n) begin
      dat.lines_spare <= 1'b0;
    end else begin
      dat.lines_spare <= (spare_force >= 0) ? spare_force[0] : (free_lines >= DATA_LINES / 2);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_lines = DATA_LINES;
      foreach (la_owned[i]) begin
        la_owned[i]  = 1'b0;
        la_paired[i] = 1'b0;
      end
    end else begin
      if (dat.lf_valid) begin
        if (!la_owned[dat.lf_idx]) begin
          fail($sformatf("data line freed by entry %0d that owns none", dat.lf_idx));
        end
        la_owned[dat.lf_idx] = 1'b0;
        free_lines += la_paired[dat.lf_idx] ? 2 : 1;
        la_paired[dat.lf_idx] = 1'b0;
      end
      if (dat.lf_second_valid) begin
        if (!la_owned[dat.lf_second_idx]) begin
          fail($sformatf("data line freed by entry %0d that owns none", dat.lf_second_idx));
        end
        if (dat.lf_valid && (dat.lf_idx == dat.lf_second_idx)) begin
          fail($sformatf("entry %0d freed its line on both ports", dat.lf_idx));
        end
        la_owned[dat.lf_second_idx] = 1'b0;
        free_lines += la_paired[dat.lf_second_idx] ? 2 : 1;
        la_paired[dat.lf_second_idx] = 1'b0;
      end
      if (dat.la_valid && dat.la_ready) begin
        if (la_owned[dat.la_idx]) begin
          fail($sformatf("second data line for entry %0d", dat.la_idx));
        end
        if (dat.la_reserved != (int'(dat.la_idx) >= TRACKERS)) begin
          fail("la_reserved does not match the entry kind");
        end
        la_owned[dat.la_idx]  = 1'b1;
        la_paired[dat.la_idx] = dat.la_pair;
        free_lines -= dat.la_pair ? 2 : 1;
        la_count++;
      end
      if (dat.la_second_valid && dat.la_second_ready) begin
        if (la_owned[dat.la_second_idx]) begin
          fail($sformatf("second data line for entry %0d", dat.la_second_idx));
        end
        if (dat.la_valid && dat.la_pair) begin
          fail("second allocation beside a pair");
        end
        la_owned[dat.la_second_idx]  = 1'b1;
        la_paired[dat.la_second_idx] = 1'b0;
        free_lines -= 1;
        la_count++;
      end
      if (dat.at_valid && dat.at_ready) begin
        at_event_t ev;
        if (!la_paired[dat.at_idx]) begin
          fail($sformatf("atomic run by entry %0d without a line pair", dat.at_idx));
        end
        ev.ready_cycle = cycle + 12;
        ev.idx         = int'(dat.at_idx);
        at_pending.push_back(ev);
        at_count++;
      end
      if (dat.cd_valid && dat.cd_ready) begin
        cd_event_t ev;
        if (!la_owned[dat.cd_idx]) begin
          fail($sformatf("CompData from entry %0d without a data line", dat.cd_idx));
        end
        ev.ready_cycle = cycle + 2;
        ev.idx         = int'(dat.cd_idx);
        ev.tgt         = int'(dat.cd_tgt_id);
        ev.txn         = int'(dat.cd_txn_id);
        ev.resp        = dat.cd_resp;
        ev.resp_err    = dat.cd_resp_err;
        cd_pending.push_back(ev);
        deliver_data(ev.tgt, ev.txn, ev.idx, ev.resp, ev.resp_err, 1);
      end
    end
  end

  always @(negedge clk) begin
    dat.at_done_valid <= 1'b0;
    if ((at_pending.size() > 0) && (at_pending[0].ready_cycle <= cycle)) begin
      dat.at_done_valid <= 1'b1;
      dat.at_done_idx   <= IDX_W'(at_pending.pop_front().idx);
    end
  end

  always @(negedge clk) begin
    dat.cd_done_valid <= 1'b0;
    if ((cd_pending.size() > 0) && (cd_pending[0].ready_cycle <= cycle)) begin
      dat.cd_done_valid <= 1'b1;
      dat.cd_done_idx   <= IDX_W'(cd_pending.pop_front().idx);
    end
  end

  // ===========================================================================
  // Requester model
  // ===========================================================================
  typedef struct {
    int ready_cycle;
    int key;
  } ack_event_t;

  typedef struct {
    int                ready_cycle;
    int                idx;
    dat_opcode_e       opcode;
    logic [RESP_W-1:0] resp;
  } wd_event_t;

  ack_event_t ack_pending   [$];
  wd_event_t  wd_pending    [$];
  int         ack_delay = 2;
  int         rsp_seen;

  function automatic cache_state_e state_of_resp(input logic [RESP_W-1:0] resp);
    case (resp)
      RESP_SC:    return CS_SC;
      RESP_UC:    return CS_UC;
      RESP_UD_PD: return CS_UD;
      RESP_SD:    return CS_SD;
      default:    return CS_I;
    endcase
  endfunction

  task automatic deliver_data(input int tgt, input int txn, input int dbid,
                              input logic [RESP_W-1:0] resp, input resp_err_e resp_err,
                              input int delay);
    int key;
    ack_event_t ev;
    key = txn_key(tgt, txn);
    if (!txns.exists(key)) begin
      fail($sformatf("CompData to RN %0d TxnID %0d with nothing outstanding", tgt, txn));
      return;
    end
    if (txns[key].got_data) begin
      fail($sformatf("second CompData for RN %0d TxnID %0d", tgt, txn));
    end
    if (txns[key].idx != dbid) begin
      fail($sformatf("CompData DBID %0d, entry %0d", dbid, txns[key].idx));
    end
    if (trace) begin
      $display("[%0d] DATA RN %0d idx %0d resp %0d", cycle, tgt, dbid, resp);
    end
    txns[key].got_data   = 1'b1;
    txns[key].data_resp  = resp;
    txns[key].data_err   = resp_err;
    txns[key].data_cycle = cycle + delay;
    if (tgt < NUM_RNF) begin
      cache[tgt][txns[key].line] = state_of_resp(resp);
    end
    if (txns[key].exp_ack) begin
      ev.ready_cycle = cycle + delay + (random_latency ? $urandom_range(1, 12) : ack_delay);
      ev.key         = key;
      ack_pending.push_back(ev);
    end
  endtask

  bit rsp_stall;

  assign txrsp.ready = !rsp_stall;

  always @(posedge clk) begin
    if (rst_n && txrsp.valid && txrsp.ready) begin
      rsp_flit_t f;
      int        key;
      f   = txrsp.flit;
      key = txn_key(int'(f.tgt_id), int'(f.txn_id));
      rsp_seen++;
      if (f.src_id != HOME_ID) begin
        fail("response SrcID is not the home");
      end
      if (!dut.live[IDX_W'(f.dbid)]) begin
        fail($sformatf("response from entry %0d, which is not live", f.dbid));
      end
      if (!txns.exists(key)) begin
        fail($sformatf(
             "response %0h to RN %0d TxnID %0d with nothing outstanding",
             f.opcode,
             f.tgt_id,
             f.txn_id
             ));
      end else begin
        if (int'(f.dbid) != txns[key].idx) begin
          fail($sformatf("response DBID %0d, entry %0d", f.dbid, txns[key].idx));
        end
        case (f.opcode)
          RSP_COMP: begin
            ack_event_t ev;
            if (txns[key].got_comp) begin
              fail("second Comp");
            end
            txns[key].got_comp  = 1'b1;
            txns[key].comp_resp = f.resp;
            txns[key].comp_err  = resp_err_e'(f.resp_err);
            if ((txns[key].opcode == REQ_CLEAN_UNIQUE) && (f.resp == RESP_UC)) begin
              cache[f.tgt_id][txns[key].line] = (state_of(int'(f.tgt_id), txns[key].line) == CS_I) ?
                  CS_UCE : CS_UC;
            end
            if (txns[key].opcode == REQ_MAKE_UNIQUE) begin
              cache[f.tgt_id][txns[key].line] = CS_UD;
            end
            if (txns[key].exp_ack) begin
              ev.ready_cycle = cycle + ack_delay;
              ev.key         = key;
              ack_pending.push_back(ev);
            end
          end
          RSP_COMP_DBID_RESP, RSP_DBID_RESP: begin
            wd_event_t    wd;
            cache_state_e st;
            txns[key].got_dbid = 1'b1;
            st                 = state_of(int'(f.tgt_id), txns[key].line);
            wd.ready_cycle     = cycle + 3;
            wd.idx             = int'(f.dbid);
            if (f.opcode == RSP_COMP_DBID_RESP) begin
              wd.opcode = DAT_COPY_BACK_WR_DATA;
              case (st)
                CS_UD:   wd.resp = RESP_UD_PD;
                CS_SD:   wd.resp = RESP_SD_PD;
                CS_UC:   wd.resp = RESP_UC;
                CS_SC:   wd.resp = RESP_SC;
                default: wd.resp = RESP_I;
              endcase
              if (txns[key].opcode == REQ_WRITE_CLEAN_FULL) begin
                if (st == CS_UD) begin
                  cache[f.tgt_id][txns[key].line] = CS_UC;
                end else if (st == CS_SD) begin
                  cache[f.tgt_id][txns[key].line] = CS_SC;
                end
              end else begin
                cache[f.tgt_id][txns[key].line] = CS_I;
              end
            end else begin
              wd.opcode = DAT_NON_COPY_BACK_WR_DATA;
              wd.resp   = RESP_I;
            end
            wd_pending.push_back(wd);
          end
          default: fail($sformatf("unexpected response opcode %0h", f.opcode));
        endcase
      end
    end
  end

  // CompAck and write data drivers. Up to two CompAcks leave per cycle, one
  // on each RSP channel, and a lone one takes either channel.
  bit one_channel;
  int acks_dual;

  function automatic rsp_flit_t ack_flit(input int key);
    rsp_flit_t f;
    f        = '0;
    f.opcode = RSP_COMP_ACK;
    f.src_id = NODEID_W'(txns[key].src);
    f.tgt_id = HOME_ID;
    f.txn_id = TXNID_W'(txns[key].idx);
    return f;
  endfunction

  always @(negedge clk) begin
    int picked[$];
    picked.delete();
    rxrsp.valid  <= 1'b0;
    rxrsp1.valid <= 1'b0;
    dat.wd_valid <= 1'b0;
    for (int i = 0; (i < ack_pending.size()) && (picked.size() < (one_channel ? 1 : 2)); i++) begin
      if ((ack_pending[i].ready_cycle <= cycle) && !txns[ack_pending[i].key].hold_ack) begin
        picked.push_back(i);
      end
    end
    if (picked.size() == 2) begin
      acks_dual++;
    end
    for (int n = picked.size() - 1; n >= 0; n--) begin
      int key;
      bit second;
      key = ack_pending[picked[n]].key;
      ack_pending.delete(picked[n]);
      second = (picked.size() == 2) ? (n == 1) : (!one_channel && $urandom_range(0, 1));
      if (second) begin
        rxrsp1.valid <= 1'b1;
        rxrsp1.flit  <= ack_flit(key);
      end else begin
        rxrsp.valid <= 1'b1;
        rxrsp.flit  <= ack_flit(key);
      end
      txns[key].ack_sent = 1'b1;
    end
    if ((wd_pending.size() > 0) && (wd_pending[0].ready_cycle <= cycle)) begin
      wd_event_t wd;
      wd = wd_pending.pop_front();
      if (!la_owned[wd.idx]) begin
        fail($sformatf("write data for entry %0d without a data line", wd.idx));
      end
      dat.wd_valid    <= 1'b1;
      dat.wd_idx      <= IDX_W'(wd.idx);
      dat.wd_opcode   <= wd.opcode;
      dat.wd_resp     <= wd.resp;
      dat.wd_resp_err <= RESP_ERR_OK;
    end
  end

  assign rxrsp.ready  = 1'b1;
  assign rxrsp1.ready = 1'b1;

  // ===========================================================================
  // Exclusive monitor model
  // ===========================================================================
  localparam int LP_W = $clog2(NUM_RNF * LP_PER_RNF);

  bit    mon_valid [NUM_RNF*LP_PER_RNF];
  line_t mon_line  [NUM_RNF*LP_PER_RNF];

  assign excl.check_pass = mon_valid[excl.check_lp] && (mon_line[excl.check_lp] == excl.check_line);

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (mon_valid[i]) begin
        mon_valid[i] = 1'b0;
      end
    end else begin
      if (excl.clear_valid) begin
        foreach (mon_valid[i]) begin
          if ((mon_line[i] == excl.clear_line) && !(excl.clear_keep_lp && (i == excl.clear_lp))) begin
            mon_valid[i] = 1'b0;
          end
        end
      end
      if (excl.set_valid) begin
        mon_valid[excl.set_lp] = 1'b1;
        mon_line[excl.set_lp]  = excl.set_line;
      end
    end
  end

  // ===========================================================================
  // Admission driver
  // ===========================================================================
  int                       errs_logged;
  int                       err_types    [int];
  int                       pool_used;
  logic [       ADDR_W-1:0] last_err_addr;
  logic [     NODEID_W-1:0] last_err_src;

  always @(posedge clk) begin
    if (rst_n && admit.release_valid) begin
      released++;
    end
    if (rst_n && err.valid) begin
      errs_logged += int'(err.count);
      err_types[int'(err.err_type)] = 1;
      for (int t = 0; t < ERR_TYPES; t++) begin
        if (err.type_mask[t]) begin
          err_types[t] = 1;
        end
      end
      if ((err.count == '0) || !err.type_mask[err.err_type]) begin
        fail($sformatf("error event count %0d type mask %h type %0d", err.count, err.type_mask,
                       err.err_type));
      end
      last_err_addr = err.addr;
      last_err_src  = err.src_id;
    end
  end

  task automatic send(input int src, input logic [REQ_OPCODE_W-1:0] opcode, input line_t line,
                      output int key, input bit excl_req = 0, input bit hold_ack = 0,
                      input int exp_ack = -1, input bit snp_me = 0);
    req_flit_t f;
    txn_t      t;
    int        txn;
    bit        ack;
    txn = txn_next % 4096;
    txn_next++;
    case (opcode)
      REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: ack = 1;
      default: ack = 0;
    endcase
    if (exp_ack >= 0) begin
      ack = exp_ack[0];
    end
    f              = '0;
    f.qos          = 4'd3;
    f.tgt_id       = HOME_ID;
    f.src_id       = NODEID_W'(src);
    f.txn_id       = TXNID_W'(txn);
    f.opcode       = opcode;
    f.size         = is_atomic(opcode) ? 3'd3 : 3'd6;
    f.addr         = {line, 6'b0};
    f.snp_me       = snp_me;
    f.excl         = excl_req;
    f.exp_comp_ack = ack;
    f.lpid         = '0;

    // Drive only in the low half of the cycle, with blocking writes. A send
    // that starts at a rising edge, or right behind another send, otherwise
    // races the tracker's sampling, and Verilator resolves it differently.
    if (clk) begin
      @(negedge clk);
    end
    case (opcode)
      REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL, REQ_EVICT:
      admit.alloc_pool = POOL_COPY_BACK;
      default: admit.alloc_pool = is_atomic(opcode) ? POOL_WRITE_ATOMIC : POOL_SHARED;
    endcase
    admit.alloc_valid = 1'b1;
    admit.alloc_req   = f;
    do begin
      @(posedge clk);
    end while (!admit.alloc_ready);
    t             = '{default: 0};
    t.src         = src;
    t.txn         = txn;
    t.opcode      = opcode;
    t.line        = line;
    t.exp_ack     = ack;
    t.hold_ack    = hold_ack;
    t.idx         = int'(admit.alloc_idx);
    t.alloc_cycle = cycle;
    key           = txn_key(src, txn);
    txns[key]     = t;
    accepted++;
    if (trace) begin
      req_opcode_e op_name;
      op_name = req_opcode_e'(opcode);
      $display("[%0d] REQ idx %0d RN %0d %s line %h state %s", cycle, t.idx, src, op_name.name(),
               line, state_of(src, line).name());
    end
    @(negedge clk);
    admit.alloc_valid = 1'b0;
  endtask

  task automatic wait_quiet(input int limit = 5000);
    int start;
    start = cycle;
    while ((released != accepted) || (snp_pending.size() > 0) || (rd_pending.size() > 0)
           || (wc_pending.size() > 0) || (ack_pending.size() > 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("not quiet after %0d cycles: %0d of %0d released", limit, released, accepted
             ));
        return;
      end
    end
    repeat (10) @(posedge clk);
    if (dut.live != '0) begin
      fail($sformatf("entries still live: %h", dut.live));
    end
  endtask

  task automatic wait_key_done(input int key, input int limit = 5000);
    int start;
    start = cycle;
    while (dut.live[txns[key].idx] && (cycle - start <= limit)) begin
      @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic expect_data(input int key, input logic [RESP_W-1:0] resp,
                             input resp_err_e resp_err = RESP_ERR_OK);
    if (!txns[key].got_data) begin
      fail($sformatf("RN %0d TxnID %0d got no CompData", txns[key].src, txns[key].txn));
    end else if ((txns[key].data_resp != resp) || (txns[key].data_err != resp_err)) begin
      fail($sformatf(
           "RN %0d TxnID %0d CompData resp %0d err %0d, expected %0d %0d",
           txns[key].src,
           txns[key].txn,
           txns[key].data_resp,
           txns[key].data_err,
           resp,
           resp_err
           ));
    end
  endtask

  task automatic expect_comp(input int key, input logic [RESP_W-1:0] resp,
                             input resp_err_e resp_err = RESP_ERR_OK);
    if (!txns[key].got_comp) begin
      fail($sformatf("RN %0d TxnID %0d got no Comp", txns[key].src, txns[key].txn));
    end else if ((txns[key].comp_resp != resp) || (txns[key].comp_err != resp_err)) begin
      fail($sformatf(
           "RN %0d TxnID %0d Comp resp %0d err %0d, expected %0d %0d",
           txns[key].src,
           txns[key].txn,
           txns[key].comp_resp,
           txns[key].comp_err,
           resp,
           resp_err
           ));
    end
  endtask

  task automatic expect_filter(input line_t line, input bit valid,
                               input logic [NUM_RNF-1:0] presence = '0, input bit owner_valid = 0,
                               input int owner = 0, input bit dirty = 0);
    int way;
    way = find_way(line);
    if (!valid) begin
      if (way >= 0) begin
        fail($sformatf("line %h still in the filter", line));
      end
      return;
    end
    if (way < 0) begin
      fail($sformatf("line %h missing from the filter", line));
      return;
    end
    if ((sfm[set_of(
            line
        )][way].presence != presence) || (sfm[set_of(
            line
        )][way].owner_valid != owner_valid) || (owner_valid && (sfm[set_of(
            line
        )][way].owner != owner)) || (owner_valid && (sfm[set_of(
            line
        )][way].dirty != dirty))) begin
      fail($sformatf(
           "line %h filter P=%h OV=%0d O=%0d D=%0d, expected P=%h OV=%0d O=%0d D=%0d",
           line,
           sfm[set_of(
               line
           )][way].presence,
           sfm[set_of(
               line
           )][way].owner_valid,
           sfm[set_of(
               line
           )][way].owner,
           sfm[set_of(
               line
           )][way].dirty,
           presence,
           owner_valid,
           owner,
           dirty
           ));
    end
  endtask

  task automatic expect_state(input int rnf, input line_t line, input cache_state_e st);
    if (state_of(rnf, line) != st) begin
      fail($sformatf(
           "RN %0d line %h in %s, expected %s", rnf, line, state_of(rnf, line).name(), st.name()));
    end
  endtask

  function automatic int count_mem(input line_t line, input mem_kind_e kind);
    int n;
    n = 0;
    foreach (mem_reqs[i]) begin
      if ((mem_reqs[i].line == line) && (mem_reqs[i].kind == kind)) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int count_snp(input line_t line, input snp_opcode_e opcode);
    int n;
    n = 0;
    foreach (snp_jobs[i]) begin
      if ((snp_jobs[i].line == line) && (snp_jobs[i].opcode == opcode)) begin
        n++;
      end
    end
    return n;
  endfunction

  // Lines that share one set, built from the hash
  function automatic line_t line_in_set(input int set, input int k);
    line_t l;
    l = line_t'(k + 1) << SET_W;
    l[SET_W-1:0] = '0;
    l[SET_W-1:0] = SET_W'(set_of(l) ^ set);
    return l;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic reset_dut(input bit dmt = 1, input bit dct = 0);
    rst_n = 1'b0;
    reset_models();
    admit.alloc_valid   = 1'b0;
    admit.alloc_req     = '0;
    admit.alloc_pool    = POOL_SHARED;
    cfg.dmt_en          = dmt;
    cfg.dct_en          = dct;
    cfg.aging_threshold = AGING_W'(AGING_RESET);
    cfg.req_tx_deact    = 1'b0;
    cfg.mem_tx_deact    = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  // Requesters and memory lose everything homed here on a slice reset
  task automatic reset_models();
    cache.delete();
    txns.delete();
    sf_hold_busy.delete();
    lookups.delete();
    mem_writes.delete();
    err_types.delete();
    done_cycle.delete();
    recent_set.delete();
    recent_way.delete();
    recent_cycle.delete();
    snp_pending.delete();
    snp_jobs.delete();
    mem_reqs.delete();
    rd_pending.delete();
    rc_pending.delete();
    wc_pending.delete();
    cd_pending.delete();
    ack_pending.delete();
    wd_pending.delete();
    for (int s = 0; s < SF_SETS; s++) begin
      victim_ptr[s] = 0;
      for (int w = 0; w < SF_WAYS; w++) begin
        sfm[s][w] = '{default: 0};
      end
    end
    released          = 0;
    accepted          = 0;
    la_count          = 0;
    errs_logged       = 0;
    up_count          = 0;
    rsp_seen          = 0;
    random_latency    = 0;
    sf_stall          = 0;
    up_stall          = 0;
    snp_stall         = 0;
    mem_stall         = 0;
    cd_stall          = 0;
    second_stall      = 0;
    spare_force       = -1;
    rsp_stall         = 0;
    snp_hold          = 0;
    rxrsp.valid       = 1'b0;
    rxrsp.flit        = '0;
    rxrsp1.valid      = 1'b0;
    rxrsp1.flit       = '0;
    one_channel       = 0;
    acks_dual         = 0;
    sf.rs_valid       = 1'b0;
    snp.done_valid    = 1'b0;
    mem.rd_done_valid = 1'b0;
    mem.receipt_valid = 1'b0;
    mem.wr_comp_valid = 1'b0;
    dat.cd_done_valid = 1'b0;
    dat.at_done_valid = 1'b0;
    at_pending.delete();
    dat.wd_valid      = 1'b0;
    dat.full_valid    = 1'b0;
    dat.full_idx      = '0;
    rs_next.valid     = 1'b0;
    admit.alloc_valid = 1'b0;
  endtask

  `include "tb_trk_tests.svh"

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  initial begin
    #(WATCHDOG * 10);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
  end

endmodule
