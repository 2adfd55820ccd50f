// =============================================================================
// bh_tb_req_link.svh : mesh side of the requester port
// =============================================================================

class bh_tb_req_link;
  bh_tb_cfg                           cfg;
  bh_tb_link_ctl                      ctl;
  bh_tb_chan_tx #(REQ_FLIT_W)         rxreq;
  bh_tb_chan_tx #(RSP_FLIT_W)         rxrsp;
  bh_tb_chan_tx #(RSP_FLIT_W)         rxrsp1;
  bh_tb_chan_tx #(DAT_FLIT_W)         rxdat;
  bh_tb_chan_rx #(RSP_FLIT_W)         txrsp;
  bh_tb_chan_rx #(DAT_FLIT_W)         txdat;
  bh_tb_chan_rx #(SNP_FLIT_W)         txsnp;
  bh_tb_rnf_agent                     by_node[int];

  // RSP flits waiting for a channel, oldest first, with the channel a test
  // asks for (-1 for either) and the cycle the flit reaches the link
  rsp_flit_t                          rsp_wait[$];
  int                                 rsp_want[$];
  longint unsigned                    rsp_ready[$];
  int                                 rsp_starved;
  longint                             rsp_sent[2];
  longint                             rsp_both_cycles;

  // Acceptance window: first sends of requests on RXREQ inside it, and the
  // RetryAcks those got
  longint unsigned                    window_start;
  longint unsigned                    window_end;
  bit                                 window_sent[logic [NODEID_W+TXNID_W-1:0]];
  int unsigned                        window_first_sends;
  int unsigned                        window_retried;

  function new(bh_tb_cfg cfg, virtual bh_tb_link_if link_vif,
               virtual bh_tb_chan_if #(REQ_FLIT_W) rxreq_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) rxrsp_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) rxrsp1_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) rxdat_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) txrsp_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) txdat_vif,
               virtual bh_tb_chan_if #(SNP_FLIT_W) txsnp_vif);
    this.cfg = cfg;
    ctl   = new("req port", link_vif);
    rxreq = new("RXREQ", rxreq_vif);
    rxrsp = new("RXRSP0", rxrsp_vif);
    rxrsp1 = new("RXRSP1", rxrsp1_vif);
    rxdat = new("RXDAT", rxdat_vif);
    txrsp = new("TXRSP", txrsp_vif);
    txdat = new("TXDAT", txdat_vif);
    txsnp = new("TXSNP", txsnp_vif);
    configure();
  endfunction

  // First RXREQ credit after the filter clear
  longint unsigned run_cycle;
  bit              req_credit_seen;

  function void configure();
    rxreq.gap_pct   = cfg.link_gap_pct;
    rxrsp.gap_pct   = cfg.link_gap_pct;
    rxrsp1.gap_pct  = cfg.link_gap_pct;
    rxdat.gap_pct   = cfg.link_gap_pct;
    txrsp.hold_pct  = cfg.credit_hold_pct;
    txdat.hold_pct  = cfg.credit_hold_pct;
    txsnp.hold_pct  = cfg.credit_hold_pct;
    txrsp.stall_pct = cfg.credit_stall_pct;
    txdat.stall_pct = cfg.credit_stall_pct;
    txsnp.stall_pct = cfg.credit_stall_pct;
    txrsp.depth     = cfg.pick_depth();
    txdat.depth     = cfg.pick_depth();
    txsnp.depth     = cfg.pick_depth();
    rxdat.starve_limit = 64;

    // RSP gaps are arrival delays drawn per flit in send_rsp
    rxrsp.gap_pct  = 0;
    rxrsp1.gap_pct = 0;
    rxrsp1.enabled = cfg.rxrsp1_on;
  endfunction

  function void reset();
    run_cycle       = 0;
    req_credit_seen = 0;
    rsp_starved     = 0;
    rsp_wait.delete();
    rsp_want.delete();
    rsp_ready.delete();
    window_sent.delete();
    ctl.reset();
    ctl.hold_stop = !cfg.rxrsp1_on;
    rxreq.reset();
    rxrsp.reset();
    rxrsp1.reset();
    rxdat.reset();
    txrsp.reset();
    txdat.reset();
    txsnp.reset();
  endfunction

  // ---------------------------------------------------------------------------
  // Outbound flits from the requesters
  // ---------------------------------------------------------------------------
  function void send_req(req_flit_t flit);
    rxreq.push(flit);
  endfunction

  function void send_rsp(rsp_flit_t flit, int channel = -1);
    rsp_wait.push_back(flit);
    rsp_want.push_back(cfg.rxrsp1_on ? channel : 0);
    if ($urandom_range(99) < cfg.link_gap_pct) rsp_ready.push_back(cycle + $urandom_range(3, 1));
    else rsp_ready.push_back(cycle);
  endfunction

  function void send_dat(dat_flit_t flit);
    rxdat.push(flit);
  endfunction

  function bit idle();
    return rxreq.idle() && rxrsp.idle() && rxrsp1.idle() && rxdat.idle() && rsp_wait.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle work
  // ---------------------------------------------------------------------------
  function void sample();
    bit out_empty;
    bit in_back;
    out_empty = (rxreq.credits == 0) && (rxrsp.credits == 0) && (rxrsp1.credits == 0)
        && (rxdat.credits == 0);
    in_back   = (txrsp.granted == 0) && (txdat.granted == 0) && (txsnp.granted == 0);
    ctl.step(out_empty, in_back);
    rxreq.sample(ctl.out_credit_ok(), ctl.out_first_deact());
    check_first_credit();
    rxrsp.sample(ctl.out_credit_ok(), ctl.out_first_deact());
    rxrsp1.sample(ctl.out_credit_ok(), ctl.out_first_deact());
    rxdat.sample(ctl.out_credit_ok(), ctl.out_first_deact());
    txrsp.sample(ctl.in_active());
    txdat.sample(ctl.in_active());
    txsnp.sample(ctl.in_active());
  endfunction

  // The filter clear takes SF_SETS/SF_BANKS cycles from reset, and the first
  // credit follows within 16 cycles of its end
  function void check_first_credit();
    longint unsigned limit;
    if (req_credit_seen || !ctl.out_run()) return;
    if (run_cycle == 0) run_cycle = cycle;
    if (rxreq.credits > 0) begin
      req_credit_seen = 1;
      tb_info($sformatf("first RXREQ credit %0d cycles after RUN", cycle - run_cycle));
      return;
    end
    limit = longint'(cfg.sf_sets / cfg.sf_banks) + 16;
    if (cycle - run_cycle == limit)
      tb_error($sformatf("no RXREQ credit %0d cycles after the RX link reached RUN", limit));
  endfunction

  function void check_protocol_flit(string channel);
    if (!ctl.in_protocol_ok())
      tb_error($sformatf("%s: protocol flit after TX LINKACTIVEREQ dropped", channel));
  endfunction

  // Flits go to the node named by TgtID, and LCrdReturn only returns a credit
  function void route();
    while (txrsp.got.size() > 0) begin
      rsp_flit_t flit;
      flit = txrsp.got.pop_front();
      if (flit.opcode == RSP_LCRD_RETURN) continue;
      check_protocol_flit("TXRSP");
      if (flit.opcode == RSP_RETRY_ACK && window_sent.exists({flit.tgt_id, flit.txn_id})) begin
        window_retried++;
        window_sent.delete({flit.tgt_id, flit.txn_id});
      end
      if (flit.src_id != cfg.home_id)
        tb_error($sformatf("TXRSP: SrcID %0d is not the home", flit.src_id));
      if (by_node.exists(int'(flit.tgt_id))) by_node[int'(flit.tgt_id)].receive_rsp(flit);
      else tb_error($sformatf("TXRSP: opcode %0h for unknown node %0d", flit.opcode, flit.tgt_id));
    end
    while (txdat.got.size() > 0) begin
      dat_flit_t flit;
      flit = txdat.got.pop_front();
      if (flit.opcode == DAT_LCRD_RETURN) continue;
      check_protocol_flit("TXDAT");
      if (flit.src_id != cfg.home_id)
        tb_error($sformatf("TXDAT: SrcID %0d is not the home", flit.src_id));
      if (by_node.exists(int'(flit.tgt_id))) by_node[int'(flit.tgt_id)].receive_dat(flit);
      else tb_error($sformatf("TXDAT: opcode %0h for unknown node %0d", flit.opcode, flit.tgt_id));
    end
    while (txsnp.got.size() > 0) begin
      snp_flit_t flit;
      flit = txsnp.got.pop_front();
      if (flit.opcode == SNP_LCRD_RETURN) continue;
      check_protocol_flit("TXSNP");
      if (flit.src_id != cfg.home_id)
        tb_error($sformatf("TXSNP: SrcID %0d is not the home", flit.src_id));
      if (by_node.exists(int'(flit.tgt_id))) by_node[int'(flit.tgt_id)].receive_snp(flit);
      else tb_error($sformatf("TXSNP: snoop for unknown node %0d", flit.tgt_id));
    end
  endfunction

  function void drive();
    rxreq.drive(ctl.out_run(), ctl.out_draining());
    note_first_send();
    dispatch_rsp();
    rxrsp.drive(ctl.out_run(), ctl.out_draining());
    rxrsp1.drive(ctl.out_run(), ctl.out_draining());
    rxdat.drive(ctl.out_run(), ctl.out_draining());
    txrsp.drive(ctl.in_run());
    txdat.drive(ctl.in_run());
    txsnp.drive(ctl.in_run());
  endfunction

  // A request staged now is on RXREQ in the next cycle
  function void note_first_send();
    req_flit_t flit;
    if (!rxreq.staged || cycle < window_start || cycle >= window_end) return;
    flit = rxreq.staged_flit;
    if (flit.opcode == REQ_LCRD_RETURN || flit.opcode == REQ_PCRD_RETURN || !flit.allow_retry)
      return;
    window_first_sends++;
    window_sent[{flit.src_id, flit.txn_id}] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // RSP channel choice
  // ---------------------------------------------------------------------------
  // Work-conserving: a flit that has reached the link takes any channel that
  // holds a credit.
  // Each node sends at most one RSP flit per cycle over both channels. When
  // both channels are free, RSP_SKEW percent of flits take RXRSP0, or half
  // of them without a skew.
  function bit rsp_free(int channel);
    if (channel == 0) return rxrsp.credits > 0 && rxrsp.queue.size() == 0;
    return cfg.rxrsp1_on && rxrsp1.credits > 0 && rxrsp1.queue.size() == 0;
  endfunction

  function int pick_channel();
    int skew;
    skew = (cfg.rsp_skew < 0) ? 50 : cfg.rsp_skew;
    return ($urandom_range(99) < skew) ? 0 : 1;
  endfunction

  function void dispatch_rsp();
    bit free[2];
    bit node_used[int];
    int k;

    free[0] = rsp_free(0);
    free[1] = rsp_free(1);
    if (rsp_wait.size() > 0 && rxrsp.credits == 0 && !(cfg.rxrsp1_on && rxrsp1.credits > 0) &&
        ctl.out_run()) begin
      rsp_starved++;
      if (rsp_starved == 64)
        tb_error($sformatf("RXRSP: no L-credit on either channel for %0d cycles with flits waiting",
                           rsp_starved));
    end else begin
      rsp_starved = 0;
    end
    if (!ctl.out_run() || rsp_wait.size() == 0) return;

    k = 0;
    while (k < rsp_wait.size() && (free[0] || free[1])) begin
      int node;
      int channel;
      node    = int'(rsp_wait[k].src_id);
      channel = rsp_want[k];
      // A node's flits leave in order, so one that has not reached the link
      // holds the later ones back
      if (node_used.exists(node) || rsp_ready[k] > cycle) begin
        node_used[node] = 1;
        k++;
        continue;
      end
      if (channel < 0) begin
        if (free[0] && free[1]) channel = pick_channel();
        else channel = free[0] ? 0 : 1;
      end
      if (!free[channel]) begin
        node_used[node] = 1;
        k++;
        continue;
      end
      if (channel == 0) rxrsp.push(rsp_wait[k]);
      else rxrsp1.push(rsp_wait[k]);
      rsp_sent[channel]++;
      free[channel]   = 0;
      node_used[node] = 1;
      rsp_wait.delete(k);
      rsp_want.delete(k);
      rsp_ready.delete(k);
    end
    if (rxrsp.queue.size() > 0 && rxrsp1.queue.size() > 0) rsp_both_cycles++;
  endfunction

endclass
