// =============================================================================
// tb_fv_trk.sv : random neighbours for the tracker proof harness
// =============================================================================

module tb_fv_trk;
  import bh_pkg::*;

  parameter int NUM_RNF = 4;
  parameter int SF_SETS = 4;
  parameter int SF_WAYS = 2;
  parameter int TRACKERS = 8;
  parameter int BI_ENTRIES = 2;
  parameter int LINE_W = 3;
  // RXRSP1 off (0), on (1) or drawn at random (2)
  parameter int RXRSP1 = 2;

  localparam int ENTRIES = TRACKERS + BI_ENTRIES;
  localparam int IDX_W = $clog2(ENTRIES);
  localparam int WAY_W = $clog2(SF_WAYS);
  localparam int RNF_W = $clog2(NUM_RNF);
  localparam int SET_W = $clog2(SF_SETS);
  localparam int LINES = 2 ** LINE_W;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 100;

  // Two channel grants in a row per entry, then the retire pick
  localparam int DONE_MAX = 2 * ENTRIES + 4;

  logic clk = 1'b0;

  // The first edge comes late so that every harness register is initialized
  initial begin
    #20;
    forever #5 clk = ~clk;
  end

  logic                   alloc_valid = 1'b0;
  req_flit_t              alloc_req = '0;
  pool_e                  alloc_pool = POOL_SHARED;
  logic                   lk_ready = 1'b0;
  logic                   rs_hit = 1'b0;
  logic [      WAY_W-1:0] rs_hit_way = '0;
  logic [    NUM_RNF-1:0] rs_presence = '0;
  logic                   rs_owner_valid = 1'b0;
  logic [      RNF_W-1:0] rs_owner = '0;
  logic                   rs_dirty = 1'b0;
  logic                   rs_alloc_ok = 1'b0;
  logic [      WAY_W-1:0] rs_alloc_way = '0;
  logic                   rs_victim_valid = 1'b0;
  logic [     LINE_W-1:0] rs_victim_line = '0;
  logic [    NUM_RNF-1:0] rs_victim_presence = '0;
  logic                   rs_victim_owner_valid = 1'b0;
  logic [      RNF_W-1:0] rs_victim_owner = '0;
  logic                   rs_victim_dirty = 1'b0;
  logic                   up_ready = 1'b0;
  logic                   job_ready = 1'b0;
  logic                   done_valid = 1'b0;
  logic [      IDX_W-1:0] done_idx = '0;
  logic [    NUM_RNF-1:0] done_holders = '0;
  logic                   done_owner_valid = 1'b0;
  logic [      RNF_W-1:0] done_owner = '0;
  logic                   done_data = 1'b0;
  logic                   done_dirty = 1'b0;
  logic                   done_ptl = 1'b0;
  logic                   done_fwded = 1'b0;
  logic [     RESP_W-1:0] done_fwd_state = '0;
  resp_err_e              done_resp_err = RESP_ERR_OK;
  logic                   mem_ready = 1'b0;
  logic                   rd_done_valid = 1'b0;
  logic [      IDX_W-1:0] rd_done_idx = '0;
  resp_err_e              rd_done_resp_err = RESP_ERR_OK;
  logic                   receipt_valid = 1'b0;
  logic [      IDX_W-1:0] receipt_idx = '0;
  logic                   wr_comp_valid = 1'b0;
  logic [      IDX_W-1:0] wr_comp_idx = '0;
  resp_err_e              wr_comp_resp_err = RESP_ERR_OK;
  logic                   la_ready = 1'b0;
  logic                   la_second_ready = 1'b0;
  logic                   lines_spare = 1'b0;
  logic                   cd_ready = 1'b0;
  logic                   cd_done_valid = 1'b0;
  logic [      IDX_W-1:0] cd_done_idx = '0;
  logic                   at_ready = 1'b0;
  logic                   at_done_valid = 1'b0;
  logic [      IDX_W-1:0] at_done_idx = '0;
  logic                   wd_valid = 1'b0;
  logic [      IDX_W-1:0] wd_idx = '0;
  dat_opcode_e            wd_opcode = DAT_NON_COPY_BACK_WR_DATA;
  logic [     RESP_W-1:0] wd_resp = '0;
  resp_err_e              wd_resp_err = RESP_ERR_OK;
  logic                   excl_pass = 1'b0;
  logic                   rsp0_valid = 1'b0;
  logic                   rsp0_ready = 1'b1;
  rsp_flit_t              rsp0_flit = '0;
  logic                   rsp1_valid = 1'b0;
  logic                   rsp1_ready = 1'b1;
  rsp_flit_t              rsp1_flit = '0;
  logic                   txrsp_ready = 1'b0;
  logic                   dmt_en = 1'b1;
  logic                   dct_en = 1'b1;
  logic                   rxrsp1_en = 1'b1;

  int unsigned            cycle = 0;
  int unsigned            allocs = 0;
  int unsigned            retires = 0;
  int unsigned            bi_retires = 0;
  int unsigned            acks = 0;
  int unsigned            seconds = 0;
  int unsigned            pairs = 0;

  bh_fv_trk #(
      .NUM_RNF   (NUM_RNF),
      .SF_SETS   (SF_SETS),
      .SF_WAYS   (SF_WAYS),
      .TRACKERS  (TRACKERS),
      .BI_ENTRIES(BI_ENTRIES),
      .LINE_W    (LINE_W),
      .DONE_MAX  (DONE_MAX)
  ) u_harness (
      .clk                  (clk),
      .alloc_valid          (alloc_valid),
      .alloc_req            (alloc_req),
      .alloc_pool           (alloc_pool),
      .lk_ready             (lk_ready),
      .rs_hit               (rs_hit),
      .rs_hit_way           (rs_hit_way),
      .rs_presence          (rs_presence),
      .rs_owner_valid       (rs_owner_valid),
      .rs_owner             (rs_owner),
      .rs_dirty             (rs_dirty),
      .rs_alloc_ok          (rs_alloc_ok),
      .rs_alloc_way         (rs_alloc_way),
      .rs_victim_valid      (rs_victim_valid),
      .rs_victim_line       (rs_victim_line),
      .rs_victim_presence   (rs_victim_presence),
      .rs_victim_owner_valid(rs_victim_owner_valid),
      .rs_victim_owner      (rs_victim_owner),
      .rs_victim_dirty      (rs_victim_dirty),
      .up_ready             (up_ready),
      .job_ready            (job_ready),
      .done_valid           (done_valid),
      .done_idx             (done_idx),
      .done_holders         (done_holders),
      .done_owner_valid     (done_owner_valid),
      .done_owner           (done_owner),
      .done_data            (done_data),
      .done_dirty           (done_dirty),
      .done_ptl             (done_ptl),
      .done_fwded           (done_fwded),
      .done_fwd_state       (done_fwd_state),
      .done_resp_err        (done_resp_err),
      .mem_ready            (mem_ready),
      .rd_done_valid        (rd_done_valid),
      .rd_done_idx          (rd_done_idx),
      .rd_done_resp_err     (rd_done_resp_err),
      .receipt_valid        (receipt_valid),
      .receipt_idx          (receipt_idx),
      .wr_comp_valid        (wr_comp_valid),
      .wr_comp_idx          (wr_comp_idx),
      .wr_comp_resp_err     (wr_comp_resp_err),
      .la_ready             (la_ready),
      .la_second_ready      (la_second_ready),
      .lines_spare          (lines_spare),
      .cd_ready             (cd_ready),
      .cd_done_valid        (cd_done_valid),
      .cd_done_idx          (cd_done_idx),
      .at_ready             (at_ready),
      .at_done_valid        (at_done_valid),
      .at_done_idx          (at_done_idx),
      .wd_valid             (wd_valid),
      .wd_idx               (wd_idx),
      .wd_opcode            (wd_opcode),
      .wd_resp              (wd_resp),
      .wd_resp_err          (wd_resp_err),
      .excl_pass            (excl_pass),
      .rsp0_valid           (rsp0_valid),
      .rsp0_ready           (rsp0_ready),
      .rsp0_flit            (rsp0_flit),
      .rsp1_valid           (rsp1_valid),
      .rsp1_ready           (rsp1_ready),
      .rsp1_flit            (rsp1_flit),
      .txrsp_ready          (txrsp_ready),
      .dmt_en               (dmt_en),
      .dct_en               (dct_en),
      .rxrsp1_en            (rxrsp1_en)
  );

  initial begin
    dmt_en    = $urandom_range(3) != 0;
    dct_en    = $urandom_range(3) != 0;
    rxrsp1_en = RXRSP1 == 2 ? $urandom_range(3) != 0 : RXRSP1 == 1;
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  logic copy_back_entry[ENTRIES];

  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    logic [SET_W-1:0] folded;
    folded = line[SET_W-1:0];
    for (int pos = SET_W; pos < LINE_ADDR_W; pos += SET_W) begin
      for (int b = 0; b < SET_W; b++) begin
        if (pos + b < LINE_ADDR_W) folded[b] ^= line[pos+b];
      end
    end
    return folded;
  endfunction

  // A random request that admission would accept
  function automatic req_flit_t random_request();
    req_flit_t req;
    int        kind;
    req              = '0;
    kind             = $urandom_range(15);
    req.src_id       = NODEID_W'($urandom_range(NUM_RNF - 1));
    req.txn_id       = TXNID_W'($urandom);
    req.qos          = QOS_W'($urandom);
    req.lpid         = LPID_W'($urandom);
    req.addr         = ADDR_W'({$urandom_range(LINES - 1), 6'($urandom)});
    req.size         = SIZE_W'(6);
    req.exp_comp_ack = 1'b0;
    case (kind)
      0: req.opcode = REQ_READ_SHARED;
      1: req.opcode = REQ_READ_CLEAN;
      2: req.opcode = REQ_READ_UNIQUE;
      3: req.opcode = REQ_READ_ONCE;
      4: req.opcode = REQ_READ_NO_SNP;
      5: req.opcode = REQ_CLEAN_UNIQUE;
      6: req.opcode = REQ_MAKE_UNIQUE;
      7: req.opcode = REQ_EVICT;
      8: req.opcode = REQ_CLEAN_SHARED;
      9: req.opcode = REQ_CLEAN_INVALID;
      10: req.opcode = REQ_WRITE_BACK_FULL;
      11: req.opcode = REQ_WRITE_EVICT_FULL;
      12: req.opcode = REQ_WRITE_UNIQUE_FULL;
      13: begin
        req.opcode = REQ_WRITE_UNIQUE_PTL;
        req.size   = SIZE_W'($urandom_range(6));
      end
      14: begin
        req.opcode = REQ_ATOMIC_STORE;
        req.size   = SIZE_W'($urandom_range(3));
      end
      default: begin
        req.opcode = REQ_ATOMIC_COMPARE;
        req.size   = SIZE_W'($urandom_range(5, 1));
      end
    endcase
    if (kind <= 2 || kind == 5 || kind == 6) req.exp_comp_ack = 1'b1;
    if (kind == 3 || kind == 4) req.exp_comp_ack = $urandom_range(1);
    // An exclusive now and then, and an I/O requester where it may ask
    req.excl = (kind <= 1 || kind == 5) && $urandom_range(7) == 0;
    if ((kind == 3 || kind == 4 || kind >= 12) && $urandom_range(7) == 0) begin
      req.src_id = NODEID_W'(NUM_RNF + 1);
    end
    return req;
  endfunction

  // A random set member of a vector, or -1
  function automatic int pick(input logic [ENTRIES-1:0] bits);
    int start;
    start = $urandom_range(ENTRIES - 1);
    for (int step = 0; step < ENTRIES; step++) begin
      if (bits[(start+step)%ENTRIES]) return (start + step) % ENTRIES;
    end
    return -1;
  endfunction

  function automatic resp_err_e random_err();
    int roll;
    roll = $urandom_range(31);
    return roll == 0 ? RESP_ERR_DERR : roll == 1 ? RESP_ERR_NDERR : RESP_ERR_OK;
  endfunction

  function automatic logic [RNF_W-1:0] holder_of(input logic [NUM_RNF-1:0] presence);
    int start;
    start = $urandom_range(NUM_RNF - 1);
    for (int step = 0; step < NUM_RNF; step++) begin
      if (presence[(start+step)%NUM_RNF]) return RNF_W'((start + step) % NUM_RNF);
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    if (u_harness.alloc_fire) begin
      copy_back_entry[u_harness.alloc_idx] <= is_copy_back(alloc_req.opcode);
    end
  end

  function automatic logic is_copy_back(input logic [REQ_OPCODE_W-1:0] opcode);
    return opcode == REQ_WRITE_BACK_FULL || opcode == REQ_WRITE_EVICT_FULL
        || opcode == REQ_WRITE_CLEAN_FULL;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  always @(negedge clk) begin
    int                     idx;
    int                     ack_first;
    logic [ENTRIES-1:0]     ack_ready;
    logic [LINE_ADDR_W-1:0] lookup_line;

    // Admission
    if (!(u_harness.alloc_wait_q && u_harness.rst_n)) begin
      alloc_req   = random_request();
      alloc_pool  = pool_e'($urandom_range(NUM_POOLS - 1));
      alloc_valid = u_harness.rst_n && $urandom_range(2) == 0
                 && int'(u_harness.used_total) < TRACKERS;
    end

    // Filter
    lk_ready       = $urandom_range(7) != 0;
    up_ready       = $urandom_range(7) != 0;
    lookup_line    = u_harness.lk_line_q;
    rs_hit         = $urandom_range(1);
    rs_hit_way     = WAY_W'($urandom);
    rs_presence    = rs_hit ? NUM_RNF'($urandom) : '0;
    rs_owner_valid = rs_presence != '0 && $urandom_range(1);
    rs_owner       = holder_of(rs_presence);
    rs_dirty       = rs_owner_valid && $urandom_range(1);
    rs_alloc_way   = WAY_W'($urandom);
    rs_alloc_ok    = !rs_hit && !u_harness.lk_busy_q[rs_alloc_way];
    rs_victim_valid = 1'b0;
    if (rs_alloc_ok && $urandom_range(1)) begin
      int start;
      start = $urandom_range(LINES - 1);
      for (int step = 0; step < LINES; step++) begin
        int line;
        line = (start + step) % LINES;
        if (!rs_victim_valid && LINE_ADDR_W'(line) != lookup_line
            && set_of(LINE_ADDR_W'(line)) == u_harness.lk_set) begin
          rs_victim_valid = 1'b1;
          rs_victim_line  = LINE_W'(line);
        end
      end
    end
    rs_victim_presence    = NUM_RNF'($urandom_range((2 ** NUM_RNF) - 1, 1));
    rs_victim_owner_valid = $urandom_range(1);
    rs_victim_owner       = holder_of(rs_victim_presence);
    rs_victim_dirty       = rs_victim_owner_valid && $urandom_range(1);

    // Snoop engine
    job_ready = $urandom_range(3) != 0;
    idx = pick(u_harness.job_out_q);
    done_valid = u_harness.rst_n && idx >= 0 && $urandom_range(2) == 0;
    done_idx = IDX_W'(idx < 0 ? 0 : idx);
    done_holders = NUM_RNF'($urandom);
    done_owner_valid = $urandom_range(1);
    done_owner = RNF_W'($urandom);
    done_data = $urandom_range(1);
    done_dirty = done_data && $urandom_range(1);
    done_ptl = done_dirty && $urandom_range(3) == 0;
    done_fwded = idx >= 0 && u_harness.job_fwd_q[idx]
              && ($urandom_range(1) || u_harness.ack_early_q[idx]);
    done_fwd_state = RESP_W'($urandom);
    done_resp_err = random_err();

    // Memory
    mem_ready = $urandom_range(3) != 0;
    idx = pick(u_harness.rd_out_q);
    rd_done_valid = u_harness.rst_n && idx >= 0 && $urandom_range(3) == 0;
    rd_done_idx = IDX_W'(idx < 0 ? 0 : idx);
    rd_done_resp_err = random_err();
    idx = pick(u_harness.receipt_out_q);
    receipt_valid = u_harness.rst_n && idx >= 0 && $urandom_range(3) == 0;
    receipt_idx = IDX_W'(idx < 0 ? 0 : idx);
    idx = pick(u_harness.wr_out_q);
    wr_comp_valid = u_harness.rst_n && idx >= 0 && $urandom_range(3) == 0;
    wr_comp_idx = IDX_W'(idx < 0 ? 0 : idx);
    wr_comp_resp_err = random_err();

    // Data path
    la_ready = $urandom_range(7) != 0;
    la_second_ready = $urandom_range(3) != 0;
    lines_spare = $urandom_range(1);
    cd_ready = $urandom_range(3) != 0;
    at_ready = $urandom_range(3) != 0;
    idx = pick(u_harness.cd_out_q);
    cd_done_valid = u_harness.rst_n && idx >= 0 && $urandom_range(2) == 0;
    cd_done_idx = IDX_W'(idx < 0 ? 0 : idx);
    idx = pick(u_harness.at_out_q);
    at_done_valid = u_harness.rst_n && idx >= 0 && $urandom_range(2) == 0;
    at_done_idx = IDX_W'(idx < 0 ? 0 : idx);
    idx = pick(u_harness.wd_out_q);
    wd_valid = u_harness.rst_n && idx >= 0 && $urandom_range(2) == 0;
    wd_idx = IDX_W'(idx < 0 ? 0 : idx);
    wd_opcode = (idx >= 0 && copy_back_entry[idx]) ? DAT_COPY_BACK_WR_DATA
                                                    : DAT_NON_COPY_BACK_WR_DATA;
    wd_resp = RESP_W'($urandom);
    wd_resp_err = random_err();
    excl_pass = $urandom_range(1);

    // CompAcks on either channel, snoop responses beside them
    ack_ready = u_harness.ack_owed_q & u_harness.granted_q;
    ack_first = pick(ack_ready);
    rsp0_flit = '0;
    rsp0_flit.opcode = RSP_SNP_RESP;
    rsp0_flit.txn_id = TXNID_W'($urandom);
    rsp0_valid = u_harness.rst_n && $urandom_range(3) == 0;
    rsp1_flit = '0;
    rsp1_flit.opcode = RSP_SNP_RESP;
    rsp1_flit.txn_id = TXNID_W'($urandom);
    rsp1_valid = u_harness.rst_n && rxrsp1_en && $urandom_range(3) == 0;
    if (u_harness.rst_n && ack_first >= 0 && $urandom_range(1)) begin
      if (rxrsp1_en && $urandom_range(1)) begin
        rsp1_valid = 1'b1;
        rsp1_flit.opcode = RSP_COMP_ACK;
        rsp1_flit.txn_id = TXNID_W'(ack_first);
      end else begin
        rsp0_valid = 1'b1;
        rsp0_flit.opcode = RSP_COMP_ACK;
        rsp0_flit.txn_id = TXNID_W'(ack_first);
      end
      ack_ready[ack_first] = 1'b0;
      idx = pick(ack_ready);
      if (idx >= 0 && rxrsp1_en && $urandom_range(1)) begin
        if (rsp0_flit.opcode == RSP_COMP_ACK) begin
          rsp1_valid = 1'b1;
          rsp1_flit.opcode = RSP_COMP_ACK;
          rsp1_flit.txn_id = TXNID_W'(idx);
        end else begin
          rsp0_valid = 1'b1;
          rsp0_flit.opcode = RSP_COMP_ACK;
          rsp0_flit.txn_id = TXNID_W'(idx);
        end
      end
    end
    txrsp_ready = $urandom_range(3) != 0;
  end

  // ===========================================================================
  // Run and result
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
    if (u_harness.alloc_fire) allocs++;
    if (u_harness.req_retire) retires++;
    if (u_harness.bi_retire) bi_retires++;
    if (u_harness.ack0 || u_harness.ack1) acks++;
    if (u_harness.dat.la_second_valid && la_second_ready) seconds++;
    if (u_harness.dat.la_valid && u_harness.dat.la_pair && la_ready) pairs++;
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("allocations %0d, retirements %0d, back-invalidations %0d, CompAcks %0d", allocs,
             retires, bi_retires, acks);
    $display("second data lines %0d, line pairs %0d", seconds, pairs);
    if (allocs < 1000 || retires + TRACKERS < allocs || bi_retires < 50 || acks < 200
        || seconds < 20) begin
      $error("stimulus did not reach steady traffic");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
