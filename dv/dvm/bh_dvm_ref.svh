// =============================================================================
// bh_dvm_ref.svh : transaction-level reference model of the DVM node
// =============================================================================

class bh_dvm_ref;
  bh_dvm_cfg cfg;

  // Slack around an observed change of SYSCOACK, and around a register write
  // whose effect the node takes a few cycles to apply
  localparam int ACK_FUZZ = 2;
  localparam int REG_FUZZ = 4;

  // Slack between an answer at the port and the cycle the node takes it
  localparam int ANSWER_FUZZ = 2;

  // ===========================================================================
  // Operations
  // ===========================================================================
  bh_dvm_op pending[int];  // by requester and TxnID, before the answer
  bh_dvm_op by_txn[int];  // by requester and TxnID, after DBIDResp
  bh_dvm_op live[int];  // by DBID until the index is reused
  bh_dvm_op active[$];  // allocated and not yet retired
  bh_dvm_op registered[$];
  bh_dvm_op syncs_open[$];  // Syncs with payload in and no Comp yet
  bh_dvm_sync_bcast sync_bcast;
  bh_dvm_sync_bcast sync_history[$];
  bh_dvm_op sticky[int][$];  // early-Comp operations answered with RespErr

  // ===========================================================================
  // Domain and controls, as changes over time
  // ===========================================================================
  longint ack_cycle[int][$];
  bit ack_value[int][$];
  longint req_cycle[int][$];
  bit req_value[int][$];
  longint enable_cycle[$];
  node_vec_t enable_value[$];
  longint early_cycle[$];
  bit early_value[$];

  // Answers taken from each node, for the Sync it owes
  longint op_answer_at[int][$];
  longint sync_answer_at[int][$];
  bh_dvm_sync_bcast sync_answer_of[int][$];

  // ===========================================================================
  // P-credit ledger, per requester
  // ===========================================================================
  int owed[int];
  int granted[int];

  // ===========================================================================
  // Expected error log events
  // ===========================================================================
  int event_type[$];
  int event_src[$];
  part_t event_addr[$];
  longint event_cycle[$];

  function new(bh_dvm_cfg cfg);
    this.cfg = cfg;
    reset();
  endfunction

  function void reset();
    pending.delete();
    registered.delete();
    sync_history.delete();
    by_txn.delete();
    live.delete();
    active.delete();
    syncs_open.delete();
    sync_bcast = null;
    sticky.delete();
    ack_cycle.delete();
    ack_value.delete();
    req_cycle.delete();
    req_value.delete();
    op_answer_at.delete();
    sync_answer_at.delete();
    sync_answer_of.delete();
    owed.delete();
    granted.delete();
    event_type.delete();
    event_src.delete();
    event_addr.delete();
    event_cycle.delete();
    enable_cycle = '{0};
    enable_value = '{cfg.enable};
    early_cycle  = '{0};
    early_value  = '{cfg.early_comp};
  endfunction

  static function int key(int src, int txn_id);
    return src * (1 << TXNID_W) + txn_id;
  endfunction

  function void add_sticky(bh_dvm_op op);
    bh_dvm_op list[$];
    if (sticky.exists(op.src)) list = sticky[op.src];
    list.push_back(op);
    sticky[op.src] = list;
  endfunction

  function void register(bh_dvm_op op);
    pending[key(op.src, op.txn_id)] = op;
    registered.push_back(op);
  endfunction

  function void expect_event(err_type_e kind, int src, part_t addr = '0);
    event_type.push_back(int'(kind));
    event_src.push_back(src);
    event_addr.push_back(addr);
    event_cycle.push_back(cycle);
  endfunction

  // ===========================================================================
  // Histories
  // ===========================================================================
  function void note_ack(int node, bit value);
    ack_cycle[node].push_back(cycle);
    ack_value[node].push_back(value);
  endfunction

  function void note_req(int node, bit value);
    req_cycle[node].push_back(cycle);
    req_value[node].push_back(value);
  endfunction

  function void note_enable(node_vec_t value);
    enable_cycle.push_back(cycle);
    enable_value.push_back(value);
  endfunction

  function void note_early(bit value);
    early_cycle.push_back(cycle);
    early_value.push_back(value);
  endfunction

  function void note_op_answer(int node);
    op_answer_at[node].push_back(cycle);
  endfunction

  function void note_sync_answer(int node, bh_dvm_sync_bcast bcast);
    sync_answer_at[node].push_back(cycle);
    sync_answer_of[node].push_back(bcast);
  endfunction

  // Values of SYSCOACK or SYSCOREQ over [first, last]: bit 0 set when it was
  // low at some cycle, bit 1 when it was high
  function bit [1:0] ack_span(int node, longint first, longint last);
    bit [1:0] seen;
    bit       value;
    value = 0;
    seen  = 0;
    if (ack_cycle.exists(node)) begin
      for (int k = 0; k < ack_cycle[node].size(); k++) begin
        if (ack_cycle[node][k] <= first) value = ack_value[node][k];
        else if (ack_cycle[node][k] <= last) seen[ack_value[node][k]] = 1;
      end
    end
    seen[value] = 1;
    return seen;
  endfunction

  function bit [1:0] req_span(int node, longint first, longint last);
    bit [1:0] seen;
    bit       value;
    value = 0;
    seen  = 0;
    if (req_cycle.exists(node)) begin
      for (int k = 0; k < req_cycle[node].size(); k++) begin
        if (req_cycle[node][k] <= first) value = req_value[node][k];
        else if (req_cycle[node][k] <= last) seen[req_value[node][k]] = 1;
      end
    end
    seen[value] = 1;
    return seen;
  endfunction

  function bit [1:0] enable_span(int node, longint first, longint last);
    bit [1:0] seen;
    bit       value;
    value = 0;
    seen  = 0;
    foreach (enable_cycle[k]) begin
      if (enable_cycle[k] <= first) value = enable_value[k][node];
      else if (enable_cycle[k] <= last) seen[enable_value[k][node]] = 1;
    end
    seen[value] = 1;
    return seen;
  endfunction

  // Early-Comp modes an entry may have latched for a payload at `when`
  function void early_modes(longint when, output bit early_may, output bit late_may);
    bit value;
    value     = 0;
    early_may = 0;
    late_may  = 0;
    foreach (early_cycle[k]) begin
      if (early_cycle[k] <= when - REG_FUZZ) value = early_value[k];
      else if (early_cycle[k] <= when + REG_FUZZ) begin
        if (early_value[k]) early_may = 1;
        else late_may = 1;
      end
    end
    if (value) early_may = 1;
    else late_may = 1;
  endfunction

  // A member over the whole window, whenever the node captured it. A node
  // whose SYSCOREQ has fallen is left out of new broadcasts while its
  // SYSCOACK is still high.
  function bit sure_member(int node, longint first, longint last);
    if (!cfg.strap[node]) return 0;
    return ack_span(
        node, first - ACK_FUZZ, last + ACK_FUZZ
    ) == 2'b10 && req_span(
        node, first - ACK_FUZZ, last + ACK_FUZZ
    ) == 2'b10 && enable_span(
        node, first - REG_FUZZ, last + REG_FUZZ
    ) == 2'b10;
  endfunction

  function bit sure_outside(int node, longint first, longint last);
    if (!cfg.strap[node]) return 1;
    return ack_span(
        node, first - ACK_FUZZ, last + ACK_FUZZ
    ) == 2'b01 || req_span(
        node, first - ACK_FUZZ, last + ACK_FUZZ
    ) == 2'b01 || enable_span(
        node, first - REG_FUZZ, last + REG_FUZZ
    ) == 2'b01;
  endfunction

  // ===========================================================================
  // Targets of a Sync broadcast
  // ===========================================================================
  // Connected means in ON, whatever the ENABLE bit
  function bit sure_connected(int node, longint first, longint last);
    if (!cfg.strap[node]) return 0;
    return ack_span(
        node, first - ACK_FUZZ, last + ACK_FUZZ
    ) == 2'b10 && req_span(
        node, first - ACK_FUZZ, last + ACK_FUZZ
    ) == 2'b10;
  endfunction

  function bit sure_disconnected(int node, longint first, longint last);
    if (!cfg.strap[node]) return 1;
    return ack_span(
        node, first - ACK_FUZZ, last + ACK_FUZZ
    ) == 2'b01 || req_span(
        node, first - ACK_FUZZ, last + ACK_FUZZ
    ) == 2'b01;
  endfunction

  // SYSCOREQ or SYSCOACK low at some cycle of [first, last]
  function bit dropped_out(int node, longint first, longint last);
    bit [1:0] ack;
    bit [1:0] req;
    if (first > last) return 0;
    ack = ack_span(node, first, last);
    req = req_span(node, first, last);
    return ack[0] || req[0];
  endfunction

  // A node owes a Sync from an answer to a non-sync context taken while it
  // is connected, until it leaves ON or answers a Sync broadcast captured
  // after that answer. The capture of a Sync broadcast falls somewhere in
  // [first, last), so these two ask whether the node owes over the whole
  // window or at some cycle of it.
  function bit sure_owes(int node, longint first, longint last);
    longint answer;
    answer = -1;
    if (!op_answer_at.exists(node)) return 0;
    foreach (op_answer_at[node][k])
      if (op_answer_at[node][k] + ANSWER_FUZZ < first) answer = op_answer_at[node][k];
    if (answer < 0 || !sure_connected(node, answer, last)) return 0;
    if (sync_answer_at.exists(node)) begin
      foreach (sync_answer_at[node][k]) begin
        if (sync_answer_at[node][k] + ANSWER_FUZZ >= answer && sync_answer_at[node][k] < last &&
            sync_answer_of[node][k].start > answer)
          return 0;
      end
    end
    return 1;
  endfunction

  function bit may_owe_sync(int node, longint first, longint last);
    longint answer;
    answer = -1;
    if (!op_answer_at.exists(node)) return 0;
    foreach (op_answer_at[node][k]) if (op_answer_at[node][k] < last) answer = op_answer_at[node][k];
    if (answer < 0 || sure_disconnected(node, answer, answer)) return 0;
    if (dropped_out(node, answer + ACK_FUZZ, first - ACK_FUZZ)) return 0;
    if (sync_answer_at.exists(node)) begin
      foreach (sync_answer_at[node][k]) begin
        if (sync_answer_at[node][k] > answer + ANSWER_FUZZ &&
            sync_answer_at[node][k] + ANSWER_FUZZ < first &&
            sync_answer_of[node][k].window_start > answer + ANSWER_FUZZ)
          return 0;
      end
    end
    return 1;
  endfunction

  // Every member, and every connected node that owes a Sync
  function bit must_capture(int node, longint first, longint last);
    if (sure_member(node, first, last)) return 1;
    return sure_connected(node, first, last) && sure_owes(node, first, last);
  endfunction

  function bit may_capture(int node, longint first, longint last);
    if (!sure_outside(node, first, last)) return 1;
    return !sure_disconnected(node, first, last) && may_owe_sync(node, first, last);
  endfunction

  // ===========================================================================
  // Predictions
  // ===========================================================================
  // Window in which a non-sync operation captured its members
  function longint capture_end(bh_dvm_op op);
    return (op.first_snoop >= 0) ? op.first_snoop : longint'(cycle);
  endfunction

  function bit must_target(bh_dvm_op op, int node);
    if (op.is_sync || node == op.src || !op.payload_in || op.payload_bad) return 0;
    return sure_member(node, op.payload_cycle, capture_end(op));
  endfunction

  function bit may_target(bh_dvm_op op, int node);
    if (node == op.src || !op.payload_in || op.payload_bad) return 0;
    return !sure_outside(node, op.payload_cycle, cycle);
  endfunction

  // Done at every target by `when`: every member got both parts and answered
  function bit finished(bh_dvm_op op, longint when, output string why);
    why = "";
    if (op.bad_request || op.payload_bad) return 1;
    if (op.is_sync) return op.comp_seen;
    if (!op.payload_in) begin
      why = "its payload has not arrived";
      return 0;
    end
    foreach (op.p1_to[n]) begin
      if (!op.answer_at.exists(n) || op.answer_at[n] > when) begin
        why = $sformatf("node %0d has not answered", n);
        return 0;
      end
    end
    for (int n = 0; n < DVM_NODES; n++) begin
      if (must_target(op, n) && !(op.p1_to.exists(n) && op.p2_to.exists(n))) begin
        why = $sformatf("member %0d has not been sent both parts", n);
        return 0;
      end
    end
    return 1;
  endfunction

  // Operations a Sync must wait for: its requester's own operations that had
  // DBIDResp before it was sent, and every operation allocated before its
  // group could close, which is no earlier than its payload
  function void covered(bh_dvm_op sync, ref bh_dvm_op list[$]);
    bit seen[int];
    list.delete();
    foreach (sync.rule_cover[k]) begin
      if (sync.rule_cover[k].is_sync) continue;
      list.push_back(sync.rule_cover[k]);
      seen[sync.rule_cover[k].serial] = 1;
    end
    foreach (active[k]) begin
      bh_dvm_op op;
      op = active[k];
      if (op.is_sync || seen.exists(op.serial)) continue;
      if (op.dbid_cycle >= 0 && op.dbid_cycle <= sync.payload_cycle) list.push_back(op);
    end
  endfunction

  // Retire an entry whose index the node hands out again, after checking
  // that nothing is still owed on it
  function void retire(bh_dvm_op op, string reason);
    string why;
    if (!op.comp_seen)
      tb_error($sformatf("%s: DBID %0d %s before its Comp", op.name(), op.dbid, reason));
    else if (!finished(op, cycle, why))
      tb_error($sformatf("%s: DBID %0d %s while %s", op.name(), op.dbid, reason, why));
    op.retired = 1;
    foreach (active[k]) begin
      if (active[k] == op) begin
        active.delete(k);
        break;
      end
    end
  endfunction

endclass
