// =============================================================================
// bh_fv_snp.sv : proof harness of the snoop engine
// =============================================================================

module bh_fv_snp
  import bh_pkg::*;
#(
    parameter int NUM_RNF  = 4,
    parameter int IDX_W    = 3,
    parameter int ENTRIES  = 2 ** IDX_W,
    parameter int SETTLE   = ENTRIES + 4,
    parameter int RNF_W    = $clog2(NUM_RNF),
    parameter bit [4:0] CHECKS = '1
) (
    input logic               clk,

    // Tracker
    input logic               job_valid,
    input logic [  IDX_W-1:0] job_idx,
    input logic [NUM_RNF-1:0] job_targets,

    // Requesters
    input logic               snp_ready,
    input logic               rsp_valid,
    input logic               rsp_ready,
    input logic [        1:0] rsp_kind,
    input logic               rsp_stray,
    input logic [  IDX_W-1:0] rsp_idx,
    input logic [  RNF_W-1:0] rsp_src,
    input logic [ RESP_W-1:0] rsp_resp,
    input logic               dat_valid,
    input logic               dat_ready,
    input logic [        1:0] dat_kind,
    input logic               dat_stray,
    input logic [  IDX_W-1:0] dat_idx,
    input logic               dat_second,
    input logic [  RNF_W-1:0] dat_src,
    input logic [ RESP_W-1:0] dat_resp
);

  localparam int AGE_W = $clog2(SETTLE + 2);
  localparam int OPEN_W = $clog2(NUM_RNF + 1) + 1;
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
  bh_rsp_chan_if rxrsp ();
  bh_rsp_chan_if rxrsp1 ();
  assign rxrsp1.valid = 1'b0;
  assign rxrsp1.ready = 1'b1;
  assign rxrsp1.flit  = '0;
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
  always_comb begin
    rxrsp.valid       = rsp_valid;
    rxrsp.ready       = rsp_ready;
    rxrsp.flit        = '0;
    rxrsp.flit.src_id = NODEID_W'(rsp_src);
    rxrsp.flit.txn_id = TXNID_W'(rsp_idx) | (TXNID_W'(rsp_stray) << IDX_W);
    rxrsp.flit.resp   = rsp_resp;
    rxrsp.flit.opcode = rsp_kind == 2'd0 ? RSP_SNP_RESP :
                        rsp_kind == 2'd1 ? RSP_SNP_RESP_FWDED : RSP_COMP_ACK;
  end

  // Kinds: 0 SnpRespData, 1 SnpRespDataPtl, 2 SnpRespDataFwded, 3 write data
  always_comb begin
    rxdat.valid       = dat_valid;
    rxdat.ready       = dat_ready;
    rxdat.flit        = '0;
    rxdat.flit.src_id = NODEID_W'(dat_src);
    rxdat.flit.txn_id = TXNID_W'(dat_idx) | (TXNID_W'(dat_stray) << IDX_W);
    rxdat.flit.resp   = dat_resp;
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
      .rxrsp0 (rxrsp),
      .rxrsp1 (rxrsp1),
      .rxdat  (rxdat),
      .err    (err)
  );

  // ===========================================================================
  // Model of jobs and requesters
  // ===========================================================================
  logic               job_fire;
  logic               snp_fire;
  logic [  IDX_W-1:0] snp_idx;
  logic [  RNF_W-1:0] snp_tgt;
  logic               rsp_fire;
  logic               dat_fire;
  logic               rsp_snoop;
  logic               dat_snoop;

  logic [ENTRIES-1:0] busy_q;
  logic [ENTRIES-1:0][NUM_RNF-1:0] unsent_q;
  logic [ENTRIES-1:0][  OPEN_W-1:0] open_q;
  logic [ENTRIES-1:0][  OPEN_W-1:0] half_q;
  logic [ENTRIES-1:0][NUM_RNF-1:0] holders_q;
  logic [ENTRIES-1:0][  AGE_W-1:0] settled_q;

  logic               job_wait_q;
  logic [  IDX_W-1:0] job_idx_q;
  logic [NUM_RNF-1:0] job_targets_q;
  logic               rsp_wait_q;
  logic               dat_wait_q;
  logic [       31:0] rsp_word_q;
  logic [       31:0] dat_word_q;
  logic [       31:0] rsp_word;
  logic [       31:0] dat_word;

  assign job_fire  = snp.job_valid && snp.job_ready;
  assign snp_fire  = txsnp.valid && txsnp.ready;
  assign snp_idx   = txsnp.flit.txn_id[IDX_W-1:0];
  assign snp_tgt   = txsnp.flit.tgt_id[RNF_W-1:0];
  assign rsp_fire  = rsp_valid && rsp_ready;
  assign dat_fire  = dat_valid && dat_ready;
  assign rsp_snoop = rsp_kind < 2'd2 && !rsp_stray;
  assign dat_snoop = dat_kind < 2'd3 && !dat_stray;
  assign rsp_word  = 32'({rsp_kind, rsp_stray, rsp_idx, rsp_src, rsp_resp});
  assign dat_word  = 32'({dat_kind, dat_stray, dat_idx, dat_second, dat_src, dat_resp});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q     <= '0;
      job_wait_q <= 1'b0;
      rsp_wait_q <= 1'b0;
      dat_wait_q <= 1'b0;
      for (int idx = 0; idx < ENTRIES; idx++) begin
        unsent_q[idx]  <= '0;
        open_q[idx]    <= '0;
        half_q[idx]    <= '0;
        holders_q[idx] <= '0;
        settled_q[idx] <= '0;
      end
    end else begin
      job_wait_q <= job_valid && !snp.job_ready;
      rsp_wait_q <= rsp_valid && !rsp_ready;
      dat_wait_q <= dat_valid && !dat_ready;
      for (int idx = 0; idx < ENTRIES; idx++) begin
        logic snooped;
        logic rsp_hit;
        logic dat_hit;
        snooped = snp_fire && snp_idx == IDX_W'(idx);
        rsp_hit = rsp_fire && rsp_snoop && rsp_idx == IDX_W'(idx);
        dat_hit = dat_fire && dat_snoop && dat_idx == IDX_W'(idx);

        if (job_fire && job_idx == IDX_W'(idx)) begin
          busy_q[idx]    <= 1'b1;
          unsent_q[idx]  <= job_targets;
          holders_q[idx] <= '0;
        end else if (snp.done_valid && snp.done_idx == IDX_W'(idx)) begin
          busy_q[idx] <= 1'b0;
        end
        if (snooped) unsent_q[idx][snp_tgt] <= 1'b0;

        // Snoops answered, and data responses with one flit in
        open_q[idx] <= open_q[idx] + OPEN_W'(snooped) - OPEN_W'(rsp_hit)
                     - OPEN_W'(dat_hit && dat_second);
        half_q[idx] <= half_q[idx] + OPEN_W'(dat_hit && !dat_second)
                     - OPEN_W'(dat_hit && dat_second);

        if (rsp_hit && rsp_resp[1:0] != RESP_I[1:0]) holders_q[idx][rsp_src] <= 1'b1;
        if (dat_hit && dat_resp[1:0] != RESP_I[1:0]) holders_q[idx][dat_src] <= 1'b1;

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
    rsp_word_q    <= rsp_word;
    dat_word_q    <= dat_word;
  end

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

  m_rsp_hold :
  assume property (@(posedge clk) !rst_n || !rsp_wait_q || (rsp_valid && rsp_word == rsp_word_q));

  m_dat_hold :
  assume property (@(posedge clk) !rst_n || !dat_wait_q || (dat_valid && dat_word == dat_word_q));

  // Every snoop is answered once, by one RSP or by two DAT flits
  m_rsp_legal :
  assume property (@(posedge clk)
      !(rsp_valid && rsp_snoop) || open_q[rsp_idx] > half_q[rsp_idx]);

  m_dat_legal :
  assume property (@(posedge clk)
      !(dat_valid && dat_snoop)
      || (dat_second ? half_q[dat_idx] != '0 : open_q[dat_idx] > half_q[dat_idx]));

  m_one_answer :
  assume property (@(posedge clk)
      !(rsp_valid && rsp_snoop && dat_valid && dat_snoop && rsp_idx == dat_idx)
      || open_q[rsp_idx] > half_q[rsp_idx] + OPEN_W'(!dat_second));

  m_reset_quiet :
  assume property (@(posedge clk) rst_n || (!job_valid && !rsp_valid && !dat_valid));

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

  c_two_jobs :
  cover property (@(posedge clk)
      rst_n && snp.done_valid && busy_q != '0 && holders_q[snp.done_idx] != '0);

endmodule
