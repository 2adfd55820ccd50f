// =============================================================================
// bh_ref_home.svh : transaction-level home that predicts the slice
// =============================================================================

typedef enum int {
  G_LINK,
  G_RESET,
  G_ORDER,
  G_COH,
  G_IDS,
  G_DATA,
  G_RETRY,
  G_DRAIN,
  G_NUM
} check_group_e;

typedef struct {
  longint cycle;
  int     qos;
} retry_wait_t;

// An early read and the first snoop of its back-invalidation leave through
// separate queues. The snoop may lead the read by up to this many cycles.
localparam longint PAIR_WINDOW = 128;
// A request reaches its first snoop no sooner than on an idle slice
localparam longint MISS_LEAD = 6;
// Back-invalidations and early reads kept per filter set for the pairing
localparam int SET_HISTORY = 64;

class bh_ref_home;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  int                 num_rnf;
  int                 trackers;
  int                 bi_entries;
  int                 sf_sets;
  int                 set_bits;
  logic        [ 6:0] home_id;
  logic        [ 6:0] snf_id;
  bit                 enabled           [ G_NUM];
  bit                 trace;
  bit                 self_test;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  int                 n_errors;
  int                 n_notes;
  int                 n_requests;
  int                 n_accepted;
  int                 n_retried;
  int                 n_rejected;
  int                 n_done;
  int                 n_back_inval;
  int                 n_reads_dmt;
  int                 n_reads_home;
  int                 n_reads_early;
  int                 n_early_beside;
  longint             early_gap_max;
  longint             now;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  ref_line            lines             [line_t];
  ref_req             open_reqs[int];
  ref_ctx             entries[int];
  ref_ctx             mem_writes[int];
  int                 granted[int];
  retry_wait_t        retry_wait[int]            [$];
  int                 early_grants[int];
  longint             retry_worst       [    16];
  int                 retry_count       [    16];
  bit                 mon_valid[int];
  line_t              mon_line[int];
  logic        [31:0] ctrl;
  logic        [31:0] ctrl_prev;
  longint             ctrl_cycle;
  ref_ctx             bi_recent[int][$];
  ref_ctx             read_recent[int][$];
  ref_ctx             early_suspects[$];

  function new(int rnfs, int requests, int back_invals, int sets);
    num_rnf    = rnfs;
    trackers   = requests;
    bi_entries = back_invals;
    sf_sets    = sets;
    set_bits   = $clog2(sets);
    foreach (enabled[g]) enabled[g] = 1;
    foreach (retry_worst[q]) begin
      retry_worst[q] = 0;
      retry_count[q] = 0;
    end
    ctrl       = 32'h7;
    ctrl_prev  = 32'h7;
    ctrl_cycle = -1;
  endfunction

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function void mismatch(check_group_e group, string who, string what, string expected,
                         string seen);
    if (!enabled[group]) return;
    n_errors++;
    // The checker's own test counts the mismatches it provokes
    if (self_test)
      $display("REF %s cycle %0d: %s: %s: expected %s, seen %s", group.name(), now, who, what,
               expected, seen);
    else
      $error("REF %s cycle %0d: %s: %s: expected %s, seen %s", group.name(), now, who, what,
             expected, seen);
  endfunction

  function void note(string who, string what);
    n_notes++;
    if (trace) $display("REF note cycle %0d: %s: %s", now, who, what);
  endfunction

  // Every field is compared zero-extended to 64 bits
  /* verilator lint_off WIDTHEXPAND */
  function bit same(check_group_e group, ref_ctx ctx, string what, logic [63:0] expected,
                    logic [63:0] seen);
    if (expected === seen) return 1;
    mismatch(group, ctx.text(), what, $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
    return 0;
  endfunction


  // ===========================================================================
  // Small helpers
  // ===========================================================================
  function ref_line line_of(line_t addr);
    if (!lines.exists(addr)) lines[addr] = new(addr);
    return lines[addr];
  endfunction

  function int req_key(logic [6:0] node, logic [11:0] txn);
    return int'(node) * 4096 + int'(txn);
  endfunction

  function ref_req find_req(logic [6:0] node, logic [11:0] txn);
    int key = req_key(node, txn);
    return open_reqs.exists(key) ? open_reqs[key] : null;
  endfunction

  function int credit_key(logic [6:0] node, logic [3:0] credit_type);
    return int'(node) * 16 + int'(credit_type);
  endfunction

  function bit is_rnf(logic [6:0] node);
    return int'(node) < num_rnf;
  endfunction

  function nodes_t node_bit(int node);
    nodes_t bits = '0;
    bits[node] = 1'b1;
    return bits;
  endfunction

  function int count_nodes(nodes_t bits);
    int n = 0;
    for (int i = 0; i < 128; i++) n += bits[i];
    return n;
  endfunction

  // A CTRL write after the request arrived may or may not apply to it
  function bit ctrl_may(int index, bit value, ref_req r);
    if (ctrl[index] == value) return 1;
    return (r != null) && (ctrl_cycle >= r.cycle) && (ctrl_prev[index] == value);
  endfunction

  function bit allocating_read(ref_req r);
    return is_rnf(r.f.src_id) &&
           r.f.opcode inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE};
  endfunction

  // Filter set: the low index bits XOR every index-wide slice of the tag
  function int set_of(line_t line);
    line_t rest = line >> set_bits;
    int    set = int'(line) & (sf_sets - 1);
    while (rest != 0) begin
      set ^= int'(rest) & (sf_sets - 1);
      rest = rest >> set_bits;
    end
    return set;
  endfunction

  function int lp_of(req_flit_t f);
    return int'(f.src_id) * LP_PER_RNF + int'(f.lpid);
  endfunction

  function void monitors_clear(line_t addr, int keep);
    foreach (mon_valid[lp]) begin
      if (mon_valid[lp] && mon_line[lp] == addr && lp != keep) mon_valid[lp] = 0;
    end
  endfunction

  // ===========================================================================
  // Request decode
  // ===========================================================================
  function kind_e kind_of(logic [6:0] opcode);
    case (opcode)
      REQ_CLEAN_UNIQUE: return K_CLEAN_UNIQUE;
      REQ_MAKE_UNIQUE: return K_MAKE_UNIQUE;
      REQ_EVICT: return K_EVICT;
      REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID: return K_CMO;
      REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL: return K_COPY_BACK;
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL: return K_WRITE_UNIQUE;
      default: return is_atomic(opcode) ? K_ATOMIC : K_READ;
    endcase
  endfunction

  function logic [3:0] credit_type_of(logic [6:0] opcode);
    case (kind_of(
        opcode
    ))
      K_COPY_BACK, K_EVICT:     return PCRD_COPY_BACK;
      K_WRITE_UNIQUE, K_ATOMIC: return PCRD_WRITE_ATOMIC;
      default:                  return PCRD_SHARED;
    endcase
  endfunction

  // Empty when the request is legal
  function string legality(req_flit_t f);
    bit rnf_only;
    bit ack_must;
    bit ack_free;
    bit size_ok;

    case (f.opcode)
      REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: begin
        rnf_only = 1;
        ack_must = 1;
        ack_free = 0;
      end
      REQ_EVICT, REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL: begin
        rnf_only = 1;
        ack_must = 0;
        ack_free = 0;
      end
      REQ_READ_ONCE, REQ_READ_NO_SNP: begin
        rnf_only = 0;
        ack_must = 0;
        ack_free = 1;
      end
      REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_FULL,
      REQ_WRITE_UNIQUE_PTL: begin
        rnf_only = 0;
        ack_must = 0;
        ack_free = 0;
      end
      default: begin
        if (!is_atomic(f.opcode)) return "unsupported opcode";
        rnf_only = 0;
        ack_must = 0;
        ack_free = 0;
      end
    endcase

    if (f.opcode == REQ_ATOMIC_COMPARE) size_ok = f.size >= 1 && f.size <= 5;
    else if (is_atomic(f.opcode)) size_ok = f.size <= 3;
    else if (f.opcode == REQ_WRITE_UNIQUE_PTL) size_ok = f.size <= 6;
    else size_ok = f.size == 6;
    if (!size_ok) return "illegal Size";

    if (!ack_free && f.exp_comp_ack != ack_must) return "ExpCompAck violation";
    if (rnf_only && !is_rnf(f.src_id)) return "caching request from an I/O-coherent requester";
    return "";
  endfunction

  // ===========================================================================
  // Entry point
  // ===========================================================================
  function void handle(ref_msg m);
    now = m.cycle;
    if (early_suspects.size() > 0) resolve_suspects(0);
    if (trace && m.chan != CH_CTRL && m.chan != CH_RESET)
      $display("REF trace %0d %s", now, m.text());
    case (m.chan)
      CH_RESET:     on_reset();
      CH_CTRL: begin
        ctrl_prev  = ctrl;
        ctrl       = m.ctrl;
        ctrl_cycle = m.cycle;
      end
      CH_RXREQ:     on_request(m);
      CH_TXRSP:     on_txrsp(m);
      CH_TXDAT:     on_txdat(m);
      CH_TXSNP:     on_txsnp(m);
      CH_MEM_TXREQ: on_mem_txreq(m);
      CH_MEM_TXDAT: on_mem_txdat(m);
      CH_RXRSP:     route_inbound(m, m.rsp.txn_id);
      CH_RXDAT:     route_inbound(m, m.dat.txn_id);
      CH_MEM_RXRSP: route_inbound(m, m.rsp.txn_id);
      CH_MEM_RXDAT: route_inbound(m, m.dat.txn_id);
      default:      ;
    endcase
  endfunction

  // Everything in flight is lost, memory of lines in flight becomes unknown
  function void on_reset();
    ref_line ln;
    foreach (entries[d]) begin
      ln = line_of(entries[d].line);
      ln.mem_known = '0;
    end
    entries.delete();
    mem_writes.delete();
    open_reqs.delete();
    granted.delete();
    retry_wait.delete();
    early_grants.delete();
    mon_valid.delete();
    mon_line.delete();
    foreach (lines[a]) begin
      lines[a].sf_valid    = 0;
      lines[a].present     = '0;
      lines[a].owner_valid = 0;
      lines[a].dirty       = 0;
      lines[a].holder.delete();
      lines[a].queue.delete();
      lines[a].active = null;
    end
    ctrl       = 32'h7;
    ctrl_prev  = 32'h7;
    ctrl_cycle = now;
    bi_recent.delete();
    read_recent.delete();
    early_suspects.delete();
  endfunction

  // ===========================================================================
  // Requests and admission
  // ===========================================================================
  function void on_request(ref_msg m);
    req_flit_t f = m.req;
    ref_req    r;
    ref_line   ln;
    string     why;
    int        key;
    int        ckey;

    if (f.opcode == REQ_PCRD_RETURN) begin
      ckey = credit_key(f.src_id, f.pcrd_type);
      if (granted.exists(ckey) && granted[ckey] > 0) granted[ckey]--;
      else note($sformatf("node %0d", f.src_id), "PCrdReturn with no credit granted, dropped");
      return;
    end

    n_requests++;
    r = new(n_requests, now, f);
    r.credit_type = int'(credit_type_of(f.opcode));
    why = legality(f);

    // A resend spends its granted credit, a bad one too
    if (!f.allow_retry) begin
      ckey = credit_key(f.src_id, 4'(r.credit_type));
      if (granted.exists(ckey) && granted[ckey] > 0) granted[ckey]--;
      else if (why == "") why = "AllowRetry 0 without a granted credit";
    end
    r.bad = (why != "");
    if (r.bad) note(r.text(), {"bad request: ", why});

    key = req_key(f.src_id, f.txn_id);
    if (open_reqs.exists(key) && open_reqs[key].status == RQ_PENDING)
      note(r.text(), "TxnID reused while its request is still unanswered");
    open_reqs[key] = r;
    if (!r.bad) begin
      ln = line_of(r.line);
      ln.queue.push_back(r);
    end
  endfunction

  function void on_retry_ack(ref_msg m);
    rsp_flit_t   f = m.rsp;
    ref_req      r = find_req(f.tgt_id, f.txn_id);
    int          ckey;
    retry_wait_t wait_rec;

    if (r == null || r.status != RQ_PENDING) begin
      mismatch(G_RETRY, "-", "RetryAck for no unanswered request", "an unanswered request",
               m.text());
      return;
    end
    if (r.bad) mismatch(G_RETRY, r.text(), "bad request retried", "Comp with NDERR", "RetryAck");
    if (!r.f.allow_retry)
      mismatch(G_RETRY, r.text(), "RetryAck to a request with AllowRetry 0", "accept or NDERR",
               "RetryAck");
    if (int'(f.pcrd_type) != r.credit_type)
      mismatch(G_RETRY, r.text(), "RetryAck PCrdType", $sformatf("%0d", r.credit_type), $sformatf(
               "%0d", f.pcrd_type));
    if (f.qos != r.f.qos)
      mismatch(G_IDS, r.text(), "RetryAck QoS", $sformatf("%0d", r.f.qos), $sformatf("%0d", f.qos));

    r.status = RQ_RETRIED;
    n_retried++;
    open_reqs.delete(req_key(f.tgt_id, f.txn_id));

    // A PCrdGrant may overtake its RetryAck
    ckey = credit_key(f.tgt_id, 4'(r.credit_type));
    if (early_grants.exists(ckey) && early_grants[ckey] > 0) begin
      early_grants[ckey]--;
      retry_count[r.f.qos]++;
    end else begin
      wait_rec.cycle = now;
      wait_rec.qos   = int'(r.f.qos);
      if (!retry_wait.exists(ckey)) retry_wait[ckey] = {};
      retry_wait[ckey].push_back(wait_rec);
    end
  endfunction

  function void on_pcrd_grant(ref_msg m);
    rsp_flit_t   f = m.rsp;
    int          ckey = credit_key(f.tgt_id, f.pcrd_type);
    retry_wait_t wait_rec;
    longint      waited;

    if (f.txn_id != 0)
      mismatch(G_IDS, $sformatf("node %0d", f.tgt_id), "PCrdGrant TxnID", "0", $sformatf(
               "%0d", f.txn_id));
    if (f.pcrd_type > PCRD_WRITE_ATOMIC)
      mismatch(G_RETRY, $sformatf("node %0d", f.tgt_id), "PCrdGrant of an unused type", "0 to 2",
               $sformatf("%0d", f.pcrd_type));

    if (!granted.exists(ckey)) granted[ckey] = 0;
    granted[ckey]++;

    if (retry_wait.exists(ckey) && retry_wait[ckey].size() > 0) begin
      wait_rec = retry_wait[ckey].pop_front();
      waited   = now - wait_rec.cycle;
      retry_count[wait_rec.qos]++;
      if (waited > retry_worst[wait_rec.qos]) retry_worst[wait_rec.qos] = waited;
    end else begin
      if (!early_grants.exists(ckey)) early_grants[ckey] = 0;
      early_grants[ckey]++;
    end
  endfunction

  // ===========================================================================
  // Flits from the slice
  // ===========================================================================
  function void check_source(ref_msg m, logic [6:0] src);
    if (src != home_id)
      mismatch(G_IDS, "-", "SrcID of a flit from the slice", $sformatf("%0d", home_id), m.text());
  endfunction

  function void check_data_check(ref_msg m);
    if (data_check_gen(m.dat.data) != m.dat.data_check)
      mismatch(G_DATA, "-", "DataCheck of a flit from the slice", $sformatf(
               "0x%08h", data_check_gen(m.dat.data)), $sformatf(
               "0x%08h %s", m.dat.data_check, m.text()));
  endfunction

  function void on_txrsp(ref_msg m);
    rsp_flit_t f = m.rsp;
    ref_req    r;
    ref_ctx    ctx;

    check_source(m, f.src_id);
    case (f.opcode)
      RSP_RETRY_ACK: on_retry_ack(m);
      RSP_PCRD_GRANT: on_pcrd_grant(m);
      RSP_COMP, RSP_COMP_DBID_RESP, RSP_DBID_RESP: begin
        r = find_req(f.tgt_id, f.txn_id);
        if (r == null) begin
          mismatch(G_COH, "-", "response for no outstanding request", "an outstanding request",
                   m.text());
          return;
        end

        // Rejection of a bad request
        if (r.status == RQ_PENDING && f.opcode == RSP_COMP && f.resp_err == RESP_ERR_NDERR &&
            f.dbid == 0 && !(entries.exists(
                0
            ) && entries[0].line == r.line)) begin
          if (!r.bad) mismatch(G_COH, r.text(), "legal request rejected", "service", "Comp NDERR");
          if (f.resp != RESP_I || f.qos != r.f.qos)
            mismatch(G_IDS, r.text(), "NDERR Comp fields", "Resp I and the request QoS", m.text());
          r.status = RQ_REJECTED;
          n_rejected++;
          open_reqs.delete(req_key(f.tgt_id, f.txn_id));
          return;
        end
        if (r.bad && r.status == RQ_PENDING)
          mismatch(G_COH, r.text(), "bad request served", "Comp NDERR DBID 0", m.text());

        ctx = attach(r, int'(f.dbid), m);
        if (ctx != null) deliver(ctx, m);
      end
      default:
      mismatch(G_COH, "-", "TXRSP opcode the slice never sends",
               "Comp, CompDBIDResp, DBIDResp, RetryAck or PCrdGrant", m.text());
    endcase
  endfunction

  function void on_txdat(ref_msg m);
    dat_flit_t f = m.dat;
    ref_req    r;
    ref_ctx    ctx;

    check_source(m, f.src_id);
    check_data_check(m);
    if (f.opcode != DAT_COMP_DATA) begin
      mismatch(G_COH, "-", "TXDAT opcode", "CompData", m.text());
      return;
    end
    r = find_req(f.tgt_id, f.txn_id);
    if (r == null) begin
      mismatch(G_COH, "-", "CompData for no outstanding request", "an outstanding request",
               m.text());
      return;
    end
    ctx = attach(r, int'(f.dbid), m);
    if (ctx != null) deliver(ctx, m);
  endfunction

  function void on_txsnp(ref_msg m);
    snp_flit_t f = m.snp;
    int        dbid = int'(f.txn_id);
    ref_ctx    ctx;
    ref_req    r;

    check_source(m, f.src_id);
    ctx = entry_for(dbid, f.addr[ADDR_W-1:LINE_OFFSET_W], m);
    if (f.opcode == SNP_SHARED_FWD || f.opcode == SNP_UNIQUE_FWD) begin
      r = find_req(f.fwd_nid, f.fwd_txn_id);
      if (r == null && ctx.req == null) begin
        mismatch(G_IDS, ctx.text(), "forwarding snoop names no outstanding request",
                 "FwdNID and FwdTxnID of a request", m.text());
      end else if (ctx.req == null) begin
        ctx = attach(r, dbid, m);
      end
    end
    if (ctx != null) deliver(ctx, m);
  endfunction

  function void on_mem_txreq(ref_msg m);
    req_flit_t f = m.req;
    int        dbid = int'(f.txn_id);
    ref_ctx    ctx;
    ref_req    r;

    check_source(m, f.src_id);
    if (f.opcode != REQ_READ_NO_SNP && f.opcode != REQ_WRITE_NO_SNP_FULL &&
        f.opcode != REQ_WRITE_NO_SNP_PTL) begin
      mismatch(G_COH, "-", "memory request opcode", "ReadNoSnp or WriteNoSnp", m.text());
      return;
    end
    if (f.opcode != REQ_READ_NO_SNP && !entries.exists(dbid)) begin
      mismatch(G_COH, "-", "memory write for a DBID with no transaction", "a live DBID", m.text());
      return;
    end
    ctx = entry_for(dbid, f.addr[ADDR_W-1:LINE_OFFSET_W], m);
    if (f.opcode == REQ_READ_NO_SNP && f.return_nid == home_id) early_read_sent(ctx);
    if (f.opcode == REQ_READ_NO_SNP && f.return_nid != home_id && ctx.req == null) begin
      r = find_req(f.return_nid, f.return_txn_id);
      if (r == null) begin
        mismatch(G_IDS, ctx.text(), "DMT read names no outstanding request",
                 "ReturnNID and ReturnTxnID of a request", m.text());
      end else begin
        ctx = attach(r, dbid, m);
      end
    end
    if (ctx != null) deliver(ctx, m);
  endfunction

  function void on_mem_txdat(ref_msg m);
    int key = int'(m.dat.txn_id);
    check_source(m, m.dat.src_id);
    check_data_check(m);
    if (!mem_writes.exists(key)) begin
      mismatch(G_COH, "-", "memory write data with a DBID the SN-F did not give",
               "a DBID from DBIDResp or CompDBIDResp", m.text());
      return;
    end
    deliver(mem_writes[key], m);
  endfunction

  function void route_inbound(ref_msg m, logic [11:0] txn);
    int dbid = int'(txn);
    if (!entries.exists(dbid)) begin
      note("-", {"inbound flit for no live entry, dropped: ", m.text()});
      return;
    end
    // Write data may follow before the entry is bound, so learn the SN-F's DBID now
    if (m.chan == CH_MEM_RXRSP &&
        (m.rsp.opcode == RSP_DBID_RESP || m.rsp.opcode == RSP_COMP_DBID_RESP) &&
        entries[dbid].req == null && !entries[dbid].back_inval)
      mem_writes[int'(m.rsp.dbid)] = entries[dbid];
    deliver(entries[dbid], m);
  endfunction

  // ===========================================================================
  // Entries
  // ===========================================================================
  // Entry of a DBID for an addressed flit. A flit on another line ends a stale entry.
  function ref_ctx entry_for(int dbid, line_t addr, ref_msg m);
    ref_ctx ctx;
    if (entries.exists(dbid)) begin
      ctx = entries[dbid];
      if (ctx.line == addr) return ctx;
      mismatch(G_ORDER, ctx.text(), "DBID reused on another line while its transaction is live",
               "completion first", m.text());
      retire(ctx);
    end
    if (dbid >= trackers + bi_entries)
      mismatch(G_IDS, "-", "DBID outside every tracker entry", $sformatf(
               "< %0d", trackers + bi_entries), m.text());
    ctx = new(dbid, dbid >= trackers);
    ctx.line = addr;
    entries[dbid] = ctx;
    if (ctx.back_inval) begin
      n_back_inval++;
      check_bi_cause(ctx, m);
      bi_started(ctx);
    end
    return ctx;
  endfunction

  // A request that allocates and misses starts at most one back-invalidation,
  // and its own flits all follow it. Every live back-invalidation therefore
  // has its own unbound allocating request. A failing exclusive CleanUnique
  // does not allocate.
  function bit may_allocate(ref_req r);
    int lp;
    if (r.bad || r.status != RQ_PENDING || r.ctx != null || !is_rnf(r.f.src_id)) return 0;
    case (r.f.opcode)
      REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE, REQ_MAKE_UNIQUE: return 1;
      REQ_CLEAN_UNIQUE: begin
        if (!r.f.excl) return 1;
        lp = lp_of(r.f);
        return mon_valid.exists(lp) && mon_valid[lp] && mon_line[lp] == r.line;
      end
      default: return 0;
    endcase
  endfunction

  function void check_bi_cause(ref_ctx ctx, ref_msg m);
    int live = 0;
    int causes = 0;
    foreach (entries[d]) if (entries[d].back_inval) live++;
    foreach (open_reqs[k]) if (may_allocate(open_reqs[k])) causes++;
    if (live > causes)
      mismatch(G_COH, ctx.text(), "back-invalidation without a request that allocates", $sformatf(
               "at most %0d live back-invalidations", causes), $sformatf("%0d live, %s", live,
                                                                          m.text()));
  endfunction

  // ---------------------------------------------------------------------------
  // Early home-bound reads
  // ---------------------------------------------------------------------------
  // A read that misses and takes a valid victim sends a home-bound ReadNoSnp
  // beside the first SnpCleanInvalid of the back-invalidation, and binds to its
  // request only at CompData. The two leave through separate queues, so at the
  // binding the model pairs the ReadNoSnp, sent for a line the filter did not
  // hold, with an unpaired back-invalidation of the same filter set that started
  // at most PAIR_WINDOW cycles before it or at any time after it. Finished
  // back-invalidations are taken first, then the closest in time.
  function void remember(ref ref_ctx recent[int][$], ref_ctx ctx);
    if (!recent.exists(ctx.set_index)) recent[ctx.set_index] = {};
    recent[ctx.set_index].push_back(ctx);
    if (recent[ctx.set_index].size() > SET_HISTORY) void'(recent[ctx.set_index].pop_front());
  endfunction

  function longint distance(longint a, longint b);
    return (a > b) ? a - b : b - a;
  endfunction

  // With DMT off a miss into an invalid way may read beside the back-invalidation
  // of a CleanUnique or MakeUnique of its set, so such a pair is never exact
  function void bi_started(ref_ctx ctx);
    ctx.set_index   = set_of(ctx.line);
    ctx.first_cycle = now;
    ctx.victim_alt  = 0;
    foreach (open_reqs[k]) begin
      if (may_allocate(open_reqs[k]) && !allocating_read(open_reqs[k]) &&
          set_of(open_reqs[k].line) == ctx.set_index)
        ctx.victim_alt = 1;
    end
    remember(bi_recent, ctx);
  endfunction

  function void early_read_sent(ref_ctx ctx);
    if (ctx.req != null || ctx.back_inval || ctx.start_cycle >= 0) return;
    if (line_of(ctx.line).sf_valid) return;
    ctx.set_index   = set_of(ctx.line);
    ctx.first_cycle = now;
    remember(read_recent, ctx);
  endfunction

  // Only a read that allocates takes a pair
  function void early_read_bound(ref_ctx ctx);
    ref_ctx best = null;
    ref_ctx candidate;
    ref_ctx starts[$];
    longint gap;

    if (ctx.set_index < 0 || ctx.back_inval || !allocating_read(ctx.req)) return;
    if (!bi_recent.exists(ctx.set_index)) return;
    starts = bi_recent[ctx.set_index];
    foreach (starts[i]) begin
      candidate = starts[i];
      if (candidate.reader != null || candidate.first_cycle < ctx.first_cycle - PAIR_WINDOW)
        continue;
      if (best == null || (candidate.done && !best.done) ||
          (candidate.done == best.done && distance(candidate.first_cycle, ctx.first_cycle) <
                                          distance(best.first_cycle, ctx.first_cycle)))
        best = candidate;
    end
    if (best == null) return;
    ctx.victim  = best;
    best.reader = ctx;
    gap = distance(best.first_cycle, ctx.first_cycle);
    if (gap > early_gap_max) early_gap_max = gap;
  endfunction

  // A CompData sent before the victim's back-invalidation ended is an error once
  // the window around the pair has closed with no other back-invalidation or
  // early read of the set in it. Until then it may belong to another pair.
  function bit suspect_window(ref_ctx ctx, output longint low, output longint high);
    low  = ((ctx.first_cycle < ctx.victim.first_cycle) ? ctx.first_cycle
                                                        : ctx.victim.first_cycle) - PAIR_WINDOW;
    high = ((ctx.first_cycle > ctx.victim.first_cycle) ? ctx.first_cycle
                                                        : ctx.victim.first_cycle) + PAIR_WINDOW;
    return now > high;
  endfunction

  function void resolve_suspects(bit at_end);
    ref_ctx ctx;
    ref_ctx seen[$];
    longint low;
    longint high;
    int     starts;
    int     reads;

    for (int i = early_suspects.size() - 1; i >= 0; i--) begin
      ctx = early_suspects[i];
      if (!suspect_window(ctx, low, high) && !at_end) continue;
      early_suspects.delete(i);
      starts = 0;
      reads  = 0;
      seen = bi_recent[ctx.set_index];
      foreach (seen[k]) if (seen[k].first_cycle inside {[low : high]}) starts++;
      seen.delete();
      if (read_recent.exists(ctx.set_index)) seen = read_recent[ctx.set_index];
      foreach (seen[k]) if (seen[k].first_cycle inside {[low : high]}) reads++;
      if (starts == 1 && reads == 1 &&
          !(ctx.victim.victim_alt && ctrl_may(CTRL_DMT_EN, 0, ctx.req)))
        mismatch(G_ORDER, ctx.text(), "CompData of an early read before its victim way is free",
                 $sformatf("every snoop answer and the memory Comp of %s first",
                           ctx.victim.text()), $sformatf("CompData at cycle %0d",
                                                         ctx.early_data_cycle));
      else note(ctx.text(), {"CompData ahead of a back-invalidation that may not be its own: ",
                             ctx.victim.text()});
    end
  endfunction

  // A read that allocates binds to its request only after its own back-invalidation
  // is over. Each back-invalidation still live in its filter set therefore needs
  // a cause of its own among the other open requests of the set that may allocate
  // and arrived at least MISS_LEAD cycles before its first snoop.
  function void check_read_bind(ref_req r, ref_msg m);
    int     set;
    longint starts[$];
    longint arrivals[$];
    int     have;

    if (!allocating_read(r) || !may_allocate(r)) return;
    set = set_of(r.line);
    foreach (entries[d]) begin
      if (entries[d].back_inval && entries[d].set_index == set)
        starts.push_back(entries[d].first_cycle);
    end
    if (starts.size() == 0) return;
    foreach (open_reqs[k]) begin
      if (open_reqs[k] != r && may_allocate(open_reqs[k]) && set_of(open_reqs[k].line) == set)
        arrivals.push_back(open_reqs[k].cycle);
    end
    starts.sort();
    arrivals.sort();

    have = 0;
    foreach (starts[j]) begin
      while (have < arrivals.size() && arrivals[have] + MISS_LEAD <= starts[j]) have++;
      if (have < j + 1) begin
        mismatch(G_ORDER, r.text(),
                 "read served while a back-invalidation of its set that only it can cause is live",
                 $sformatf("a cause for each of the %0d live back-invalidations of set %0d",
                           starts.size(), set), $sformatf("%0d causes, %s", arrivals.size(),
                                                          m.text()));
        return;
      end
    end
  endfunction

  function ref_ctx attach(ref_req r, int dbid, ref_msg m);
    ref_ctx ctx;

    if (r.ctx != null) begin
      if (r.ctx.dbid != dbid)
        mismatch(G_IDS, r.ctx.text(), "DBID of a later message", $sformatf("%0d", r.ctx.dbid),
                 m.text());
      return r.ctx;
    end
    if (r.status != RQ_PENDING) begin
      mismatch(G_COH, r.text(), "message for a request already answered", "nothing", m.text());
      return null;
    end
    if (dbid >= trackers)
      mismatch(G_IDS, r.text(), "DBID outside the request entries", $sformatf("< %0d", trackers),
               m.text());

    check_read_bind(r, m);
    ctx = entries.exists(dbid) ? entries[dbid] : null;
    if (ctx != null && (ctx.req != null || ctx.back_inval || ctx.line != r.line)) begin
      mismatch(G_IDS, r.text(), "DBID still in use by another transaction", "a free DBID",
               ctx.text());
      retire(ctx);
      ctx = null;
    end
    if (ctx == null) begin
      ctx = new(dbid, 0);
      ctx.line = r.line;
      entries[dbid] = ctx;
    end

    if (r.bad) begin
      mismatch(G_COH, r.text(), "bad request served", "Comp NDERR DBID 0", m.text());
      r.bad = 0;
    end
    ctx.req  = r;
    r.ctx    = ctx;
    r.status = RQ_ACCEPTED;
    n_accepted++;
    setup(ctx);
    order_on_accept(r);
    return ctx;
  endfunction

  // Expectations that do not depend on the lookup
  function void setup(ref_ctx ctx);
    req_flit_t f = ctx.req.f;
    ctx.kind = kind_of(f.opcode);
    case (ctx.kind)
      K_READ:         ctx.ack_exp = f.exp_comp_ack;
      K_CLEAN_UNIQUE, K_MAKE_UNIQUE: begin
        ctx.ack_exp  = 1;
        ctx.comp_exp = 1;
      end
      K_EVICT, K_CMO: ctx.comp_exp = 1;
      K_COPY_BACK: begin
        ctx.dbid_exp  = 1;
        ctx.wdata_exp = 1;
      end
      K_WRITE_UNIQUE: begin
        ctx.dbid_exp  = 1;
        ctx.wdata_exp = 1;
        ctx.comp_exp  = 1;
        ctx.write_exp = 1;
      end
      K_ATOMIC: begin
        ctx.dbid_exp  = 1;
        ctx.wdata_exp = 1;
        ctx.write_exp = 1;
        if ((f.opcode & REQ_ATOMIC_CLASS_MASK) == 7'h28) ctx.comp_exp = 1;
        else ctx.data_exp = 1;
      end
      default:        ;
    endcase
  endfunction

  // A CopyBack's CompDBIDResp counts as part of its lookup, because data taken before
  // an earlier request's snoop reached the RN-F would escape that snoop. DBIDResp of a
  // WriteUnique or an atomic may come before the lookup.
  function bit lookup_dependent(ref_msg m);
    case (m.chan)
      CH_TXSNP, CH_MEM_TXREQ, CH_TXDAT: return 1;
      CH_TXRSP:                         return m.rsp.opcode != RSP_DBID_RESP;
      default:                          return 0;
    endcase
  endfunction

  function void deliver(ref_ctx ctx, ref_msg m);
    ref_line ln;
    if (lookup_dependent(m) && ctx.start_cycle < 0) begin
      ln = line_of(ctx.line);
      if (ln.active != null && ln.active != ctx)
        mismatch(G_ORDER, ctx.text(), "two transactions active on one line", "one at a time", {
                 "also ", ln.active.text()});
      ln.active       = ctx;
      ctx.start_cycle = m.cycle;
    end
    ctx.pending.push_back(m);
    if (ctx.req != null || ctx.back_inval) run(ctx);
  endfunction

  function void run(ref_ctx ctx);
    ref_msg m;
    while (ctx.pending.size() > 0) begin
      m = ctx.pending.pop_front();
      if (!ctx.planned && lookup_dependent(m)) plan(ctx);
      step(ctx, m);
      if (check_done(ctx)) begin
        complete(ctx);
        return;
      end
    end
  endfunction

  function void retire(ref_ctx ctx);
    ref_line ln = line_of(ctx.line);
    if (entries.exists(ctx.dbid) && entries[ctx.dbid] == ctx) entries.delete(ctx.dbid);
    if (ln.active == ctx) ln.active = null;
    if (ctx.write_dbid_got && mem_writes.exists(
            ctx.write_dbid
        ) && mem_writes[ctx.write_dbid] == ctx)
      mem_writes.delete(ctx.write_dbid);
    if (ctx.req != null) begin
      ctx.req.status     = RQ_DONE;
      ctx.req.done_cycle = now;
    end
  endfunction

  // ===========================================================================
  // Serialization in accept order
  // ===========================================================================
  function void order_on_accept(ref_req r);
    ref_line ln = line_of(r.line);
    bit      after = 0;
    foreach (ln.queue[i]) begin
      if (ln.queue[i] == r) after = 1;
      else if (after && ln.queue[i].ctx != null && ln.queue[i].ctx.start_cycle >= 0)
        mismatch(G_ORDER, r.text(), "later request on the line served first", "this request first",
                 ln.queue[i].text());
    end
  endfunction

  function void order_on_start(ref_ctx ctx);
    ref_line ln = line_of(ctx.line);
    foreach (ln.queue[i]) begin
      if (ln.queue[i] == ctx.req) break;
      if (ln.queue[i].status == RQ_ACCEPTED ||
          (ln.queue[i].status == RQ_DONE && ln.queue[i].done_cycle >= ctx.start_cycle))
        mismatch(G_ORDER, ctx.text(), "started before an earlier accepted request completed",
                 "earlier request complete", ln.queue[i].text());
    end
    while (ln.queue.size() > 0 && ln.queue[0].status inside {RQ_RETRIED, RQ_REJECTED, RQ_DONE})
    void'(ln.queue.pop_front());
  endfunction

  // ===========================================================================
  // Lookup: snoops and the plan of each request
  // ===========================================================================
  function void snoop_plan(ref_ctx ctx, nodes_t targets, logic [4:0] main_op, logic [4:0] alt_op);
    ctx.targets     = targets;
    ctx.snp_op_main = main_op;
    ctx.snp_op_alt  = alt_op;
  endfunction

  function void keep_final(ref_ctx ctx, ref_line ln);
    ctx.final_set         = 1;
    ctx.final_valid       = ln.sf_valid;
    ctx.final_present     = ln.present;
    ctx.final_owner_valid = ln.owner_valid;
    ctx.final_owner       = ln.owner;
    ctx.final_dirty       = ln.dirty;
  endfunction

  function void final_unique(ref_ctx ctx, int node, bit dirty);
    ctx.final_valid       = 1;
    ctx.final_present     = node_bit(node);
    ctx.final_owner_valid = 1;
    ctx.final_owner       = node;
    ctx.final_dirty       = dirty;
  endfunction

  function void final_invalid(ref_ctx ctx);
    ctx.final_valid       = 0;
    ctx.final_present     = '0;
    ctx.final_owner_valid = 0;
    ctx.final_dirty       = 0;
  endfunction

  function void final_remove(ref_ctx ctx, int node);
    ctx.final_present[node] = 1'b0;
    if (ctx.final_owner_valid && ctx.final_owner == node) begin
      ctx.final_owner_valid = 0;
      ctx.final_dirty       = 0;
    end
  endfunction

  function void set_source(ref_ctx ctx, source_e source, logic [2:0] grant, bit after_snoop);
    ref_req r = ctx.req;
    ctx.source = source;
    ctx.grant = grant;
    ctx.grant_err = (r != null && r.f.excl &&
                     (r.f.opcode == REQ_READ_SHARED || r.f.opcode == REQ_READ_CLEAN))
                    ? RESP_ERR_EXOK : RESP_ERR_OK;
    ctx.dmt_ok = ctrl_may(CTRL_DMT_EN, 1, r) && ctx.kind == K_READ;
    ctx.home_ok = after_snoop || ctrl_may(CTRL_DMT_EN, 0, r) || ctx.kind != K_READ ||
                  ctx.victim != null;
    if (source == SRC_SNOOP || source == SRC_MERGE)
      ctx.data_exp = (ctx.kind == K_READ) || ctx.data_exp;
  endfunction

  function void plan(ref_ctx ctx);
    ref_line         ln = line_of(ctx.line);
    ref_req          r = ctx.req;
    req_flit_t       f;
    nodes_t          holders;
    nodes_t          others;
    bit              owner_other;
    int              node;
    int              lp;
    bit              dct_yes;
    bit              dct_no;
    logic      [4:0] plain_op;

    ctx.planned = 1;
    keep_final(ctx, ln);
    holders = ln.sf_valid ? ln.present : '0;

    // Back-invalidation of a victim line
    if (ctx.back_inval) begin
      ctx.kind = K_BACK_INVAL;
      if (!ln.sf_valid)
        mismatch(G_COH, ctx.text(), "back-invalidation of a line the filter does not hold",
                 "a valid entry", ln.text());
      snoop_plan(ctx, holders, SNP_CLEAN_INVALID, SNP_CLEAN_INVALID);
      final_invalid(ctx);
      maybe_decide(ctx);
      return;
    end

    r.start_cycle = ctx.start_cycle;
    order_on_start(ctx);
    early_read_bound(ctx);
    f      = r.f;
    node   = int'(f.src_id);
    lp     = is_rnf(f.src_id) ? lp_of(f) : -1;
    others = holders;
    if (is_rnf(f.src_id)) others[node] = 1'b0;
    owner_other = ln.sf_valid && ln.owner_valid && ln.owner != node;
    ctx.listed  = ln.sf_valid && is_rnf(f.src_id) && ln.present[node];

    case (ctx.kind)
      K_READ: begin
        case (f.opcode)
          REQ_READ_SHARED, REQ_READ_CLEAN: begin
            if (f.excl) begin
              mon_valid[lp] = 1;
              mon_line[lp]  = ctx.line;
            end
            if (others == 0) begin
              set_source(ctx, SRC_MEM, RESP_UC, 0);
              final_unique(ctx, node, 0);
            end else if (!owner_other) begin
              set_source(ctx, SRC_MEM, RESP_SC, 0);
              ctx.final_present[node] = 1'b1;
              if (ln.owner_valid) begin
                ctx.final_owner_valid = 0;
                ctx.final_dirty       = 0;
              end
            end else begin
              plain_op = (f.opcode == REQ_READ_SHARED) ? SNP_SHARED : SNP_CLEAN;
              dct_yes  = !f.excl && ctrl_may(CTRL_DCT_EN, 1, r);
              dct_no   = f.excl || ctrl_may(CTRL_DCT_EN, 0, r);
              snoop_plan(ctx, node_bit(ln.owner), dct_yes ? SNP_SHARED_FWD : plain_op,
                         dct_no ? plain_op : SNP_SHARED_FWD);
            end
          end
          REQ_READ_UNIQUE: begin
            monitors_clear(ctx.line, lp);
            if (others == 0) begin
              set_source(ctx, SRC_MEM, RESP_UC, 0);
              final_unique(ctx, node, 0);
            end else begin
              dct_yes = owner_other && others == node_bit(ln.owner) && ctrl_may(CTRL_DCT_EN, 1, r);
              dct_no  = !dct_yes || ctrl_may(CTRL_DCT_EN, 0, r);
              snoop_plan(ctx, others, dct_yes ? SNP_UNIQUE_FWD : SNP_UNIQUE,
                         dct_no ? SNP_UNIQUE : SNP_UNIQUE_FWD);
            end
          end
          REQ_READ_ONCE: begin
            if (owner_other) snoop_plan(ctx, node_bit(ln.owner), SNP_ONCE, SNP_ONCE);
            else set_source(ctx, SRC_MEM, RESP_I, 0);
          end
          default: begin
            ctx.final_set = 0;
            set_source(ctx, SRC_MEM, RESP_I, 0);
          end
        endcase
      end

      K_CLEAN_UNIQUE: begin
        if (f.excl && !(mon_valid.exists(lp) && mon_valid[lp] && mon_line[lp] == ctx.line)) begin
          ctx.excl_fail = 1;
          mon_valid[lp] = 1;
          mon_line[lp]  = ctx.line;
          ctx.comp_resp = RESP_SC;
          ctx.comp_err  = RESP_ERR_OK;
        end else begin
          monitors_clear(ctx.line, lp);
          snoop_plan(ctx, others, SNP_CLEAN_INVALID, SNP_CLEAN_INVALID);
          ctx.comp_resp        = RESP_UC;
          ctx.comp_err         = f.excl ? RESP_ERR_EXOK : RESP_ERR_OK;
          ctx.comp_after_write = 1;
          final_unique(ctx, node, ln.sf_valid && ln.owner_valid && ln.owner == node && ln.dirty);
        end
      end

      K_MAKE_UNIQUE: begin
        monitors_clear(ctx.line, lp);
        snoop_plan(ctx, others, SNP_MAKE_INVALID, SNP_MAKE_INVALID);
        ctx.comp_resp = RESP_UC;
        ctx.comp_err  = RESP_ERR_OK;
        final_unique(ctx, node, 1);
      end

      K_EVICT: begin
        ctx.comp_resp = RESP_I;
        ctx.comp_err  = RESP_ERR_OK;
        if (ctx.listed) final_remove(ctx, node);
      end

      K_CMO: begin
        ctx.comp_resp        = RESP_I;
        ctx.comp_err         = RESP_ERR_OK;
        ctx.comp_after_write = 1;
        case (f.opcode)
          REQ_CLEAN_SHARED: begin
            if (owner_other)
              snoop_plan(ctx, node_bit(ln.owner), SNP_CLEAN_SHARED, SNP_CLEAN_SHARED);
          end
          REQ_CLEAN_INVALID: begin
            snoop_plan(ctx, others, SNP_CLEAN_INVALID, SNP_CLEAN_INVALID);
            final_invalid(ctx);
          end
          default: begin
            snoop_plan(ctx, others, SNP_MAKE_INVALID, SNP_MAKE_INVALID);
            final_invalid(ctx);
          end
        endcase
      end

      K_COPY_BACK: ;

      K_WRITE_UNIQUE: begin
        monitors_clear(ctx.line, lp);
        ctx.comp_resp = RESP_I;
        ctx.comp_err  = RESP_ERR_OK;
        if (f.opcode == REQ_WRITE_UNIQUE_FULL)
          snoop_plan(ctx, others, SNP_MAKE_INVALID, SNP_MAKE_INVALID);
        else snoop_plan(ctx, others, SNP_CLEAN_INVALID, SNP_CLEAN_INVALID);
        final_invalid(ctx);
      end

      K_ATOMIC: begin
        monitors_clear(ctx.line, lp);
        ctx.comp_resp = RESP_I;
        snoop_plan(ctx, f.snp_me ? holders : others, SNP_CLEAN_INVALID, SNP_CLEAN_INVALID);
        final_invalid(ctx);
      end

      default: ;
    endcase

    maybe_decide(ctx);
  endfunction

  // ===========================================================================
  // Decision once every snoop is answered
  // ===========================================================================
  function int data_node(ref_ctx ctx);
    int found = -1;
    foreach (ctx.snp_data[n]) begin
      if (ctx.snp_data[n].complete() && (found < 0 || ctx.snp_data[n].opcode == DAT_SNP_RESP_DATA))
        found = n;
    end
    return found;
  endfunction

  function void maybe_decide(ref_ctx ctx);
    if (!ctx.planned || ctx.decided) return;
    if (ctx.source != SRC_NONE) begin
      ctx.decided = 1;
      return;
    end
    if (((ctx.targets | ctx.sent) & ~ctx.answered) != 0) return;
    if ((ctx.targets & ~ctx.sent) != 0) return;
    decide(ctx);
  endfunction

  function void decide(ref_ctx ctx);
    ref_line       ln = line_of(ctx.line);
    ref_req        r = ctx.req;
    int            node = (r != null) ? int'(r.f.src_id) : -1;
    int            dn = data_node(ctx);
    bit            full = (dn >= 0) && ctx.snp_data[dn].opcode == DAT_SNP_RESP_DATA;
    bit            ptl = (dn >= 0) && !full;
    bit            dirty_data = (dn >= 0) && ctx.snp_resp[dn][RESP_PD_BIT];
    int            owner = -1;
    bit            fwded = 0;
    logic    [2:0] owner_final = RESP_I;
    logic    [2:0] fwd_state = RESP_I;
    bit            remain;
    nodes_t        rest;

    ctx.decided = 1;

    // Final state of every snooped node
    foreach (ctx.snp_resp[n]) begin
      if (ctx.snp_resp[n][1:0] == 2'b00) final_remove(ctx, n);
      if (ctx.snp_fwded.exists(n) && ctx.snp_fwded[n]) begin
        fwded     = 1;
        fwd_state = ctx.snp_fwd_state[n];
      end
    end
    if (count_nodes(ctx.targets) == 1) begin
      for (int n = 0; n < 128; n++) if (ctx.targets[n]) owner = n;
      if (ctx.snp_resp.exists(owner)) owner_final = ctx.snp_resp[owner];
    end

    case (ctx.kind)
      K_READ: begin
        rest = ln.present;
        if (node >= 0 && node < 128) rest[node] = 1'b0;
        if (owner >= 0) rest[owner] = 1'b0;
        remain = (rest != 0) || (owner >= 0 && owner_final[1:0] != 2'b00);
        case (r.f.opcode)
          REQ_READ_SHARED, REQ_READ_CLEAN: begin
            ctx.final_valid = 1;
            if (fwded) set_source(ctx, SRC_DCT, RESP_SC, 1);
            else if (full) set_source(ctx, SRC_SNOOP, remain ? RESP_SC : RESP_UC, 1);
            else if (ptl) begin
              set_source(ctx, SRC_MERGE, remain ? RESP_SC : RESP_UC, 1);
              ctx.write_exp = 1;
            end else set_source(ctx, SRC_MEM, remain ? RESP_SC : RESP_UC, 1);

            if (owner_final[1:0] == 2'b11 && owner >= 0) begin
              ctx.final_owner_valid = 1;
              ctx.final_owner       = owner;
              ctx.final_dirty       = 1;
            end else begin
              ctx.final_owner_valid = 0;
              ctx.final_dirty       = 0;
            end
            ctx.final_present[node] = 1'b1;
            if (ctx.grant == RESP_UC) final_unique(ctx, node, 0);
          end

          REQ_READ_UNIQUE: begin
            if (fwded) begin
              set_source(ctx, SRC_DCT, fwd_state, 1);
              final_unique(ctx, node, fwd_state == RESP_UD_PD);
            end else if (full) begin
              set_source(ctx, SRC_SNOOP, RESP_UD_PD, 1);
              final_unique(ctx, node, 1);
            end else if (ptl) begin
              set_source(ctx, SRC_MERGE, RESP_UD_PD, 1);
              final_unique(ctx, node, 1);
            end else begin
              set_source(ctx, SRC_MEM, RESP_UC, 1);
              final_unique(ctx, node, 0);
            end
          end

          default: begin
            if (full) set_source(ctx, SRC_SNOOP, RESP_I, 1);
            else if (ptl) begin
              set_source(ctx, SRC_MERGE, RESP_I, 1);
              ctx.write_exp = 1;
            end else set_source(ctx, SRC_MEM, RESP_I, 1);
          end
        endcase
      end

      K_CLEAN_UNIQUE, K_BACK_INVAL: ctx.write_exp = dirty_data;

      K_CMO: begin
        ctx.write_exp = dirty_data && r.f.opcode != REQ_MAKE_INVALID;
        if (r.f.opcode == REQ_CLEAN_SHARED && owner >= 0) begin
          case (owner_final[1:0])
            2'b10:   ctx.final_dirty = 0;
            2'b01: begin
              ctx.final_owner_valid = 0;
              ctx.final_dirty       = 0;
            end
            default: ;
          endcase
        end
      end

      K_ATOMIC: begin
        if (full) set_source(ctx, SRC_SNOOP, RESP_I, 1);
        else if (ptl) set_source(ctx, SRC_MERGE, RESP_I, 1);
        else set_source(ctx, SRC_MEM, RESP_I, 1);
        ctx.dmt_ok  = 0;
        ctx.home_ok = 1;
      end

      default: ;
    endcase

    if (ctx.final_present == 0) final_invalid(ctx);
  endfunction

  function void decide_copy_back(ref_ctx ctx);
    logic [2:0] state = ctx.wdata.resp;
    int         node = int'(ctx.req.f.src_id);

    if (state == RESP_I || !ctx.listed) begin
      ctx.write_exp = 0;
      return;
    end
    ctx.write_exp = state[RESP_PD_BIT];
    case (ctx.req.f.opcode)
      REQ_WRITE_CLEAN_FULL: begin
        if (state == RESP_UD_PD || state == RESP_UC) begin
          ctx.final_owner_valid = 1;
          ctx.final_owner       = node;
          ctx.final_dirty       = 0;
        end else begin
          ctx.final_owner_valid = 0;
          ctx.final_dirty       = 0;
        end
      end
      REQ_WRITE_EVICT_FULL: begin
        ctx.write_exp = 0;
        final_remove(ctx, node);
      end
      default: final_remove(ctx, node);
    endcase
    if (ctx.final_present == 0) final_invalid(ctx);
  endfunction

  // ===========================================================================
  // Expected data
  // ===========================================================================
  // Line the home holds after snoop data and memory data are merged
  function ref_expect line_expect(ref_ctx ctx);
    ref_expect  e = new();
    int         dn = data_node(ctx);
    ref_buf     sd;
    ref_buf     rd = ctx.read_data;
    line_mask_t from_mem;
    granule_t   rd_poison;

    if (dn >= 0) begin
      sd           = ctx.snp_data[dn];
      e.data       = sd.data;
      e.known      = sd.be;
      e.poison_min = sd.poison & granules_of(sd.be);
      e.poison_max = sd.poison;
      e.err        = worse_err(e.err, sd.err);
    end

    if (ctx.source == SRC_MEM || ctx.source == SRC_MERGE) begin
      if (!ctx.read_sent || ctx.read_dmt || !rd.complete()) return e;
      from_mem = ~e.known;
      if (rd.err == RESP_ERR_NDERR) begin
        e.err        = RESP_ERR_NDERR;
        e.poison_max = '1;
      end else begin
        rd_poison = rd.poison | ((rd.err == RESP_ERR_DERR) ? '1 : '0);
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (from_mem[b]) begin
            e.data[b*8+:8] = rd.data[b*8+:8];
            e.known[b]     = 1'b1;
          end
        end
        e.poison_min |= rd_poison & granules_of(from_mem);
        e.poison_max |= rd_poison;
        e.err = worse_err(e.err, rd.err);
      end
    end else if (dn < 0) begin
      return e;
    end
    e.ready = 1;
    return e;
  endfunction

  // Atomic: old line, operand, new line and the lanes returned
  function void atomic_expect(ref_ctx ctx, output ref_expect old_e, output ref_expect new_e,
                              output line_mask_t lanes);
    line_data_t new_line;
    old_e = line_expect(ctx);
    new_e = new();
    lanes = '0;
    if (!old_e.ready || !ctx.wdata.complete()) return;
    alu_apply(ctx.req.f, old_e.data, ctx.wdata.data, new_line, lanes);
    new_e.data       = new_line;
    new_e.known      = old_e.known;
    new_e.poison_min = alu_poison(ctx.req.f, old_e.poison_min,
                                  ctx.wdata.poison & granules_of(ctx.wdata.be));
    new_e.poison_max = alu_poison(ctx.req.f, old_e.poison_max | ctx.wdata.poison,
                                  ctx.wdata.poison);
    new_e.err        = old_e.err;
    new_e.ready      = 1;
  endfunction

  function ref_expect write_expect(ref_ctx ctx);
    ref_expect  e = new();
    ref_expect  old_e;
    line_mask_t lanes;
    int         dn = data_node(ctx);
    ref_buf     sd;

    case (ctx.kind)
      K_COPY_BACK: begin
        if (!ctx.wdata.complete()) return e;
        e.data       = ctx.wdata.data;
        e.known      = '1;
        e.be         = '1;
        e.poison_min = ctx.wdata.poison;
        e.poison_max = ctx.wdata.poison;
        e.ready      = 1;
      end
      K_READ: begin
        // A merge whose memory read failed writes only the snooped bytes, with
        // their own data and poison
        if (ctx.read_sent && !ctx.read_dmt && ctx.read_data.complete() &&
            ctx.read_data.err == RESP_ERR_NDERR) begin
          if (dn < 0) return e;
          sd           = ctx.snp_data[dn];
          e.data       = sd.data;
          e.be         = sd.be;
          e.known      = sd.be;
          e.poison_min = sd.poison & granules_of(sd.be);
          e.poison_max = sd.poison;
          e.ready      = 1;
        end else begin
          e    = line_expect(ctx);
          e.be = '1;
        end
      end
      K_WRITE_UNIQUE: begin
        if (!ctx.wdata.complete() || !ctx.decided) return e;
        e.be = ctx.wdata.be;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (ctx.wdata.be[b]) e.data[b*8+:8] = ctx.wdata.data[b*8+:8];
        end
        e.poison_min = ctx.wdata.poison & granules_of(ctx.wdata.be);
        e.poison_max = ctx.wdata.poison;
        if (dn >= 0) begin
          sd = ctx.snp_data[dn];
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (sd.be[b] && !ctx.wdata.be[b]) begin
              e.data[b*8+:8] = sd.data[b*8+:8];
              e.be[b]        = 1'b1;
            end
          end
          e.poison_min |= sd.poison & granules_of(sd.be & ~ctx.wdata.be);
          e.poison_max |= sd.poison;
        end
        e.known = e.be;
        e.ready = 1;
      end
      K_ATOMIC: begin
        if (ctx.read_sent && ctx.read_data.complete() && ctx.read_data.err == RESP_ERR_NDERR)
        begin
          if (dn < 0) return e;
          sd           = ctx.snp_data[dn];
          e.data       = sd.data;
          e.be         = sd.be;
          e.known      = sd.be;
          e.poison_min = sd.poison & granules_of(sd.be);
          e.poison_max = sd.poison;
          e.ready      = 1;
        end else begin
          atomic_expect(ctx, old_e, e, lanes);
          e.be = '1;
        end
      end
      default: begin
        if (dn < 0) return e;
        sd           = ctx.snp_data[dn];
        e.data       = sd.data;
        e.be         = (sd.opcode == DAT_SNP_RESP_DATA) ? '1 : sd.be;
        e.known      = sd.be;
        e.poison_min = sd.poison & granules_of(sd.be);
        e.poison_max = sd.poison;
        e.ready      = 1;
      end
    endcase
    return e;
  endfunction

  // One data flit against an expected line
  function void check_half(ref_ctx ctx, string what, dat_flit_t f, ref_expect e, bit check_be);
    int                  half = int'(f.data_id[1]);
    logic [    BE_W-1:0] be = e.be[half*BE_W+:BE_W];
    logic [    BE_W-1:0] known = e.known[half*BE_W+:BE_W];
    logic [POISON_W-1:0] pmin = e.poison_min[half*POISON_W+:POISON_W];
    logic [POISON_W-1:0] pmax = e.poison_max[half*POISON_W+:POISON_W];
    int                  bad = -1;

    if (f.data_id[0] != 1'b0)
      mismatch(G_IDS, ctx.text(), {what, " DataID"}, "0 or 2", $sformatf("%0d", f.data_id));
    if (check_be && f.be != be)
      mismatch(G_DATA, ctx.text(), {what, " BE"}, $sformatf("0x%08h", be), $sformatf("0x%08h", f.be
               ));
    for (int b = 0; b < BE_W; b++) begin
      if (bad < 0 && be[b] && known[b] && !pmax[b/8] &&
          f.data[b*8+:8] !== e.data[(half*BE_W+b)*8+:8])
        bad = b;
    end
    if (bad >= 0)
      mismatch(G_DATA, ctx.text(), $sformatf("%s data, half %0d byte %0d", what, half, bad),
               $sformatf("0x%02h", e.data[(half*BE_W+bad)*8+:8]), $sformatf(
               "0x%02h", f.data[bad*8+:8]));
    if ((pmin & ~f.poison) != 0 || (f.poison & ~pmax) != 0)
      mismatch(G_DATA, ctx.text(), $sformatf("%s Poison, half %0d", what, half), $sformatf(
               "between 0x%0h and 0x%0h", pmin, pmax), $sformatf("0x%0h", f.poison));
  endfunction

  // ===========================================================================
  // Steps of one entry
  // ===========================================================================
  function void step(ref_ctx ctx, ref_msg m);
    case (m.chan)
      CH_TXSNP:     step_snoop(ctx, m);
      CH_TXRSP:     step_response(ctx, m);
      CH_TXDAT:     step_comp_data(ctx, m);
      CH_MEM_TXREQ: begin
        if (m.req.opcode == REQ_READ_NO_SNP) step_read(ctx, m);
        else step_write(ctx, m);
      end
      CH_MEM_TXDAT: step_write_data(ctx, m);
      CH_MEM_RXRSP: step_mem_response(ctx, m);
      CH_MEM_RXDAT: step_mem_data(ctx, m);
      CH_RXRSP: begin
        case (m.rsp.opcode)
          RSP_SNP_RESP, RSP_SNP_RESP_FWDED: step_snoop_response(ctx, m);
          RSP_COMP_ACK:                     step_ack(ctx, m);
          default:                          note(ctx.text(), {"RXRSP flit dropped: ", m.text()});
        endcase
      end
      CH_RXDAT: begin
        case (m.dat.opcode)
          DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL: step_snoop_data(ctx, m);
          DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA: step_write_in(ctx, m);
          default: note(ctx.text(), {"RXDAT flit dropped: ", m.text()});
        endcase
      end
      default:      ;
    endcase
  endfunction

  function void check_qos(ref_ctx ctx, string what, logic [3:0] qos);
    if (ctx.req != null && qos != ctx.req.f.qos)
      mismatch(G_IDS, ctx.text(), {what, " QoS"}, $sformatf("%0d", ctx.req.f.qos), $sformatf(
               "%0d", qos));
  endfunction

  function void step_snoop(ref_ctx ctx, ref_msg m);
    snp_flit_t f = m.snp;
    int        target = int'(f.tgt_id);
    bit        fwd = (f.opcode == SNP_SHARED_FWD || f.opcode == SNP_UNIQUE_FWD);

    void'(same(G_IDS, ctx, "snoop Addr", {ctx.line, 6'd0}, f.addr));
    void'(same(G_IDS, ctx, "snoop RetToSrc and DoNotGoToSD", 0, {f.ret_to_src, f.do_not_go_to_sd}));
    check_qos(ctx, "snoop", f.qos);

    if (!ctx.targets[target])
      mismatch(G_COH, ctx.text(), $sformatf("snoop to node %0d", target), $sformatf(
               "targets 0x%0h", ctx.targets), m.text());
    if (ctx.sent[target])
      mismatch(G_COH, ctx.text(), "second snoop to one node", "one snoop", m.text());
    if (ctx.decided)
      mismatch(G_ORDER, ctx.text(), "snoop after the decision", "no further snoop", m.text());

    if (!ctx.snp_op_fixed) begin
      if (f.opcode != ctx.snp_op_main && f.opcode != ctx.snp_op_alt)
        mismatch(G_COH, ctx.text(), "snoop opcode", $sformatf(
                 "0x%02h or 0x%02h", ctx.snp_op_main, ctx.snp_op_alt), m.text());
      ctx.snp_op_fixed = 1;
      ctx.snp_op       = f.opcode;
    end else if (f.opcode != ctx.snp_op) begin
      mismatch(G_COH, ctx.text(), "snoop opcode differs between targets", $sformatf(
               "0x%02h", ctx.snp_op), m.text());
    end

    if (fwd && ctx.req != null) begin
      void'(same(G_IDS, ctx, "FwdNID", ctx.req.f.src_id, f.fwd_nid));
      void'(same(G_IDS, ctx, "FwdTxnID", ctx.req.f.txn_id, f.fwd_txn_id));
    end else if (!fwd) begin
      void'(same(G_IDS, ctx, "FwdNID and FwdTxnID of a plain snoop", 0, {f.fwd_nid, f.fwd_txn_id}));
    end
    ctx.sent[target] = 1'b1;
  endfunction

  function void step_snoop_response(ref_ctx ctx, ref_msg m);
    rsp_flit_t f = m.rsp;
    int        node = int'(f.src_id);
    ref_line   ln = line_of(ctx.line);

    if (!ctx.sent[node] || ctx.answered[node] || ctx.snp_data.exists(node)) begin
      note(ctx.text(), {"snoop response with no snoop outstanding, dropped: ", m.text()});
      return;
    end
    ctx.answered[node] = 1'b1;
    ctx.snp_resp[node] = f.resp;
    ctx.snp_fwded[node] = (f.opcode == RSP_SNP_RESP_FWDED);
    ctx.snp_fwd_state[node] = f.fwd_state;
    ln.set_holder(node, states_after(f.resp, 0));
    if (ctx.snp_fwded[node] && ctx.req != null)
      ln.set_holder(int'(ctx.req.f.src_id), states_after(f.fwd_state, 0));
    maybe_decide(ctx);
  endfunction

  function void step_snoop_data(ref_ctx ctx, ref_msg m);
    dat_flit_t f = m.dat;
    int        node = int'(f.src_id);
    ref_line   ln = line_of(ctx.line);

    if (!ctx.sent[node] || ctx.answered[node]) begin
      note(ctx.text(), {"snoop data with no snoop outstanding, dropped: ", m.text()});
      return;
    end
    if (!ctx.snp_data.exists(node)) ctx.snp_data[node] = new();
    if (ctx.snp_data[node].add(f, 0)) begin
      ctx.answered[node] = 1'b1;
      ctx.snp_resp[node] = f.resp;
      ln.set_holder(node, states_after(f.resp, 0));
      maybe_decide(ctx);
    end
  endfunction

  function void step_ack(ref_ctx ctx, ref_msg m);
    if (!ctx.ack_exp || ctx.ack_got || m.rsp.src_id != ctx.req.f.src_id) begin
      note(ctx.text(), {"CompAck not expected, dropped: ", m.text()});
      return;
    end
    ctx.ack_got = 1;
  endfunction

  function void step_write_in(ref_ctx ctx, ref_msg m);
    dat_flit_t f = m.dat;
    logic [3:0] want = (ctx.kind == K_COPY_BACK) ? DAT_COPY_BACK_WR_DATA : DAT_NON_COPY_BACK_WR_DATA;

    if (!ctx.wdata_exp || ctx.wdata.complete() || f.opcode != want ||
        f.src_id != ctx.req.f.src_id) begin
      note(ctx.text(), {"write data not expected, dropped: ", m.text()});
      return;
    end
    if (ctx.wdata.add(f, 0) && ctx.kind == K_COPY_BACK) decide_copy_back(ctx);
  endfunction

  function void step_response(ref_ctx ctx, ref_msg m);
    rsp_flit_t f = m.rsp;
    ref_expect old_e;
    ref_expect new_e;
    line_mask_t lanes;
    logic [1:0] err;

    void'(same(G_IDS, ctx, "response DBID", ctx.dbid, f.dbid));
    check_qos(ctx, "response", f.qos);

    case (f.opcode)
      RSP_COMP: begin
        if (!ctx.comp_exp || ctx.comp_sent) begin
          mismatch(G_COH, ctx.text(), "Comp not expected", "no Comp", m.text());
          return;
        end
        ctx.comp_sent = 1;
        if (!ctx.decided)
          mismatch(G_ORDER, ctx.text(), "Comp before every snoop response", "responses first",
                   m.text());
        if (ctx.comp_after_write && ctx.write_exp && !ctx.write_comp)
          mismatch(G_ORDER, ctx.text(), "Comp before the memory Comp of its write",
                   "memory Comp first", m.text());
        err = ctx.comp_err;
        if (ctx.kind == K_ATOMIC) begin
          atomic_expect(ctx, old_e, new_e, lanes);
          if (!new_e.ready)
            mismatch(G_ORDER, ctx.text(), "atomic answered before its operand and line arrived",
                     "operand and line first", m.text());
          err = old_e.err;
          if (f.resp_err == RESP_ERR_DERR && ctx.wdata.poison != 0) err = RESP_ERR_DERR;
        end
        void'(same(G_COH, ctx, "Comp Resp", ctx.comp_resp, f.resp));
        void'(same(G_COH, ctx, "Comp RespErr", err, f.resp_err));
      end
      RSP_COMP_DBID_RESP: begin
        if (ctx.kind != K_COPY_BACK || ctx.dbid_sent) begin
          mismatch(G_COH, ctx.text(), "CompDBIDResp not expected", "no CompDBIDResp", m.text());
          return;
        end
        ctx.dbid_sent = 1;
        void'(same(G_IDS, ctx, "CompDBIDResp Resp and RespErr", 0, {f.resp, f.resp_err}));
      end
      default: begin
        if (!(ctx.kind inside {K_WRITE_UNIQUE, K_ATOMIC}) || ctx.dbid_sent) begin
          mismatch(G_COH, ctx.text(), "DBIDResp not expected", "no DBIDResp", m.text());
          return;
        end
        ctx.dbid_sent = 1;
      end
    endcase
  endfunction

  function void step_comp_data(ref_ctx ctx, ref_msg m);
    dat_flit_t f = m.dat;
    ref_expect e;
    ref_expect new_e;
    line_mask_t lanes;
    logic [1:0] err;

    if (!ctx.data_exp || ctx.data_sent.complete()) begin
      mismatch(G_COH, ctx.text(), "CompData from the home not expected", $sformatf(
               "source %s", ctx.source.name()), m.text());
      return;
    end
    void'(same(G_IDS, ctx, "CompData HomeNID", home_id, f.home_nid));
    void'(same(G_IDS, ctx, "CompData DBID", ctx.dbid, f.dbid));
    check_qos(ctx, "CompData", f.qos);
    if (!ctx.decided)
      mismatch(G_ORDER, ctx.text(), "CompData before every snoop response", "responses first",
               m.text());
    if (ctx.victim != null && !ctx.victim.done && ctx.early_data_cycle < 0) begin
      ctx.early_data_cycle = now;
      early_suspects.push_back(ctx);
    end

    if (ctx.kind == K_ATOMIC) begin
      atomic_expect(ctx, e, new_e, lanes);
      if (!new_e.ready)
        mismatch(G_ORDER, ctx.text(), "atomic answered before its operand and line arrived",
                 "operand and line first", m.text());
      e.known &= lanes;
      err = e.err;
      if (f.resp_err == RESP_ERR_DERR && ctx.wdata.poison != 0) err = RESP_ERR_DERR;
      e.poison_max |= ctx.wdata.poison;
      e.poison_min &= granules_of(lanes);
    end else begin
      e = line_expect(ctx);
      if (!e.ready)
        mismatch(G_ORDER, ctx.text(), "CompData before its source data arrived",
                 "source data first", m.text());
      err = (e.err == RESP_ERR_OK) ? ctx.grant_err : e.err;
    end
    e.be = '1;
    void'(same(G_COH, ctx, "CompData Resp", ctx.grant, f.resp));
    void'(same(G_COH, ctx, "CompData RespErr", err, f.resp_err));
    if (e.ready) check_half(ctx, "CompData", f, e, 1);
    void'(ctx.data_sent.add(f, 1));
    if (ctx.data_sent.duplicate)
      mismatch(G_DATA, ctx.text(), "CompData half sent twice", "each half once", m.text());
  endfunction

  // Memory request fields that no request to the SN-F uses, and those that
  // only ReadNoSnp uses
  function void check_mem_req_unused(ref_ctx ctx, req_flit_t f, bit read);
    void'(same(G_IDS, ctx, "memory request PCrdType, LPID, Excl, ExpCompAck, SnpMe, Endian", 0,
               {f.pcrd_type, f.lpid, f.excl, f.exp_comp_ack, f.snp_me, f.endian}));
    if (!read)
      void'(same(G_IDS, ctx, "WriteNoSnp ReturnNID, ReturnTxnID, Order, DMTResp, DMTRespErr", 0,
                 {f.return_nid, f.return_txn_id, f.order, f.dmt_resp, f.dmt_resp_err}));
  endfunction

  function void step_read(ref_ctx ctx, ref_msg m);
    req_flit_t f = m.req;
    ref_req    r = ctx.req;

    void'(same(G_IDS, ctx, "ReadNoSnp TgtID", snf_id, f.tgt_id));
    void'(same(G_IDS, ctx, "ReadNoSnp Size", 6, f.size));
    void'(same(G_IDS, ctx, "ReadNoSnp Addr", {ctx.line, 6'd0}, f.addr));
    void'(same(G_IDS, ctx, "ReadNoSnp AllowRetry", 0, f.allow_retry));
    check_mem_req_unused(ctx, f, 1);
    check_qos(ctx, "ReadNoSnp", f.qos);

    if (ctx.read_sent) begin
      mismatch(G_COH, ctx.text(), "second memory read", "one read", m.text());
      return;
    end
    ctx.read_sent   = 1;
    ctx.read_dmt    = (f.return_nid != home_id);
    if (allocating_read(r)) begin
      if (ctx.read_dmt) n_reads_dmt++;
      else if (ctx.victim != null) begin
        n_reads_early++;
        if (ctx.victim.first_cycle == ctx.first_cycle) n_early_beside++;
      end
      else n_reads_home++;
    end
    ctx.receipt_exp = ctx.read_dmt && !r.f.exp_comp_ack;
    if (!ctx.read_dmt && ctx.kind == K_READ) ctx.data_exp = 1;
    if (!ctx.decided) begin
      mismatch(G_ORDER, ctx.text(), "memory read before every snoop response", "responses first",
               m.text());
      return;
    end
    if (!(ctx.source inside {SRC_MEM, SRC_MERGE})) begin
      mismatch(G_COH, ctx.text(), "memory read not expected", $sformatf(
               "source %s", ctx.source.name()), m.text());
      return;
    end

    if (!ctx.read_dmt) begin
      if (ctx.source == SRC_MEM && !ctx.home_ok)
        mismatch(G_COH, ctx.text(), "read through the home while DMT is enabled", "DMT ReadNoSnp",
                 m.text());
      void'(same(G_IDS, ctx, "home-bound ReadNoSnp ReturnTxnID", ctx.dbid, f.return_txn_id));
      void'(same(
          G_IDS,
          ctx,
          "home-bound ReadNoSnp Order, DMTResp, DMTRespErr",
          0,
          {
            f.order, f.dmt_resp, f.dmt_resp_err
          }
      ));
    end else begin
      if (ctx.source != SRC_MEM || !ctx.dmt_ok)
        mismatch(G_COH, ctx.text(), "DMT read not allowed here", "read through the home", m.text());
      void'(same(G_IDS, ctx, "DMT ReturnNID", r.f.src_id, f.return_nid));
      void'(same(G_IDS, ctx, "DMT ReturnTxnID", r.f.txn_id, f.return_txn_id));
      void'(same(G_COH, ctx, "DMT DMTResp (granted state)", ctx.grant, f.dmt_resp));
      void'(same(G_COH, ctx, "DMT DMTRespErr", ctx.grant_err, f.dmt_resp_err));
      void'(same(G_IDS, ctx, "DMT Order", r.f.exp_comp_ack ? ORDER_NONE : ORDER_RECEIPT, f.order));
    end
  endfunction

  function void step_mem_data(ref_ctx ctx, ref_msg m);
    dat_flit_t f = m.dat;
    ref_line   ln = line_of(ctx.line);
    ref_buf    rd = ctx.read_data;
    int        bad = -1;

    if (!ctx.read_sent || ctx.read_dmt || rd.complete() || f.opcode != DAT_COMP_DATA) begin
      note(ctx.text(), {"memory data not expected, dropped: ", m.text()});
      return;
    end
    if (!rd.add(f, 1)) return;

    // Memory image: check the bytes already known, then learn the rest
    if (rd.err == RESP_ERR_OK) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (ln.mem_known[b] && !rd.poison[b/8]) begin
          if (bad < 0 && rd.data[b*8+:8] !== ln.mem_data[b*8+:8]) bad = b;
        end else if (!rd.poison[b/8]) begin
          ln.mem_data[b*8+:8] = rd.data[b*8+:8];
          ln.mem_known[b]     = 1'b1;
        end
      end
      if (bad >= 0)
        mismatch(G_DATA, ctx.text(), $sformatf("memory read data byte %0d", bad), $sformatf(
                 "0x%02h (last write)", ln.mem_data[bad*8+:8]), $sformatf(
                 "0x%02h", rd.data[bad*8+:8]));
    end
    // A failed atomic writes only the bytes that a snoop returned
    if (ctx.kind == K_ATOMIC && rd.err == RESP_ERR_NDERR) ctx.write_exp = (data_node(ctx) >= 0);
    // A merged ReadUnique whose read failed writes back the snooped bytes
    if (ctx.kind == K_READ && ctx.source == SRC_MERGE && rd.err == RESP_ERR_NDERR) ctx.write_exp = 1;
  endfunction

  function void step_write(ref_ctx ctx, ref_msg m);
    req_flit_t f = m.req;
    ref_expect e;
    bit        full;

    void'(same(G_IDS, ctx, "WriteNoSnp TgtID", snf_id, f.tgt_id));
    void'(same(G_IDS, ctx, "WriteNoSnp Size", 6, f.size));
    void'(same(G_IDS, ctx, "WriteNoSnp Addr", {ctx.line, 6'd0}, f.addr));
    void'(same(G_IDS, ctx, "WriteNoSnp AllowRetry", 0, f.allow_retry));
    check_mem_req_unused(ctx, f, 0);
    check_qos(ctx, "WriteNoSnp", f.qos);

    if (!ctx.write_exp || ctx.write_sent)
      mismatch(G_COH, ctx.text(), "memory write not expected", "no write", m.text());
    if (!ctx.decided)
      mismatch(G_ORDER, ctx.text(), "memory write before every snoop response", "responses first",
               m.text());
    ctx.write_sent = 1;

    e = write_expect(ctx);
    if (!e.ready) begin
      mismatch(G_ORDER, ctx.text(), "memory write before its data arrived", "data first", m.text());
      e.known = '0;
      e.poison_max = '1;
      e.be = (f.opcode == REQ_WRITE_NO_SNP_FULL) ? '1 : '0;
    end else begin
      full = (e.be == '1);
      void'(same(
          G_COH,
          ctx,
          "WriteNoSnp opcode",
          full ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL,
          f.opcode
      ));
    end
    ctx.write_full   = (f.opcode == REQ_WRITE_NO_SNP_FULL);
    ctx.write_expect = e;
  endfunction

  function void step_mem_response(ref_ctx ctx, ref_msg m);
    rsp_flit_t f = m.rsp;
    case (f.opcode)
      RSP_READ_RECEIPT: begin
        if (ctx.read_dmt && ctx.receipt_exp && !ctx.receipt_got) ctx.receipt_got = 1;
        else note(ctx.text(), {"ReadReceipt not expected, dropped: ", m.text()});
      end
      RSP_COMP_DBID_RESP, RSP_DBID_RESP: begin
        if (!ctx.write_sent || ctx.write_dbid_got) begin
          note(ctx.text(), {"memory DBID not expected, dropped: ", m.text()});
          return;
        end
        ctx.write_dbid             = int'(f.dbid);
        ctx.write_dbid_got         = 1;
        mem_writes[ctx.write_dbid] = ctx;
        if (f.opcode == RSP_COMP_DBID_RESP) write_done(ctx, f.resp_err);
      end
      RSP_COMP: begin
        if (!ctx.write_dbid_got || ctx.write_comp) begin
          note(ctx.text(), {"memory Comp not expected, dropped: ", m.text()});
          return;
        end
        write_done(ctx, f.resp_err);
      end
      default: note(ctx.text(), {"memory response dropped: ", m.text()});
    endcase
  endfunction

  function void write_done(ref_ctx ctx, logic [1:0] err);
    ref_line ln = line_of(ctx.line);
    ctx.write_comp = 1;
    ctx.write_err  = err;
    if (err != RESP_ERR_OK && ctx.write_data.complete()) ln.mem_known &= ~ctx.write_data.be;
  endfunction

  function void step_write_data(ref_ctx ctx, ref_msg m);
    dat_flit_t f = m.dat;
    ref_line   ln = line_of(ctx.line);

    void'(same(G_IDS, ctx, "write data TgtID", snf_id, f.tgt_id));
    void'(same(G_IDS, ctx, "write data opcode", DAT_NON_COPY_BACK_WR_DATA, f.opcode));
    void'(same(G_IDS, ctx, "write data HomeNID", 0, f.home_nid));
    void'(same(G_IDS, ctx, "write data Resp, FwdState, DBID", 0, {f.resp, f.fwd_state, f.dbid}));
    check_qos(ctx, "write data", f.qos);
    if (ctx.write_data.complete()) begin
      mismatch(G_DATA, ctx.text(), "memory write data after both halves", "two flits", m.text());
      return;
    end
    check_half(ctx, "memory write", f, ctx.write_expect, 1);
    if (ctx.write_full && f.be != '1)
      mismatch(G_DATA, ctx.text(), "WriteNoSnpFull BE", "all ones", $sformatf("0x%08h", f.be));

    if (ctx.write_data.add(f, 1)) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (ctx.write_data.be[b]) begin
          ln.mem_data[b*8+:8] = ctx.write_data.data[b*8+:8];
          ln.mem_known[b]     = !(ctx.write_comp && ctx.write_err != RESP_ERR_OK);
        end
      end
    end
    if (ctx.write_data.duplicate)
      mismatch(G_DATA, ctx.text(), "memory write half sent twice", "each half once", m.text());

    // A WriteUnique whose bytes cover the line is a full write, whatever the prediction
    if (ctx.kind == K_WRITE_UNIQUE && ctx.write_data.complete() && !ctx.write_full &&
        ctx.write_data.be == '1)
      mismatch(G_COH, ctx.text(), "WriteUnique memory write with every byte valid",
               "WriteNoSnpFull", "WriteNoSnpPtl");
  endfunction

  // ===========================================================================
  // Completion
  // ===========================================================================
  function string missing(ref_ctx ctx);
    string s = "";
    if (ctx.req == null && !ctx.back_inval) s = {s, " binding to a request;"};
    if (!ctx.planned) s = {s, " lookup;"};
    if ((ctx.targets & ~ctx.sent) != 0)
      s = {s, $sformatf(" snoops to 0x%0h;", ctx.targets & ~ctx.sent)};
    if ((ctx.sent & ~ctx.answered) != 0)
      s = {s, $sformatf(" snoop responses from 0x%0h;", ctx.sent & ~ctx.answered)};
    if (ctx.planned && !ctx.decided) s = {s, " decision;"};
    if (ctx.source inside {SRC_MEM, SRC_MERGE} && !ctx.read_sent) s = {s, " memory read;"};
    if (ctx.read_sent && ctx.read_dmt && ctx.receipt_exp && !ctx.receipt_got)
      s = {s, " ReadReceipt;"};
    if (ctx.read_sent && !ctx.read_dmt && !ctx.read_data.complete()) s = {s, " memory data;"};
    if (ctx.data_exp && !ctx.data_sent.complete()) s = {s, " CompData;"};
    if (ctx.comp_exp && !ctx.comp_sent) s = {s, " Comp;"};
    if (ctx.dbid_exp && !ctx.dbid_sent) s = {s, " DBIDResp or CompDBIDResp;"};
    if (ctx.wdata_exp && !ctx.wdata.complete()) s = {s, " write data from the requester;"};
    if (ctx.ack_exp && !ctx.ack_got) s = {s, " CompAck;"};
    if (ctx.write_exp && !ctx.write_sent) s = {s, " memory write;"};
    if (ctx.write_sent && !ctx.write_data.complete()) s = {s, " memory write data;"};
    if (ctx.write_sent && !ctx.write_comp) s = {s, " memory Comp;"};
    return s;
  endfunction

  function bit check_done(ref_ctx ctx);
    if (!ctx.planned || !ctx.decided) return 0;
    if (ctx.kind == K_ATOMIC && ctx.source == SRC_NONE) return 0;
    if ((ctx.targets & ~ctx.sent) != 0 || (ctx.sent & ~ctx.answered) != 0) return 0;
    if (ctx.source inside {SRC_MEM, SRC_MERGE} && !ctx.read_sent) return 0;
    if (ctx.read_sent && ctx.read_dmt && ctx.receipt_exp && !ctx.receipt_got) return 0;
    if (ctx.read_sent && !ctx.read_dmt && !ctx.read_data.complete()) return 0;
    if (ctx.data_exp && !ctx.data_sent.complete()) return 0;
    if (ctx.comp_exp && !ctx.comp_sent) return 0;
    if (ctx.dbid_exp && !ctx.dbid_sent) return 0;
    if (ctx.wdata_exp && !ctx.wdata.complete()) return 0;
    if (ctx.ack_exp && !ctx.ack_got) return 0;
    if (ctx.write_exp && !(ctx.write_sent && ctx.write_comp && ctx.write_data.complete())) return 0;
    if (ctx.write_sent && !(ctx.write_comp && ctx.write_data.complete())) return 0;
    return 1;
  endfunction

  function void complete(ref_ctx ctx);
    ref_line       ln = line_of(ctx.line);
    ref_req        r = ctx.req;
    int            node;
    logic    [1:0] kept;

    if (ctx.final_set) begin
      ln.sf_valid    = ctx.final_valid;
      ln.present     = ctx.final_present;
      ln.owner_valid = ctx.final_owner_valid;
      ln.owner       = ctx.final_owner;
      ln.dirty       = ctx.final_dirty;
    end

    // Holders as the requester now sees the line
    if (r != null && is_rnf(r.f.src_id)) begin
      node = int'(r.f.src_id);
      case (ctx.kind)
        K_READ: begin
          if (ctx.source != SRC_DCT && ctx.grant != RESP_I)
            ln.set_holder(node, states_after(ctx.grant, 0));
        end
        K_CLEAN_UNIQUE: begin
          if (!ctx.excl_fail) ln.set_holder(node, HS_UC | HS_UCE | HS_UD | HS_UDP | HS_I);
        end
        K_MAKE_UNIQUE: ln.set_holder(node, HS_UD);
        K_COPY_BACK: begin
          kept = ctx.wdata.resp[1:0];
          if (kept == 2'b11) kept = 2'b01;
          if (r.f.opcode == REQ_WRITE_CLEAN_FULL && kept != 2'b00)
            ln.set_holder(node, states_after({1'b0, kept}, 0));
          else ln.set_holder(node, HS_I);
        end
        K_CMO: begin
          if (r.f.opcode != REQ_CLEAN_SHARED) ln.set_holder(node, HS_I);
        end
        default: ln.set_holder(node, HS_I);
      endcase
    end

    // Filter superset: every possible holder is listed
    foreach (ln.holder[n]) begin
      if (n < num_rnf && (ln.holder[n] & ~HS_I) != 0 && !(ln.sf_valid && ln.present[n]))
        note(ctx.text(), $sformatf("model holder %0d may be valid but the filter view drops it", n
             ));
    end

    n_done++;
    ctx.done = 1;
    retire(ctx);
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================
  function void drain_check();
    resolve_suspects(1);
    foreach (open_reqs[k]) begin
      if (open_reqs[k].status == RQ_PENDING)
        mismatch(G_DRAIN, open_reqs[k].text(), "request never answered", "a response or RetryAck",
                 "none");
    end
    foreach (entries[d])
    mismatch(G_DRAIN, entries[d].text(), "transaction not complete", "completion", {
             "missing", missing(entries[d])});
    foreach (retry_wait[k]) begin
      if (retry_wait[k].size() > 0)
        mismatch(G_RETRY, $sformatf("node %0d type %0d", k / 16, k % 16),
                 "RetryAck never followed by a PCrdGrant", "PCrdGrant", $sformatf(
                 "%0d still owed", retry_wait[k].size()));
    end
    foreach (early_grants[k]) begin
      if (early_grants[k] > 0)
        mismatch(G_RETRY, $sformatf("node %0d type %0d", k / 16, k % 16),
                 "PCrdGrant with no RetryAck", "a RetryAck first", $sformatf(
                 "%0d unmatched", early_grants[k]));
    end
  endfunction

endclass
/* verilator lint_on WIDTHEXPAND */
