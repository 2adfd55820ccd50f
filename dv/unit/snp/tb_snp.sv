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
  localparam logic [NODEID_W-1:0] HOME_ID = 7'd101;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  bh_snp_if #(
      .NUM_RNF(NUM_RNF),
      .IDX_W  (IDX_W)
  ) snp ();
  bh_snp_chan_if txsnp ();
  bh_rsp_chan_if rxrsp ();
  bh_rsp_chan_if rxrsp1 ();
  assign rxrsp1.valid = 1'b0;
  assign rxrsp1.ready = 1'b1;
  assign rxrsp1.flit  = '0;
  bh_dat_chan_if rxdat ();
  bh_err_if err ();

  assign rxrsp.ready = 1'b1;
  assign rxdat.ready = 1'b1;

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
      .rxrsp0 (rxrsp.mon),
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

  typedef struct {
    int        due;
    rsp_flit_t flit;
  } rsp_item_t;

  typedef struct {
    int        due;
    dat_flit_t flit;
  } dat_item_t;

  // Response kinds the responder model picks from
  typedef enum {
    R_SNP_RESP,
    R_SNP_RESP_FWDED,
    R_DATA,
    R_DATA_PTL,
    R_DATA_FWDED
  } kind_e;

  int                       cycle = 0;
  int                       errors = 0;
  job_t                     job_queue             [$];
  rsp_item_t                rsp_sched             [$];
  dat_item_t                dat_sched             [$];
  summary_t                 expect_sum            [int];
  int                       expect_count          [int];
  int                       delivered             [int];
  int                       last_delivery         [int];
  bit                       job_live              [int];
  int                       done_total = 0;
  int                       jobs_total = 0;
  int                       snp_flits = 0;
  int                       err_seen = 0;
  int                       err_expected = 0;
  logic      [NODEID_W-1:0] err_src               [$];
  int                       txsnp_ready_pct = 100;
  int                       noise_pct = 0;
  int                       delay_max = 20;
  bit                       auto_respond = 1'b1;
  snp_flit_t                snp_log               [$];
  int                       snp_cycle             [$];
  int                       accept_cycle          [int];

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

  task automatic schedule(input int target, input int idx, input kind_e kind,
                          input logic [RESP_W-1:0] state, input logic [RESP_W-1:0] fwd_state,
                          input resp_err_e resp_err, input int delay, input int gap);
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
      rsp_sched.push_back('{cycle + delay, r});
    end else begin
      dat_flit_t d;
      d = '0;
      d.tgt_id = HOME_ID;
      d.src_id = NODEID_W'(target);
      d.txn_id = TXNID_W'(idx);
      d.opcode    = (kind == R_DATA) ? DAT_SNP_RESP_DATA
                  : (kind == R_DATA_PTL) ? DAT_SNP_RESP_DATA_PTL : DAT_SNP_RESP_DATA_FWDED;
      d.resp = state;
      d.fwd_state = fwd_state;
      d.resp_err = resp_err;
      d.data_id = DATA_ID_LOW;
      d.data = {8{$urandom()}};
      dat_sched.push_back('{cycle + delay, d});
      d.data_id = DATA_ID_HIGH;
      dat_sched.push_back('{cycle + delay + gap, d});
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
             resp_err, $urandom_range(delay_max, 2), $urandom_range(8, 1));
  endtask

  // ===========================================================================
  // RXRSP and RXDAT drivers
  // ===========================================================================
  initial begin
    rxrsp.valid = 1'b0;
    rxrsp.flit  = '0;
    rxdat.valid = 1'b0;
    rxdat.flit  = '0;
    forever begin
      @(posedge clk);
      #1;
      rxrsp.valid = 1'b0;
      rxdat.valid = 1'b0;
      foreach (rsp_sched[i]) begin
        if (rsp_sched[i].due <= cycle) begin
          rxrsp.valid = rst_n;
          rxrsp.flit  = rsp_sched[i].flit;
          rsp_sched.delete(i);
          count_delivery(int'(rxrsp.flit.txn_id), 1'b1);
          break;
        end
      end
      if (!rxrsp.valid && $urandom_range(99) < noise_pct) begin
        rxrsp.valid       = rst_n;
        rxrsp.flit        = '0;
        rxrsp.flit.opcode = RSP_COMP_ACK;
        rxrsp.flit.src_id = NODEID_W'($urandom_range(NUM_RNF - 1));
        rxrsp.flit.txn_id = TXNID_W'($urandom_range(4095));
      end
      foreach (dat_sched[i]) begin
        if (dat_sched[i].due <= cycle) begin
          rxdat.valid = rst_n;
          rxdat.flit  = dat_sched[i].flit;
          dat_sched.delete(i);
          count_delivery(int'(rxdat.flit.txn_id), rxdat.flit.data_id == DATA_ID_HIGH);
          break;
        end
      end
      if (!rxdat.valid && $urandom_range(99) < noise_pct) begin
        rxdat.valid = rst_n;
        rxdat.flit = '0;
        rxdat.flit.opcode = ($urandom_range(1) != 0) ? DAT_NON_COPY_BACK_WR_DATA :
            DAT_COPY_BACK_WR_DATA;
        rxdat.flit.txn_id = TXNID_W'($urandom_range(4095));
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
        job_live[idx] = 1'b0;
      end
    end
    if (rst_n && err.valid) begin
      err_seen++;
      if (err.err_type !== ERR_UNKNOWN_DBID) fail($sformatf("logged %s", err.err_type.name()));
      if (err_src.size() == 0) begin
        fail($sformatf("unexpected error from node %0d", err.src_id));
      end else if (err.src_id !== err_src[0]) begin
        fail($sformatf("error from node %0d, expected %0d", err.src_id, err_src[0]));
        void'(err_src.pop_front());
      end else begin
        void'(err_src.pop_front());
      end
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
    if (err_src.size() != 0) fail($sformatf("%0d expected errors missing", err_src.size()));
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
    schedule(3, 5, R_SNP_RESP, RESP_I, RESP_I, RESP_ERR_OK, 1, 0);
    schedule(1, 5, R_DATA, RESP_SD, RESP_I, RESP_ERR_OK, 2, 3);
    schedule(2, 5, R_DATA_PTL, RESP_I_PD, RESP_I, RESP_ERR_DERR, 3, 1);
    wait_idle();

    // RSP and the closing data flit of one job in the same cycle
    start_job(make_job(6, SNP_CLEAN_SHARED, NUM_RNF'(3)));
    repeat (4) @(posedge clk);
    schedule(0, 6, R_DATA, RESP_UC_PD, RESP_I, RESP_ERR_OK, 2, 2);
    schedule(1, 6, R_SNP_RESP, RESP_SC, RESP_I, RESP_ERR_NDERR, 4, 0);
    wait_idle();

    // Forwarding snoops
    start_job(make_job(7, SNP_SHARED_FWD, NUM_RNF'(1) << 4));
    start_job(make_job(8, SNP_UNIQUE_FWD, NUM_RNF'(1) << 5));
    repeat (6) @(posedge clk);
    schedule(4, 7, R_SNP_RESP_FWDED, RESP_SD, RESP_SC, RESP_ERR_OK, 1, 0);
    schedule(5, 8, R_DATA_FWDED, RESP_I_PD, RESP_UD_PD, RESP_ERR_OK, 1, 1);
    wait_idle();

    // Two jobs finishing in the same cycle on different channels
    start_job(make_job(9, SNP_SHARED, NUM_RNF'(1)));
    start_job(make_job(10, SNP_SHARED, NUM_RNF'(2)));
    repeat (6) @(posedge clk);
    schedule(0, 9, R_SNP_RESP, RESP_SC, RESP_I, RESP_ERR_OK, 3, 0);
    schedule(1, 10, R_DATA, RESP_SD, RESP_I, RESP_ERR_OK, 2, 1);
    wait_idle();
    auto_respond = 1'b1;
  endtask

  task automatic stray_rsp(input int src, input int txn);
    rsp_flit_t r;
    r        = '0;
    r.src_id = NODEID_W'(src);
    r.txn_id = TXNID_W'(txn);
    r.opcode = RSP_SNP_RESP;
    rsp_sched.push_back('{cycle, r});
    err_src.push_back(NODEID_W'(src));
  endtask

  task automatic stray_dat(input int src, input int txn);
    dat_flit_t d;
    d        = '0;
    d.src_id = NODEID_W'(src);
    d.txn_id = TXNID_W'(txn);
    d.opcode = DAT_SNP_RESP_DATA;
    dat_sched.push_back('{cycle, d});
    err_src.push_back(NODEID_W'(src));
  endtask

  task automatic test_unknown();
    // Idle index, index past the entries, TxnID past the index width
    stray_rsp(3, 11);
    repeat (3) @(posedge clk);
    stray_rsp(4, ENTRIES);
    repeat (3) @(posedge clk);
    stray_rsp(5, 1 << IDX_W);
    repeat (3) @(posedge clk);
    stray_dat(6, 12);
    repeat (3) @(posedge clk);
    wait_idle();

    // Both channels miss in one cycle
    stray_rsp(8, 14);
    stray_dat(7, 13);
    wait_idle();

    // A response beyond the job's count, after its summary
    start_job(make_job(15, SNP_SHARED, NUM_RNF'(2)));
    wait_idle();
    stray_rsp(1, 15);
    wait_idle();

    // CompAck and write data are not snoop responses
    noise_pct = 100;
    repeat (50) @(posedge clk);
    noise_pct = 0;
    wait_idle();
    if (err_seen != 7) fail($sformatf("%0d errors logged, expected 7", err_seen));
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  task automatic test_random(input int jobs);
    int free_idx[$];
    int started = 0;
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
    for (int i = 0; i < ENTRIES; i++) free_idx.push_back(i);
    free_idx.shuffle();
    txsnp_ready_pct = 70;
    noise_pct       = 30;
    delay_max       = 40;

    while (started < jobs) begin
      @(posedge clk);
      #2;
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
        if (op inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD} || pick < 50) begin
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
    end
    noise_pct = 0;
    wait_idle(20000);
    $display("random: %0d jobs, %0d SNP flits, %0d summaries", jobs_total, snp_flits, done_total);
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
    err_src.delete();
    job_live.delete();
    done_total = 0;
    jobs_total = 0;
    noise_pct  = 0;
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
        test_unknown();
      end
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
