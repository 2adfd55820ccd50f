// =============================================================================
// bh_dvm_sb.svh : port monitor and scoreboard of the DVM node
// =============================================================================

class bh_dvm_sb;
  bh_dvm_cfg                          cfg;
  bh_dvm_ref                          ref_model;
  virtual bh_tb_chan_if #(REQ_FLIT_W) rxreq_vif;
  virtual bh_tb_chan_if #(RSP_FLIT_W) rxrsp_vif;
  virtual bh_tb_chan_if #(DAT_FLIT_W) rxdat_vif;
  virtual bh_tb_chan_if #(RSP_FLIT_W) txrsp_vif;
  virtual bh_tb_chan_if #(SNP_FLIT_W) txsnp_vif;
  virtual bh_dvm_tb_if                dom_vif;

  // Faults a directed test injects on purpose
  int                                 stray_expected;
  int                                 unknown_payload_expected;
  int                                 req_drop_expected;
  bh_tb_chan_rx #(SNP_FLIT_W)         txsnp_chan;
  bh_tb_link_ctl                      link_ctl;
  bh_dvm_node                         by_id[int];

  // ===========================================================================
  // Measurements
  // ===========================================================================
  int                                 lat_dbid                 [$];
  int                                 lat_retry_ack            [$];
  int                                 lat_bad_comp             [$];
  int                                 lat_p1                   [$];
  int                                 lat_comp                 [$];
  int                                 lat_quick_comp           [$];
  int                                 lat_sync_comp            [$];
  longint                             last_answer_from[int];
  longint                             snoop_cycles             [$];
  int                                 sync_p1_to[int];
  int                                 sync_broadcasts;
  longint                             retry_at[int]                [$];
  int                                 grant_worst;
  int                                 grant_worst_node[int];
  int                                 grant_count;
  int                                 owed_total;
  longint                             grant_cycles             [$];
  int                                 retry_count;
  longint                             last_comp;
  int                                 comps;
  int                                 p2_gaps;
  longint                             sticky_comp[int];
  int                                 sticky_reports;
  int                                 covers_last;

  // Last TXSNP flit, for the P1 and P2 pairing
  bit                                 last_was_p1;
  bit                                 p2_credit_ok;
  int                                 last_ctx;
  int                                 last_tgt;
  longint                             last_snp_cycle;
  node_vec_t                          ack_last;
  node_vec_t                          req_last;

  // ===========================================================================
  // Functional coverage, sampled at every Comp of an allocated operation
  // ===========================================================================
  covergroup comp_cg with function sample (
      int kind, bit early, bit nderr, bit retried, int targets, int covers
  );
    option.per_instance = 1;
    cp_kind: coverpoint kind {
      bins tlbi = {DVM_TLBI};
      bins bpi = {DVM_BPI};
      bins pici = {DVM_PICI};
      bins vici = {DVM_VICI};
      bins sync = {DVM_SYNC};
    }
    cp_early: coverpoint early;
    cp_nderr: coverpoint nderr;
    cp_retried: coverpoint retried;
    cp_targets: coverpoint targets {
      bins none = {0}; bins one = {1}; bins few = {[2 : 7]}; bins many = {[8 : $]};
    }
    cp_covers: coverpoint covers {
      bins none = {0}; bins few = {[1 : 3]}; bins some = {[4 : 15]}; bins many = {[16 : $]};
    }
    x_kind_early: cross cp_kind, cp_early;
    x_kind_nderr: cross cp_kind, cp_nderr;
    x_kind_retried: cross cp_kind, cp_retried;
  endgroup

  function new(bh_dvm_cfg cfg, bh_dvm_ref ref_model, virtual bh_tb_chan_if #(REQ_FLIT_W) rxreq_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) rxrsp_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) rxdat_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) txrsp_vif,
               virtual bh_tb_chan_if #(SNP_FLIT_W) txsnp_vif, virtual bh_dvm_tb_if dom_vif);
    this.cfg       = cfg;
    this.ref_model = ref_model;
    this.rxreq_vif = rxreq_vif;
    this.rxrsp_vif = rxrsp_vif;
    this.rxdat_vif = rxdat_vif;
    this.txrsp_vif = txrsp_vif;
    this.txsnp_vif = txsnp_vif;
    this.dom_vif   = dom_vif;
    comp_cg        = new();
  endfunction

  function void reset();
    last_was_p1 = 0;
    ack_last    = '0;
    req_last    = '0;
    retry_at.delete();
    stray_expected = 0;
    unknown_payload_expected = 0;
    req_drop_expected = 0;
    last_answer_from.delete();
    owed_total = 0;
    grant_cycles.delete();
  endfunction

  // ===========================================================================
  // Per-cycle sampling at the node's ports
  // ===========================================================================
  function void sample ();
    // A P2 may wait while the TX link is out of RUN
    if (link_ctl != null && link_ctl.in_state != LINK_RUN) p2_credit_ok = 0;
    // Same-cycle error events are logged in port order: RXREQ, RXRSP, RXDAT
    if (rxreq_vif.flitv === 1'b1) on_req(rxreq_vif.flit);
    if (rxrsp_vif.flitv === 1'b1) on_snp_resp(rxrsp_vif.flit);
    if (rxdat_vif.flitv === 1'b1) on_dat(rxdat_vif.flit);
    if (txsnp_vif.flitv === 1'b1 && $isunknown(txsnp_vif.flit))
      tb_error($sformatf("TXSNP: flit %h has unknown bits", txsnp_vif.flit));
    if (txrsp_vif.flitv === 1'b1 && $isunknown(txrsp_vif.flit))
      tb_error($sformatf("TXRSP: flit %h has unknown bits", txrsp_vif.flit));
    if (txsnp_vif.flitv === 1'b1) on_snp(txsnp_vif.flit);
    if (txrsp_vif.flitv === 1'b1) on_rsp(txrsp_vif.flit);
    check_ack_falls();
    check_req_falls();
    check_owed();
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  function void on_req(req_flit_t flit);
    int       src;
    int       req_key;
    bh_dvm_op op;
    src = int'(flit.src_id);
    if (flit.opcode == REQ_LCRD_RETURN) return;
    if (flit.opcode == REQ_PCRD_RETURN) begin
      if (flit.pcrd_type == DVM_PCRD_TYPE && ref_model.granted.exists(
              src
          ) && ref_model.granted[src] > 0)
        ref_model.granted[src]--;
      else ref_model.expect_event(ERR_STRAY_PCRD, src, flit.addr);
      return;
    end
    req_key = bh_dvm_ref::key(src, int'(flit.txn_id));
    if (req_drop_expected > 0 && !ref_model.pending.exists(req_key)) begin
      req_drop_expected--;
      return;
    end
    if (!ref_model.pending.exists(req_key)) begin
      tb_error($sformatf(
               "RXREQ: request from node %0d TxnID %0d that no model sent", src, flit.txn_id));
      return;
    end
    op              = ref_model.pending[req_key];
    op.req_cycle    = cycle;
    op.owed_at_req  = owed_total;
    op.req_answered = 0;
    op.allow_retry  = flit.allow_retry;
    if (flit.opcode != REQ_DVM_OP || !dvm_type_legal(
            flit.addr
        ) || flit.size != DVM_SIZE || flit.excl) begin
      op.bad_request = 1;
      ref_model.expect_event(ERR_BAD_REQUEST, src, flit.addr);

      // A bad DVMOp with AllowRetry 0 still uses up a granted credit
      if (flit.opcode == REQ_DVM_OP && !flit.allow_retry && ref_model.granted.exists(
              src
          ) && ref_model.granted[src] > 0)
        ref_model.granted[src]--;
    end else if (!flit.allow_retry) begin
      if (ref_model.granted.exists(src) && ref_model.granted[src] > 0) ref_model.granted[src]--;
      else begin
        op.bad_request = 1;
        ref_model.expect_event(ERR_NO_GRANT, src, flit.addr);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Payloads
  // ---------------------------------------------------------------------------
  function void on_dat(dat_flit_t flit);
    int                          ctx;
    int                          src;
    bh_dvm_op                    op;
    logic     [DATA_CHECK_W-1:0] check;
    bit                          check_bad;
    if (flit.opcode == DAT_LCRD_RETURN) return;
    ctx = int'(flit.txn_id);
    src = int'(flit.src_id);
    if (flit.opcode != DAT_NON_COPY_BACK_WR_DATA) begin
      if (unknown_payload_expected > 0) unknown_payload_expected--;
      else tb_error($sformatf("RXDAT: opcode %0h from node %0d", flit.opcode, src));
      ref_model.expect_event(ERR_UNKNOWN_DBID, src);
      return;
    end
    check = data_check_gen(flit.data);
    check_bad = (check[DVM_PAYLOAD_BYTES-1:0] != flit.data_check[DVM_PAYLOAD_BYTES-1:0]);
    if (!(ref_model.live.exists(
            ctx
        ) && ref_model.live[ctx].src == src && !ref_model.live[ctx].payload_in &&
            !ref_model.live[ctx].retired)) begin
      if (unknown_payload_expected > 0) unknown_payload_expected--;
      else
        tb_error($sformatf(
                 "RXDAT: payload from node %0d for DBID %0d, which waits for none", src, ctx));
      ref_model.expect_event(ERR_UNKNOWN_DBID, src);
      return;
    end
    op               = ref_model.live[ctx];
    op.payload_in    = 1;
    op.payload_cycle = cycle;
    op.payload_bad   = flit.poison[0] || check_bad;
    if (op.payload_bad) ref_model.expect_event(ERR_REQ_DATA_CHECK, src, op.part1);
    if (flit.data[DVM_PART_W-1:0] !== op.part2)
      tb_error($sformatf("RXDAT: payload of %s does not hold its part 2", op.name()));
    ref_model.early_modes(cycle, op.early_may, op.late_may);
    if (op.is_sync) begin
      op.early_may = 0;
      op.late_may  = 1;
      ref_model.syncs_open.push_back(op);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Snoop answers
  // ---------------------------------------------------------------------------
  function void on_snp_resp(rsp_flit_t flit);
    int ctx;
    int src;
    bit err;
    if (flit.opcode == RSP_LCRD_RETURN) return;
    ctx = int'(flit.txn_id);
    src = int'(flit.src_id);
    err = (flit.resp_err != RESP_ERR_OK);
    if (flit.opcode != RSP_SNP_RESP) begin
      if (unknown_payload_expected > 0) unknown_payload_expected--;
      else tb_error($sformatf("RXRSP: opcode %0h from node %0d", flit.opcode, src));
      ref_model.expect_event(ERR_UNKNOWN_DBID, src);
      return;
    end
    last_answer_from[src] = cycle;
    if (ctx == cfg.entries && ref_model.sync_bcast != null && ref_model.sync_bcast.p1_to.exists(
            src
        ) && ref_model.sync_bcast.p2_to.exists(
            src
        ) && !ref_model.sync_bcast.answer_at.exists(
            src
        )) begin
      bh_dvm_sync_bcast bcast;
      bcast = ref_model.sync_bcast;
      bcast.answer_at[src] = cycle;
      ref_model.note_sync_answer(src, bcast);
      if (err) begin
        bcast.answer_err = 1;
        ref_model.expect_event(ERR_SNP_RESP_ERR, src, part_t'(DVM_SYNC));
      end
      if (bcast.complete()) begin
        bcast.last_answer = cycle;
        if (cfg.verbose > 0) tb_info("Sync broadcast has every answer");
      end
      return;
    end
    if (ctx < cfg.entries && ref_model.live.exists(
            ctx
        ) && !ref_model.live[ctx].retired && ref_model.live[ctx].p1_to.exists(
            src
        ) && ref_model.live[ctx].p2_to.exists(
            src
        ) && !ref_model.live[ctx].answer_at.exists(
            src
        )) begin
      bh_dvm_op op;
      op = ref_model.live[ctx];
      op.answer_at[src] = cycle;
      ref_model.note_op_answer(src);
      if (dom_vif.syscoreq[src] === 1'b0 && !op.finish_at.exists(src))
        tb_error(
            $sformatf(
            "node %0d answers %s after dropping SYSCOREQ, and has not finished it", src, op.name()
            ));
      if (err && cfg.verbose > 0) tb_info($sformatf("RespErr from node %0d on %s", src, op.name()));
      if (err) begin
        op.answer_err = 1;
        ref_model.expect_event(ERR_SNP_RESP_ERR, src, op.part1);
        if (op.went_early && !op.err_reported) ref_model.add_sticky(op);
      end
      return;
    end
    if (stray_expected > 0) stray_expected--;
    else
      tb_error($sformatf(
               "RXRSP: SnpResp from node %0d on context %0d, which it does not owe", src, ctx));
    ref_model.expect_event(ERR_STRAY_SNP_RESP, src);
  endfunction

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------
  function void on_snp(snp_flit_t flit);
    int ctx;
    int tgt;
    bit is_p1;
    if (flit.opcode == SNP_LCRD_RETURN) return;
    ctx   = int'(flit.txn_id);
    tgt   = int'(flit.tgt_id);
    is_p1 = (flit.opcode == SNP_DVM_OP_P1);
    snoop_cycles.push_back(cycle);
    if (flit.opcode != SNP_DVM_OP_P1 && flit.opcode != SNP_DVM_OP_P2) begin
      tb_error($sformatf("TXSNP: opcode %0h", flit.opcode));
      return;
    end
    if (int'(flit.src_id) != cfg.home_id) tb_error($sformatf("TXSNP: SrcID %0d", flit.src_id));
    if (!cfg.strap[tgt]) tb_error($sformatf("TXSNP: snoop to NodeID %0d, outside the strap", tgt));
    if (dom_vif.syscoack[tgt] !== 1'b1)
      tb_error($sformatf("TXSNP: snoop to node %0d, whose SYSCOACK is low", tgt));

    // P2 follows its P1 to the same target as the next TXSNP flit
    if (is_p1 && last_was_p1)
      tb_error($sformatf("TXSNP: P1 to node %0d follows a P1 without its P2", tgt));
    if (!is_p1) begin
      if (!last_was_p1 || last_ctx != ctx || last_tgt != tgt)
        tb_error($sformatf(
                 "TXSNP: P2 of context %0d to node %0d without its P1 just before", ctx, tgt));
      else if (cycle != last_snp_cycle + 1) begin
        p2_gaps++;
        if (p2_credit_ok)
          tb_error($sformatf(
                   "TXSNP: P2 to node %0d %0d cycles after its P1 with credits held",
                   tgt,
                   cycle - last_snp_cycle
                   ));
      end
    end
    p2_credit_ok   = is_p1 && txsnp_chan != null && txsnp_chan.granted >= 2;
    last_was_p1    = is_p1;
    last_ctx       = ctx;
    last_tgt       = tgt;
    last_snp_cycle = cycle;

    if (ctx < cfg.entries) on_op_snp(flit, ctx, tgt, is_p1);
    else if (ctx == cfg.entries) on_sync_snp(flit, tgt, is_p1);
    else tb_error($sformatf("TXSNP: TxnID %0d beyond the snoop contexts", ctx));
  endfunction

  function void on_op_snp(snp_flit_t flit, int ctx, int tgt, bit is_p1);
    bh_dvm_op op;
    if (!ref_model.live.exists(ctx) || ref_model.live[ctx].retired) begin
      tb_error($sformatf("TXSNP: snoop on context %0d, which holds no operation", ctx));
      return;
    end
    op = ref_model.live[ctx];
    if (op.is_sync) tb_error($sformatf("TXSNP: %s broadcast on its own entry", op.name()));
    if (!op.payload_in) tb_error($sformatf("TXSNP: %s broadcast before its payload", op.name()));
    if (op.payload_bad) tb_error($sformatf("TXSNP: %s broadcast with a bad payload", op.name()));
    if (tgt == op.src) tb_error($sformatf("TXSNP: %s snooped at its requester", op.name()));
    else if (op.payload_in && ref_model.sure_outside(tgt, op.payload_cycle, cycle))
      tb_error($sformatf(
               "TXSNP: %s sent to node %0d, never a member since its payload", op.name(), tgt));
    if (flit.qos != op.qos[QOS_W-1:0])
      tb_error($sformatf("TXSNP: %s snoop with QoS %0d", op.name(), flit.qos));
    if (is_p1) begin
      if (tgt <= op.last_target)
        tb_error($sformatf(
                 "TXSNP: %s goes to node %0d after node %0d", op.name(), tgt, op.last_target));
      op.last_target = tgt;
      if (op.p1_to.exists(tgt))
        tb_error($sformatf("TXSNP: %s P1 twice to node %0d", op.name(), tgt));
      if (flit.addr !== op.part1)
        tb_error($sformatf("TXSNP: %s P1 carries %h, sent %h", op.name(), flit.addr, op.part1));
      op.p1_to[tgt] = 1;
    end else begin
      if (op.p2_to.exists(tgt))
        tb_error($sformatf("TXSNP: %s P2 twice to node %0d", op.name(), tgt));
      if (flit.addr !== op.part2)
        tb_error($sformatf("TXSNP: %s P2 carries %h, sent %h", op.name(), flit.addr, op.part2));
      op.p2_to[tgt] = 1;
    end
    if (op.first_snoop < 0) begin
      op.first_snoop = cycle;
      lat_p1.push_back(int'(cycle - op.payload_cycle));
      check_queue_order(op);

      // A Comp before the first snoop was early, although no target was
      // sure when it left
      if (op.comp_seen && !op.went_early) begin
        if (!op.early_may)
          tb_error($sformatf("TXSNP: %s broadcast after its Comp, with early Comp off", op.name()));
        op.went_early = 1;
      end
    end
    op.last_snoop = cycle;
  endfunction

  // Broadcasts start in the order of payload arrival. An older operation
  // that had a sure member from its payload until now must have started.
  function void check_queue_order(bh_dvm_op op);
    foreach (ref_model.active[k]) begin
      bh_dvm_op older;
      older = ref_model.active[k];
      if (older == op || older.is_sync || !older.payload_in || older.payload_bad) continue;
      if (older.first_snoop >= 0 || older.payload_cycle >= op.payload_cycle) continue;
      foreach (by_id[n]) begin
        if (ref_model.must_target(older, n)) begin
          tb_error($sformatf(
                   "TXSNP: %s starts before the older %s, which has member %0d",
                   op.name(),
                   older.name(),
                   n
                   ));
          return;
        end
      end
    end
  endfunction

  // The earliest open Sync belongs to the group of this broadcast, so the
  // capture falls after its payload. Requesters of open Syncs may be left out.
  function void open_sync_window(bh_dvm_sync_bcast bcast);
    bcast.window_start = cycle;
    foreach (ref_model.syncs_open[k]) begin
      if (ref_model.syncs_open[k].payload_cycle < bcast.window_start)
        bcast.window_start = ref_model.syncs_open[k].payload_cycle;
      bcast.exclude[ref_model.syncs_open[k].src] = 1;
    end
  endfunction

  // Every operation allocated before the group closed has freed its entry
  // before the Sync broadcast leaves
  function void check_barrier(bh_dvm_sync_bcast bcast);
    string why;
    foreach (ref_model.active[k]) begin
      bh_dvm_op op;
      op = ref_model.active[k];
      if (op.is_sync || op.dbid_cycle < 0 || op.dbid_cycle > bcast.window_start) continue;
      if (!ref_model.finished(op, cycle, why))
        tb_error($sformatf(
                 "TXSNP: Sync broadcast leaves while %s, allocated before its group closed, is not done: %s",
                 op.name(),
                 why
                 ));
    end
  endfunction

  // The broadcast reached every node that was a member, or connected and
  // owing a Sync, over its whole window
  function void check_sync_targets(bh_dvm_sync_bcast bcast);
    for (int n = 0; n < DVM_NODES; n++) begin
      if (bcast.exclude.exists(n) || (bcast.p1_to.exists(n) && bcast.p2_to.exists(n))) continue;
      if (ref_model.sure_member(n, bcast.window_start, bcast.start))
        tb_error($sformatf("Sync broadcast from cycle %0d misses member %0d", bcast.start, n));
      else if (ref_model.must_capture(n, bcast.window_start, bcast.start))
        tb_error($sformatf(
                 "Sync broadcast from cycle %0d misses node %0d, which is connected and owes a Sync",
                 bcast.start,
                 n
                 ));
    end
  endfunction

  function void on_sync_snp(snp_flit_t flit, int tgt, bit is_p1);
    bh_dvm_sync_bcast bcast;
    bcast = ref_model.sync_bcast;
    if (is_p1 && (bcast == null || bcast.comp_after || bcast.p1_to.exists(tgt))) begin
      if (bcast != null && !bcast.complete())
        tb_error("TXSNP: a second Sync broadcast starts while one is in flight");
      bcast       = new();
      bcast.start = cycle;
      bcast.part1 = flit.addr;
      open_sync_window(bcast);
      check_barrier(bcast);
      ref_model.sync_bcast = bcast;
      ref_model.sync_history.push_back(bcast);
      sync_broadcasts++;
      if (cfg.verbose > 0) tb_info($sformatf("Sync broadcast starts at node %0d", tgt));
    end
    if (bcast == null) begin
      tb_error($sformatf("TXSNP: Sync P2 to node %0d with no Sync broadcast", tgt));
      return;
    end
    if (ref_model.syncs_open.size() == 0)
      tb_error($sformatf("TXSNP: Sync broadcast to node %0d with no Sync waiting", tgt));
    else begin
      // QoS is the highest of the group, which holds the earliest open Sync
      int most;
      int earliest;
      most     = 0;
      earliest = 0;
      foreach (ref_model.syncs_open[k]) begin
        if (ref_model.syncs_open[k].qos > most) most = ref_model.syncs_open[k].qos;
        if (ref_model.syncs_open[k].payload_cycle < ref_model.syncs_open[earliest].payload_cycle)
          earliest = k;
      end
      if (int'(flit.qos) > most || int'(flit.qos) < ref_model.syncs_open[earliest].qos)
        tb_error($sformatf(
                 "TXSNP: Sync broadcast with QoS %0d, open Syncs up to %0d", flit.qos, most));
    end
    if (ref_model.syncs_open.size() > 0) begin
      bit one_src;
      one_src = 1;
      foreach (ref_model.syncs_open[k]) begin
        if (ref_model.syncs_open[k].src != ref_model.syncs_open[0].src) one_src = 0;
      end
      if (one_src && tgt == ref_model.syncs_open[0].src)
        tb_error($sformatf("TXSNP: Sync broadcast of node %0d alone snoops node %0d", tgt, tgt));
    end
    if (is_p1 && !ref_model.may_capture(tgt, bcast.window_start, bcast.start))
      tb_error($sformatf(
               "TXSNP: Sync broadcast to node %0d, neither a member nor owing a Sync since cycle %0d",
               tgt,
               bcast.window_start
               ));
    if (is_p1) begin
      if (bcast.p1_to.exists(tgt)) tb_error($sformatf("TXSNP: Sync P1 twice to node %0d", tgt));
      if (flit.addr !== part_t'(DVM_SYNC))
        tb_error($sformatf("TXSNP: Sync P1 carries %h", flit.addr));
      if (tgt <= bcast.last_target)
        tb_error($sformatf(
                 "TXSNP: Sync broadcast goes to node %0d after node %0d", tgt, bcast.last_target));
      bcast.last_target = tgt;
      bcast.p1_to[tgt]  = 1;
      if (sync_p1_to.exists(tgt)) sync_p1_to[tgt]++;
      else sync_p1_to[tgt] = 1;
    end else begin
      if (bcast.p2_to.exists(tgt)) tb_error($sformatf("TXSNP: Sync P2 twice to node %0d", tgt));
      if (flit.addr !== '0) tb_error($sformatf("TXSNP: Sync P2 carries %h", flit.addr));
      bcast.p2_to[tgt] = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Responses to requesters
  // ---------------------------------------------------------------------------
  function void on_rsp(rsp_flit_t flit);
    int       tgt;
    int       req_key;
    bh_dvm_op op;
    if (flit.opcode == RSP_LCRD_RETURN) return;
    tgt     = int'(flit.tgt_id);
    req_key = bh_dvm_ref::key(tgt, int'(flit.txn_id));
    if (int'(flit.src_id) != cfg.home_id) tb_error($sformatf("TXRSP: SrcID %0d", flit.src_id));
    case (flit.opcode)
      RSP_DBID_RESP: begin
        if (!ref_model.pending.exists(
                req_key
            ) || ref_model.pending[req_key].req_cycle < 0 ||
                ref_model.pending[req_key].req_answered) begin
          tb_error($sformatf(
                   "TXRSP: DBIDResp to node %0d TxnID %0d, which asked for none", tgt, flit.txn_id
                   ));
          return;
        end
        op = ref_model.pending[req_key];
        if (op.bad_request) tb_error($sformatf("TXRSP: DBIDResp to the bad request %s", op.name()));
        if (int'(flit.dbid) >= cfg.entries) begin
          tb_error($sformatf("TXRSP: DBID %0d beyond %0d entries", flit.dbid, cfg.entries));
          return;
        end
        if (ref_model.live.exists(int'(flit.dbid)) && !ref_model.live[int'(flit.dbid)].retired)
          ref_model.retire(ref_model.live[int'(flit.dbid)], "handed out again");
        ref_model.pending.delete(req_key);
        if (flit.qos != op.qos[QOS_W-1:0])
          tb_error($sformatf("TXRSP: DBIDResp of %s with QoS %0d", op.name(), flit.qos));
        op.req_answered           = 1;
        op.dbid                   = int'(flit.dbid);
        op.dbid_cycle             = cycle;
        ref_model.live[op.dbid]   = op;
        ref_model.by_txn[req_key] = op;
        ref_model.active.push_back(op);
        lat_dbid.push_back(int'(cycle - op.req_cycle));
        if (cfg.verbose > 1)
          tb_info($sformatf(
                  "DBIDResp to %s, request at %0d with %0d owed",
                  op.name(),
                  op.req_cycle,
                  op.owed_at_req
                  ));
        if (op.allow_retry && op.owed_at_req > 0) owed_check.push_back(op);
      end
      RSP_RETRY_ACK: begin
        if (!ref_model.pending.exists(req_key) || ref_model.pending[req_key].req_answered) begin
          tb_error($sformatf(
                   "TXRSP: RetryAck to node %0d TxnID %0d, which asked for none", tgt, flit.txn_id
                   ));
          return;
        end
        op = ref_model.pending[req_key];
        if (!op.allow_retry)
          tb_error($sformatf("TXRSP: RetryAck to %s sent with AllowRetry 0", op.name()));
        if (flit.pcrd_type != DVM_PCRD_TYPE)
          tb_error($sformatf("TXRSP: RetryAck PCrdType %0d", flit.pcrd_type));
        if (flit.qos != op.qos[QOS_W-1:0])
          tb_error($sformatf("TXRSP: RetryAck of %s with QoS %0d", op.name(), flit.qos));
        lat_retry_ack.push_back(int'(cycle - op.req_cycle));
        op.req_answered = 1;
        if (ref_model.owed.exists(tgt)) ref_model.owed[tgt]++;
        else ref_model.owed[tgt] = 1;
        retry_at[tgt].push_back(cycle);
        retry_count++;
        owed_total++;
        if (cfg.verbose > 1) tb_info($sformatf("RetryAck to %s, %0d owed", op.name(), owed_total));
      end
      RSP_PCRD_GRANT: begin
        int wait_cycles;
        if (!ref_model.owed.exists(tgt) || ref_model.owed[tgt] == 0) begin
          tb_error($sformatf("TXRSP: PCrdGrant to node %0d, which is owed none", tgt));
          return;
        end
        if (flit.pcrd_type != DVM_PCRD_TYPE)
          tb_error($sformatf("TXRSP: PCrdGrant PCrdType %0d", flit.pcrd_type));
        if (flit.txn_id != '0) tb_error($sformatf("TXRSP: PCrdGrant with TxnID %0d", flit.txn_id));
        ref_model.owed[tgt]--;
        owed_total--;
        grant_cycles.push_back(cycle);
        if (cfg.verbose > 1) tb_info($sformatf("PCrdGrant to node %0d, %0d owed", tgt, owed_total));
        if (ref_model.granted.exists(tgt)) ref_model.granted[tgt]++;
        else ref_model.granted[tgt] = 1;
        wait_cycles = int'(cycle - retry_at[tgt].pop_front());
        if (wait_cycles > grant_worst) grant_worst = wait_cycles;
        if (!grant_worst_node.exists(tgt) || wait_cycles > grant_worst_node[tgt])
          grant_worst_node[tgt] = wait_cycles;
        grant_count++;
      end
      RSP_COMP: on_comp(flit, req_key);
      default:  tb_error($sformatf("TXRSP: opcode %0h", flit.opcode));
    endcase
  endfunction

  // A DVMOp with AllowRetry set is retried while any credit is owed. The
  // node's owed count leads the flits by the grant pipeline and by the wait
  // on TXRSP, which the DBIDResp shares, so every grant that leaves up to
  // OWED_SLACK cycles after the DBIDResp counts as made before the request.
  localparam int OWED_SLACK = 11;
  bh_dvm_op owed_check[$];

  function void check_owed();
    while (owed_check.size() > 0 && owed_check[0].dbid_cycle + OWED_SLACK < cycle) begin
      bh_dvm_op op;
      int       grants;
      op = owed_check.pop_front();
      grants = 0;
      foreach (grant_cycles[k]) begin
        if (grant_cycles[k] >= op.req_cycle && grant_cycles[k] <= op.dbid_cycle + OWED_SLACK)
          grants++;
      end
      if (op.owed_at_req > grants)
        tb_error($sformatf(
                 "TXRSP: DBIDResp to %s sent with AllowRetry while %0d credits were owed",
                 op.name(),
                 op.owed_at_req - grants
                 ));
    end
    while (grant_cycles.size() > 0 && grant_cycles[0] + 40 * OWED_SLACK < cycle) begin
      void'(grant_cycles.pop_front());
    end
  endfunction

  function void on_comp(rsp_flit_t flit, int req_key);
    bh_dvm_op op;
    comps++;
    last_comp = cycle;

    // A bad request has no entry and gets one Comp with NDERR
    if (ref_model.pending.exists(
            req_key
        ) && ref_model.pending[req_key].bad_request && !ref_model.pending[req_key].req_answered &&
            ref_model.pending[req_key].req_cycle >= 0) begin
      op = ref_model.pending[req_key];
      ref_model.pending.delete(req_key);
      op.req_answered = 1;
      op.comp_seen    = 1;
      op.comp_cycle   = cycle;
      op.comp_err     = flit.resp_err;
      lat_bad_comp.push_back(int'(cycle - op.req_cycle));
      if (flit.dbid != '0 || flit.resp != RESP_I)
        tb_error(
            $sformatf(
            "TXRSP: Comp of bad request %s with DBID %0d, Resp %0d", op.name(), flit.dbid, flit.resp
            ));
      if (flit.resp_err !== RESP_ERR_NDERR)
        tb_error($sformatf(
                 "TXRSP: bad request %s completes with RespErr %0d", op.name(), flit.resp_err));
      return;
    end
    if (!ref_model.by_txn.exists(req_key)) begin
      tb_error(
          $sformatf(
          "TXRSP: Comp to node %0d TxnID %0d, which waits for none", req_key >> TXNID_W, flit.txn_id
          ));
      return;
    end
    op = ref_model.by_txn[req_key];
    ref_model.by_txn.delete(req_key);
    if (op.comp_seen) tb_error($sformatf("TXRSP: second Comp of %s", op.name()));
    if (!op.payload_in) tb_error($sformatf("TXRSP: Comp of %s before its payload", op.name()));
    op.comp_seen  = 1;
    op.comp_cycle = cycle;
    op.comp_err   = flit.resp_err;
    if (int'(flit.dbid) != op.dbid || flit.resp != RESP_I || flit.qos != op.qos[QOS_W-1:0])
      tb_error($sformatf(
               "TXRSP: Comp of %s with DBID %0d, Resp %0d, QoS %0d",
               op.name(),
               flit.dbid,
               flit.resp,
               flit.qos
               ));
    if (cfg.verbose > 0)
      tb_info($sformatf(
              "Comp of %s, RespErr %0d, payload at %0d", op.name(), op.comp_err, op.payload_cycle));
    if (op.is_sync) check_sync_comp(op);
    else check_op_comp(op);
    if (!op.is_sync) covers_last = 0;
    comp_cg.sample(int'(dvm_type(op.part1)), op.went_early, op.comp_err === RESP_ERR_NDERR,
                   op.retries > 0, op.p1_to.size(), covers_last);
  endfunction

  function void check_op_comp(bh_dvm_op op);
    string why;
    bit    complete;
    if (op.payload_bad || op.p1_to.size() == 0)
      lat_quick_comp.push_back(int'(cycle - op.payload_cycle));
    if (op.payload_bad) begin
      if (op.comp_err !== RESP_ERR_NDERR)
        tb_error($sformatf(
                 "TXRSP: %s with a bad payload completes with RespErr %0d", op.name(), op.comp_err
                 ));
      return;
    end
    complete = ref_model.finished(op, cycle, why);
    if (!complete) begin
      if (!op.early_may)
        tb_error($sformatf("TXRSP: Comp of %s while %s, with early Comp off", op.name(), why));
      else if (op.comp_err !== RESP_ERR_OK)
        tb_error($sformatf("TXRSP: early Comp of %s with RespErr %0d", op.name(), op.comp_err));
      op.went_early = 1;
      if (op.p1_to.size() > 0) lat_quick_comp.push_back(int'(cycle - op.payload_cycle));
      if (op.answer_err) ref_model.add_sticky(op);
      return;
    end
    if (op.answer_err && op.comp_err === RESP_ERR_OK && op.early_may) begin
      op.went_early = 1;
      ref_model.add_sticky(op);
      return;
    end
    if (op.answer_err && op.comp_err !== RESP_ERR_NDERR)
      tb_error($sformatf(
               "TXRSP: %s answered with RespErr completes with RespErr %0d", op.name(), op.comp_err
               ));
    if (!op.answer_err && op.comp_err !== RESP_ERR_OK)
      tb_error($sformatf("TXRSP: %s completes with RespErr %0d, expected OK", op.name(), op.comp_err
               ));
    if (op.comp_err === RESP_ERR_NDERR && !op.late_may)
      tb_error($sformatf("TXRSP: %s reports a target error in an early Comp", op.name()));
    if (op.p1_to.size() > 0 && op.answers_done() >= 0)
      lat_comp.push_back(int'(cycle - op.answers_done()));
  endfunction

  // The Sync's own requester is left out of the promise of its Comp
  function void check_translation(bh_dvm_op sync, bh_dvm_op op);
    if (dvm_type(op.part1) != DVM_TLBI || !op.part1[DVM_P1_ADDR_VALID] || op.payload_bad) return;
    foreach (op.p1_to[n]) begin
      if (n == sync.src) continue;
      if (by_id.exists(n) && by_id[n].powered && by_id[n].tlb.holds(op.part1, op.part2))
        tb_error(
            $sformatf(
            "Comp of %s while node %0d still holds the translation of %s", sync.name(), n, op.name()
            ));
    end
  endfunction

  // Every target of a covered operation other than the Sync's requester has
  // finished it, those that left the domain or the enable mask included
  function void check_finished(bh_dvm_op sync, bh_dvm_op op);
    if (op.is_sync || op.bad_request || op.payload_bad) return;
    foreach (op.p1_to[n]) begin
      if (n == sync.src || !by_id.exists(n) || op.finish_at.exists(n)) continue;
      tb_error($sformatf(
               "Comp of %s while node %0d has not finished the covered %s%s",
               sync.name(),
               n,
               op.name(),
               (dom_vif.syscoack[n] === 1'b1) ? "" : ", and has left the domain"
               ));
    end
  endfunction

  function void check_sync_comp(bh_dvm_op sync);
    bh_dvm_op         list         [$];
    bh_dvm_sync_bcast group;
    bit               covered      [int];
    bit               cause;
    bit               sticky_cause;
    bit               same_group;
    string            why;

    // Barrier: every operation the Sync covers is done everywhere, and no
    // target that a covered TLBI reached still holds its translation
    ref_model.covered(sync, list);
    covers_last = list.size();
    foreach (list[k]) begin
      covered[list[k].serial] = 1;
      if (!ref_model.finished(list[k], cycle, why))
        tb_error($sformatf(
                 "TXRSP: Comp of %s while the covered %s is not done: %s",
                 sync.name(),
                 list[k].name(),
                 why
                 ));
      check_translation(sync, list[k]);
      check_finished(sync, list[k]);
    end

    // The group's broadcast started after this payload and has every answer
    group = null;
    foreach (ref_model.sync_history[k]) begin
      bh_dvm_sync_bcast bcast;
      bcast = ref_model.sync_history[k];
      if (bcast.start > sync.payload_cycle && bcast.complete()) group = bcast;
    end
    if (group != null && !group.comp_after) begin
      lat_sync_comp.push_back(int'(cycle - group.last_answer));
      check_sync_targets(group);
    end
    if (group != null) group.comp_after = 1;
    if (group == null && !sync.payload_bad) begin
      foreach (by_id[n]) begin
        if (n != sync.src && ref_model.must_capture(n, sync.payload_cycle, cycle)) begin
          tb_error($sformatf(
                   "TXRSP: Comp of %s with no Sync broadcast, target %0d", sync.name(), n));
          break;
        end
      end
    end

    // RespErr: its own payload, the answers of a Sync broadcast that may be
    // its group's, or an early-Comp error of its requester. Every Sync of one
    // requester in a group reports the errors that the group sampled for it,
    // so a sticky report of another Sync of the requester after this payload
    // may explain it too.
    cause        = sync.payload_bad;
    sticky_cause = 0;
    foreach (ref_model.sync_history[k]) begin
      bh_dvm_sync_bcast bcast;
      bcast = ref_model.sync_history[k];
      if (bcast.start > sync.payload_cycle && bcast.complete() && bcast.answer_err) cause = 1;
    end
    same_group = sticky_comp.exists(sync.src) && sticky_comp[sync.src] >= sync.payload_cycle;
    cause |= same_group;
    if (sync.comp_err === RESP_ERR_NDERR) begin
      if (ref_model.sticky.exists(sync.src)) begin
        bh_dvm_op keep[$];
        for (int k = 0; k < ref_model.sticky[sync.src].size(); k++) begin
          bh_dvm_op op;
          op = ref_model.sticky[sync.src][k];

          // The sticky bit is set when the entry frees, after its last answer,
          // and the group samples it before its broadcast starts
          if (!ref_model.finished(op, (group != null) ? group.start : cycle, why)) begin
            keep.push_back(op);
            continue;
          end
          sticky_cause = 1;

          // An error that this Sync does not cover may have gone to this Sync
          // or may go to a later one, so it stays a possible cause until a
          // Sync that covers it completes
          if (covered.exists(op.serial)) continue;
          op.err_reported = 1;
          keep.push_back(op);
        end
        ref_model.sticky[sync.src] = keep;
      end
      if (sticky_cause) begin
        sticky_comp[sync.src] = cycle;
        sticky_reports++;
      end
      cause |= sticky_cause;
      if (!cause) begin
        tb_error($sformatf("TXRSP: %s completes with NDERR and no error to report", sync.name()));
        explain_sync(sync, list, group);
      end
    end else if (sync.comp_err === RESP_ERR_OK) begin
      if (sync.payload_bad)
        tb_error($sformatf("TXRSP: %s completes OK, expected NDERR", sync.name()));
      if (ref_model.sticky.exists(sync.src)) begin
        bh_dvm_op keep[$];
        for (int k = 0; k < ref_model.sticky[sync.src].size(); k++) begin
          bh_dvm_op op;
          op = ref_model.sticky[sync.src][k];
          if (covered.exists(op.serial) && !op.err_reported)
            tb_error($sformatf(
                     "TXRSP: %s completes OK, but the covered %s had a target RespErr",
                     sync.name(),
                     op.name()
                     ));
          if (!covered.exists(op.serial)) keep.push_back(op);
        end
        ref_model.sticky[sync.src] = keep;
      end
    end else begin
      tb_error($sformatf("TXRSP: %s completes with RespErr %0d", sync.name(), sync.comp_err));
    end
    foreach (ref_model.syncs_open[k]) begin
      if (ref_model.syncs_open[k] == sync) begin
        ref_model.syncs_open.delete(k);
        break;
      end
    end
  endfunction

  function void explain_sync(bh_dvm_op sync, bh_dvm_op list[$], bh_dvm_sync_bcast group);
    tb_info($sformatf(
            "  payload at %0d, group broadcast %s",
            sync.payload_cycle,
            group == null ? "none" : $sformatf(
                "from %0d, error %0d", group.start, group.answer_err
            )
            ));
    foreach (list[k]) begin
      tb_info($sformatf(
              "  covers %s: payload %0d, Comp %0d RespErr %0d, answer error %0d, early %0d (may %0d%0d)",
              list[k].name(),
              list[k].payload_cycle,
              list[k].comp_cycle,
              list[k].comp_err,
              list[k].answer_err,
              list[k].went_early,
              list[k].early_may,
              list[k].late_may
              ));
    end
    foreach (ref_model.registered[k]) begin
      bh_dvm_op op;
      op = ref_model.registered[k];
      if (op.src == sync.src && op.answer_err && !op.is_sync)
        tb_info($sformatf(
                "  own %s: payload %0d, Comp %0d RespErr %0d, early %0d (may %0d%0d), reported %0d",
                op.name(),
                op.payload_cycle,
                op.comp_cycle,
                op.comp_err,
                op.went_early,
                op.early_may,
                op.late_may,
                op.err_reported
                ));
    end
  endfunction

  // A broadcast that may have captured the node has not yet passed it in
  // its walk, or the node still owes an answer
  function bit may_owe(int node);
    foreach (ref_model.active[k]) begin
      bh_dvm_op op;
      op = ref_model.active[k];
      if (op.owes(node)) return 1;
      if (op.payload_in && !op.payload_bad && !op.p1_to.exists(
              node
          ) && op.last_target < node && (op.first_snoop < 0 || op.answers_done() < 0 ||
                                         !op.comp_seen) && ref_model.may_target(
              op, node
          ))
        return 1;
    end
    if (ref_model.sync_bcast != null) begin
      if (ref_model.sync_bcast.owes(node)) return 1;
      if (!ref_model.sync_bcast.comp_after && ref_model.sync_bcast.last_target < node) return 1;
    end
    if (ref_model.syncs_open.size() > 0) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // SYSCOACK falls only when nothing is owed by that node
  // ---------------------------------------------------------------------------
  // SYSCOACK falls only after the node has been out of the connected vector
  // for two cycles, which starts at the edge that samples the SYSCOREQ fall.
  // The monitor sees an output one cycle after the edge that changes it.
  localparam int ACK_FALL_MIN = 4;

  function void check_ack_falls();
    node_vec_t ack;
    node_vec_t fell;
    ack = dom_vif.syscoack;
    fell = ack_last & ~ack;
    ack_last = ack;
    if (fell == '0) return;
    for (int n = 0; n < DVM_NODES; n++) begin
      if (!fell[n]) continue;
      if (ref_model.req_cycle.exists(n) && ref_model.req_cycle[n].size() > 0 &&
          ref_model.ack_cycle.exists(n) && ref_model.ack_cycle[n].size() > 0) begin
        longint req_fall;
        req_fall = ref_model.req_cycle[n][$];
        if (!ref_model.req_value[n][$] && ref_model.ack_value[n][$] &&
            ref_model.ack_cycle[n][$] < req_fall && cycle - req_fall < ACK_FALL_MIN)
          tb_error($sformatf(
                   "SYSCOACK[%0d] falls %0d cycles after SYSCOREQ, before two cycles out of the connected vector",
                   n,
                   cycle - req_fall
                   ));
      end
      foreach (ref_model.active[k]) begin
        bh_dvm_op op;
        op = ref_model.active[k];
        if (op.owes(n))
          tb_error($sformatf(
                   "SYSCOACK[%0d] falls while node %0d owes an answer to %s", n, n, op.name()));
        else if (op.first_snoop >= 0 && ref_model.must_target(
                op, n
            ) && !(op.p1_to.exists(
                n
            ) && op.p2_to.exists(
                n
            )))
          tb_error($sformatf(
                   "SYSCOACK[%0d] falls before %s, which captured it, sent both parts", n, op.name()
                   ));
      end
      if (ref_model.sync_bcast != null && ref_model.sync_bcast.owes(n))
        tb_error($sformatf("SYSCOACK[%0d] falls while node %0d owes a Sync answer", n, n));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SYSCOREQ falls only once the node has finished every pair it holds
  // ---------------------------------------------------------------------------
  function void check_req_falls();
    node_vec_t req;
    node_vec_t fell;
    req      = dom_vif.syscoreq;
    fell     = req_last & ~req;
    req_last = req;
    if (fell == '0) return;
    for (int n = 0; n < DVM_NODES; n++) begin
      if (!fell[n]) continue;
      foreach (ref_model.registered[k]) begin
        bh_dvm_op op;
        op = ref_model.registered[k];
        if (op.held_at.exists(n) && !op.finish_at.exists(n))
          tb_error($sformatf(
                   "SYSCOREQ[%0d] falls while node %0d holds %s unfinished", n, n, op.name()));
      end
    end
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================
  // Once every node has completed a Sync after its last operation, every
  // early-Comp error has been reported
  function void check_reported();
    foreach (ref_model.sticky[src]) begin
      for (int k = 0; k < ref_model.sticky[src].size(); k++) begin
        if (!ref_model.sticky[src][k].err_reported)
          tb_error($sformatf(
                   "target RespErr of %s never reported to node %0d",
                   ref_model.sticky[src][k].name(),
                   src
                   ));
      end
    end
  endfunction

  function void final_check();
    string why;
    foreach (ref_model.registered[k]) begin
      bh_dvm_op op;
      op = ref_model.registered[k];
      if (!op.comp_seen) tb_error($sformatf("%s never completed", op.name()));
      else if (!op.bad_request && !op.payload_bad && op.owed() > 0)
        tb_error($sformatf("%s still owes %0d answers at the end", op.name(), op.owed()));
      else if (!op.retired && !ref_model.finished(op, cycle, why))
        tb_error($sformatf("%s is not done at the end: %s", op.name(), why));
    end
    if (stray_expected > 0)
      tb_error($sformatf("%0d injected SnpResps never arrived", stray_expected));
  endfunction

endclass
