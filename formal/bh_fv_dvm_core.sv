// =============================================================================
// bh_fv_dvm_core.sv : proof harness of the DVM operation core
// =============================================================================

module bh_fv_dvm_core
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int       DVM_ENTRIES = 2,
    parameter int       NODES       = 3,
    parameter bit [2:0] CHECKS      = 3'b011,
    parameter int       ANSWER_MAX  = 4,
    parameter int       PAYLOAD_MAX = 4,
    parameter int       COMP_MAX    = 28,
    parameter int       RESET_LEN   = 1,
    parameter int       ENTRY_W     = $clog2(DVM_ENTRIES),
    parameter int       CTX_W       = $clog2(DVM_ENTRIES + 1),
    parameter int       NODE_W      = $clog2(NODES)
) (
    input logic clk,

    // Admission
    input logic              alloc_valid,
    input logic [NODE_W-1:0] alloc_src,
    input logic              alloc_sync,

    // Payload kinds: 0 good, 1 Poison, 2 bad DataCheck, 3 another opcode
    input logic              dat_valid,
    input logic [       1:0] dat_kind,
    input logic [ CTX_W-1:0] dat_txn,
    input logic [NODE_W-1:0] dat_src,

    // Answers
    input logic              rsp_valid,
    input logic              rsp_other,
    input logic [ CTX_W-1:0] rsp_ctx,
    input logic [NODE_W-1:0] rsp_src,
    input logic              rsp_err,

    input logic             txrsp_ready,
    input logic             txsnp_ready,
    input logic [NODES-1:0] members,
    input logic             early_comp
);

  localparam int E = DVM_ENTRIES;
  localparam bit PROGRESS = CHECKS[2];
  localparam int CONTEXTS = E + 1;
  localparam int OPEN_W = $clog2(E + 1) + 1;
  localparam int AGE_W = $clog2(COMP_MAX + 2);
  localparam int ANSWER_AGE_W = $clog2(ANSWER_MAX + 1);
  localparam int PAYLOAD_AGE_W = $clog2(PAYLOAD_MAX + 1);
  localparam logic [NODEID_W-1:0] HOME_ID = NODEID_W'(100);
  localparam logic [DVM_PART_W-1:0] SYNC_PART1 = DVM_PART_W'(DVM_SYNC);
  localparam logic [DVM_PART_W-1:0] TLBI_PART1 = DVM_PART_W'(DVM_TLBI);

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Proofs reset in the first cycle only. The simulator holds reset for two,
  // because bound checkers test disable iff on the value after the edge.
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_n = int'(reset_count_q) >= RESET_LEN;

  // ===========================================================================
  // Design
  // ===========================================================================
  // NodeIDs from NODES up never send, answer or join, so their logic folds
  // to constants.
  bh_dvm_alloc_if #(.ENTRIES(E)) alloc ();
  bh_dvm_dom_if dom ();
  bh_dvm_cfg_if #(.ENTRIES(E)) cfg ();
  bh_dat_chan_if rxdat ();
  bh_rsp_chan_if rxrsp ();
  bh_rsp_chan_if txrsp ();
  bh_snp_chan_if txsnp ();
  bh_err_if err ();

  assign alloc.alloc_valid  = alloc_valid;
  assign alloc.alloc_src    = NODEID_W'(alloc_src);
  assign alloc.alloc_txn_id = TXNID_W'(alloc_sync);
  assign alloc.alloc_qos    = '0;
  assign alloc.alloc_part1  = alloc_sync ? SYNC_PART1 : TLBI_PART1;

  assign dom.members        = DVM_NODES'(members);
  assign dom.connected      = DVM_NODES'(members);
  assign cfg.early_comp     = early_comp;
  assign txrsp.ready        = txrsp_ready;
  assign txsnp.ready        = txsnp_ready;

  // Bytes 0 to 7 are zero, so every check bit is set when the check is good
  always_comb begin
    rxdat.valid = dat_valid;
    rxdat.flit = '0;
    rxdat.flit.src_id = NODEID_W'(dat_src);
    rxdat.flit.txn_id = TXNID_W'(dat_txn);
    rxdat.flit.opcode = dat_kind == 2'd3 ? DAT_COPY_BACK_WR_DATA : DAT_NON_COPY_BACK_WR_DATA;
    rxdat.flit.poison[0] = dat_kind == 2'd1;
    rxdat.flit.data_check[7:0] = dat_kind == 2'd2 ? 8'hFE : 8'hFF;
  end

  always_comb begin
    rxrsp.valid         = rsp_valid;
    rxrsp.flit          = '0;
    rxrsp.flit.src_id   = NODEID_W'(rsp_src);
    rxrsp.flit.txn_id   = TXNID_W'(rsp_ctx);
    rxrsp.flit.opcode   = rsp_other ? RSP_COMP_ACK : RSP_SNP_RESP;
    rxrsp.flit.resp_err = rsp_err ? RESP_ERR_NDERR : RESP_ERR_OK;
    rxrsp.flit.resp     = RESP_I;
  end

  bh_dvm_core #(
      .DVM_ENTRIES(E)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(HOME_ID),
      .alloc  (alloc),
      .dom    (dom),
      .cfg    (cfg),
      .rxdat  (rxdat),
      .rxrsp  (rxrsp),
      .txrsp  (txrsp),
      .txsnp  (txsnp),
      .err    (err)
  );

  // ===========================================================================
  // Events at the ports
  // ===========================================================================
  logic               dbid_fire;
  logic               comp_fire;
  logic               rsp_in_range;
  logic [ENTRY_W-1:0] rsp_entry;
  logic               p2_fire;
  logic [  CTX_W-1:0] p2_ctx;
  logic [ NODE_W-1:0] p2_target;

  assign dbid_fire    = txrsp.valid && txrsp.ready && txrsp.flit.opcode == RSP_DBID_RESP;
  assign comp_fire    = txrsp.valid && txrsp.ready && txrsp.flit.opcode == RSP_COMP;
  assign rsp_in_range = txrsp.flit.dbid < TXNID_W'(E);
  assign rsp_entry    = txrsp.flit.dbid[ENTRY_W-1:0];
  assign p2_fire      = txsnp.valid && txsnp.ready && txsnp.flit.opcode == SNP_DVM_OP_P2;
  assign p2_ctx       = txsnp.flit.txn_id[CTX_W-1:0];
  assign p2_target    = txsnp.flit.tgt_id[NODE_W-1:0];

  logic               dat_in_range;
  logic [ENTRY_W-1:0] dat_entry;
  logic               dat_bad;
  logic               dat_no_target;
  logic               take;

  assign dat_in_range  = int'(dat_txn) < E;
  assign dat_entry     = dat_txn[ENTRY_W-1:0];
  assign dat_bad       = dat_kind == 2'd1 || dat_kind == 2'd2;
  assign dat_no_target = (members & ~(NODES'(1) << dat_src)) == '0;

  // ===========================================================================
  // Model of entries and contexts
  // ===========================================================================
  logic [  OPEN_W-1:0]                                      dbid_owed_q;
  logic [       E-1:0]                                      live_q;
  logic [       E-1:0]                                      sync_q;
  logic [       E-1:0]                                      data_q;
  logic [       E-1:0]                                      early_q;
  logic [       E-1:0]                                      need_q;
  logic [       E-1:0]                                      comp_q;
  logic [       E-1:0][       NODE_W-1:0]                   src_q;
  logic [       E-1:0][        AGE_W-1:0]                   comp_age_q;
  logic [       E-1:0][PAYLOAD_AGE_W-1:0]                   payload_age_q;

  logic [CONTEXTS-1:0]                                      queued_q;
  logic [CONTEXTS-1:0]                                      empty_q;
  logic [CONTEXTS-1:0][        NODES-1:0]                   owed_q;
  logic [CONTEXTS-1:0][        NODES-1:0]                   sent_q;
  logic [CONTEXTS-1:0][        NODES-1:0][ANSWER_AGE_W-1:0] answer_age_q;

  logic                                                     stray_q;
  logic                                                     answer_err_q;

  assign take = dat_valid && dat_kind != 2'd3 && dat_in_range && live_q[dat_entry]
             && !data_q[dat_entry] && dat_src == src_q[dat_entry];

  // Answers
  logic             answer_in_range;
  logic [NODES-1:0] answer_source;
  logic             answer_owed;
  logic             answer_emptied;
  logic             stray;

  assign answer_in_range = int'(rsp_ctx) < CONTEXTS;
  assign answer_source   = NODES'(1) << rsp_src;
  assign answer_owed     = rsp_valid && !rsp_other && answer_in_range && owed_q[rsp_ctx][rsp_src];
  assign answer_emptied  = answer_owed && (owed_q[rsp_ctx] & ~answer_source) == '0;
  assign stray           = rsp_valid && !rsp_other && !answer_owed;

  // Context completion, seen by the model and by the design
  logic [CONTEXTS-1:0] done_expected;
  logic [CONTEXTS-1:0] done_seen;

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      done_expected[ctx] = (answer_emptied && int'(rsp_ctx) == ctx) || empty_q[ctx];
      done_seen[ctx]     = (u_core.answer_valid && u_core.answer_last
                            && int'(u_core.answer_ctx) == ctx)
                        || (u_core.empty_valid && int'(u_core.empty_ctx) == ctx);
    end
  end

  // Captures
  logic             capture;
  logic [CTX_W-1:0] capture_ctx;
  logic [NODES-1:0] capture_targets;

  assign capture         = u_core.capture_valid;
  assign capture_ctx     = u_core.capture_ctx;
  assign capture_targets = u_core.capture_targets[NODES-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbid_owed_q  <= '0;
      live_q       <= '0;
      sync_q       <= '0;
      data_q       <= '0;
      early_q      <= '0;
      need_q       <= '0;
      comp_q       <= '0;
      queued_q     <= '0;
      empty_q      <= '0;
      stray_q      <= 1'b0;
      answer_err_q <= 1'b0;
      for (int entry = 0; entry < E; entry++) begin
        src_q[entry]         <= '0;
        comp_age_q[entry]    <= '0;
        payload_age_q[entry] <= '0;
      end
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        owed_q[ctx] <= '0;
        sent_q[ctx] <= '0;
        for (int node = 0; node < NODES; node++) answer_age_q[ctx][node] <= '0;
      end
    end else begin
      dbid_owed_q  <= dbid_owed_q + OPEN_W'(alloc_valid) - OPEN_W'(dbid_fire);
      stray_q      <= stray;
      answer_err_q <= answer_owed && rsp_err;

      // Entries
      for (int entry = 0; entry < E; entry++) begin
        if (dbid_fire && rsp_entry == ENTRY_W'(entry)) begin
          live_q[entry]  <= 1'b1;
          sync_q[entry]  <= txrsp.flit.txn_id[0];
          src_q[entry]   <= txrsp.flit.tgt_id[NODE_W-1:0];
          data_q[entry]  <= 1'b0;
          early_q[entry] <= 1'b0;
          need_q[entry]  <= !txrsp.flit.txn_id[0];
          comp_q[entry]  <= 1'b0;
        end else begin
          if (live_q[entry] && comp_q[entry] && !need_q[entry]) live_q[entry] <= 1'b0;
          if (comp_fire && rsp_entry == ENTRY_W'(entry)) comp_q[entry] <= 1'b1;
          if (take && dat_entry == ENTRY_W'(entry)) begin
            data_q[entry] <= 1'b1;
            if (!sync_q[entry]) begin
              early_q[entry] <= early_comp;
              if (dat_bad || dat_no_target) need_q[entry] <= 1'b0;
            end
          end
          if (done_expected[entry]) need_q[entry] <= 1'b0;
        end

        // Cycles since the payload until Comp, and since DBIDResp until the
        // payload, each counted from 1 in the cycle after its event
        if (take && dat_entry == ENTRY_W'(entry)) begin
          comp_age_q[entry] <= AGE_W'(1);
        end else if (!live_q[entry] || !data_q[entry] || comp_q[entry]
                     || (comp_fire && rsp_entry == ENTRY_W'(entry))) begin
          comp_age_q[entry] <= '0;
        end else if (comp_age_q[entry] != '1) begin
          comp_age_q[entry] <= comp_age_q[entry] + 1'b1;
        end
        if (dbid_fire && rsp_entry == ENTRY_W'(entry)) begin
          payload_age_q[entry] <= PAYLOAD_AGE_W'(1);
        end else if (!live_q[entry] || data_q[entry]) begin
          payload_age_q[entry] <= '0;
        end else if (payload_age_q[entry] != '1) begin
          payload_age_q[entry] <= payload_age_q[entry] + 1'b1;
        end
      end

      // Contexts
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (capture && int'(capture_ctx) == ctx) begin
          queued_q[ctx] <= 1'b0;
          owed_q[ctx]   <= capture_targets;
          empty_q[ctx]  <= capture_targets == '0;
        end else begin
          empty_q[ctx] <= 1'b0;
          if (answer_owed && int'(rsp_ctx) == ctx) owed_q[ctx] <= owed_q[ctx] & ~answer_source;
          if (ctx < E) begin
            if (take && int'(dat_entry) == ctx && !sync_q[dat_entry] && !dat_bad
                && !dat_no_target) begin
              queued_q[ctx] <= 1'b1;
            end
          end else if (u_core.sync_push) begin
            queued_q[ctx] <= 1'b1;
          end
        end

        // Parts sent and not yet answered, for the progress environment
        for (int node = 0; node < NODES; node++) begin
          if (p2_fire && int'(p2_ctx) == ctx && int'(p2_target) == node) begin
            sent_q[ctx][node]       <= 1'b1;
            answer_age_q[ctx][node] <= ANSWER_AGE_W'(1);
          end else if (rsp_valid && !rsp_other && int'(rsp_ctx) == ctx
                       && int'(rsp_src) == node) begin
            sent_q[ctx][node]       <= 1'b0;
            answer_age_q[ctx][node] <= '0;
          end else if (sent_q[ctx][node] && answer_age_q[ctx][node] != '1) begin
            answer_age_q[ctx][node] <= answer_age_q[ctx][node] + 1'b1;
          end
        end
      end
    end
  end

  logic [OPEN_W-1:0]    live_count;
  logic [DVM_NODES-1:0] owed_all;

  always_comb begin
    live_count = dbid_owed_q;
    for (int entry = 0; entry < E; entry++) live_count += OPEN_W'(live_q[entry]);
    owed_all = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) owed_all |= DVM_NODES'(owed_q[ctx]);
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  m_reset_quiet :
  assume property (@(posedge clk) rst_n || (!alloc_valid && !dat_valid && !rsp_valid));

  // Admission allocates only while the registered count shows a free entry
  m_alloc_room :
  assume property (@(posedge clk) !alloc_valid || alloc.free_count != '0);

  m_alloc_node :
  assume property (@(posedge clk) int'(alloc_src) < NODES);

  m_dat_node :
  assume property (@(posedge clk) int'(dat_src) < NODES);

  m_rsp_node :
  assume property (@(posedge clk) int'(rsp_src) < NODES);

  // A payload names a DBID that was given out. Stray payloads use another
  // opcode, a TxnID past the entries, a second flit or another source.
  m_dat_dbid :
  assume property (@(posedge clk)
      !(dat_valid && dat_kind != 2'd3 && dat_in_range) || live_q[dat_entry]);

  if (PROGRESS) begin : g_progress_env
    m_txsnp_ready :
    assume property (@(posedge clk) !rst_n || txsnp_ready);

    m_txrsp_ready :
    assume property (@(posedge clk) !rst_n || txrsp_ready);

    // No stray flits, so that the bounded run reaches deeper
    m_no_stray :
    assume property (@(posedge clk)
        !(rsp_valid && rsp_other) && !(dat_valid && (dat_kind == 2'd3 || !dat_in_range)));

    // Targets answer only pairs they hold, within ANSWER_MAX cycles of P2
    m_answer_held :
    assume property (@(posedge clk)
        !(rsp_valid && !rsp_other) || (answer_in_range && sent_q[rsp_ctx][rsp_src]));

    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_ctx
      for (genvar node = 0; node < NODES; node++) begin : g_node
        m_answer_due :
        assume property (@(posedge clk)
            !(sent_q[ctx][node] && int'(answer_age_q[ctx][node]) >= ANSWER_MAX)
            || (rsp_valid && !rsp_other && int'(rsp_ctx) == ctx && int'(rsp_src) == node));
      end
    end

    // Requesters send the payload within PAYLOAD_MAX cycles of DBIDResp
    for (genvar entry = 0; entry < E; entry++) begin : g_payload
      m_payload_due :
      assume property (@(posedge clk)
          !(live_q[entry] && !data_q[entry] && int'(payload_age_q[entry]) >= PAYLOAD_MAX)
          || (dat_valid && dat_kind != 2'd3 && dat_in_range && int'(dat_entry) == entry
              && dat_src == src_q[entry]));
    end
  end

  // ===========================================================================
  // Unique DBIDs
  // ===========================================================================
  if (CHECKS[0]) begin : g_dbid
    a_dbid_range :
    assert property (@(posedge clk) !rst_n || !dbid_fire || rsp_in_range);

    a_dbid_fresh :
    assert property (@(posedge clk) !rst_n || !dbid_fire || !live_q[rsp_entry]);

    a_dbid_owed :
    assert property (@(posedge clk) !rst_n || !dbid_fire || dbid_owed_q != '0);

    a_entries :
    assert property (@(posedge clk) !rst_n || int'(live_count) <= E);

    // Comp once, after the payload, and after every answer unless early
    a_comp_live :
    assert property (@(posedge clk)
      !rst_n || !comp_fire
      || (rsp_in_range && live_q[rsp_entry] && data_q[rsp_entry] && !comp_q[rsp_entry]
          && (sync_q[rsp_entry] || early_q[rsp_entry] || !need_q[rsp_entry])));
  end

  // ===========================================================================
  // Answers conserved per context
  // ===========================================================================
  // The answer checks below probe every row bit, because the answer context
  // and source are free inputs
  if (CHECKS[1]) begin : g_answers
    for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_context
      a_done :
      assert property (@(posedge clk) !rst_n || done_seen[ctx] == done_expected[ctx]);
    end

    a_owed_port :
    assert property (@(posedge clk) !rst_n || dom.owed == owed_all);

    // A context is captured only after it was queued, with nothing still owed
    a_capture_fresh :
    assert property (@(posedge clk)
      !rst_n || !capture
      || (int'(capture_ctx) < CONTEXTS && queued_q[capture_ctx] && owed_q[capture_ctx] == '0
          && !empty_q[capture_ctx]));

    // An operation captures the members other than its requester
    a_capture_targets :
    assert property (@(posedge clk)
      !rst_n || !capture || int'(capture_ctx) == E
      || u_core.capture_targets
         == (DVM_NODES'(members) & ~(DVM_NODES'(1) << src_q[capture_ctx[ENTRY_W-1:0]])));

    a_answer_taken :
    assert property (@(posedge clk) !rst_n || u_core.answer_valid == answer_owed);

    a_answer_ctx :
    assert property (@(posedge clk)
      !rst_n || !answer_owed
      || (u_core.answer_ctx == rsp_ctx && u_core.answer_last == answer_emptied
          && u_core.answer_error == rsp_err));

    // Stray answers and taken errors reach the log a cycle later
    a_stray_logged :
    assert property (@(posedge clk)
      !rst_n || (err.type_mask[ERR_STRAY_SNP_RESP] == stray_q
                 && err.type_mask[ERR_SNP_RESP_ERR] == answer_err_q));
  end

  // ===========================================================================
  // Model and table agree
  // ===========================================================================
  // These hold whenever the properties above hold. They are asserted so that
  // the proof engine finds an inductive invariant sooner.
  logic [OPEN_W-1:0] dbid_pending_count;
  logic [OPEN_W-1:0] queued_count;

  always_comb begin
    dbid_pending_count = '0;
    for (int entry = 0; entry < E; entry++) begin
      dbid_pending_count += OPEN_W'(u_core.u_table.dbid_pending_q[entry]);
    end
    queued_count = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) queued_count += OPEN_W'(queued_q[ctx]);
  end

  if (CHECKS[1:0] != '0) begin : g_agree
    a_agree_dbid :
    assert property (@(posedge clk) !rst_n || dbid_owed_q == dbid_pending_count);

    a_agree_queue :
    assert property (@(posedge clk) !rst_n || int'(u_core.u_bcast.count_q) == int'(queued_count));

    for (genvar entry = 0; entry < E; entry++) begin : g_entry
      a_agree_live :
      assert property (@(posedge clk)
          !rst_n || !live_q[entry]
          || (u_core.u_table.valid_q[entry] && !u_core.u_table.dbid_pending_q[entry]
              && u_core.u_table.sync_q[entry] == sync_q[entry]
              && u_core.u_table.data_in_q[entry] == data_q[entry]
              && u_core.u_table.comp_sent_q[entry] == comp_q[entry]
              && (sync_q[entry] || u_core.u_table.need_resp_q[entry] == need_q[entry])
              && (sync_q[entry] || !data_q[entry]
                  || u_core.u_table.early_q[entry] == early_q[entry])));

      // Allocated but not yet named by a DBIDResp, or done and waiting to free
      a_agree_idle :
      assert property (@(posedge clk)
          !rst_n || live_q[entry] || !u_core.u_table.valid_q[entry]
          || u_core.u_table.dbid_pending_q[entry]
          || (u_core.u_table.comp_sent_q[entry] && !u_core.u_table.need_resp_q[entry]));

      // An operation whose answers are owed is queued, captured or emptied
      a_agree_context :
      assert property (@(posedge clk)
          !rst_n || !live_q[entry] || sync_q[entry] || !data_q[entry]
          || (need_q[entry] ? (int'(queued_q[entry]) + int'(owed_q[entry] != '0)
                               + int'(empty_q[entry])) == 1
                            : (!queued_q[entry] && owed_q[entry] == '0 && !empty_q[entry])));
    end
  end

  // ===========================================================================
  // Completion within COMP_MAX cycles of the payload
  // ===========================================================================
  if (PROGRESS) begin : g_progress
    for (genvar entry = 0; entry < E; entry++) begin : g_entry
      a_comp_bound :
      assert property (@(posedge clk) !rst_n || int'(comp_age_q[entry]) <= COMP_MAX);
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================
  // The bound is reached, so the environment leaves it room
  if (PROGRESS) begin : g_progress_cover
    c_bound :
    cover property (@(posedge clk)
        rst_n && comp_fire && rsp_in_range && int'(comp_age_q[rsp_entry]) == COMP_MAX);
  end

  if (CHECKS[0]) begin : g_dbid_cover
    c_reuse :
    cover property (@(posedge clk) rst_n && dbid_fire && comp_q[rsp_entry]);
  end

  if (CHECKS[1]) begin : g_answer_cover
    c_stray :
    cover property (@(posedge clk) rst_n && stray && answer_in_range);

    c_two_answers_left :
    cover property (@(posedge clk) rst_n && answer_owed && !answer_emptied);

    c_sync_done :
    cover property (@(posedge clk) rst_n && done_seen[E] && comp_q != '0);
  end

endmodule
