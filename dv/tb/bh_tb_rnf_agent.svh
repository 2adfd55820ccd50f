// =============================================================================
// bh_tb_rnf_agent.svh : behavioral RN-F cache with seven line states
// =============================================================================

class bh_tb_rnf_agent;
  int               id;
  bit               is_rnf = 1;
  bh_tb_cfg         cfg;
  bh_tb_req_link    link;
  bh_tb_mesh        mesh;
  bh_tb_scoreboard  sb;

  bh_tb_line        lines[line_t];
  bh_tb_txn         by_txn[int];
  int               next_txn_id;
  int               grants[NUM_PCRD_TYPES];

  // Address pools
  line_t            contended[$];
  line_t            own[$];
  line_t            noncoherent[$];

  // Run control
  bit               auto_issue = 1;
  bit               flushing;
  int               quota;
  int               issued;
  int               completed;
  logic [REQ_OPCODE_W-1:0] directed_op[$];
  line_t            directed_line[$];
  int               directed_opt[$];
  bh_tb_txn         last_done[line_t];
  longint unsigned  done_cycle[line_t];
  longint unsigned  stuck_limit = 30000;

  // Acceptance window: requests first sent inside it, and those retried
  longint unsigned  window_start;
  longint unsigned  window_end;
  int unsigned      window_sent;
  int unsigned      window_retried;

  // QoS of new requests, drawn from 0 to 15 when negative
  int               qos_fixed = -1;

  // Retry waits per credit type, matched to grants oldest first
  longint unsigned  retry_at[NUM_PCRD_TYPES][$];
  logic [QOS_W-1:0] retry_qos[NUM_PCRD_TYPES][$];

  // SnpRespFwded held back by fwded_delay cycles
  int               fwded_delay;
  rsp_flit_t        held_rsp[$];
  longint unsigned  held_due[$];
  int               held_chan[$];
  dat_flit_t        held_dat[$];
  longint unsigned  held_dat_due[$];
  longint unsigned  fwded_sent_at;
  longint unsigned  comp_ack_at;
  bit               choose_excl;

  // CompAck of a line held until a given cycle, or for a number of cycles
  longint unsigned  comp_ack_release[line_t];
  int               comp_ack_delay[line_t];

  // Answers to snoops of a line held until a given cycle, and the RSP
  // channel that a test asks for per line (-1 or absent for either)
  longint unsigned  snoop_release[line_t];
  int               snoop_channel[line_t];
  int               comp_ack_channel[line_t];

  // DAT flits in from the home and the mesh, taken at one per cycle
  dat_flit_t        dat_in[$];
  int unsigned      dat_in_peak;

  // Lines whose next CleanUnique from SC drops the copy while outstanding
  // and stores part of the line at the Comp, which leaves it in UDP
  bit               udp_line[line_t];

  // Byte enables of the next WriteUnique of a line, in place of drawn ones
  line_mask_t       write_mask_next[line_t];

  // CopyBackWrData held after CompDBIDResp, for a number of cycles per line
  // or for a drawn delay
  int               copy_back_delay[line_t];
  bh_tb_txn         late_txn[$];
  int               late_tgt[$];
  int               late_dbid[$];
  longint unsigned  late_due[$];

  // Errors forced on the next write data of a line: the halves sent with
  // DERR, and the line byte whose DataCheck bit is flipped
  bit [1:0]         force_derr[line_t];
  int               force_check_byte[line_t];

  // Last snoop of each line
  logic [SNP_OPCODE_W-1:0] last_snoop[line_t];

  // Statistics
  int unsigned      op_count[int];
  int unsigned      retry_count;
  int unsigned      pcrd_returns;
  int unsigned      snoop_count;
  int unsigned      atomics_checked;
  int unsigned      crossing_count;
  int unsigned      crossing_after_dbid;
  int unsigned      udp_count;
  int unsigned      udp_snoops[int];

  function new(int id, bh_tb_cfg cfg, bh_tb_req_link link, bh_tb_mesh mesh,
               bh_tb_scoreboard sb);
    this.id   = id;
    this.cfg  = cfg;
    this.link = link;
    this.mesh = mesh;
    this.sb   = sb;
    quota     = cfg.txns_per_agent;
  endfunction

  function void reset();
    lines.delete();
    by_txn.delete();
    directed_op.delete();
    directed_line.delete();
    directed_opt.delete();
    held_rsp.delete();
    held_due.delete();
    held_chan.delete();
    held_dat.delete();
    held_dat_due.delete();
    snoop_release.delete();
    snoop_channel.delete();
    comp_ack_channel.delete();
    dat_in.delete();
    comp_ack_release.delete();
    comp_ack_delay.delete();
    udp_line.delete();
    write_mask_next.delete();
    copy_back_delay.delete();
    late_txn.delete();
    late_tgt.delete();
    late_dbid.delete();
    late_due.delete();
    force_derr.delete();
    force_check_byte.delete();
    last_snoop.delete();
    foreach (grants[t]) begin
      grants[t] = 0;
      retry_at[t].delete();
      retry_qos[t].delete();
    end
    next_txn_id = 0;
    flushing    = 0;
  endfunction

  // ===========================================================================
  // Line state
  // ===========================================================================
  function cache_state_e state_of(line_t line);
    return lines.exists(line) ? lines[line].state : CS_I;
  endfunction

  function bit busy(line_t line);
    return lines.exists(line) && (lines[line].txn != null);
  endfunction

  function bh_tb_line get_line(line_t line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  function void set_state(line_t line, cache_state_e state);
    bh_tb_line entry;
    entry = get_line(line);
    if (cfg.verbose > 1 && entry.state != state)
      tb_info($sformatf("node %0d line %h %s -> %s", id, line, state_name(entry.state),
                        state_name(state)));
    entry.state = state;
    if (state == CS_I) begin
      entry.valid  = '0;
      entry.poison = '0;
    end
    if (is_rnf && !is_noncoherent(line)) sb.check_line(line);
    if (state == CS_I && entry.txn == null) lines.delete(line);
  endfunction

  function void valid_lines(ref line_t found[$]);
    found.delete();
    foreach (lines[line]) if (lines[line].state != CS_I) found.push_back(line);
  endfunction

  function int outstanding();
    return by_txn.size();
  endfunction

  function bit finished();
    return (issued >= quota) && (directed_op.size() == 0) && (by_txn.size() == 0) && !flushing;
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================
  function int alloc_txn_id();
    while (by_txn.exists(next_txn_id)) next_txn_id = (next_txn_id + 1) % (1 << TXNID_W);
    alloc_txn_id = next_txn_id;
    next_txn_id  = (next_txn_id + 1) % (1 << TXNID_W);
  endfunction

  function bit default_comp_ack(logic [REQ_OPCODE_W-1:0] opcode);
    case (opcode)
      REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE:
        return 1;
      REQ_READ_ONCE, REQ_READ_NO_SNP:
        return $urandom_range(1) != 0;
      default:
        return 0;
    endcase
  endfunction

  function bh_tb_txn issue(logic [REQ_OPCODE_W-1:0] opcode, line_t line, int opt = 0);
    bh_tb_txn  txn;
    bh_tb_line entry;
    txn                 = new();
    txn.opcode          = opcode;
    txn.line            = line;
    txn.src             = id;
    txn.txn_id          = alloc_txn_id();
    txn.exp_comp_ack    = default_comp_ack(opcode);
    txn.start_cycle     = cycle;
    txn.issue_cycle     = cycle;
    txn.version_at_send = sb.version_of(line);
    entry               = get_line(line);
    entry.txn           = txn;

    txn.flit                = '0;
    txn.flit.qos            = (qos_fixed >= 0) ? QOS_W'(qos_fixed) : QOS_W'($urandom_range(15));
    txn.flit.tgt_id         = NODEID_W'(cfg.home_id);
    txn.flit.src_id         = NODEID_W'(id);
    txn.flit.txn_id         = TXNID_W'(txn.txn_id);
    txn.flit.opcode         = opcode;
    txn.flit.size           = SIZE_64B;
    txn.flit.addr           = {line, 6'b0};
    txn.flit.allow_retry    = 1'b1;
    txn.flit.pcrd_type      = PCRD_SHARED;
    txn.flit.lpid           = LPID_W'($urandom_range(1));
    txn.flit.exp_comp_ack   = txn.exp_comp_ack;
    if ((opt & OPT_EXCL) != 0) begin
      txn.flit.excl = 1'b1;
      txn.flit.lpid = ((opt & OPT_LPID1) != 0);
    end

    // AllowRetry 0 with no credit on record is a bad request
    if ((opt & OPT_NO_GRANT) != 0) begin
      txn.flit.allow_retry = 1'b0;
      txn.flit.pcrd_type   = pcrd_type_of(opcode);
      txn.expect_bad       = 1;
    end

    if (is_atomic(opcode)) begin
      int size;
      int offset;
      if ((opt & OPT_ATOMIC_SET) != 0) begin
        size              = (opt >> OPT_ATOMIC_SIZE) & 7;
        offset            = (opt >> OPT_ATOMIC_OFFSET) & 63;
        txn.flit.endian   = (opt & OPT_ENDIAN) != 0;
        txn.flit.snp_me   = (opt & OPT_SNP_ME) != 0;
      end else begin
        size              = (opcode == REQ_ATOMIC_COMPARE) ? $urandom_range(5, 1)
                                                           : $urandom_range(3);
        offset            = $urandom_range(63);
        txn.flit.endian   = $urandom_range(1);
        txn.flit.snp_me   = (entry.state != CS_I) || ($urandom_range(1) != 0);
      end
      offset = offset & ~(((opcode == REQ_ATOMIC_COMPARE) ? (1 << size) / 2 : 1 << size) - 1);
      txn.flit.size  = SIZE_W'(size);
      txn.flit.addr  = {line, LINE_OFFSET_W'(offset)};
      txn.write_data = random_line();
      txn.write_mask = atomic_operand_mask(opcode, size, offset);
    end

    if (is_write_unique(opcode)) begin
      txn.write_data = random_line();
      txn.write_mask = (opcode == REQ_WRITE_UNIQUE_FULL) ? '1 : {$urandom(), $urandom()};
      if (txn.write_mask == '0) txn.write_mask[0] = 1'b1;
      if (write_mask_next.exists(line)) begin
        txn.write_mask = write_mask_next[line];
        write_mask_next.delete(line);
      end
    end

    by_txn[txn.txn_id] = txn;
    issued++;
    if (cycle >= window_start && cycle < window_end) window_sent++;
    if (op_count.exists(int'(opcode))) op_count[int'(opcode)]++;
    else op_count[int'(opcode)] = 1;
    if (cfg.verbose > 0) tb_info($sformatf("issue %s", txn.describe()));

    // An Evict is sent once the line is already gone
    if (opcode == REQ_EVICT) set_state(line, CS_I);

    link.send_req(txn.flit);
    return txn;
  endfunction

  function void complete(bh_tb_txn txn);
    by_txn.delete(txn.txn_id);
    completed++;
    done_cycle[txn.line] = cycle;
    txn.done_at          = cycle;
    last_done[txn.line]  = txn;
    if (lines.exists(txn.line)) begin
      lines[txn.line].txn = null;
      if (lines[txn.line].state == CS_I) lines.delete(txn.line);
    end
    if (cfg.verbose > 0) tb_info($sformatf("done %s", txn.describe()));
  endfunction

  // ===========================================================================
  // Flits toward the home and the mesh
  // ===========================================================================
  function void send_rsp(logic [RSP_OPCODE_W-1:0] opcode, int tgt, int txn_id,
                         logic [QOS_W-1:0] qos,
                         logic [RESP_W-1:0] resp, logic [RESP_W-1:0] fwd_state,
                         int channel = -1);
    rsp_flit_t flit;
    flit = make_rsp(opcode, tgt, txn_id, qos, resp, fwd_state);
    if (opcode == RSP_COMP_ACK) comp_ack_at = cycle;
    if (opcode == RSP_SNP_RESP_FWDED) fwded_sent_at = cycle;
    link.send_rsp(flit, channel);
  endfunction

  // A snoop answer leaves now, or at the release cycle a test set for its line
  function void answer_rsp(line_t line, logic [RSP_OPCODE_W-1:0] opcode, int tgt, int txn_id,
                           logic [QOS_W-1:0] qos, logic [RESP_W-1:0] resp,
                           logic [RESP_W-1:0] fwd_state, longint unsigned due);
    int channel;
    channel = snoop_channel.exists(line) ? snoop_channel[line] : -1;
    if (due > cycle) begin
      held_rsp.push_back(make_rsp(opcode, tgt, txn_id, qos, resp, fwd_state));
      held_due.push_back(due);
      held_chan.push_back(channel);
    end else begin
      send_rsp(opcode, tgt, txn_id, qos, resp, fwd_state, channel);
    end
  endfunction

  function rsp_flit_t make_rsp(logic [RSP_OPCODE_W-1:0] opcode, int tgt, int txn_id,
                               logic [QOS_W-1:0] qos,
                               logic [RESP_W-1:0] resp, logic [RESP_W-1:0] fwd_state);
    rsp_flit_t flit;
    flit           = '0;
    flit.qos       = qos;
    flit.tgt_id    = NODEID_W'(tgt);
    flit.src_id    = NODEID_W'(id);
    flit.txn_id    = TXNID_W'(txn_id);
    flit.opcode    = opcode;
    flit.resp      = resp;
    flit.fwd_state = fwd_state;
    return flit;
  endfunction

  // A held CompAck waits in the agent, so RXRSP stays free for snoop answers
  function void send_comp_ack(bh_tb_txn txn, int tgt, int dbid);
    int channel;
    channel = comp_ack_channel.exists(txn.line) ? comp_ack_channel[txn.line] : -1;
    comp_ack_channel.delete(txn.line);
    if (comp_ack_delay.exists(txn.line)) begin
      comp_ack_release[txn.line] = cycle + longint'(comp_ack_delay[txn.line]);
      comp_ack_delay.delete(txn.line);
    end
    if (comp_ack_release.exists(txn.line) && comp_ack_release[txn.line] > cycle) begin
      held_rsp.push_back(make_rsp(RSP_COMP_ACK, tgt, dbid, txn.flit.qos, RESP_I, RESP_I));
      held_due.push_back(comp_ack_release[txn.line]);
      held_chan.push_back(channel);
      comp_ack_release.delete(txn.line);
      return;
    end
    comp_ack_release.delete(txn.line);
    send_rsp(RSP_COMP_ACK, tgt, dbid, txn.flit.qos, RESP_I, RESP_I, channel);
  endfunction

  // Held responses leave once due
  function void release_held();
    int k;
    k = 0;
    while (k < held_rsp.size()) begin
      if (held_due[k] > cycle) begin
        k++;
        continue;
      end
      if (held_rsp[k].opcode == RSP_COMP_ACK) comp_ack_at = cycle;
      if (held_rsp[k].opcode == RSP_SNP_RESP_FWDED) fwded_sent_at = cycle;
      link.send_rsp(held_rsp[k], held_chan[k]);
      held_rsp.delete(k);
      held_due.delete(k);
      held_chan.delete(k);
    end
    while (held_dat.size() > 0 && held_dat_due[0] <= cycle) begin
      link.send_dat(held_dat.pop_front());
      void'(held_dat_due.pop_front());
    end
  endfunction

  // Two data flits, sent through the mesh to a peer when to_mesh is set
  function void send_line(logic [DAT_OPCODE_W-1:0] opcode, int tgt, int txn_id,
                          logic [QOS_W-1:0] qos,
                          int home_nid, int dbid, logic [RESP_W-1:0] resp,
                          logic [RESP_W-1:0] fwd_state, line_data_t data, line_mask_t valid,
                          line_poison_t poison, bit to_mesh, longint unsigned due = 0,
                          bit inject = 0, line_t line = '0);
    line_data_t kept;
    kept = data & mask_bits(valid);
    for (int half = 0; half < 2; half++) begin
      dat_flit_t flit;
      flit            = '0;
      flit.qos        = qos;
      flit.tgt_id     = NODEID_W'(tgt);
      flit.src_id     = NODEID_W'(id);
      flit.txn_id     = TXNID_W'(txn_id);
      flit.home_nid   = NODEID_W'(home_nid);
      flit.opcode     = opcode;
      flit.resp       = resp;
      flit.fwd_state  = fwd_state;
      flit.dbid       = TXNID_W'(dbid);
      flit.data_id    = (half != 0) ? DATA_ID_HIGH : DATA_ID_LOW;
      flit.be         = valid[half*BE_W+:BE_W];
      flit.data       = kept[half*DATA_W+:DATA_W];
      flit.data_check = data_check_gen(flit.data);
      flit.poison     = poison[half*POISON_W+:POISON_W];
      if (inject) inject_write_error(flit, line, half);
      if (to_mesh) mesh.send(flit);
      else if (due > cycle) begin
        held_dat.push_back(flit);
        held_dat_due.push_back(due);
      end else link.send_dat(flit);
    end
    if (inject) begin
      force_derr.delete(line);
      force_check_byte.delete(line);
    end
  endfunction

  // DERR and a DataCheck error on an enabled byte of write data, forced by a
  // test or drawn. Only the DataCheck error is a logged event.
  function void inject_write_error(ref dat_flit_t flit, input line_t line, input int half);
    int enabled[$];
    int bad;
    if (flit.be == '0) return;
    if (force_derr.exists(line)) begin
      if (force_derr[line][half]) flit.resp_err = RESP_ERR_DERR;
    end else if (cfg.req_derr_pct > 0 && $urandom_range(99) < cfg.req_derr_pct) begin
      flit.resp_err = RESP_ERR_DERR;
    end

    bad = -1;
    if (force_check_byte.exists(line)) begin
      if (force_check_byte[line] / BE_W == half && flit.be[force_check_byte[line] % BE_W])
        bad = force_check_byte[line] % BE_W;
    end else if (cfg.req_data_check_pct > 0 && $urandom_range(99) < cfg.req_data_check_pct) begin
      for (int b = 0; b < BE_W; b++) if (flit.be[b]) enabled.push_back(b);
      bad = enabled[$urandom_range(enabled.size() - 1)];
    end
    if (bad < 0) return;
    flit.data_check[bad] = ~flit.data_check[bad];
    cfg.note_injected(ERR_REQ_DATA_CHECK, id, line);
  endfunction

  // ===========================================================================
  // Responses from the home
  // ===========================================================================
  function void receive_rsp(rsp_flit_t flit);
    bh_tb_txn txn;

    check_unused_rsp(flit);
    if (flit.opcode == RSP_PCRD_GRANT) begin
      if (flit.pcrd_type >= 3)
        tb_error($sformatf("node %0d: PCrdGrant of unused type %0d", id, flit.pcrd_type));
      grants[flit.pcrd_type]++;
      note_grant(int'(flit.pcrd_type));
      serve_grants();
      return;
    end

    if (!by_txn.exists(int'(flit.txn_id))) begin
      tb_error($sformatf("node %0d: response %0h for unknown TxnID %0d", id, flit.opcode,
                         flit.txn_id));
      return;
    end
    txn = by_txn[int'(flit.txn_id)];

    if (txn.waiting_grant)
      tb_error($sformatf("%s: response %0h while waiting for a P-credit", txn.describe(),
                         flit.opcode));
    if (flit.qos != txn.flit.qos)
      tb_error($sformatf("%s: response QoS %0d, request QoS %0d", txn.describe(), flit.qos,
                         txn.flit.qos));

    case (flit.opcode)
      RSP_RETRY_ACK: begin
        if (txn.got_response || txn.flit.allow_retry == 1'b0)
          tb_error($sformatf("%s: RetryAck not allowed here", txn.describe()));
        if (flit.pcrd_type != pcrd_type_of(txn.opcode))
          tb_error($sformatf("%s: RetryAck PCrdType %0d, expected %0d", txn.describe(),
                             flit.pcrd_type, pcrd_type_of(txn.opcode)));
        txn.waiting_grant = 1;
        retry_count++;
        if (cfg.verbose > 0) tb_info($sformatf("retried %s", txn.describe()));
        retry_at[flit.pcrd_type].push_back(cycle);
        retry_qos[flit.pcrd_type].push_back(txn.flit.qos);
        if (txn.start_cycle >= window_start && txn.start_cycle < window_end) window_retried++;
        serve_grants();
      end
      RSP_COMP: begin
        if (txn.expect_bad) receive_bad_comp(txn, flit);
        else if (is_write_unique(txn.opcode)) receive_write_comp(txn, flit);
        else if (is_atomic_store(txn.opcode)) begin
          txn.resp     = flit.resp;
          txn.resp_err = flit.resp_err;
          check_dbid(txn, int'(flit.dbid));
          finish_atomic(txn, 0);
        end else receive_comp(txn, flit);
      end
      RSP_COMP_DBID_RESP: receive_comp_dbid(txn, flit);
      RSP_DBID_RESP: receive_dbid(txn, flit);
      default:
        tb_error($sformatf("%s: unexpected response opcode %0h", txn.describe(), flit.opcode));
    endcase
  endfunction

  // A grant answers the oldest RetryAck of its type at this node
  function void note_grant(int pcrd_type);
    longint unsigned waited;
    int              qos;
    grant_count++;
    if (retry_at[pcrd_type].size() == 0) return;
    waited = cycle - retry_at[pcrd_type].pop_front();
    qos    = int'(retry_qos[pcrd_type].pop_front());
    retry_samples[qos]++;
    if (waited > longint'(retry_worst[qos])) retry_worst[qos] = int'(waited);
  endfunction

  // Fields a message does not use are zero
  function void check_unused_rsp(rsp_flit_t flit);
    bit credit;
    if (!cfg.zero_fields) return;
    credit = flit.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT};
    if (flit.fwd_state != '0 || (!credit && flit.pcrd_type != '0) ||
        (credit && (flit.dbid != '0 || flit.resp != '0 || flit.resp_err != '0)) ||
        (flit.opcode == RSP_PCRD_GRANT && flit.txn_id != '0) ||
        (flit.opcode == RSP_COMP_DBID_RESP && flit.resp != '0))
      tb_error($sformatf("node %0d: RSP opcode %0h with unused fields set: %p", id, flit.opcode,
                         flit));
  endfunction

  // Each P-credit resends the oldest request retried with its type
  function void serve_grants();
    for (int t = 0; t < NUM_PCRD_TYPES; t++) begin
      while (grants[t] > 0) begin
        bh_tb_txn oldest;
        oldest = null;
        foreach (by_txn[k]) begin
          if (by_txn[k].waiting_grant && int'(pcrd_type_of(by_txn[k].opcode)) == t &&
              (oldest == null || by_txn[k].issue_cycle < oldest.issue_cycle))
            oldest = by_txn[k];
        end
        if (oldest == null) break;
        grants[t]--;

        // A CleanUnique whose line was snooped away meanwhile is not resent,
        // because CleanUnique may only leave SC or SD
        if ($urandom_range(99) < cfg.pcrd_return_pct ||
            (oldest.opcode == REQ_CLEAN_UNIQUE && state_of(oldest.line) == CS_I)) begin
          give_back(oldest, t);
          continue;
        end
        oldest.waiting_grant    = 0;
        oldest.issue_cycle      = cycle;
        oldest.flit.allow_retry = 1'b0;
        oldest.flit.pcrd_type   = PCRD_TYPE_W'(t);
        if (cfg.verbose > 0) tb_info($sformatf("resend %s", oldest.describe()));
        link.send_req(oldest.flit);
      end
    end
  endfunction

  // Abandon a retried request and return its credit with PCrdReturn
  function void give_back(bh_tb_txn txn, int pcrd_type);
    req_flit_t flit;
    flit              = txn.flit;
    flit.opcode       = REQ_PCRD_RETURN;
    flit.allow_retry  = 1'b0;
    flit.pcrd_type    = PCRD_TYPE_W'(pcrd_type);
    flit.exp_comp_ack = 1'b0;
    link.send_req(flit);
    pcrd_returns++;
    if (cfg.verbose > 0) tb_info($sformatf("give up %s", txn.describe()));
    complete(txn);
    completed--;
  endfunction

  function void check_dbid(bh_tb_txn txn, int dbid);
    if (dbid >= cfg.trackers)
      tb_error($sformatf("%s: DBID %0d is not a request entry", txn.describe(), dbid));
  endfunction

  function void check_resp_err(bh_tb_txn txn, logic [RESP_ERR_W-1:0] resp_err);
    bit errors_on;
    errors_on = (cfg.mem_derr_pct + cfg.mem_nderr_pct) > 0;
    if (resp_err == RESP_ERR_OK) return;
    if (resp_err == RESP_ERR_EXOK && txn.flit.excl &&
        txn.opcode inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_CLEAN_UNIQUE})
      return;
    if (errors_on && resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR} && is_read(txn.opcode))
      return;
    tb_error($sformatf("%s: RespErr %0d (AllowRetry %0d PCrdType %0d, %s)", txn.describe(),
                       resp_err, txn.flit.allow_retry, txn.flit.pcrd_type,
                       txn.flit.allow_retry ? "first send" : "resent after PCrdGrant"));
  endfunction

  // ---------------------------------------------------------------------------
  // Dataless completion
  // ---------------------------------------------------------------------------
  function void receive_comp(bh_tb_txn txn, rsp_flit_t flit);
    cache_state_e state;
    txn.got_response = 1;
    check_dbid(txn, int'(flit.dbid));
    check_resp_err(txn, flit.resp_err);
    state = state_of(txn.line);

    case (txn.opcode)
      REQ_EVICT: begin
        if (flit.resp != RESP_I)
          tb_error($sformatf("%s: Comp Resp %0d, expected I", txn.describe(), flit.resp));
      end
      REQ_CLEAN_UNIQUE: begin
        txn.comp_resp = flit.resp;
        txn.resp_err  = flit.resp_err;
        if (txn.flit.excl && flit.resp == RESP_SC && flit.resp_err == RESP_ERR_OK) begin
          // Failed exclusive: no state change
        end else if (flit.resp != RESP_UC ||
                     (txn.flit.excl && flit.resp_err != RESP_ERR_EXOK)) begin
          tb_error($sformatf("%s: Comp Resp %0d RespErr %0d, expected UC%s", txn.describe(),
                             flit.resp, flit.resp_err, txn.flit.excl ? " with EXOK" : ""));
        end else begin
          bit to_udp;
          to_udp = state == CS_SC && !txn.flit.excl && drop_for_udp(txn.line);
          // The SC copy was dropped silently while the request was outstanding
          if (to_udp) begin
            set_state(txn.line, CS_I);
            state = CS_I;
          end
          case (state)
            CS_SC: set_state(txn.line, CS_UC);
            CS_SD: set_state(txn.line, CS_UD);
            CS_I: set_state(txn.line, CS_UCE);
            default:
              tb_error($sformatf("%s: Comp_UC while in %s", txn.describe(), state_name(state)));
          endcase
          if (to_udp) store_part(txn.line);
        end
      end
      REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID: begin
        if (flit.resp != RESP_I)
          tb_error($sformatf("%s: Comp Resp %0d, expected I", txn.describe(), flit.resp));
        // Dirty copies were discarded, so memory now holds the line
        if (txn.opcode == REQ_MAKE_INVALID) sb.reload(txn.line);
      end
      REQ_MAKE_UNIQUE: begin
        if (!(flit.resp inside {RESP_UC, RESP_UD_PD}))
          tb_error($sformatf("%s: Comp Resp %0d, expected UC", txn.describe(), flit.resp));
        full_store(txn.line);
      end
      default:
        tb_error($sformatf("%s: Comp for a request that expects more", txn.describe()));
    endcase
    sb.sample_grant(txn.opcode, flit.resp);

    if (txn.exp_comp_ack && flit.resp_err != RESP_ERR_NDERR)
      send_comp_ack(txn, int'(flit.src_id), int'(flit.dbid));
    complete(txn);
  endfunction

  // ---------------------------------------------------------------------------
  // Bad request: one Comp with NDERR, Resp I and DBID 0, whatever the opcode
  // ---------------------------------------------------------------------------
  function void receive_bad_comp(bh_tb_txn txn, rsp_flit_t flit);
    txn.got_response = 1;
    txn.comp_seen    = 1;
    txn.resp_err     = flit.resp_err;
    if (flit.resp_err != RESP_ERR_NDERR || flit.resp != RESP_I || flit.dbid != '0)
      tb_error($sformatf("%s: bad request answered with Resp %0d RespErr %0d DBID %0d",
                         txn.describe(), flit.resp, flit.resp_err, flit.dbid));
    complete(txn);
  endfunction

  // ---------------------------------------------------------------------------
  // WriteUnique: DBIDResp and Comp in either order. The bytes are applied to
  // the golden line when the data leaves and again at Comp, because a holder
  // may store until its snoop and the requester bytes still win the merge.
  // ---------------------------------------------------------------------------
  function void receive_dbid(bh_tb_txn txn, rsp_flit_t flit);
    if (!(is_write_unique(txn.opcode) || is_atomic(txn.opcode)) || txn.data_sent
        || txn.expect_bad) begin
      tb_error($sformatf("%s: unexpected DBIDResp", txn.describe()));
      return;
    end
    check_dbid(txn, int'(flit.dbid));
    check_resp_err(txn, flit.resp_err);
    if (is_atomic(txn.opcode)) begin
      txn.write_poison = operand_poison(txn.write_mask);
      send_line(DAT_NON_COPY_BACK_WR_DATA, int'(flit.src_id), int'(flit.dbid), txn.flit.qos, 0,
                0, RESP_I, RESP_I, txn.write_data, txn.write_mask, txn.write_poison, 0);
      txn.data_sent = 1;
      return;
    end
    send_line(DAT_NON_COPY_BACK_WR_DATA, int'(flit.src_id), int'(flit.dbid), txn.flit.qos, 0, 0,
              RESP_I, RESP_I, txn.write_data, txn.write_mask, '0, 0, 0, 1, txn.line);
    sb.store(txn.line, txn.write_data, txn.write_mask);
    txn.data_sent = 1;
    if (txn.comp_seen) finish_write(txn);
  endfunction

  function void receive_write_comp(bh_tb_txn txn, rsp_flit_t flit);
    check_dbid(txn, int'(flit.dbid));
    check_resp_err(txn, flit.resp_err);
    if (flit.resp != RESP_I)
      tb_error($sformatf("%s: Comp Resp %0d, expected I", txn.describe(), flit.resp));
    if (txn.comp_seen) tb_error($sformatf("%s: second Comp", txn.describe()));
    txn.comp_seen = 1;
    if (txn.data_sent) begin
      sb.store(txn.line, txn.write_data, txn.write_mask);
      finish_write(txn);
    end
  endfunction

  function void finish_write(bh_tb_txn txn);
    txn.got_response = 1;
    sb.sample_grant(txn.opcode, RESP_I);
    complete(txn);
  endfunction

  // ---------------------------------------------------------------------------
  // CopyBack: data carries the state the line has now, after any snoop
  // ---------------------------------------------------------------------------
  function void receive_comp_dbid(bh_tb_txn txn, rsp_flit_t flit);
    int delay;
    txn.got_response = 1;
    check_dbid(txn, int'(flit.dbid));
    check_resp_err(txn, flit.resp_err);
    if (!is_copy_back(txn.opcode)) begin
      tb_error($sformatf("%s: CompDBIDResp for a request without data", txn.describe()));
      return;
    end

    delay = 0;
    if (copy_back_delay.exists(txn.line)) begin
      delay = copy_back_delay[txn.line];
      copy_back_delay.delete(txn.line);
    end else if (cfg.wb_data_delay > 0) begin
      delay = $urandom_range(cfg.wb_data_delay);
    end
    if (delay > 0) begin
      late_txn.push_back(txn);
      late_tgt.push_back(int'(flit.src_id));
      late_dbid.push_back(int'(flit.dbid));
      late_due.push_back(cycle + longint'(delay));
      return;
    end
    send_copy_back(txn, int'(flit.src_id), int'(flit.dbid));
  endfunction

  // Held CopyBack data leaves once due, in the state the line has then
  function void release_copy_backs();
    int k;
    k = 0;
    while (k < late_txn.size()) begin
      if (late_due[k] > cycle) begin
        k++;
        continue;
      end
      send_copy_back(late_txn[k], late_tgt[k], late_dbid[k]);
      late_txn.delete(k);
      late_tgt.delete(k);
      late_dbid.delete(k);
      late_due.delete(k);
    end
  endfunction

  function void send_copy_back(bh_tb_txn txn, int tgt, int dbid);
    bh_tb_line         entry;
    cache_state_e      state;
    logic [RESP_W-1:0] resp;
    entry = get_line(txn.line);
    state = entry.state;
    case (state)
      CS_UD:   resp = RESP_UD_PD;
      CS_SD:   resp = RESP_SD_PD;
      CS_UC:   resp = RESP_UC;
      CS_SC:   resp = RESP_SC;
      CS_I:    resp = RESP_I;
      default: begin
        tb_error($sformatf("%s: CopyBack from %s", txn.describe(), state_name(state)));
        resp = RESP_I;
      end
    endcase
    send_line(DAT_COPY_BACK_WR_DATA, tgt, dbid, txn.flit.qos, 0, 0, resp, RESP_I, entry.data,
              (state == CS_I) ? '0 : entry.valid, entry.poison, 0, 0, 1, txn.line);
    sb.sample_grant(txn.opcode, resp);

    if (txn.opcode == REQ_WRITE_CLEAN_FULL) begin
      if (state == CS_UD) set_state(txn.line, CS_UC);
      else if (state == CS_SD) set_state(txn.line, CS_SC);
    end else begin
      set_state(txn.line, CS_I);
    end
    complete(txn);
  endfunction

  // ===========================================================================
  // Read data from the home, the SN-F (DMT) or a peer (DCT)
  // ===========================================================================
  // The node's RXDAT port takes one flit per cycle from the home and the mesh
  function void receive_dat(dat_flit_t flit);
    dat_in.push_back(flit);
    if (dat_in.size() > dat_in_peak) dat_in_peak = dat_in.size();
  endfunction

  function void take_dat();
    if (dat_in.size() > 0) accept_dat(dat_in.pop_front());
  endfunction

  function void accept_dat(dat_flit_t flit);
    bh_tb_txn txn;
    bit       half;

    if (flit.opcode != DAT_COMP_DATA) begin
      tb_error($sformatf("node %0d: data opcode %0h", id, flit.opcode));
      return;
    end
    if (flit.data_check != data_check_gen(flit.data))
      tb_error($sformatf("node %0d: DataCheck mismatch on CompData from %0d", id, flit.src_id));
    if (!by_txn.exists(int'(flit.txn_id))) begin
      tb_error($sformatf("node %0d: CompData for unknown TxnID %0d from %0d", id, flit.txn_id,
                         flit.src_id));
      return;
    end
    txn = by_txn[int'(flit.txn_id)];
    if (!(is_read(txn.opcode) || (is_atomic(txn.opcode) && !is_atomic_store(txn.opcode)))
        || txn.waiting_grant) begin
      tb_error($sformatf("%s: unexpected CompData", txn.describe()));
      return;
    end
    if (flit.home_nid != cfg.home_id)
      tb_error($sformatf("%s: HomeNID %0d", txn.describe(), flit.home_nid));
    if (!(int'(flit.src_id) inside {cfg.home_id, cfg.snf_id}) &&
        (int'(flit.src_id) >= cfg.num_rnf || int'(flit.src_id) == id))
      tb_error($sformatf("%s: CompData from node %0d", txn.describe(), flit.src_id));
    if (txn.opcode inside {REQ_READ_ONCE, REQ_READ_NO_SNP} &&
        !(int'(flit.src_id) inside {cfg.home_id, cfg.snf_id}))
      tb_error($sformatf("%s: CompData forwarded by node %0d", txn.describe(), flit.src_id));
    if (cfg.zero_fields && int'(flit.src_id) == cfg.home_id && flit.fwd_state != '0)
      tb_error($sformatf("%s: CompData FwdState %0d", txn.describe(), flit.fwd_state));
    if (int'(flit.src_id) == cfg.home_id && flit.qos != txn.flit.qos)
      tb_error($sformatf("%s: CompData QoS %0d", txn.describe(), flit.qos));

    if (txn.beats == 0) begin
      txn.resp     = flit.resp;
      txn.resp_err = flit.resp_err;
      txn.dbid     = int'(flit.dbid);
      txn.home_nid = int'(flit.home_nid);
      txn.data_src = int'(flit.src_id);
    end else if (flit.resp != txn.resp || flit.resp_err != txn.resp_err ||
                 int'(flit.dbid) != txn.dbid || int'(flit.src_id) != txn.data_src) begin
      tb_error($sformatf("%s: CompData flits disagree", txn.describe()));
    end

    if (!(flit.data_id inside {DATA_ID_LOW, DATA_ID_HIGH})) begin
      tb_error($sformatf("%s: DataID %0d", txn.describe(), flit.data_id));
      return;
    end
    half = (flit.data_id == DATA_ID_HIGH);
    if (int'(flit.src_id) == cfg.home_id && txn.beats == 0 && half)
      tb_error($sformatf("%s: the home sent the upper half first", txn.describe()));
    if (txn.halves_seen[half]) tb_error($sformatf("%s: DataID %0d twice", txn.describe(),
                                                  flit.data_id));
    txn.halves_seen[half] = 1'b1;
    if (flit.be != '1)
      tb_error($sformatf("%s: CompData BE %h", txn.describe(), flit.be));
    txn.data[half*DATA_W+:DATA_W]       = flit.data;
    txn.poison[half*POISON_W+:POISON_W] = flit.poison;
    txn.beats++;
    if (txn.beats == 2) begin
      if (is_atomic(txn.opcode)) finish_atomic(txn, 1);
      else finish_read(txn);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Atomic answer. Every copy is gone once the home answers, so the golden
  // line is the old value, and the new value is built on it here.
  // ---------------------------------------------------------------------------
  function void finish_atomic(bh_tb_txn txn, bit with_data);
    line_data_t old_line;
    line_data_t new_line;
    line_data_t lane_bits;
    line_data_t checked;
    bit         errors_on;
    txn.got_response = 1;
    errors_on        = (cfg.mem_derr_pct + cfg.mem_nderr_pct) > 0;
    if (!txn.data_sent) tb_error($sformatf("%s: answered before its operand", txn.describe()));
    if (txn.resp != RESP_I)
      tb_error($sformatf("%s: answer Resp %0d, expected I", txn.describe(), txn.resp));
    if (txn.resp_err != RESP_ERR_OK &&
        !(errors_on && txn.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR}) &&
        !(txn.write_poison != '0 && txn.resp_err == RESP_ERR_DERR))
      tb_error($sformatf("%s: answer RespErr %0d", txn.describe(), txn.resp_err));

    old_line = sb.value(txn.line);
    if (with_data && txn.resp_err != RESP_ERR_NDERR) begin
      lane_bits = mask_bits(atomic_lanes(txn.opcode, int'(txn.flit.size),
                                         int'(txn.flit.addr[LINE_OFFSET_W-1:0])));
      checked   = lane_bits & ~poison_bits(txn.poison);
      if ((txn.data & checked) != (old_line & checked))
        tb_error($sformatf("%s: old value\n  seen     %h\n  expected %h", txn.describe(),
                           txn.data & lane_bits, old_line & lane_bits));
      // A line stored with Poison returns it with RespErr OK, so poison is an
      // error only in a run that can store none
      if (txn.poison != '0 && !cfg.poison_possible())
        tb_error($sformatf("%s: poisoned old value", txn.describe()));
    end

    if (txn.resp_err != RESP_ERR_NDERR) begin
      new_line = atomic_result(txn.opcode, int'(txn.flit.size),
                               int'(txn.flit.addr[LINE_OFFSET_W-1:0]), txn.flit.endian, old_line,
                               txn.write_data);
      sb.store(txn.line, new_line, '1);
    end
    atomics_checked++;
    sb.sample_grant(txn.opcode, RESP_I);
    complete(txn);
  endfunction

  function bit resp_legal(logic [REQ_OPCODE_W-1:0] opcode, logic [RESP_W-1:0] resp);
    case (opcode)
      REQ_READ_SHARED, REQ_READ_CLEAN: return resp inside {RESP_SC, RESP_UC};
      REQ_READ_UNIQUE: return resp inside {RESP_UC, RESP_UD_PD};
      default:         return resp == RESP_I;
    endcase
  endfunction

  function void finish_read(bh_tb_txn txn);
    line_data_t expected;
    bit         strict;
    txn.got_response = 1;
    check_dbid(txn, txn.dbid);
    check_resp_err(txn, txn.resp_err);
    if (!resp_legal(txn.opcode, txn.resp))
      tb_error($sformatf("%s: granted Resp %0d is not legal", txn.describe(), txn.resp));
    if (txn.flit.excl && is_rnf && txn.opcode inside {REQ_READ_SHARED, REQ_READ_CLEAN}) begin
      if (!(txn.resp_err inside {RESP_ERR_EXOK, RESP_ERR_DERR, RESP_ERR_NDERR}))
        tb_error($sformatf("%s: exclusive read answered with RespErr %0d", txn.describe(),
                           txn.resp_err));
      if (!(txn.data_src inside {cfg.home_id, cfg.snf_id}))
        tb_error($sformatf("%s: exclusive read forwarded by node %0d", txn.describe(),
                           txn.data_src));
    end
    if (txn.poison != '0 && !cfg.poison_possible())
      tb_error($sformatf("%s: poisoned data", txn.describe()));

    // Data against the last write serialized before the read
    if (txn.resp_err != RESP_ERR_NDERR) begin
      if (is_noncoherent(txn.line)) begin
        expected = mem_init(txn.line);
        if ((txn.data & ~poison_bits(txn.poison)) != (expected & ~poison_bits(txn.poison)))
          tb_error($sformatf("%s: data %h, expected %h", txn.describe(), txn.data, expected));
      end else begin
        // A ReadOnce leaves the owner able to store, so it only has to see a
        // value the line held while it was outstanding
        strict = txn.exp_comp_ack && txn.opcode != REQ_READ_ONCE;
        if (!sb.read_matches(txn.line, txn.data, txn.poison, txn.version_at_send, strict,
                             expected))
          tb_error($sformatf("%s: data from %0d Resp %0d\n  seen     %h\n  expected %h",
                             txn.describe(), txn.data_src, txn.resp, txn.data, expected));
      end
    end
    sb.sample_grant(txn.opcode, txn.resp);

    // Install
    if (is_rnf && txn.resp_err != RESP_ERR_NDERR &&
        txn.opcode inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE}) begin
      bh_tb_line entry;
      entry        = get_line(txn.line);
      entry.data   = txn.data;
      entry.valid  = '1;
      entry.poison = txn.poison;
      case (txn.resp)
        RESP_SC:    set_state(txn.line, CS_SC);
        RESP_UC:    set_state(txn.line, CS_UC);
        RESP_UD_PD: set_state(txn.line, CS_UD);
        RESP_SD_PD: set_state(txn.line, CS_SD);
        default:    set_state(txn.line, CS_I);
      endcase
    end

    if (txn.exp_comp_ack) send_comp_ack(txn, txn.home_nid, txn.dbid);
    complete(txn);
  endfunction

  // ===========================================================================
  // Snoops
  // ===========================================================================
  function void receive_snp(snp_flit_t flit);
    line_t             line;
    bh_tb_line         entry;
    cache_state_e      state;
    cache_state_e      next;
    snoop_answer_e     kind;
    logic [RESP_W-1:0] resp;
    logic [RESP_W-1:0] fwd_state;
    bit                copy_back;
    longint unsigned   due;

    if (!is_rnf) begin
      tb_error($sformatf("node %0d: I/O requester snooped (%0h)", id, flit.opcode));
      return;
    end
    if (flit.addr[LINE_OFFSET_W-1:0] != '0 || flit.ret_to_src || flit.do_not_go_to_sd)
      tb_error($sformatf("node %0d: snoop Addr %h RetToSrc %0d DoNotGoToSD %0d", id, flit.addr,
                         flit.ret_to_src, flit.do_not_go_to_sd));
    if (cfg.zero_fields && !(flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD}) &&
        (flit.fwd_nid != '0 || flit.fwd_txn_id != '0))
      tb_error($sformatf("node %0d: snoop %0h with FwdNID %0d FwdTxnID %0d", id, flit.opcode,
                         flit.fwd_nid, flit.fwd_txn_id));
    if (flit.opcode inside {SNP_SHARED_FWD, SNP_UNIQUE_FWD} && !cfg.dct_on)
      tb_error($sformatf("node %0d: forwarding snoop while DCT is disabled", id));
    if (int'(flit.txn_id) >= cfg.trackers) sb.note_bi_snoop(flit.addr[ADDR_W-1:LINE_OFFSET_W]);
    line      = flit.addr[ADDR_W-1:LINE_OFFSET_W];
    state     = state_of(line);
    entry     = get_line(line);
    copy_back = (entry.txn != null) && is_copy_back(entry.txn.opcode);
    if (copy_back && entry.txn.got_response) crossing_after_dbid++;
    last_snoop[line] = flit.opcode;
    if (state == CS_UDP) begin
      if (udp_snoops.exists(int'(flit.opcode))) udp_snoops[int'(flit.opcode)]++;
      else udp_snoops[int'(flit.opcode)] = 1;
    end
    snoop_count++;
    sb.sample_snoop(flit.opcode, state, copy_back);
    if (cfg.verbose > 0)
      tb_info($sformatf("node %0d snoop %0h line %h in %s%s", id, flit.opcode, line,
                        state_name(state), copy_back ? " (CopyBack pending)" : ""));

    due = snoop_release.exists(line) ? snoop_release[line] : 0;
    snoop_answer(state, flit.opcode, next, kind, resp, fwd_state);
    case (kind)
      ANSWER_RESP:
        answer_rsp(line, RSP_SNP_RESP, int'(flit.src_id), int'(flit.txn_id), flit.qos, resp,
                   RESP_I, due);
      ANSWER_DATA:
        send_line(DAT_SNP_RESP_DATA, int'(flit.src_id), int'(flit.txn_id), flit.qos, 0, 0, resp,
                  RESP_I, entry.data, '1, entry.poison, 0, due);
      ANSWER_DATA_PTL:
        send_line(DAT_SNP_RESP_DATA_PTL, int'(flit.src_id), int'(flit.txn_id), flit.qos, 0, 0,
                  resp, RESP_I, entry.data, entry.valid, entry.poison, 0, due);
      ANSWER_FWD: begin
        if (state == CS_I || state == CS_UCE) begin
          answer_rsp(line, RSP_SNP_RESP, int'(flit.src_id), int'(flit.txn_id), flit.qos, RESP_I,
                     RESP_I, due);
        end else begin
          if (int'(flit.fwd_nid) == id || int'(flit.fwd_nid) >= cfg.num_rnf)
            tb_error($sformatf("node %0d: forwarding snoop with FwdNID %0d", id, flit.fwd_nid));
          send_line(DAT_COMP_DATA, int'(flit.fwd_nid), int'(flit.fwd_txn_id), flit.qos,
                    int'(flit.src_id), int'(flit.txn_id), fwd_state, RESP_I, entry.data, '1,
                    entry.poison, 1);
          if (fwded_delay > 0) due = cycle + longint'(fwded_delay);
          answer_rsp(line, RSP_SNP_RESP_FWDED, int'(flit.src_id), int'(flit.txn_id), flit.qos,
                     resp, fwd_state, due);
        end
      end
      default: begin
        tb_error($sformatf("node %0d: snoop opcode %0h not expected", id, flit.opcode));
        send_rsp(RSP_SNP_RESP, int'(flit.src_id), int'(flit.txn_id), flit.qos, RESP_I, RESP_I);
        next = CS_I;
      end
    endcase
    if (copy_back) crossing_count++;
    set_state(line, next);
  endfunction

  // ===========================================================================
  // Local cache activity
  // ===========================================================================
  function void full_store(line_t line);
    bh_tb_line  entry;
    line_data_t data;
    entry        = get_line(line);
    data         = random_line();
    entry.data   = data;
    entry.valid  = '1;
    entry.poison = '0;
    sb.store(line, data, '1);
    set_state(line, CS_UD);
  endfunction

  function bit try_store(line_t line, bit full);
    bh_tb_line  entry;
    line_data_t data;
    line_mask_t mask;
    if (!lines.exists(line) || busy(line)) return 0;
    entry = lines[line];
    if (!is_unique(entry.state)) return 0;
    if (full) begin
      full_store(line);
      return 1;
    end
    mask = {$urandom(), $urandom()};
    if (mask == '0) mask[0] = 1'b1;
    data         = random_line();
    entry.data   = (entry.data & ~mask_bits(mask)) | (data & mask_bits(mask));
    entry.valid  = entry.valid | mask;
    entry.poison = entry.poison & ~poison_of_mask(mask);
    sb.store(line, data, mask);
    if (entry.state == CS_UCE || (entry.state == CS_UDP && entry.valid != '1))
      set_state(line, CS_UDP);
    else set_state(line, CS_UD);
    return 1;
  endfunction

  // Share of CleanUniques from SC that end in UDP, or a line a test chose
  function bit drop_for_udp(line_t line);
    if (udp_line.exists(line)) begin
      udp_line.delete(line);
      return 1;
    end
    return cfg.udp_pct > 0 && $urandom_range(99) < cfg.udp_pct;
  endfunction

  // Partial store into a UCE line: random bytes, or one run of bytes
  function void store_part(line_t line);
    bh_tb_line  entry;
    line_data_t data;
    line_mask_t mask;
    int         first;
    int         count;
    entry = get_line(line);
    if ($urandom_range(1) != 0) begin
      mask = {$urandom(), $urandom()};
    end else begin
      first = $urandom_range(LINE_BYTES - 1);
      count = $urandom_range(LINE_BYTES - first, 1);
      mask  = '0;
      for (int b = first; b < first + count; b++) mask[b] = 1'b1;
    end
    if (mask == '0) mask[0] = 1'b1;
    if (mask == '1) mask[LINE_BYTES-1] = 1'b0;
    data         = random_line();
    entry.data   = (entry.data & ~mask_bits(mask)) | (data & mask_bits(mask));
    entry.valid  = entry.valid | mask;
    entry.poison = entry.poison & ~poison_of_mask(mask);
    sb.store(line, data, mask);
    set_state(line, (entry.valid == '1) ? CS_UD : CS_UDP);
    udp_count++;
  endfunction

  // One operand granule poisoned, for a share of the atomics
  function line_poison_t operand_poison(line_mask_t mask);
    int granules[$];
    line_poison_t poison;
    poison = '0;
    if (cfg.atomic_poison_pct == 0 || $urandom_range(99) >= cfg.atomic_poison_pct) return poison;
    for (int g = 0; g < GRANULES; g++) if (mask[g*8+:8] != '0) granules.push_back(g);
    poison[granules[$urandom_range(granules.size() - 1)]] = 1'b1;
    return poison;
  endfunction

  // Granules fully rewritten by a store lose their poison
  function line_poison_t poison_of_mask(line_mask_t mask);
    line_poison_t cleared;
    for (int g = 0; g < GRANULES; g++) cleared[g] = &mask[g*8+:8];
    return cleared;
  endfunction

  function bit try_drop(line_t line);
    if (!lines.exists(line) || busy(line)) return 0;
    if (!(lines[line].state inside {CS_SC, CS_UC, CS_UCE})) return 0;
    set_state(line, CS_I);
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Random choice of the next request
  // ---------------------------------------------------------------------------
  function line_t pick_line();
    if (own.size() == 0 || (contended.size() > 0 && $urandom_range(99) < cfg.contended_pct))
      return contended[$urandom_range(contended.size() - 1)];
    return own[$urandom_range(own.size() - 1)];
  endfunction

  // Requests beyond the base mix: WriteUnique, CMOs and exclusives
  function logic [REQ_OPCODE_W-1:0] choose_extra_op(cache_state_e state);
    int roll;
    roll = $urandom_range(99);
    case (state)
      CS_I: begin
        if (roll < 15) return REQ_WRITE_UNIQUE_FULL;
        if (roll < 35) return REQ_WRITE_UNIQUE_PTL;
        if (roll < 45) return REQ_CLEAN_SHARED;
        if (roll < 55) return REQ_CLEAN_INVALID;
        if (roll < 62) return REQ_MAKE_INVALID;
        choose_excl = 1;
        return (roll < 85) ? REQ_READ_SHARED : REQ_READ_CLEAN;
      end
      CS_SC: begin
        if (roll < 30) return REQ_CLEAN_SHARED;
        choose_excl = 1;
        return REQ_CLEAN_UNIQUE;
      end
      CS_SD: begin
        choose_excl = 1;
        return REQ_CLEAN_UNIQUE;
      end
      CS_UC, CS_UCE: return REQ_CLEAN_SHARED;
      default: return REQ_LCRD_RETURN;
    endcase
  endfunction

  function logic [REQ_OPCODE_W-1:0] random_atomic();
    case ($urandom_range(3))
      0:       return REQ_ATOMIC_STORE + REQ_OPCODE_W'($urandom_range(7));
      1:       return REQ_ATOMIC_LOAD + REQ_OPCODE_W'($urandom_range(7));
      2:       return REQ_ATOMIC_SWAP;
      default: return REQ_ATOMIC_COMPARE;
    endcase
  endfunction

  virtual function logic [REQ_OPCODE_W-1:0] choose_op(cache_state_e state);
    int roll;
    roll = $urandom_range(99);
    choose_excl = 0;
    if (cfg.atomics_pct > 0 && $urandom_range(99) < cfg.atomics_pct) return random_atomic();
    if (cfg.all_ops && $urandom_range(99) < cfg.extra_ops_pct) begin
      logic [REQ_OPCODE_W-1:0] extra;
      extra = choose_extra_op(state);
      if (extra != REQ_LCRD_RETURN) return extra;
    end
    case (state)
      CS_I: begin
        if (roll < 30) return REQ_READ_SHARED;
        if (roll < 45) return REQ_READ_CLEAN;
        if (roll < 72) return REQ_READ_UNIQUE;
        if (roll < 82) return REQ_MAKE_UNIQUE;
        return REQ_READ_ONCE;
      end
      CS_SC: begin
        if (roll < 45) return REQ_CLEAN_UNIQUE;
        if (roll < 60) return REQ_MAKE_UNIQUE;
        return REQ_EVICT;
      end
      CS_SD: begin
        if (roll < 30) return REQ_CLEAN_UNIQUE;
        if (roll < 40) return REQ_MAKE_UNIQUE;
        if (roll < 80) return REQ_WRITE_BACK_FULL;
        return REQ_WRITE_CLEAN_FULL;
      end
      CS_UC: begin
        if (roll < 40) return REQ_EVICT;
        return REQ_WRITE_EVICT_FULL;
      end
      CS_UD: begin
        if (roll < 60) return REQ_WRITE_BACK_FULL;
        return REQ_WRITE_CLEAN_FULL;
      end
      CS_UCE: return REQ_EVICT;
      default: return REQ_LCRD_RETURN;
    endcase
  endfunction

  virtual function void random_activity();
    line_t line;
    logic [REQ_OPCODE_W-1:0] opcode;

    if ($urandom_range(99) < cfg.store_pct) void'(try_store(pick_line(), $urandom_range(3) == 0));
    if ($urandom_range(99) < cfg.drop_pct) void'(try_drop(pick_line()));

    if (issued >= quota || by_txn.size() >= cfg.max_outstanding) return;
    if ($urandom_range(99) >= cfg.issue_pct) return;

    if (noncoherent.size() > 0 && $urandom_range(99) < cfg.read_no_snp_pct) begin
      line = noncoherent[$urandom_range(noncoherent.size() - 1)];
      if (!busy(line)) void'(issue(REQ_READ_NO_SNP, line));
      return;
    end

    if (cfg.saturation) begin
      saturation_step();
      return;
    end

    line = pick_line();
    if (busy(line)) return;
    opcode = choose_op(state_of(line));
    if (opcode != REQ_LCRD_RETURN) void'(issue(opcode, line, excl_option()));
  endfunction

  // A logical processor runs one exclusive sequence at a time, so an
  // exclusive goes to an LP with none outstanding, or is sent plain
  function int excl_option();
    int  lpid;
    bit  busy_lp[2];
    if (!choose_excl) return 0;
    foreach (by_txn[k]) if (by_txn[k].flit.excl) busy_lp[by_txn[k].flit.lpid] = 1;
    lpid = $urandom_range(1);
    if (busy_lp[lpid]) lpid = 1 - lpid;
    if (busy_lp[lpid]) return 0;
    return OPT_EXCL | (lpid * OPT_LPID1);
  endfunction

  // Saturation load: ReadShared, ReadUnique and ReadOnce in equal parts on
  // a large pool. A clean copy is dropped silently before it is read again.
  function void saturation_step();
    line_t line;
    int    roll;
    line = line_t'(SATURATION_BASE + $urandom_range(SATURATION_LINES - 1));
    if (busy(line)) return;
    if (state_of(line) != CS_I && !try_drop(line)) return;
    roll = $urandom_range(2);
    case (roll)
      0:       void'(issue(REQ_READ_SHARED, line));
      1:       void'(issue(REQ_READ_UNIQUE, line));
      default: void'(issue(REQ_READ_ONCE, line));
    endcase
  endfunction

  // Write back or drop every held line once the quota is done
  function void flush_step();
    line_t held[$];
    valid_lines(held);
    foreach (held[k]) begin
      line_t line;
      line = held[k];
      if (busy(line)) continue;
      case (lines[line].state)
        CS_UDP: full_store(line);
        CS_UD, CS_SD: void'(issue(REQ_WRITE_BACK_FULL, line));
        default: begin
          if ($urandom_range(1) != 0) void'(issue(REQ_EVICT, line));
          else void'(try_drop(line));
        end
      endcase
      return;
    end
    if (held.size() == 0 && by_txn.size() == 0) flushing = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed control
  // ---------------------------------------------------------------------------
  function void request(logic [REQ_OPCODE_W-1:0] opcode, line_t line, int opt = 0);
    directed_op.push_back(opcode);
    directed_line.push_back(line);
    directed_opt.push_back(opt);
  endfunction

  function void start_flush();
    flushing = is_rnf;
  endfunction

  // ===========================================================================
  // Per-cycle work
  // ===========================================================================
  function void tick();
    release_held();
    release_copy_backs();
    if (directed_op.size() > 0 && !busy(directed_line[0]) &&
        by_txn.size() < cfg.max_outstanding) begin
      void'(issue(directed_op.pop_front(), directed_line.pop_front(), directed_opt.pop_front()));
      return;
    end
    if (flushing) begin
      if (by_txn.size() < cfg.max_outstanding) flush_step();
      return;
    end
    if (auto_issue) random_activity();
  endfunction

  function void check_stuck();
    foreach (by_txn[k]) begin
      if (cycle - by_txn[k].start_cycle == stuck_limit)
        tb_error($sformatf("%s: no completion after %0d cycles (%s)", by_txn[k].describe(),
                           stuck_limit, by_txn[k].waiting_grant ? "waiting for a P-credit"
                                                                : "waiting for a response"));
    end
  endfunction

  function void report_end();
    if (udp_count > 0 || crossing_after_dbid > 0) begin
      string kinds;
      kinds = "";
      foreach (udp_snoops[op]) kinds = {kinds, $sformatf(" %0h=%0d", op, udp_snoops[op])};
      tb_info($sformatf("node %0d: %0d lines made UDP, snoops in UDP by opcode:%s", id,
                        udp_count, kinds));
      tb_info($sformatf("node %0d: %0d snoops between CompDBIDResp and CopyBack data", id,
                        crossing_after_dbid));
    end
    foreach (by_txn[k])
      tb_error($sformatf("%s: never completed", by_txn[k].describe()));
    foreach (grants[t])
      if (grants[t] != 0)
        tb_error($sformatf("node %0d: %0d PCrdGrant of type %0d never matched a RetryAck", id,
                           grants[t], t));
  endfunction

endclass
