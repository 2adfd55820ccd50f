// =============================================================================
// bh_dvm_node.svh : requester and target model of one mesh node
// =============================================================================

class bh_dvm_sync_wait;
  int     ctx;
  part_t  part1;
  part_t  part2;
  int     needs [$];
  longint ready      = -1;
endclass

class bh_dvm_node;
  localparam int LAZY_MAX = 30;

  int id;
  bh_dvm_cfg cfg;
  bh_dvm_mesh mesh;
  bh_dvm_ref ref_model;
  bh_dvm_tlb tlb;
  bit powered;
  bit leaving;
  bh_dvm_node peers[$];

  // ===========================================================================
  // Requester state
  // ===========================================================================
  int ops_left;
  int completed;
  int issued;
  bh_dvm_op plan[$];  // in program order, not sent yet
  bh_dvm_op waiting[int];  // sent, no DBIDResp, RetryAck or Comp yet
  bh_dvm_op retried[$];  // oldest first
  int grants;
  bh_dvm_op live[int];  // DBIDResp seen, no Comp yet
  bh_dvm_op since_sync[$];  // had DBIDResp, not covered by a finished Sync
  bh_dvm_op payload_q[$];
  longint payload_at[$];
  bh_dvm_op resend_q[$];
  longint resend_at[$];
  int next_txn;
  longint next_issue;
  bit hold_issue;
  int retries;
  int pcrd_returns;

  // ===========================================================================
  // Target state
  // ===========================================================================
  part_t slot_p1[int];
  part_t slot_p2[int];
  int p2_unfinished[int][$];
  int first_unfinished[int][$];
  bit unfinished[int];
  int next_order;
  int pend_ctx[$];
  int pend_order[$];
  int lazy_order[$];
  longint lazy_due[$];
  part_t lazy_p1[$];
  part_t lazy_p2[$];
  bh_dvm_op lazy_op[$];
  longint pend_due[$];
  part_t pend_p1[$];
  part_t pend_p2[$];
  bh_dvm_op pend_op[$];
  bh_dvm_sync_wait sync_waits[$];
  int snoops;
  int p2_first;

  // Directed controls: answer with RespErr, or hold the answer, for the
  // operation whose part 1 is listed
  bit err_part1[part_t];
  longint hold_part1[part_t];
  longint hold_all_until;

  // Directed control: finish the listed operation this many cycles after
  // its answer, unless the node is leaving
  int late_part1[part_t];

  function new(int id, bh_dvm_cfg cfg, bh_dvm_mesh mesh, bh_dvm_ref ref_model);
    this.id        = id;
    this.cfg       = cfg;
    this.mesh      = mesh;
    this.ref_model = ref_model;
    tlb            = new();
    reset();
  endfunction

  function void reset();
    plan.delete();
    waiting.delete();
    retried.delete();
    live.delete();
    since_sync.delete();
    payload_q.delete();
    payload_at.delete();
    resend_q.delete();
    resend_at.delete();
    grants     = 0;
    next_issue = 0;
    slot_p1.delete();
    slot_p2.delete();
    p2_unfinished.delete();
    first_unfinished.delete();
    unfinished.delete();
    pend_ctx.delete();
    pend_order.delete();
    lazy_order.delete();
    lazy_due.delete();
    lazy_p1.delete();
    lazy_p2.delete();
    lazy_op.delete();
    pend_due.delete();
    pend_p1.delete();
    pend_p2.delete();
    pend_op.delete();
    sync_waits.delete();
    hold_all_until = 0;
    late_part1.delete();
    tlb.reset();
  endfunction

  function int outstanding();
    return waiting.size() + retried.size() + resend_q.size() + live.size() + plan.size();
  endfunction

  // A node drops SYSCOREQ only once every operation it holds is finished
  function bit finished_all();
    return unfinished.size() == 0;
  endfunction

  function bit idle();
    return outstanding() == 0 && payload_q.size() == 0 && pend_ctx.size() == 0 &&
        sync_waits.size() == 0 && slot_p1.size() == 0 && slot_p2.size() == 0 &&
        lazy_order.size() == 0;
  endfunction

  // ===========================================================================
  // Requester
  // ===========================================================================
  function bh_dvm_op make_op(logic [DVM_TYPE_W-1:0] kind);
    bh_dvm_op op;
    int qos;
    qos = (id == cfg.qos_zero_node) ? 0 : (cfg.qos_zero_node >= 0 && cfg.qos_high_others) ? 15 :
        $urandom_range(15);
    op = new(id, 0, qos, kind);

    // Every powered node caches the translation of an address TLBI first
    if (kind == DVM_TLBI && op.part1[DVM_P1_ADDR_VALID]) begin
      foreach (peers[k]) if (peers[k].powered) peers[k].tlb.load(op.part1, op.part2);
    end
    return op;
  endfunction

  function void enqueue(bh_dvm_op op);
    plan.push_back(op);
  endfunction

  function int free_txn();
    while (waiting.exists(
        next_txn
    ) || live.exists(
        next_txn
    ) || txn_in_retry(
        next_txn
    ))
    next_txn = (next_txn + 1) % (1 << TXNID_W);
    free_txn = next_txn;
    next_txn = (next_txn + 1) % (1 << TXNID_W);
  endfunction

  function bit txn_in_retry(int txn_id);
    foreach (retried[k]) if (retried[k].txn_id == txn_id) return 1;
    foreach (resend_q[k]) if (resend_q[k].txn_id == txn_id) return 1;
    return 0;
  endfunction

  // A Sync leaves only once every earlier DVMOp of this node has had its
  // DBIDResp, because one it overtakes cannot be covered by it
  function bit sync_may_leave();
    return waiting.size() == 0 && retried.size() == 0 && resend_q.size() == 0;
  endfunction

  function req_flit_t req_flit(bh_dvm_op op, bit allow_retry);
    req_flit_t flit;
    flit             = '0;
    flit.qos         = op.qos[QOS_W-1:0];
    flit.tgt_id      = cfg.home_id[NODEID_W-1:0];
    flit.src_id      = id[NODEID_W-1:0];
    flit.txn_id      = op.txn_id[TXNID_W-1:0];
    flit.opcode      = op.opcode;
    flit.size        = op.size;
    flit.excl        = op.excl;
    flit.addr        = op.part1;
    flit.allow_retry = allow_retry;
    flit.pcrd_type   = DVM_PCRD_TYPE;

    // Fields the node ignores
    if (cfg.junk_fields) begin
      flit.tgt_id        = $urandom();
      flit.return_nid    = $urandom();
      flit.return_txn_id = $urandom();
      flit.order         = $urandom();
      flit.lpid          = $urandom();
      flit.exp_comp_ack  = $urandom();
      flit.snp_me        = $urandom();
      flit.endian        = $urandom();
      flit.dmt_resp      = $urandom();
      flit.dmt_resp_err  = $urandom();
    end
    return flit;
  endfunction

  function void send(bh_dvm_op op);
    op.txn_id      = free_txn();
    op.sent_cycle  = cycle;
    op.allow_retry = !op.no_grant;
    if (op.is_sync) op.rule_cover = since_sync;
    waiting[op.txn_id] = op;
    ref_model.register(op);
    issued++;
    mesh.send_req(req_flit(op, op.allow_retry));
    if (cfg.verbose > 0) tb_info($sformatf("node %0d sends %s", id, op.name()));
  endfunction

  function void issue();
    if (plan.size() == 0 && ops_left > 0 && !hold_issue && cycle >= next_issue &&
        outstanding() < cfg.outstanding) begin
      plan.push_back(make_op(dvm_random_type(cfg.sync_pct)));
      ops_left--;
      next_issue = cycle + $urandom_range(cfg.issue_gap_max);
    end
    if (plan.size() == 0) return;
    if (plan[0].is_sync && !sync_may_leave()) return;
    send(plan.pop_front());
  endfunction

  function void send_payload(bh_dvm_op op);
    dat_flit_t flit;
    flit         = '0;
    flit.tgt_id  = cfg.home_id[NODEID_W-1:0];
    flit.src_id  = id[NODEID_W-1:0];
    flit.txn_id  = op.dbid[TXNID_W-1:0];
    flit.opcode  = DAT_NON_COPY_BACK_WR_DATA;
    flit.data_id = DATA_ID_LOW;
    flit.be      = BE_W'(8'hFF);
    flit.data    = DATA_W'(op.part2);
    if (cfg.junk_fields) begin
      flit.tgt_id                           = $urandom();
      flit.home_nid                         = $urandom();
      flit.resp                             = $urandom();
      flit.resp_err                         = $urandom();
      flit.fwd_state                        = $urandom();
      flit.dbid                             = $urandom();
      flit.data_id                          = $urandom();
      flit.be                               = {$urandom(), $urandom()};
      flit.data[DVM_PAYLOAD_W-1:DVM_PART_W] = $urandom();
      for (int w = DVM_PAYLOAD_W / 32; w < DATA_W / 32; w++) flit.data[w*32+:32] = $urandom();
    end
    flit.data_check = data_check_gen(flit.data);
    if (cfg.junk_fields) begin
      flit.data_check[DATA_CHECK_W-1:DVM_PAYLOAD_BYTES] = $urandom();
      flit.poison[POISON_W-1:1] = $urandom();
    end
    if (op.poison) flit.poison[0] = 1'b1;
    if (op.bad_check) begin
      int flip_byte = $urandom_range(DVM_PAYLOAD_BYTES - 1);
      flit.data_check[flip_byte] ^= 1'b1;
    end
    mesh.send_dat(flit);
  endfunction

  function void requester_tick();
    int k;

    // Payloads follow DBIDResp after their own delays
    k = 0;
    while (k < payload_q.size()) begin
      if (payload_at[k] <= cycle && !payload_q[k].hold_payload) begin
        send_payload(payload_q[k]);
        payload_q.delete(k);
        payload_at.delete(k);
      end else k++;
    end

    // A grant resends the oldest retried request, or goes back unused
    if (grants > 0 && retried.size() > 0) begin
      bh_dvm_op op;
      grants--;
      op = retried.pop_front();
      if ($urandom_range(99) < cfg.pcrd_return_pct) begin
        req_flit_t flit;
        flit        = req_flit(op, 0);
        flit.opcode = REQ_PCRD_RETURN;
        flit.addr   = '0;
        flit.txn_id = '0;
        pcrd_returns++;
        mesh.send_req(flit);
        op.allow_retry = 1;
        resend_q.push_back(op);
        resend_at.push_back(cycle + $urandom_range(cfg.resend_delay_max));
      end else begin
        op.allow_retry = 0;
        if (op.bad_resend) op.part1[DVM_P1_TYPE_LSB+:DVM_TYPE_W] = DVM_TYPE_W'(6);
        resend_q.push_back(op);
        resend_at.push_back(cycle + $urandom_range(cfg.resend_delay_max));
      end
    end
    k = 0;
    while (k < resend_q.size()) begin
      if (resend_at[k] <= cycle) begin
        bh_dvm_op op;
        op = resend_q[k];
        resend_q.delete(k);
        resend_at.delete(k);
        waiting[op.txn_id] = op;
        mesh.send_req(req_flit(op, op.allow_retry));
      end else k++;
    end

    issue();
  endfunction

  function void receive_rsp(rsp_flit_t flit);
    int       txn_id;
    bh_dvm_op op;
    txn_id = int'(flit.txn_id);
    case (flit.opcode)
      RSP_DBID_RESP: begin
        if (!waiting.exists(txn_id)) begin
          tb_error($sformatf("node %0d: DBIDResp for TxnID %0d, which waits for none", id, txn_id));
          return;
        end
        op = waiting[txn_id];
        waiting.delete(txn_id);
        op.have_dbid = 1;
        op.dbid      = int'(flit.dbid);
        live[txn_id] = op;
        since_sync.push_back(op);
        payload_q.push_back(op);
        payload_at.push_back(cycle + $urandom_range(
                             (op.is_sync && cfg.sync_payload_delay_max >= 0) ?
                             cfg.sync_payload_delay_max : cfg.payload_delay_max
                             ));
      end
      RSP_RETRY_ACK: begin
        if (!waiting.exists(txn_id)) begin
          tb_error($sformatf("node %0d: RetryAck for TxnID %0d, which waits for none", id, txn_id));
          return;
        end
        op = waiting[txn_id];
        waiting.delete(txn_id);
        op.retries++;
        retries++;
        retried.push_back(op);
      end
      RSP_PCRD_GRANT: grants++;
      RSP_COMP: begin
        if (live.exists(txn_id)) begin
          op = live[txn_id];
          live.delete(txn_id);
        end else if (waiting.exists(txn_id)) begin
          op = waiting[txn_id];
          waiting.delete(txn_id);
        end else begin
          tb_error($sformatf("node %0d: Comp for TxnID %0d, which waits for none", id, txn_id));
          return;
        end
        op.done = 1;
        completed++;
        if (op.is_sync) begin
          bit in_rule[int];
          bh_dvm_op keep[$];
          foreach (op.rule_cover[k]) in_rule[op.rule_cover[k].serial] = 1;
          foreach (since_sync[k]) begin
            if (!in_rule.exists(since_sync[k].serial)) keep.push_back(since_sync[k]);
          end
          since_sync = keep;
        end
      end
      default: tb_error($sformatf("node %0d: RSP opcode %0h from the DVM node", id, flit.opcode));
    endcase
  endfunction

  // ===========================================================================
  // Target
  // ===========================================================================
  function void receive_snp(snp_flit_t flit);
    int ctx;
    ctx = int'(flit.txn_id);
    snoops++;
    if (!powered) tb_error($sformatf("node %0d: snoop while powered down", id));

    // Pairs still unfinished when the first part of a context arrives
    if (!slot_p1.exists(ctx) && !slot_p2.exists(ctx)) begin
      first_unfinished[ctx].delete();
      foreach (unfinished[order]) first_unfinished[ctx].push_back(order);
    end
    case (flit.opcode)
      SNP_DVM_OP_P1: begin
        if (slot_p1.exists(ctx)) tb_error($sformatf("node %0d: second P1 on context %0d", id, ctx));
        slot_p1[ctx] = flit.addr;
      end
      SNP_DVM_OP_P2: begin
        if (slot_p2.exists(ctx)) tb_error($sformatf("node %0d: second P2 on context %0d", id, ctx));
        if (!slot_p1.exists(ctx)) p2_first++;
        slot_p2[ctx] = flit.addr;
        p2_unfinished[ctx].delete();
        foreach (unfinished[order]) p2_unfinished[ctx].push_back(order);
      end
      default: begin
        tb_error($sformatf("node %0d: snoop opcode %0h", id, flit.opcode));
        return;
      end
    endcase
    if (slot_p1.exists(ctx) && slot_p2.exists(ctx)) pair_done(ctx);
  endfunction

  function void pair_done(int ctx);
    part_t part1;
    part_t part2;
    part1 = slot_p1[ctx];
    part2 = slot_p2[ctx];
    slot_p1.delete(ctx);
    slot_p2.delete(ctx);
    if (dvm_is_sync(part1)) begin
      bh_dvm_sync_wait wait_entry;
      wait_entry       = new();
      wait_entry.ctx   = ctx;
      wait_entry.part1 = part1;
      wait_entry.part2 = part2;
      // A Sync waits for what was held at its first part, or at its second,
      // which is more than the rule asks
      wait_entry.needs = $urandom_range(1) ? first_unfinished[ctx] : p2_unfinished[ctx];
      sync_waits.push_back(wait_entry);
    end else begin
      longint   due;
      bh_dvm_op op;
      due = cycle + $urandom_range(cfg.answer_delay_max, cfg.answer_delay_min);

      // The entry cannot be reused before this answer, so the context still
      // names the operation
      op  = null;
      if (ref_model.live.exists(ctx) && !ref_model.live[ctx].retired) begin
        op = ref_model.live[ctx];
        op.held_at[id] = cycle;
      end
      if (hold_part1.exists(part1) && hold_part1[part1] > due) due = hold_part1[part1];
      if (hold_all_until > due) due = hold_all_until;
      unfinished[next_order] = 1;
      pend_ctx.push_back(ctx);
      pend_order.push_back(next_order);
      pend_due.push_back(due);
      pend_p1.push_back(part1);
      pend_p2.push_back(part2);
      pend_op.push_back(op);
      next_order++;
    end
    p2_unfinished.delete(ctx);
    first_unfinished.delete(ctx);
  endfunction

  function void answer(int ctx, part_t part1);
    rsp_flit_t flit;
    flit        = '0;
    flit.tgt_id = cfg.home_id[NODEID_W-1:0];
    flit.src_id = id[NODEID_W-1:0];
    flit.txn_id = ctx[TXNID_W-1:0];
    flit.opcode = RSP_SNP_RESP;
    flit.resp   = RESP_I;
    if (cfg.junk_fields) begin
      flit.tgt_id    = $urandom();
      flit.qos       = $urandom();
      flit.resp      = $urandom();
      flit.fwd_state = $urandom();
      flit.dbid      = $urandom();
      flit.pcrd_type = $urandom();
    end
    if (err_part1.exists(part1) || $urandom_range(99) < cfg.resp_err_pct)
      flit.resp_err = RESP_ERR_NDERR;
    mesh.send_rsp(flit);
  endfunction

  function void finish(bh_dvm_op op, part_t part1, part_t part2, int order);
    tlb.apply(part1, part2);
    unfinished.delete(order);
    if (op != null) op.finish_at[id] = cycle;
  endfunction

  function void target_tick();
    int k;

    // Non-sync pairs: answer, and invalidate now or a little later, which
    // a target may do as long as a later Sync waits for it. A leaving node
    // invalidates first and then answers.
    k = 0;
    while (k < pend_ctx.size()) begin
      if (pend_due[k] <= cycle) begin
        bit late;
        int delay;
        late  = !leaving && late_part1.exists(pend_p1[k]);
        delay = late ? late_part1[pend_p1[k]] : $urandom_range(LAZY_MAX, 1);
        if (late || (!leaving && $urandom_range(99) < cfg.lazy_pct)) begin
          answer(pend_ctx[k], pend_p1[k]);
          lazy_order.push_back(pend_order[k]);
          lazy_due.push_back(cycle + delay);
          lazy_p1.push_back(pend_p1[k]);
          lazy_p2.push_back(pend_p2[k]);
          lazy_op.push_back(pend_op[k]);
        end else begin
          finish(pend_op[k], pend_p1[k], pend_p2[k], pend_order[k]);
          answer(pend_ctx[k], pend_p1[k]);
        end
        if (pend_op[k] != null) pend_op[k].answer_sent[id] = cycle;
        pend_ctx.delete(k);
        pend_order.delete(k);
        pend_due.delete(k);
        pend_p1.delete(k);
        pend_p2.delete(k);
        pend_op.delete(k);
      end else k++;
    end

    k = 0;
    while (k < lazy_order.size()) begin
      if (lazy_due[k] <= cycle) begin
        finish(lazy_op[k], lazy_p1[k], lazy_p2[k], lazy_order[k]);
        lazy_order.delete(k);
        lazy_due.delete(k);
        lazy_p1.delete(k);
        lazy_p2.delete(k);
        lazy_op.delete(k);
      end else k++;
    end

    // A Sync waits for the pairs it found unfinished at its part 2
    k = 0;
    while (k < sync_waits.size()) begin
      bh_dvm_sync_wait wait_entry;
      bit              clear;
      wait_entry = sync_waits[k];
      clear = 1;
      foreach (wait_entry.needs[n]) if (unfinished.exists(wait_entry.needs[n])) clear = 0;
      if (clear && wait_entry.ready < 0) wait_entry.ready = cycle + $urandom_range(4);
      if (clear && wait_entry.ready <= cycle && cycle >= hold_all_until) begin
        tlb.apply(wait_entry.part1, wait_entry.part2);
        answer(wait_entry.ctx, wait_entry.part1);
        sync_waits.delete(k);
      end else k++;
    end
  endfunction

  function void tick();
    requester_tick();
    target_tick();
  endfunction

endclass
