// =============================================================================
// bh_tb_env.svh : testbench environment and per-cycle loop
// =============================================================================

class bh_tb_env;
  bh_tb_cfg             cfg;
  virtual bh_tb_link_if clock_vif;

  bh_tb_scoreboard      sb;
  bh_tb_mesh            mesh;
  bh_tb_req_link        link;
  bh_tb_snf             snf;
  bh_tb_apb             apb;
  bh_tb_rnf_agent       rnf[$];
  bh_tb_io_agent        io;
  bh_tb_rnf_agent       requesters[$];

  // Requests placed on exact cycles by directed tests
  longint unsigned         planned_cycle[$];
  int                      planned_node[$];
  logic [REQ_OPCODE_W-1:0] planned_op[$];
  line_t                   planned_line[$];
  int                      planned_opt[$];

  line_t                set_table[int][$];
  bit                   in_reset = 1;
  longint unsigned      reset_cycles;

  // Progress: completions seen so far and the cycle of the last one
  int unsigned          done_total;
  longint unsigned      last_progress;

  function new(bh_tb_cfg cfg, virtual bh_tb_link_if req_link_vif,
               virtual bh_tb_link_if mem_link_vif,
               virtual bh_tb_chan_if #(REQ_FLIT_W) rxreq_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) rxrsp_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) rxrsp1_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) rxdat_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) txrsp_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) txdat_vif,
               virtual bh_tb_chan_if #(SNP_FLIT_W) txsnp_vif,
               virtual bh_tb_chan_if #(REQ_FLIT_W) mem_txreq_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) mem_txdat_vif,
               virtual bh_tb_chan_if #(RSP_FLIT_W) mem_rxrsp_vif,
               virtual bh_tb_chan_if #(DAT_FLIT_W) mem_rxdat_vif,
               virtual bh_tb_apb_if apb_vif);
    this.cfg  = cfg;
    clock_vif = req_link_vif;
    sb   = new(cfg);
    mesh = new(cfg);
    link = new(cfg, req_link_vif, rxreq_vif, rxrsp_vif, rxrsp1_vif, rxdat_vif, txrsp_vif, txdat_vif,
               txsnp_vif);
    snf  = new(cfg, mesh, mem_link_vif, mem_txreq_vif, mem_txdat_vif, mem_rxrsp_vif,
               mem_rxdat_vif);
    apb  = new(apb_vif);
    sb.snf = snf;
    build_agents();
  endfunction

  // ===========================================================================
  // Requesters and their address pools
  // ===========================================================================
  function void build_agents();
    for (int n = 0; n < cfg.num_agents; n++) begin
      bh_tb_rnf_agent agent;
      agent = new(n, cfg, link, mesh, sb);
      rnf.push_back(agent);
      requesters.push_back(agent);
      sb.agents.push_back(agent);
    end
    if (cfg.use_io) begin
      io = new(cfg.io_id, cfg, link, mesh, sb);
      requesters.push_back(io);
    end
    foreach (requesters[k]) begin
      link.by_node[requesters[k].id] = requesters[k];
      mesh.by_node[requesters[k].id] = requesters[k];
    end
  endfunction

  // Line number `tag` of filter set `set`. The table comes from the filter's
  // index function. Without it the index is taken as the low line address
  // bits XORed with the low tag bits.
  function line_t set_line(int set, int tag);
    int index_bits;
    if (set_table.exists(set) && tag < set_table[set].size()) return set_table[set][tag];
    index_bits = $clog2(cfg.sf_sets);
    return (line_t'(tag) << index_bits) | line_t'((set ^ tag) & (cfg.sf_sets - 1));
  endfunction

  // Returns 1 when the set has just reached 64 lines
  function bit add_set_line(int set, line_t line);
    line_t lines[$];
    if (set_table.exists(set)) lines = set_table[set];
    if (lines.size() >= 64) return 0;
    lines.push_back(line);
    set_table[set] = lines;
    return lines.size() == 64;
  endfunction

  function void build_pools();
    line_t contended[$];
    line_t noncoherent[$];

    for (int k = 0; k < 16; k++) noncoherent.push_back((line_t'(1) << NC_REGION_BIT) | line_t'(k));

    if (cfg.alias_pool) begin
      // Lines equal in the low index bits, plus lines packed into two sets
      for (int k = 0; k < cfg.contended_lines; k++)
        contended.push_back((line_t'(k + 1) << 12) | line_t'(5));
      for (int k = 0; k < 2 * cfg.sf_ways; k++)
        contended.push_back(set_line(3 + 4 * (k % 2), 17 + k));
    end else begin
      for (int k = 0; k < cfg.contended_lines; k++) contended.push_back(line_t'('h100 + k));
    end

    foreach (requesters[a]) begin
      bh_tb_rnf_agent agent;
      agent             = requesters[a];
      agent.contended   = contended;
      agent.noncoherent = noncoherent;
      agent.own.delete();
      for (int k = 0; k < cfg.disjoint_lines; k++) begin
        if (cfg.alias_pool)
          agent.own.push_back((line_t'((k * 16 + a + 1) + 1024) << 12) | line_t'(9));
        else agent.own.push_back(line_t'('h10000 + a * 'h1000 + k));
      end
    end
  endfunction

  // ===========================================================================
  // Per-cycle loop
  // ===========================================================================
  task run();
    forever begin
      @(posedge clock_vif.clk);
      step();
    end
  endtask

  function void reset_all();
    link.reset();
    snf.reset();
    mesh.reset();
    apb.reset();
    foreach (requesters[k]) requesters[k].reset();
    sb.reset();
    cfg.dmt_on = 1;
    cfg.dct_on = 1;

    // Dirty lines are lost with the slice, so memory holds the golden values
    foreach (snf.mem[line]) sb.golden[line] = snf.mem[line];
    planned_cycle.delete();
    planned_node.delete();
    planned_op.delete();
    planned_line.delete();
    planned_opt.delete();
    snf.read_log.delete();
  endfunction

  function void step();
    cycle++;
    if (clock_vif.rst_n !== 1'b1) begin
      if (!in_reset) tb_info("reset asserted");
      in_reset = 1;
      reset_cycles++;
      reset_all();
      return;
    end
    in_reset = 0;

    link.sample();
    snf.sample();
    link.route();
    mesh.step();
    foreach (requesters[k]) requesters[k].take_dat();
    snf.process();
    release_scheduled();
    foreach (requesters[k]) requesters[k].tick();
    link.drive();
    snf.drive();

    if (cycle % 1024 == 0) begin
      foreach (requesters[k]) requesters[k].check_stuck();
    end
    check_progress();
  endfunction

  // Watchdog on completions. A run in which nothing completes for
  // stall_limit cycles while requests are open ends here, with the RSP
  // channel counts, because a flit that the slice never takes leaves its
  // transaction open without any other symptom.
  function void check_progress();
    int unsigned done;
    int unsigned open;
    int unsigned listed;
    done = 0;
    open = 0;
    foreach (requesters[k]) begin
      done += requesters[k].completed + requesters[k].pcrd_returns;
      open += requesters[k].outstanding();
    end
    if (done != done_total || open == 0) begin
      done_total    = done;
      last_progress = cycle;
      return;
    end
    if (cycle - last_progress < longint'(cfg.stall_limit)) return;
    listed = 0;
    foreach (requesters[k]) begin
      foreach (requesters[k].by_txn[t]) begin
        if (listed < 8) tb_info($sformatf("  open: %s", requesters[k].by_txn[t].describe()));
        listed++;
      end
    end
    $fatal(1, "[%0d] watchdog: no transaction completed in %0d cycles with %0d open; RSP flits sent on RXRSP0 %0d, on RXRSP1 %0d (RXRSP1 %s)",
           cycle, cfg.stall_limit, open, link.rsp_sent[0], link.rsp_sent[1],
           cfg.rxrsp1_on ? "on" : "off");
  endfunction

  function void schedule(longint unsigned at, int node, logic [REQ_OPCODE_W-1:0] opcode,
                         line_t line, int opt = 0);
    planned_cycle.push_back(at);
    planned_node.push_back(node);
    planned_op.push_back(opcode);
    planned_line.push_back(line);
    planned_opt.push_back(opt);
  endfunction

  function void release_scheduled();
    int i;
    i = 0;
    while (i < planned_cycle.size()) begin
      if (planned_cycle[i] <= cycle) begin
        requester(planned_node[i]).request(planned_op[i], planned_line[i], planned_opt[i]);
        planned_opt.delete(i);
        planned_cycle.delete(i);
        planned_node.delete(i);
        planned_op.delete(i);
        planned_line.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  function bh_tb_rnf_agent requester(int node);
    return link.by_node[node];
  endfunction

  // ===========================================================================
  // Status
  // ===========================================================================
  function bit ready();
    return !in_reset && link.ctl.out_run() && link.ctl.in_run() && snf.ctl.out_run() &&
           snf.ctl.in_run() && link.req_credit_seen;
  endfunction

  function bit quiet();
    foreach (requesters[k]) begin
      if (requesters[k].outstanding() > 0 || requesters[k].directed_op.size() > 0 ||
          requesters[k].held_rsp.size() > 0 || requesters[k].held_dat.size() > 0 ||
          requesters[k].dat_in.size() > 0)
        return 0;
    end
    return (planned_cycle.size() == 0) && link.idle() && mesh.idle() && snf.idle();
  endfunction

  function bit finished();
    foreach (requesters[k]) if (!requesters[k].finished()) return 0;
    return quiet();
  endfunction

  // ===========================================================================
  // End of test checks
  // ===========================================================================
  // Memory holds the golden value of every line that no cache holds dirty,
  // and every valid cached copy holds it too
  function void check_memory();
    int checked;
    checked = 0;
    foreach (sb.golden[line]) begin
      bit dirty;
      line_data_t keep;
      dirty = 0;
      foreach (rnf[a]) if (is_dirty(rnf[a].state_of(line))) dirty = 1;
      if (dirty) continue;
      keep = ~poison_bits(snf.read_poison(line));
      checked++;
      if ((snf.read_mem(line) & keep) != (sb.golden[line] & keep))
        tb_error($sformatf("memory line %h\n  seen     %h\n  expected %h", line,
                           snf.read_mem(line), sb.golden[line]));
    end
    foreach (rnf[a]) begin
      line_t held[$];
      rnf[a].valid_lines(held);
      foreach (held[k]) begin
        bh_tb_line  entry;
        line_data_t keep;
        entry = rnf[a].lines[held[k]];
        keep  = mask_bits(entry.valid) & ~poison_bits(entry.poison);
        if ((entry.data & keep) != (sb.value(held[k]) & keep))
          tb_error($sformatf("RN-F %0d line %h in %s holds stale data", rnf[a].id, held[k],
                             state_name(entry.state)));
      end
    end
    tb_info($sformatf("memory check: %0d lines", checked));
  endfunction

  function void report();
    foreach (requesters[k]) begin
      bh_tb_rnf_agent agent;
      string ops;
      agent = requesters[k];
      ops   = "";
      foreach (agent.op_count[op]) ops = {ops, $sformatf(" %s=%0d", opcode_name(REQ_OPCODE_W'(op)), agent.op_count[op])};
      tb_info($sformatf("node %0d: %0d issued, %0d done, %0d retries, %0d given up, %0d snoops, %0d crossings:%s",
                        agent.id, agent.issued, agent.completed, agent.retry_count,
                        agent.pcrd_returns, agent.snoop_count, agent.crossing_count, ops));
      agent.report_end();
    end
    tb_info($sformatf("memory: %0d reads (%0d DMT), %0d writes, %0d errors injected",
                      snf.read_count, snf.dmt_count, snf.write_count, snf.error_count_injected));
    tb_info($sformatf("links: RXREQ %0d RXRSP0 %0d RXRSP1 %0d RXDAT %0d TXRSP %0d TXDAT %0d TXSNP %0d flits",
                      link.rxreq.sent, link.rxrsp.sent, link.rxrsp1.sent, link.rxdat.sent,
                      link.txrsp.received, link.txdat.received, link.txsnp.received));
    tb_info($sformatf("RSP channels: %0d cycles with a flit on both, SN-F DMT queue peak %0d flits",
                      link.rsp_both_cycles, snf.dmt_out_peak));
    sb.report();
  endfunction

endclass
