// =============================================================================
// tb_snp.sv : snoop engine unit testbench
// =============================================================================

module tb_snp;
  import bh_pkg::*;

  parameter int NUM_RNF = 64;
  parameter int ENTRIES = 120;
  parameter int IDX_W = 7;

  localparam int RNF_W = $clog2(NUM_RNF);
  localparam int WATCHDOG = 300000;
  localparam int DONE_LAG = 40;
  localparam int ERR_LAG = 4;
  localparam int RSP_CHANNELS = 2;
  localparam int ANY_CHANNEL = -1;
  localparam logic [NODEID_W-1:0] HOME_ID = 7'd101;
  localparam logic [ERR_TYPES-1:0] UNKNOWN_BIT = ERR_TYPES'(1) << ERR_UNKNOWN_DBID;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  bh_snp_if #(
      .NUM_RNF(NUM_RNF),
      .IDX_W  (IDX_W)
  ) snp ();
  bh_snp_chan_if txsnp ();
  bh_rsp_chan_if rxrsp0 ();
  bh_rsp_chan_if rxrsp1 ();
  bh_dat_chan_if rxdat ();
  bh_err_if err ();

  // Every response channel sinks in every cycle
  assign rxrsp0.ready = 1'b1;
  assign rxrsp1.ready = 1'b1;
  assign rxdat.ready  = 1'b1;

  bh_snp_engine #(
      .NUM_RNF(NUM_RNF),
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(HOME_ID),
      .snp    (snp.engine),
      .txsnp  (txsnp.src),
      .rxrsp0 (rxrsp0.mon),
      .rxrsp1 (rxrsp1.mon),
      .rxdat  (rxdat.mon),
      .err    (err.src)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================
  typedef struct {
    int                     idx;
    snp_opcode_e            opcode;
    logic [NUM_RNF-1:0]     targets;
    logic [LINE_ADDR_W-1:0] line;
    int                     fwd_nid;
    int                     fwd_txn_id;
    int                     qos;
  } job_t;

  typedef struct {
    logic [NUM_RNF-1:0] holders;
    logic               owner_valid;
    int                 owner;
    logic               data;
    logic               dirty;
    logic               ptl;
    logic               fwded;
    logic [RESP_W-1:0]  fwd_state;
    resp_err_e          resp_err;
  } summary_t;

  // A stray flit names no context that waits for it and must be logged
  typedef struct {
    int        due;
    int        channel;
    bit        stray;
    rsp_flit_t flit;
  } rsp_item_t;

  typedef struct {
    int        due;
    bit        stray;
    bit        completes;
    dat_flit_t flit;
  } dat_item_t;

  // Unknown-DBID events driven in one cycle
  typedef struct {
    int                  cycle;
    int                  count;
    logic [NODEID_W-1:0] src_id;
  } err_group_t;

  // Response kinds the responder model picks from
  typedef enum {
    R_SNP_RESP,
    R_SNP_RESP_FWDED,
    R_DATA,
    R_DATA_PTL,
    R_DATA_FWDED
  } kind_e;

  int         cycle = 0;
  int         errors = 0;
  job_t       job_queue             [$];
  rsp_item_t  rsp_sched             [$];
  dat_item_t  dat_sched             [$];
  summary_t   expect_sum            [int];
  int         expect_count          [int];
  int         delivered             [int];
  int         last_delivery         [int];
  int         done_seen             [int];
  bit         job_live              [int];
  int         done_total = 0;
  int         jobs_total = 0;
  int         snp_flits = 0;
  int         err_events = 0;
  int         err_expected = 0;
  err_group_t err_groups            [$];
  int         aligned_three = 0;
  int         channel_flits         [3];
  int         txsnp_ready_pct = 100;
  int         noise_pct = 0;
  int         stray_pct = 0;
  int         rsp1_pct = 50;
  int         delay_max = 20;
  bit         auto_respond = 1'b1;
  snp_flit_t  snp_log               [$];
  int         snp_cycle             [$];
  int         accept_cycle          [int];

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // ===========================================================================
  // Job driver
  // ===========================================================================
  initial begin
    snp.job_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (snp.job_valid && snp.job_ready) begin
        job_t j;
        j = job_queue.pop_front();
        expect_flits(j);
        accept_cycle[j.idx] = cycle;
      end
      #1;
      snp.job_valid = rst_n && job_queue.size() != 0;
      if (job_queue.size() != 0) begin
        snp.job_idx        = IDX_W'(job_queue[0].idx);
        snp.job_opcode     = job_queue[0].opcode;
        snp.job_targets    = job_queue[0].targets;
        snp.job_line       = job_queue[0].line;
        snp.job_fwd_nid    = NODEID_W'(job_queue[0].fwd_nid);
        snp.job_fwd_txn_id = TXNID_W'(job_queue[0].fwd_txn_id);
        snp.job_ret_to_src = 1'b0;
        snp.job_dngtsd     = 1'b0;
        snp.job_qos        = QOS_W'(job_queue[0].qos);
      end
    end
  end

  task automatic start_job(input job_t j);
    if (job_live.exists(j.idx) && job_live[j.idx]) fail($sformatf("index %0d reused", j.idx));
    job_live[j.idx]      = 1'b1;
    expect_sum[j.idx]    = '{default: '0, resp_err: RESP_ERR_OK};
    expect_count[j.idx]  = $countones(j.targets);
    delivered[j.idx]     = 0;
    last_delivery[j.idx] = cycle;
    jobs_total++;
    job_queue.push_back(j);
  endtask

  // ===========================================================================
  // TXSNP sink and multicast check
  // ===========================================================================
  // Flits must follow the job order, lowest target first.
  snp_flit_t expect_snp[$];

  initial begin
    txsnp.ready = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      txsnp.ready = $urandom_range(99) < txsnp_ready_pct;
    end
  end

  task automatic expect_flits(input job_t j);
    for (int rnf = 0; rnf < NUM_RNF; rnf++) begin
      if (j.targets[rnf]) begin
        snp_flit_t f;
        f            = '0;
        f.qos        = QOS_W'(j.qos);
        f.tgt_id     = NODEID_W'(rnf);
        f.src_id     = HOME_ID;
        f.txn_id     = TXNID_W'(j.idx);
        f.fwd_nid    = NODEID_W'(j.fwd_nid);
        f.fwd_txn_id = TXNID_W'(j.fwd_txn_id);
        f.opcode     = j.opcode;
        f.addr       = {j.line, LINE_OFFSET_W'(0)};
        expect_snp.push_back(f);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && txsnp.valid && txsnp.ready) begin
      snp_flit_t f;
      f = txsnp.flit;
      snp_flits++;
      snp_log.push_back(f);
      snp_cycle.push_back(cycle);
      #2;
      if (expect_snp.size() == 0) begin
        fail($sformatf("SNP flit to %0d txn %0d without a job", f.tgt_id, f.txn_id));
      end else begin
        if (f !== expect_snp[0]) begin
          fail($sformatf(
               "SNP flit tgt %0d txn %0d op %0h, expected tgt %0d txn %0d op %0h",
               f.tgt_id,
               f.txn_id,
               f.opcode,
               expect_snp[0].tgt_id,
               expect_snp[0].txn_id,
               expect_snp[0].opcode
               ));
        end
        void'(expect_snp.pop_front());
      end
      if (auto_respond) respond(f);
    end
  end

  // ===========================================================================
  // Responder model
  // ===========================================================================
  function automatic logic [RESP_W-1:0] pick_state(input kind_e kind);
    logic [RESP_W-1:0] states[$];
    case (kind)
      R_SNP_RESP:       states = '{RESP_I, RESP_SC, RESP_UC, RESP_SD};
      R_SNP_RESP_FWDED: states = '{RESP_I, RESP_SC, RESP_SD};
      R_DATA:           states = '{RESP_SD, RESP_UD, RESP_I_PD, RESP_SC_PD, RESP_UC_PD};
      R_DATA_PTL:       states = '{RESP_I_PD};
      default:          states = '{RESP_I, RESP_I_PD, RESP_SC};
    endcase
    return states[$urandom_range(states.size()-1)];
  endfunction

  // Random channel for an RSP flit, skewed by rsp1_pct, sometimes left to
  // the driver
  function automatic int pick_channel();
    int pick;
    pick = $urandom_range(99);
    if (pick < 20) return ANY_CHANNEL;
    return ($urandom_range(99) < rsp1_pct) ? 1 : 0;
  endfunction

  // Adds one answer to the model summary and schedules its flits. A data
  // answer goes as two flits, in either half order, gap cycles apart.
  task automatic schedule(input int target, input int idx, input kind_e kind,
                          input logic [RESP_W-1:0] state, input logic [RESP_W-1:0] fwd_state,
                          input resp_err_e resp_err, input int delay, input int gap,
                          input int channel = ANY_CHANNEL);
    summary_t s;
    s = expect_sum[idx];
    if (state[1:0] != 2'b00) s.holders[target] = 1'b1;
    if (state[1:0] == RESP_SD[1:0] || state[1:0] == RESP_UC[1:0]) begin
      s.owner_valid = 1'b1;
      s.owner       = target;
    end
    if (kind inside {R_DATA, R_DATA_FWDED}) s.data = 1'b1;
    if (kind == R_DATA_PTL) s.ptl = 1'b1;
    if (kind inside {R_DATA, R_DATA_PTL, R_DATA_FWDED} && state[RESP_PD_BIT]) s.dirty = 1'b1;
    if (kind inside {R_SNP_RESP_FWDED, R_DATA_FWDED}) begin
      s.fwded     = 1'b1;
      s.fwd_state = fwd_state;
    end
    if (resp_err > s.resp_err) s.resp_err = resp_err;
    expect_sum[idx] = s;

    if (kind inside {R_SNP_RESP, R_SNP_RESP_FWDED}) begin
      rsp_flit_t r;
      r           = '0;
      r.tgt_id    = HOME_ID;
      r.src_id    = NODEID_W'(target);
      r.txn_id    = TXNID_W'(idx);
      r.opcode    = (kind == R_SNP_RESP) ? RSP_SNP_RESP : RSP_SNP_RESP_FWDED;
      r.resp      = state;
      r.fwd_state = fwd_state;
      r.resp_err  = resp_err;
      rsp_sched.push_back('{cycle + delay, channel, 1'b0, r});
    end else begin
      dat_flit_t d;
      bit        high_first;
      d = '0;
      d.tgt_id = HOME_ID;
      d.src_id = NODEID_W'(target);
      d.txn_id = TXNID_W'(idx);
      d.opcode    = (kind == R_DATA) ? DAT_SNP_RESP_DATA
                  : (kind == R_DATA_PTL) ? DAT_SNP_RESP_DATA_PTL : DAT_SNP_RESP_DATA_FWDED;
      d.resp = state;
      d.fwd_state = fwd_state;
      d.resp_err = resp_err;
      high_first = $urandom_range(3) == 0;
      d.data_id = high_first ? DATA_ID_HIGH : DATA_ID_LOW;
      d.data = {8{$urandom()}};
      dat_sched.push_back('{cycle + delay, 1'b0, 1'b0, d});
      d.data_id = high_first ? DATA_ID_LOW : DATA_ID_HIGH;
      dat_sched.push_back('{cycle + delay + gap, 1'b0, 1'b1, d});
    end
  endtask

  task automatic respond(input snp_flit_t f);
    logic      [RESP_W-1:0] state;
    kind_e                  kind;
    resp_err_e              resp_err;
    int                     pick;
    pick = $urandom_range(99);
    if (f.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD}) begin
      kind = pick < 50 ? R_SNP_RESP_FWDED : pick < 70 ? R_DATA_FWDED
           : pick < 85 ? R_SNP_RESP : R_DATA_PTL;
    end else begin
      kind = pick < 55 ? R_SNP_RESP : pick < 85 ? R_DATA : R_DATA_PTL;
    end
    pick     = $urandom_range(99);
    resp_err = pick < 90 ? RESP_ERR_OK : pick < 95 ? RESP_ERR_DERR : RESP_ERR_NDERR;

    // At most one responder keeps ownership of a line
    state    = pick_state(kind);
    if (expect_sum[int'(f.txn_id)].owner_valid && state[1:0] inside {RESP_SD[1:0], RESP_UC[1:0]}) begin
      state = (kind inside {R_DATA, R_DATA_PTL}) ? RESP_I_PD : RESP_I;
    end
    schedule(int'(f.tgt_id), int'(f.txn_id), kind, state,
             kind == R_SNP_RESP_FWDED || kind == R_DATA_FWDED
                 ? (f.opcode == SNP_SHARED_FWD ? RESP_SC : RESP_UD_PD) : RESP_I,
             resp_err, $urandom_range(delay_max, 2), $urandom_range(8, 1), pick_channel());
  endtask

  // ===========================================================================
  // Stray flits
  // ===========================================================================
  task automatic stray_rsp(input int src, input int txn, input int channel = 0,
                           input int delay = 0);
    rsp_flit_t r;
    r        = '0;
    r.tgt_id = HOME_ID;
    r.src_id = NODEID_W'(src);
    r.txn_id = TXNID_W'(txn);
    r.opcode = ($urandom_range(1) != 0) ? RSP_SNP_RESP : RSP_SNP_RESP_FWDED;
    r.resp   = RESP_SC;
    rsp_sched.push_back('{cycle + delay, channel, 1'b1, r});
  endtask

  task automatic stray_dat(input int src, input int txn, input int delay = 0);
    dat_flit_t d;
    d        = '0;
    d.tgt_id = HOME_ID;
    d.src_id = NODEID_W'(src);
    d.txn_id = TXNID_W'(txn);
    d.opcode = DAT_SNP_RESP_DATA;
    d.resp   = RESP_SD;
    dat_sched.push_back('{cycle + delay, 1'b1, 1'b0, d});
  endtask

  // A TxnID that names no waiting context at this moment: past the entries,
  // past the index width, or an index with no job
  function automatic int idle_txn();
    int pick;
    int idx;
    pick = $urandom_range(2);
    if (pick == 0 && ENTRIES < (1 << IDX_W)) return $urandom_range((1 << IDX_W) - 1, ENTRIES);
    if (pick == 1) return $urandom_range(4095, 1 << IDX_W);
    repeat (20) begin
      idx = $urandom_range(ENTRIES - 1);
      if (!job_live.exists(idx) || !job_live[idx]) return idx;
    end
    return 4095;
  endfunction

  // ===========================================================================
  // RXRSP0, RXRSP1 and RXDAT drivers
  // ===========================================================================
  function automatic int due_rsp(input int channel, input int skip);
    foreach (rsp_sched[i]) begin
      if (i != skip && rsp_sched[i].due <= cycle
          && (rsp_sched[i].channel == channel || rsp_sched[i].channel == ANY_CHANNEL)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic rsp_flit_t noise_rsp();
    rsp_flit_t r;
    r        = '0;
    r.opcode = RSP_COMP_ACK;
    r.src_id = NODEID_W'($urandom_range(NUM_RNF - 1));
    r.txn_id = TXNID_W'($urandom_range(4095));
    return r;
  endfunction

  // Counts the stray flits of one channel into this cycle's error group
  task automatic note_stray(inout err_group_t group, input bit stray,
                            input logic [NODEID_W-1:0] src_id);
    if (!stray) return;
    if (group.count == 0) group.src_id = src_id;
    group.count++;
  endtask

  initial begin
    rxrsp0.valid = 1'b0;
    rxrsp0.flit  = '0;
    rxrsp1.valid = 1'b0;
    rxrsp1.flit  = '0;
    rxdat.valid  = 1'b0;
    rxdat.flit   = '0;
    forever begin
      int         pick0;
      int         pick1;
      int         pickd;
      err_group_t group;
      rsp_item_t  item0;
      rsp_item_t  item1;
      dat_item_t  itemd;
      @(posedge clk);
      #1;
      rxrsp0.valid = 1'b0;
      rxrsp1.valid = 1'b0;
      rxdat.valid  = 1'b0;
      group        = '{cycle: cycle, count: 0, src_id: '0};
      pick0        = due_rsp(0, -1);
      pick1        = due_rsp(1, pick0);
      pickd        = -1;
      foreach (dat_sched[i]) begin
        if (dat_sched[i].due <= cycle) begin
          pickd = i;
          break;
        end
      end
      if (pick0 >= 0) item0 = rsp_sched[pick0];
      if (pick1 >= 0) item1 = rsp_sched[pick1];
      if (pickd >= 0) itemd = dat_sched[pickd];
      if (pick0 > pick1) begin
        if (pick0 >= 0) rsp_sched.delete(pick0);
        if (pick1 >= 0) rsp_sched.delete(pick1);
      end else begin
        if (pick1 >= 0) rsp_sched.delete(pick1);
        if (pick0 >= 0) rsp_sched.delete(pick0);
      end
      if (pickd >= 0) dat_sched.delete(pickd);

      if (pick0 >= 0 && rst_n) begin
        rxrsp0.valid = 1'b1;
        rxrsp0.flit  = item0.flit;
        note_stray(group, item0.stray, item0.flit.src_id);
        if (!item0.stray) count_delivery(int'(item0.flit.txn_id), 1'b1);
        channel_flits[0]++;
      end else if ($urandom_range(99) < noise_pct) begin
        rxrsp0.valid = rst_n;
        rxrsp0.flit  = noise_rsp();
      end
      if (pick1 >= 0 && rst_n) begin
        rxrsp1.valid = 1'b1;
        rxrsp1.flit  = item1.flit;
        note_stray(group, item1.stray, item1.flit.src_id);
        if (!item1.stray) count_delivery(int'(item1.flit.txn_id), 1'b1);
        channel_flits[1]++;
      end else if ($urandom_range(99) < noise_pct) begin
        rxrsp1.valid = rst_n;
        rxrsp1.flit  = noise_rsp();
      end
      if (pickd >= 0 && rst_n) begin
        rxdat.valid = 1'b1;
        rxdat.flit  = itemd.flit;
        note_stray(group, itemd.stray, itemd.flit.src_id);
        if (!itemd.stray) count_delivery(int'(itemd.flit.txn_id), itemd.completes);
        channel_flits[2]++;
      end else if ($urandom_range(99) < noise_pct) begin
        rxdat.valid = rst_n;
        rxdat.flit = '0;
        rxdat.flit.opcode = ($urandom_range(1) != 0) ? DAT_NON_COPY_BACK_WR_DATA :
            DAT_COPY_BACK_WR_DATA;
        rxdat.flit.txn_id = TXNID_W'($urandom_range(4095));
      end

      if (rxrsp0.valid && rxrsp1.valid && rxdat.valid
          && rxrsp0.flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}
          && rxrsp1.flit.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}
          && rxdat.flit.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL, DAT_SNP_RESP_DATA_FWDED}
          && rxrsp0.flit.txn_id == rxrsp1.flit.txn_id && rxrsp0.flit.txn_id == rxdat.flit.txn_id) begin
        aligned_three++;
      end
      if (group.count != 0) begin
        err_groups.push_back(group);
        err_expected += group.count;
      end
    end
  end

  // Responses to indices the model tracks complete a job's count
  task automatic count_delivery(input int idx, input bit completes);
    if (!completes || !job_live.exists(idx) || !job_live[idx]) return;
    delivered[idx]++;
    last_delivery[idx] = cycle;
  endtask

  // ===========================================================================
  // Summary and error monitors
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && snp.done_valid) begin
      int       idx;
      summary_t e;
      idx = int'(snp.done_idx);
      done_total++;
      if (!job_live.exists(idx) || !job_live[idx]) begin
        fail($sformatf("summary for index %0d with no job", idx));
      end else begin
        e = expect_sum[idx];
        if (delivered[idx] != expect_count[idx]) begin
          fail($sformatf(
               "index %0d finished after %0d of %0d responses",
               idx,
               delivered[idx],
               expect_count[idx]
               ));
        end
        if (cycle - last_delivery[idx] > DONE_LAG) begin
          fail($sformatf(
               "index %0d summary %0d cycles after its last response",
               idx,
               cycle - last_delivery[idx]
               ));
        end
        if (snp.done_holders !== e.holders || snp.done_owner_valid !== e.owner_valid
            || (e.owner_valid && snp.done_owner !== RNF_W'(e.owner))
            || snp.done_data !== e.data || snp.done_dirty !== e.dirty
            || snp.done_ptl !== e.ptl || snp.done_fwded !== e.fwded
            || (e.fwded && snp.done_fwd_state !== e.fwd_state)
            || snp.done_resp_err !== e.resp_err) begin
          fail($sformatf(
               {
                 "index %0d summary holders %h owner %0b/%0d data %0b dirty %0b ",
                 "ptl %0b fwded %0b/%0d err %0d, expected %h %0b/%0d %0b %0b %0b ",
                 "%0b/%0d %0d"
               },
               idx,
               snp.done_holders,
               snp.done_owner_valid,
               snp.done_owner,
               snp.done_data,
               snp.done_dirty,
               snp.done_ptl,
               snp.done_fwded,
               snp.done_fwd_state,
               snp.done_resp_err,
               e.holders,
               e.owner_valid,
               e.owner,
               e.data,
               e.dirty,
               e.ptl,
               e.fwded,
               e.fwd_state,
               e.resp_err
               ));
        end
        job_live[idx]  = 1'b0;
        done_seen[idx] = cycle;
      end
    end

    // Every event of a cycle in one report, none later than ERR_LAG
    if (rst_n && err.valid) begin
      err_events += int'(err.count);
      if (err.err_type !== ERR_UNKNOWN_DBID) fail($sformatf("logged %s", err.err_type.name()));
      if (err.type_mask !== UNKNOWN_BIT) fail($sformatf("type mask %h", err.type_mask));
      if (err_groups.size() == 0) begin
        fail($sformatf("unexpected %0d errors from node %0d", err.count, err.src_id));
      end else begin
        err_group_t g;
        g = err_groups.pop_front();
        if (int'(err.count) != g.count || err.src_id !== g.src_id) begin
          fail($sformatf(
               "%0d errors from node %0d, expected %0d from node %0d (driven in cycle %0d)",
               err.count,
               err.src_id,
               g.count,
               g.src_id,
               g.cycle
               ));
        end
      end
    end else if (rst_n && (err.count !== '0 || err.type_mask !== '0)) begin
      fail($sformatf("error count %0d and mask %h without valid", err.count, err.type_mask));
    end
    if (rst_n && err_groups.size() != 0 && cycle - err_groups[0].cycle > ERR_LAG) begin
      fail($sformatf(
           "%0d errors driven in cycle %0d not reported", err_groups[0].count, err_groups[0].cycle
           ));
      void'(err_groups.pop_front());
    end
  end

  task automatic wait_idle(input int limit = 5000);
    int waited = 0;
    while (waited < limit && (job_queue.size() != 0 || rsp_sched.size() != 0
                              || dat_sched.size() != 0 || done_total != jobs_total)) begin
      @(posedge clk);
      waited++;
    end
    repeat (10) @(posedge clk);
    if (done_total != jobs_total)
      fail($sformatf("%0d jobs, %0d summaries", jobs_total, done_total));
    if (err_groups.size() != 0) fail($sformatf("%0d error reports missing", err_groups.size()));
  endtask

  function automatic job_t make_job(input int idx, input snp_opcode_e op,
                                    input logic [NUM_RNF-1:0] targets);
    job_t j;
    j.idx        = idx;
    j.opcode     = op;
    j.targets    = targets;
    j.line       = {$urandom(), $urandom()};
    j.fwd_nid    = $urandom_range(NUM_RNF - 1);
    j.fwd_txn_id = $urandom_range(4095);
    j.qos        = $urandom_range(15);
    return j;
  endfunction

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  task automatic test_multicast();
    logic [NUM_RNF-1:0] targets;
    int first;

    // Four targets from an idle engine, first flit in the accept cycle
    targets = '0;
    targets[0] = 1'b1;
    targets[NUM_RNF/8] = 1'b1;
    targets[NUM_RNF/4+1] = 1'b1;
    targets[NUM_RNF-1] = 1'b1;
    snp_log.delete();
    snp_cycle.delete();
    start_job(make_job(3, SNP_SHARED, targets));
    wait_idle();
    if (snp_log.size() != 4) fail($sformatf("%0d flits for four targets", snp_log.size()));
    if (snp_cycle[0] != accept_cycle[3]) fail("first SNP flit not in the accept cycle");
    if (snp_cycle[3] - snp_cycle[0] != 3) fail("four targets did not go in four cycles");

    // Every target, then three jobs back to back with no gap
    snp_log.delete();
    snp_cycle.delete();
    start_job(make_job(ENTRIES - 1, SNP_CLEAN_INVALID, '1));
    start_job(make_job(0, SNP_UNIQUE, NUM_RNF'(6)));
    start_job(make_job(1, SNP_MAKE_INVALID, NUM_RNF'(1) << (NUM_RNF - 1)));
    start_job(make_job(2, SNP_ONCE, NUM_RNF'(9)));
    wait_idle();
    first = snp_cycle[0];
    foreach (snp_cycle[i]) begin
      if (snp_cycle[i] != first + i)
        fail($sformatf("flit %0d in cycle %0d, not %0d", i, snp_cycle[i], first + i));
    end
    if (snp_log.size() != NUM_RNF + 5)
      fail($sformatf("%0d flits, expected %0d", snp_log.size(), NUM_RNF + 5));

    // No targets: summary at once
    start_job(make_job(4, SNP_SHARED, '0));
    wait_idle();
  endtask

  task automatic test_ordering();
    logic [NUM_RNF-1:0] targets;
    auto_respond = 1'b0;

    // Reverse order, data flits of two responders interleaved
    targets = NUM_RNF'(4'b1110);
    start_job(make_job(5, SNP_UNIQUE, targets));
    repeat (6) @(posedge clk);
    schedule(3, 5, R_SNP_RESP, RESP_I, RESP_I, RESP_ERR_OK, 1, 0, 1);
    schedule(1, 5, R_DATA, RESP_SD, RESP_I, RESP_ERR_OK, 2, 3);
    schedule(2, 5, R_DATA_PTL, RESP_I_PD, RESP_I, RESP_ERR_DERR, 3, 1);
    wait_idle();

    // RSP and the closing data flit of one job in the same cycle
    start_job(make_job(6, SNP_CLEAN_SHARED, NUM_RNF'(3)));
    repeat (4) @(posedge clk);
    schedule(0, 6, R_DATA, RESP_UC_PD, RESP_I, RESP_ERR_OK, 2, 2);
    schedule(1, 6, R_SNP_RESP, RESP_SC, RESP_I, RESP_ERR_NDERR, 4, 0, 1);
    wait_idle();

    // Forwarding snoops
    start_job(make_job(7, SNP_SHARED_FWD, NUM_RNF'(1) << 4));
    start_job(make_job(8, SNP_UNIQUE_FWD, NUM_RNF'(1) << 5));
    repeat (6) @(posedge clk);
    schedule(4, 7, R_SNP_RESP_FWDED, RESP_SD, RESP_SC, RESP_ERR_OK, 1, 0, 1);
    schedule(5, 8, R_DATA_FWDED, RESP_I_PD, RESP_UD_PD, RESP_ERR_OK, 1, 1);
    wait_idle();

    // Both RSP channels close one job each in the same cycle
    start_job(make_job(9, SNP_SHARED, NUM_RNF'(1)));
    start_job(make_job(10, SNP_SHARED, NUM_RNF'(2)));
    repeat (6) @(posedge clk);
    schedule(0, 9, R_SNP_RESP, RESP_SC, RESP_I, RESP_ERR_OK, 3, 0, 0);
    schedule(1, 10, R_SNP_RESP, RESP_SD, RESP_I, RESP_ERR_OK, 3, 0, 1);
    wait_idle();
    auto_respond = 1'b1;
  endtask

  // One context gets a SnpResp on each RSP channel and the second flit of a
  // SnpRespData in the same cycle, the last three of its responses
  task automatic aligned_three_updates(input int idx, input snp_opcode_e op,
                                       input logic [RESP_W-1:0] data_state,
                                       input logic [RESP_W-1:0] rsp_state);
    int aligned_before;
    int done_before;
    aligned_before = aligned_three;
    done_before    = done_total;
    start_job(make_job(idx, op, NUM_RNF'(4'b1110)));
    repeat (6) @(posedge clk);
    schedule(1, idx, R_DATA, data_state, RESP_I, RESP_ERR_OK, 2, 3);
    schedule(2, idx, R_SNP_RESP, rsp_state, RESP_I, RESP_ERR_OK, 5, 0, 0);
    schedule(3, idx, R_SNP_RESP, rsp_state, RESP_I, RESP_ERR_OK, 5, 0, 1);
    wait_idle();
    if (aligned_three != aligned_before + 1) fail("the three updates were not driven together");
    if (done_total != done_before + 1)
      fail($sformatf("index %0d reported %0d times", idx, done_total - done_before));
  endtask

  task automatic test_aligned();
    int done_before;
    auto_respond = 1'b0;

    // Back-invalidation of a line held by RN-F 1 in SD and RN-Fs 2 and 3 in SC
    aligned_three_updates(17, SNP_CLEAN_INVALID, RESP_I_PD, RESP_I);

    // The same alignment where every holder keeps the line
    aligned_three_updates(18, SNP_SHARED, RESP_SD, RESP_SC);
    aligned_three_updates(2, SNP_CLEAN_SHARED, RESP_SC_PD, RESP_SC);

    // Three contexts closed on three channels in one cycle
    done_before = done_total;
    start_job(make_job(11, SNP_SHARED, NUM_RNF'(1) << 1));
    start_job(make_job(12, SNP_CLEAN_INVALID, NUM_RNF'(1) << 2));
    start_job(make_job(13, SNP_UNIQUE, NUM_RNF'(1) << 3));
    repeat (8) @(posedge clk);
    schedule(1, 11, R_SNP_RESP, RESP_SC, RESP_I, RESP_ERR_OK, 4, 0, 0);
    schedule(2, 12, R_SNP_RESP, RESP_I, RESP_I, RESP_ERR_DERR, 4, 0, 1);
    schedule(3, 13, R_DATA, RESP_I_PD, RESP_I, RESP_ERR_OK, 2, 2);
    wait_idle();
    if (done_total != done_before + 3) fail("three contexts in one cycle did not all finish");

    // A second response beyond the count in the same cycle is the one
    // logged, in channel order RXRSP0, RXRSP1, RXDAT
    start_job(make_job(14, SNP_SHARED, NUM_RNF'(1) << 4));
    repeat (6) @(posedge clk);
    schedule(4, 14, R_SNP_RESP, RESP_SC, RESP_I, RESP_ERR_OK, 3, 0, 0);
    stray_rsp(5, 14, 1, 3);
    wait_idle();

    start_job(make_job(15, SNP_SHARED, NUM_RNF'(1) << 4));
    repeat (6) @(posedge clk);
    schedule(4, 15, R_SNP_RESP, RESP_SD, RESP_I, RESP_ERR_OK, 3, 0, 1);
    stray_dat(6, 15, 3);
    wait_idle();
    auto_respond = 1'b1;
  endtask

  task automatic test_unknown();
    int events_before;
    events_before = err_events;
    auto_respond  = 1'b0;

    // Idle index, index past the entries, TxnID past the index width
    stray_rsp(3, 11, 0);
    repeat (3) @(posedge clk);
    stray_rsp(4, ENTRIES, 1);
    repeat (3) @(posedge clk);
    stray_rsp(5, 1 << IDX_W, 0);
    repeat (3) @(posedge clk);
    stray_dat(6, 12);
    repeat (3) @(posedge clk);
    wait_idle();

    // Three in one cycle, and two beside a response that is taken
    stray_rsp(8, 14, 0);
    stray_rsp(9, ENTRIES, 1);
    stray_dat(7, 1 << IDX_W);
    wait_idle();
    start_job(make_job(16, SNP_SHARED, NUM_RNF'(2)));
    repeat (6) @(posedge clk);
    schedule(1, 16, R_SNP_RESP, RESP_SC, RESP_I, RESP_ERR_OK, 2, 0, 0);
    stray_rsp(2, 4095, 1, 2);
    stray_dat(3, 13, 2);
    wait_idle();

    // Three in each of several cycles in a row
    for (int i = 0; i < 4; i++) begin
      stray_rsp(i, idle_txn(), 0, i);
      stray_rsp(i + 1, idle_txn(), 1, i);
      stray_dat(i + 2, idle_txn(), i);
    end
    wait_idle();

    // A response after the summary of its job
    auto_respond = 1'b1;
    start_job(make_job(15, SNP_SHARED, NUM_RNF'(2)));
    wait_idle();
    stray_rsp(1, 15, 1);
    wait_idle();

    // CompAck and write data are not snoop responses
    noise_pct = 100;
    repeat (50) @(posedge clk);
    noise_pct = 0;
    wait_idle();
    if (err_events - events_before != 22)
      fail($sformatf("%0d errors counted, expected 22", err_events - events_before));
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  task automatic test_random(input int jobs);
    int free_idx[$];
    int started = 0;
    int skews[$];
    snp_opcode_e ops[$];

    ops = '{
        SNP_SHARED,
        SNP_CLEAN,
        SNP_ONCE,
        SNP_UNIQUE,
        SNP_CLEAN_SHARED,
        SNP_CLEAN_INVALID,
        SNP_MAKE_INVALID,
        SNP_SHARED_FWD,
        SNP_UNIQUE_FWD
    };
    skews = '{0, 10, 50, 90, 100};
    for (int i = 0; i < ENTRIES; i++) free_idx.push_back(i);
    free_idx.shuffle();
    txsnp_ready_pct = 70;
    noise_pct       = 30;
    stray_pct       = 2;
    rsp1_pct        = skews[$urandom_range(skews.size()-1)];

    while (started < jobs) begin
      @(posedge clk);
      #2;
      // Short delays in alternate stretches, so answers pile up in one cycle
      delay_max = ((started / 200) % 2 == 0) ? 40 : 4;
      // Indices return to the pool once their summary has been seen
      foreach (job_live[idx]) begin
        if (!job_live[idx] && !(idx inside {free_idx})) free_idx.push_back(idx);
      end
      if (free_idx.size() != 0 && job_queue.size() < 4 && $urandom_range(2) == 0) begin
        job_t j;
        logic [NUM_RNF-1:0] targets;
        snp_opcode_e op;
        int pick;
        op = ops[$urandom_range(ops.size()-1)];
        targets = '0;
        pick = $urandom_range(99);
        if (op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD} || pick < 40) begin
          targets[$urandom_range(NUM_RNF-1)] = 1'b1;
        end else if (pick < 90) begin
          repeat ($urandom_range(6, 2)) targets[$urandom_range(NUM_RNF-1)] = 1'b1;
        end else begin
          for (int rnf = 0; rnf < NUM_RNF; rnf++) targets[rnf] = $urandom_range(1);
        end
        j = make_job(free_idx.pop_front(), op, targets);
        start_job(j);
        started++;
      end

      // Strays name TxnIDs that no job can take, whenever they are driven
      if ($urandom_range(99) < stray_pct) begin
        int txn;
        txn = $urandom_range(1) ? $urandom_range(4095, 1 << IDX_W) : (ENTRIES < (1 << IDX_W)) ?
            $urandom_range((1 << IDX_W) - 1, ENTRIES) : 4095;
        case ($urandom_range(
            2
        ))
          0: stray_rsp($urandom_range(NUM_RNF - 1), txn, pick_channel(), $urandom_range(4));
          1: stray_rsp($urandom_range(NUM_RNF - 1), txn, pick_channel(), $urandom_range(4));
          default: stray_dat($urandom_range(NUM_RNF - 1), txn, $urandom_range(4));
        endcase
      end
    end
    noise_pct = 0;
    stray_pct = 0;
    wait_idle(20000);
    if (err_events != err_expected)
      fail($sformatf("%0d errors counted, %0d driven", err_events, err_expected));
    $display("random: %0d jobs, %0d SNP flits, %0d summaries, RSP0/RSP1/DAT flits %0d/%0d/%0d",
             jobs_total, snp_flits, done_total, channel_flits[0], channel_flits[1],
             channel_flits[2]);
    $display("random: RXRSP1 share %0d%%, %0d cycles with three updates to one context, %0d errors",
             rsp1_pct, aligned_three, err_events);
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // Everything in flight is lost, and a job presented in the first cycle out
  // of reset must go straight to TXSNP.
  task automatic reset_and_restart();
    job_t j;
    int   release_cycle;
    rst_n = 1'b0;
    job_queue.delete();
    rsp_sched.delete();
    dat_sched.delete();
    expect_snp.delete();
    err_groups.delete();
    job_live.delete();
    done_total   = 0;
    jobs_total   = 0;
    noise_pct    = 0;
    stray_pct    = 0;
    err_events   = 0;
    err_expected = 0;
    snp_cycle.delete();
    repeat (3) @(posedge clk);
    #1;
    txsnp_ready_pct = 100;
    j = make_job(ENTRIES - 2, SNP_UNIQUE, NUM_RNF'(3));
    start_job(j);
    rst_n              = 1'b1;
    release_cycle      = cycle;
    snp.job_valid      = 1'b1;
    snp.job_idx        = IDX_W'(j.idx);
    snp.job_opcode     = j.opcode;
    snp.job_targets    = j.targets;
    snp.job_line       = j.line;
    snp.job_fwd_nid    = NODEID_W'(j.fwd_nid);
    snp.job_fwd_txn_id = TXNID_W'(j.fwd_txn_id);
    snp.job_qos        = QOS_W'(j.qos);
    wait_idle();
    if (snp_cycle.size() != 2 || snp_cycle[0] != release_cycle) begin
      fail("job in the first cycle after reset did not snoop at once");
    end
    test_multicast();
    test_aligned();
    test_random(500);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "directed";
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    case (test)
      "directed": begin
        test_multicast();
        test_ordering();
        test_aligned();
        test_unknown();
      end
      "aligned": test_aligned();
      "unknown": test_unknown();
      "random": test_random(3000);
      "reset": begin
        fork
          test_random(3000);
        join_none
        repeat (1500) @(posedge clk);
        disable fork;
        reset_and_restart();
      end
      default:  fail({"unknown test ", test});
    endcase

    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
