// =============================================================================
// bh_fv_snp.sv : proof harness of the snoop engine
// =============================================================================

module bh_fv_snp
  import bh_pkg::*;
#(
    parameter int       NUM_RNF = 4,
    parameter int       IDX_W   = 3,
    parameter int       ENTRIES = 2 ** IDX_W,
    parameter int       SETTLE  = ENTRIES + 4,
    parameter int       RNF_W   = $clog2(NUM_RNF),
    parameter bit [6:0] CHECKS  = '1
) (
    input logic clk,

    // Tracker
    input logic               job_valid,
    input logic [  IDX_W-1:0] job_idx,
    input logic [NUM_RNF-1:0] job_targets,

    // Requesters, on two RSP channels and RXDAT
    input logic              snp_ready,
    input logic              rsp0_valid,
    input logic              rsp0_ready,
    input logic [       1:0] rsp0_kind,
    input logic              rsp0_stray,
    input logic [ IDX_W-1:0] rsp0_idx,
    input logic [ RNF_W-1:0] rsp0_src,
    input logic [RESP_W-1:0] rsp0_resp,
    input logic              rsp1_valid,
    input logic              rsp1_ready,
    input logic [       1:0] rsp1_kind,
    input logic              rsp1_stray,
    input logic [ IDX_W-1:0] rsp1_idx,
    input logic [ RNF_W-1:0] rsp1_src,
    input logic [RESP_W-1:0] rsp1_resp,
    input logic              dat_valid,
    input logic              dat_ready,
    input logic [       1:0] dat_kind,
    input logic              dat_stray,
    input logic [ IDX_W-1:0] dat_idx,
    input logic              dat_second,
    input logic [ RNF_W-1:0] dat_src,
    input logic [RESP_W-1:0] dat_resp
);

  localparam int AGE_W = $clog2(SETTLE + 2);
  localparam int OPEN_W = $clog2(NUM_RNF + 1) + 1;
  localparam int ERR_LAG = 2;
  localparam logic [NODEID_W-1:0] HOME_ID = NODEID_W'(100);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_n = reset_count_q != 2'd0;

  // ===========================================================================
  // Design
  // ===========================================================================
  bh_snp_if #(
      .NUM_RNF(NUM_RNF),
      .IDX_W  (IDX_W)
  ) snp ();
  bh_snp_chan_if txsnp ();
  bh_rsp_chan_if rxrsp0 ();
  bh_rsp_chan_if rxrsp1 ();
  bh_dat_chan_if rxdat ();
  bh_err_if err ();

  assign snp.job_valid      = job_valid;
  assign snp.job_idx        = job_idx;
  assign snp.job_opcode     = SNP_SHARED;
  assign snp.job_targets    = job_targets;
  assign snp.job_line       = '0;
  assign snp.job_fwd_nid    = '0;
  assign snp.job_fwd_txn_id = '0;
  assign snp.job_ret_to_src = 1'b0;
  assign snp.job_dngtsd     = 1'b0;
  assign snp.job_qos        = '0;
  assign txsnp.ready        = snp_ready;

  // Kinds: 0 SnpResp, 1 SnpRespFwded, 2 and 3 other traffic (CompAck)
  function automatic rsp_flit_t rsp_flit(input logic [1:0] kind, input logic stray,
                                         input logic [IDX_W-1:0] idx, input logic [RNF_W-1:0] src,
                                         input logic [RESP_W-1:0] resp);
    rsp_flit_t flit;
    flit        = '0;
    flit.src_id = NODEID_W'(src);
    flit.txn_id = TXNID_W'(idx) | (TXNID_W'(stray) << IDX_W);
    flit.resp   = resp;
    flit.opcode = kind == 2'd0 ? RSP_SNP_RESP : kind == 2'd1 ? RSP_SNP_RESP_FWDED : RSP_COMP_ACK;
    return flit;
  endfunction

  assign rxrsp0.valid = rsp0_valid;
  assign rxrsp0.ready = rsp0_ready;
  assign rxrsp0.flit  = rsp_flit(rsp0_kind, rsp0_stray, rsp0_idx, rsp0_src, rsp0_resp);
  assign rxrsp1.valid = rsp1_valid;
  assign rxrsp1.ready = rsp1_ready;
  assign rxrsp1.flit  = rsp_flit(rsp1_kind, rsp1_stray, rsp1_idx, rsp1_src, rsp1_resp);

  // Kinds: 0 SnpRespData, 1 SnpRespDataPtl, 2 SnpRespDataFwded, 3 write data
  always_comb begin
    rxdat.valid = dat_valid;
    rxdat.ready = dat_ready;
    rxdat.flit = '0;
    rxdat.flit.src_id = NODEID_W'(dat_src);
    rxdat.flit.txn_id = TXNID_W'(dat_idx) | (TXNID_W'(dat_stray) << IDX_W);
    rxdat.flit.resp = dat_resp;
    rxdat.flit.opcode = dat_kind == 2'd0 ? DAT_SNP_RESP_DATA :
                        dat_kind == 2'd1 ? DAT_SNP_RESP_DATA_PTL :
                        dat_kind == 2'd2 ? DAT_SNP_RESP_DATA_FWDED : DAT_COPY_BACK_WR_DATA;
  end

  bh_snp_engine #(
      .NUM_RNF(NUM_RNF),
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_engine (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(HOME_ID),
      .snp    (snp),
      .txsnp  (txsnp),
      .rxrsp0 (rxrsp0),
      .rxrsp1 (rxrsp1),
      .rxdat  (rxdat),
      .err    (err)
  );

  // ===========================================================================
  // Model of jobs and requesters
  // ===========================================================================
  logic                              job_fire;
  logic                              snp_fire;
  logic [   IDX_W-1:0]               snp_idx;
  logic [   RNF_W-1:0]               snp_tgt;
  logic                              rsp0_fire;
  logic                              rsp1_fire;
  logic                              dat_fire;
  logic                              rsp0_snoop;
  logic                              rsp1_snoop;
  logic                              dat_snoop;
  logic                              rsp0_unknown;
  logic                              rsp1_unknown;
  logic                              dat_unknown;

  logic [ ENTRIES-1:0]               busy_q;
  logic [ ENTRIES-1:0][ NUM_RNF-1:0] unsent_q;
  logic [ ENTRIES-1:0][  OPEN_W-1:0] open_q;
  logic [ ENTRIES-1:0][  OPEN_W-1:0] half_q;
  logic [ ENTRIES-1:0][ NUM_RNF-1:0] holders_q;
  logic [ ENTRIES-1:0]               data_q;
  logic [ ENTRIES-1:0]               ptl_q;
  logic [ ENTRIES-1:0]               dirty_q;
  logic [ ENTRIES-1:0][   AGE_W-1:0] settled_q;

  logic                              job_wait_q;
  logic [   IDX_W-1:0]               job_idx_q;
  logic [ NUM_RNF-1:0]               job_targets_q;
  logic                              rsp0_wait_q;
  logic                              rsp1_wait_q;
  logic                              dat_wait_q;
  logic [        31:0]               rsp0_word_q;
  logic [        31:0]               rsp1_word_q;
  logic [        31:0]               dat_word_q;
  logic [        31:0]               rsp0_word;
  logic [        31:0]               rsp1_word;
  logic [        31:0]               dat_word;

  // Unknown-DBID events taken, and the source of the first, for ERR_LAG cycles
  logic [         1:0]               unknown_count;
  logic [NODEID_W-1:0]               unknown_src;
  logic [ ERR_LAG-1:0][         1:0] unknown_count_q;
  logic [ ERR_LAG-1:0][NODEID_W-1:0] unknown_src_q;

  assign job_fire = snp.job_valid && snp.job_ready;
  assign snp_fire = txsnp.valid && txsnp.ready;
  assign snp_idx = txsnp.flit.txn_id[IDX_W-1:0];
  assign snp_tgt = txsnp.flit.tgt_id[RNF_W-1:0];
  assign rsp0_fire = rsp0_valid && rsp0_ready;
  assign rsp1_fire = rsp1_valid && rsp1_ready;
  assign dat_fire = dat_valid && dat_ready;
  assign rsp0_snoop = rsp0_kind < 2'd2 && !rsp0_stray;
  assign rsp1_snoop = rsp1_kind < 2'd2 && !rsp1_stray;
  assign dat_snoop = dat_kind < 2'd3 && !dat_stray;
  assign rsp0_unknown = rsp0_fire && rsp0_kind < 2'd2 && rsp0_stray;
  assign rsp1_unknown = rsp1_fire && rsp1_kind < 2'd2 && rsp1_stray;
  assign dat_unknown = dat_fire && dat_kind < 2'd3 && dat_stray;
  assign rsp0_word = 32'({rsp0_kind, rsp0_stray, rsp0_idx, rsp0_src, rsp0_resp});
  assign rsp1_word = 32'({rsp1_kind, rsp1_stray, rsp1_idx, rsp1_src, rsp1_resp});
  assign dat_word = 32'({dat_kind, dat_stray, dat_idx, dat_second, dat_src, dat_resp});

  assign unknown_count = 2'(rsp0_unknown) + 2'(rsp1_unknown) + 2'(dat_unknown);
  assign unknown_src   = rsp0_unknown ? NODEID_W'(rsp0_src)
                       : rsp1_unknown ? NODEID_W'(rsp1_src) : NODEID_W'(dat_src);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q          <= '0;
      data_q          <= '0;
      ptl_q           <= '0;
      dirty_q         <= '0;
      job_wait_q      <= 1'b0;
      rsp0_wait_q     <= 1'b0;
      rsp1_wait_q     <= 1'b0;
      dat_wait_q      <= 1'b0;
      unknown_count_q <= '0;
      for (int idx = 0; idx < ENTRIES; idx++) begin
        unsent_q[idx]  <= '0;
        open_q[idx]    <= '0;
        half_q[idx]    <= '0;
        holders_q[idx] <= '0;
        settled_q[idx] <= '0;
      end
    end else begin
      job_wait_q      <= job_valid && !snp.job_ready;
      rsp0_wait_q     <= rsp0_valid && !rsp0_ready;
      rsp1_wait_q     <= rsp1_valid && !rsp1_ready;
      dat_wait_q      <= dat_valid && !dat_ready;
      unknown_count_q <= {unknown_count_q[ERR_LAG-2:0], unknown_count};
      for (int idx = 0; idx < ENTRIES; idx++) begin
        logic snooped;
        logic rsp0_hit;
        logic rsp1_hit;
        logic dat_hit;
        snooped  = snp_fire && snp_idx == IDX_W'(idx);
        rsp0_hit = rsp0_fire && rsp0_snoop && rsp0_idx == IDX_W'(idx);
        rsp1_hit = rsp1_fire && rsp1_snoop && rsp1_idx == IDX_W'(idx);
        dat_hit  = dat_fire && dat_snoop && dat_idx == IDX_W'(idx);

        if (job_fire && job_idx == IDX_W'(idx)) begin
          busy_q[idx]    <= 1'b1;
          unsent_q[idx]  <= job_targets;
          holders_q[idx] <= '0;
          data_q[idx]    <= 1'b0;
          ptl_q[idx]     <= 1'b0;
          dirty_q[idx]   <= 1'b0;
        end else if (snp.done_valid && snp.done_idx == IDX_W'(idx)) begin
          busy_q[idx] <= 1'b0;
        end
        if (snooped) unsent_q[idx][snp_tgt] <= 1'b0;

        // Snoops not yet answered, and data answers with one flit in
        open_q[idx] <= open_q[idx] + OPEN_W'(snooped) - OPEN_W'(rsp0_hit) - OPEN_W'(rsp1_hit)
                     - OPEN_W'(dat_hit && dat_second);
        half_q[idx] <= half_q[idx] + OPEN_W'(dat_hit && !dat_second)
                     - OPEN_W'(dat_hit && dat_second);

        if (rsp0_hit && rsp0_resp[1:0] != RESP_I[1:0]) holders_q[idx][rsp0_src] <= 1'b1;
        if (rsp1_hit && rsp1_resp[1:0] != RESP_I[1:0]) holders_q[idx][rsp1_src] <= 1'b1;
        if (dat_hit && dat_resp[1:0] != RESP_I[1:0]) holders_q[idx][dat_src] <= 1'b1;
        if (dat_hit && dat_kind != 2'd1) data_q[idx] <= 1'b1;
        if (dat_hit && dat_kind == 2'd1) ptl_q[idx] <= 1'b1;
        if (dat_hit && dat_resp[RESP_PD_BIT]) dirty_q[idx] <= 1'b1;

        // Cycles since the last response of a live job arrived
        if (!busy_q[idx] || unsent_q[idx] != '0 || open_q[idx] != '0
            || (snp.done_valid && snp.done_idx == IDX_W'(idx))) begin
          settled_q[idx] <= '0;
        end else if (settled_q[idx] != '1) begin
          settled_q[idx] <= settled_q[idx] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    job_idx_q     <= job_idx;
    job_targets_q <= job_targets;
    rsp0_word_q   <= rsp0_word;
    rsp1_word_q   <= rsp1_word;
    dat_word_q    <= dat_word;
    unknown_src_q <= {unknown_src_q[ERR_LAG-2:0], unknown_src};
  end

  // Answers that start in this cycle on any channel, beside those half in,
  // for the job of each channel's flit
  logic [OPEN_W-1:0] rsp0_demand;
  logic [OPEN_W-1:0] rsp1_demand;
  logic [OPEN_W-1:0] dat_demand;

  function automatic logic [OPEN_W-1:0] starts(input logic [IDX_W-1:0] idx);
    return OPEN_W'(rsp0_valid && rsp0_snoop && rsp0_idx == idx)
         + OPEN_W'(rsp1_valid && rsp1_snoop && rsp1_idx == idx)
         + OPEN_W'(dat_valid && dat_snoop && !dat_second && dat_idx == idx);
  endfunction

  assign rsp0_demand = half_q[rsp0_idx] + starts(rsp0_idx);
  assign rsp1_demand = half_q[rsp1_idx] + starts(rsp1_idx);
  assign dat_demand  = half_q[dat_idx] + starts(dat_idx);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The tracker reuses an index only after its summary
  m_job_hold :
  assume property (@(posedge clk)
      !rst_n || !job_wait_q || (job_valid && job_idx == job_idx_q && job_targets == job_targets_q));

  m_job_free :
  assume property (@(posedge clk)
      !job_valid || !busy_q[job_idx] || (snp.done_valid && snp.done_idx == job_idx));

  m_rsp0_hold :
  assume property (@(posedge clk) !rst_n || !rsp0_wait_q || (rsp0_valid && rsp0_word == rsp0_word_q));

  m_rsp1_hold :
  assume property (@(posedge clk) !rst_n || !rsp1_wait_q || (rsp1_valid && rsp1_word == rsp1_word_q));

  m_dat_hold :
  assume property (@(posedge clk) !rst_n || !dat_wait_q || (dat_valid && dat_word == dat_word_q));

  // Every snoop is answered once, by one RSP flit on either channel or by
  // two DAT flits, and answers on all three channels may meet in one cycle
  m_rsp0_legal :
  assume property (@(posedge clk) !(rsp0_valid && rsp0_snoop) || rsp0_demand <= open_q[rsp0_idx]);

  m_rsp1_legal :
  assume property (@(posedge clk) !(rsp1_valid && rsp1_snoop) || rsp1_demand <= open_q[rsp1_idx]);

  m_dat_legal :
  assume property (@(posedge clk)
      !(dat_valid && dat_snoop)
      || (dat_second ? half_q[dat_idx] != '0 : dat_demand <= open_q[dat_idx]));

  m_reset_quiet :
  assume property (@(posedge clk) rst_n || (!job_valid && !rsp0_valid && !rsp1_valid && !dat_valid));

  // ===========================================================================
  // Properties
  // ===========================================================================
  // A job that meets an empty queue is snooped in the cycle it is accepted
  if (CHECKS[0]) begin : g_snoop_target
    a_snoop_target :
    assert property (@(posedge clk)
        !rst_n || !snp_fire || (int'(txsnp.flit.txn_id) < ENTRIES
                                && int'(txsnp.flit.tgt_id) < NUM_RNF
                                && (unsent_q[snp_idx][snp_tgt]
                                    || (job_fire && job_idx == snp_idx && job_targets[snp_tgt]))));
  end

  if (CHECKS[1]) begin : g_done_live
    a_done_live :
    assert property (@(posedge clk) !rst_n || !snp.done_valid || busy_q[snp.done_idx]);
  end

  if (CHECKS[2]) begin : g_done_complete
    a_done_complete :
    assert property (@(posedge clk)
        !rst_n || !snp.done_valid
        || (unsent_q[snp.done_idx] == '0 && open_q[snp.done_idx] == '0));
  end

  if (CHECKS[3]) begin : g_done_holders
    a_done_holders :
    assert property (@(posedge clk)
        !rst_n || !snp.done_valid || snp.done_holders == holders_q[snp.done_idx]);
  end

  for (genvar idx = 0; idx < ENTRIES && CHECKS[4]; idx++) begin : g_settle
    a_done_bound :
    assert property (@(posedge clk) !rst_n || int'(settled_q[idx]) <= SETTLE);
  end

  if (CHECKS[6]) begin : g_done_data
    a_done_data :
    assert property (@(posedge clk)
        !rst_n || !snp.done_valid
        || (snp.done_data == data_q[snp.done_idx] && snp.done_ptl == ptl_q[snp.done_idx]
            && snp.done_dirty == dirty_q[snp.done_idx]));
  end

  // Every unknown-DBID flit is counted, ERR_LAG cycles after it is taken
  if (CHECKS[5]) begin : g_err_count
    a_err_count :
    assert property (@(posedge clk)
        !rst_n || (int'(err.count) == int'(unknown_count_q[ERR_LAG-1])
                   && err.valid == (unknown_count_q[ERR_LAG-1] != '0)
                   && (!err.valid || err.src_id == unknown_src_q[ERR_LAG-1])));
  end

  c_two_jobs :
  cover property (@(posedge clk)
      rst_n && snp.done_valid && busy_q != '0 && holders_q[snp.done_idx] != '0);

  // Three answers to one job in one cycle, the last of them among these
  c_three_updates :
  cover property (@(posedge clk)
      rst_n && rsp0_fire && rsp1_fire && dat_fire && rsp0_snoop && rsp1_snoop && dat_snoop
      && dat_second && rsp0_idx == rsp1_idx && rsp0_idx == dat_idx
      && open_q[rsp0_idx] == OPEN_W'(3) && unsent_q[rsp0_idx] == '0);

  c_three_errors :
  cover property (@(posedge clk) rst_n && unknown_count == 2'd3);

endmodule
