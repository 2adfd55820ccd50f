// =============================================================================
// bh_tb_test.svh : test scenarios on top of the environment
// =============================================================================

// Latency samples from the port monitor in the testbench top
int unsigned latency_miss[$];
int unsigned latency_fwd[$];

// Flits logged by the testbench top while flit_log_on is set. Node is the
// SrcID of a request or snoop answer, the TgtID of a snoop or CompData and
// the ReturnNID of a memory read. Snoop answers and CompData carry no line.
typedef struct {
  longint unsigned at;
  line_t           line;
  int              node;
  int              txn_id;
} flit_event_t;

bit          flit_log_on;
flit_event_t logged_requests[$];
flit_event_t logged_mem_reads[$];
flit_event_t logged_snoops[$];
flit_event_t logged_snoop_answers[$];
flit_event_t logged_comp_data[$];

class bh_tb_test;
  bh_tb_cfg cfg;
  bh_tb_env env;

  localparam int LATENCY_TARGET = 6;

  int resets_seen;
  int resets_done;

  localparam int    GRANT_BOUND      = 1024;
  localparam int    FIRST_CYCLE_NODE = 1;
  localparam line_t FIRST_CYCLE_LINE = line_t'('h9_F000);

  function new(bh_tb_cfg cfg, bh_tb_env env);
    this.cfg = cfg;
    this.env = env;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic cycles(int count);
    repeat (count) @(posedge env.clock_vif.clk);
  endtask

  task automatic wait_ready();
    int waited;
    waited = 0;
    while (!env.ready()) begin
      cycles(1);
      waited++;
      if (waited == cfg.sf_sets + 2000) begin
        tb_error("links not in RUN or no RXREQ credit after reset");
        return;
      end
    end
  endtask

  // Every requester idle, then a few cycles to let late flits show up
  task automatic wait_quiet(string what, int limit = 20000);
    int waited;
    int calm;
    waited = 0;
    calm   = 0;
    while (calm < 4) begin
      cycles(1);
      waited++;
      calm = env.quiet() ? calm + 1 : 0;
      if (waited == limit) begin
        tb_error($sformatf("%s: still busy after %0d cycles", what, limit));
        foreach (env.requesters[k]) begin
          foreach (env.requesters[k].by_txn[t])
            tb_info($sformatf("  open: %s", env.requesters[k].by_txn[t].describe()));
          if (env.requesters[k].directed_op.size() > 0)
            tb_info($sformatf("  node %0d: %0d directed requests not issued", env.requesters[k].id,
                              env.requesters[k].directed_op.size()));
        end
        if (env.planned_cycle.size() > 0)
          tb_info($sformatf("  %0d scheduled requests, first at cycle %0d", env.planned_cycle.size(),
                            env.planned_cycle[0]));
        return;
      end
    end
  endtask

  function bit flushing();
    foreach (env.rnf[k]) if (env.rnf[k].flushing) return 1;
    return 0;
  endfunction

  function void set_auto(bit on);
    foreach (env.requesters[k]) env.requesters[k].auto_issue = on;
  endfunction

  function bh_tb_rnf_agent agent(int node);
    return env.requester(node);
  endfunction

  // ===========================================================================
  // Registers after reset
  // ===========================================================================
  task automatic check_registers();
    logic [APB_DATA_W-1:0] config0;
    logic [APB_DATA_W-1:0] config1;
    logic [APB_DATA_W-1:0] node;
    logic [APB_DATA_W-1:0] ctrl;

    config0 = {8'(cfg.data_lines), 8'(cfg.bi_entries), 8'(cfg.trackers), 8'(cfg.num_rnf)};
    config1 = {8'(cfg.sf_banks), 8'(cfg.sf_ways), 16'(cfg.sf_sets)};
    node    = {17'h0, 7'(cfg.snf_id), 1'b0, 7'(cfg.home_id)};

    env.apb.expect_read(REG_ID, '1, ID_VALUE, "ID");
    env.apb.expect_read(REG_VERSION, '1, 32'h0001_0101, "VERSION");
    env.apb.expect_read(REG_CONFIG0, '1, config0, "CONFIG0");
    env.apb.expect_read(REG_CONFIG1, '1, config1, "CONFIG1");
    env.apb.expect_read(REG_NODE_ID, '1, node, "NODE_ID");
    env.apb.expect_read(REG_CTRL, '1, cfg.rxrsp1_on ? 32'h7 : 32'h3, "CTRL");
    env.apb.expect_read(REG_AGING, '1, AGING_RESET, "AGING");
    env.apb.expect_read(REG_STATUS, 32'h0000_0FF1, 32'h0000_0AA1, "STATUS");
    env.apb.read_unmapped(12'hFFC);

    if (!cfg.dmt_en || !cfg.dct_en) begin
      ctrl = cfg.ctrl_value();
      env.apb.write(REG_CTRL, ctrl);
      env.apb.expect_read(REG_CTRL, '1, ctrl, "CTRL");
      cfg.dmt_on = cfg.dmt_en;
      cfg.dct_on = cfg.dct_en;
    end
  endtask

  task automatic check_error_log();
    if (cfg.logs_injected()) begin
      check_injected_log();
      return;
    end
    if (cfg.mem_derr_pct + cfg.mem_nderr_pct > 0) return;
    env.apb.expect_read(REG_ERR_COUNT, '1, '0, "ERR_COUNT");
    env.apb.expect_read(REG_ERR_INFO, '1, '0, "ERR_INFO");
  endtask

  // ===========================================================================
  // RN-F snoop answers against the obligation table, row per state
  // ===========================================================================
  // Token per snoop: R (SnpResp), D (SnpRespData), P (SnpRespDataPtl) with
  // Resp and next state, or F with forwarded state, Resp and next state.
  function void check_snoop_table();
    cache_state_e              states[7];
    string                     rows[7];
    logic [SNP_OPCODE_W-1:0]   snoops[9];
    states = '{CS_I, CS_UCE, CS_SC, CS_UC, CS_UD, CS_SD, CS_UDP};
    snoops = '{SNP_SHARED, SNP_CLEAN, SNP_ONCE, SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_MAKE_INVALID,
               SNP_CLEAN_SHARED, SNP_SHARED_FWD, SNP_UNIQUE_FWD};
    rows[0] = "R:0:I R:0:I R:0:I R:0:I R:0:I R:0:I R:0:I R:0:I R:0:I";
    rows[1] = "R:0:I R:0:I R:0:I R:0:I R:0:I R:0:I R:0:I R:0:I R:0:I";
    rows[2] = "R:1:SC R:1:SC R:1:SC R:0:I R:0:I R:0:I R:1:SC F:1:1:SC F:2:0:I";
    rows[3] = "R:1:SC R:1:SC R:2:UC R:0:I R:0:I R:0:I R:2:UC F:1:1:SC F:2:0:I";
    rows[4] = "D:3:SD D:3:SD D:2:UD D:4:I D:4:I R:0:I D:6:UC F:1:3:SD F:6:0:I";
    rows[5] = "D:3:SD D:3:SD D:3:SD D:4:I D:4:I R:0:I D:5:SC F:1:3:SD F:6:0:I";
    rows[6] = "P:4:I P:4:I P:4:I P:4:I P:4:I R:0:I P:4:I P:4:I P:4:I";

    foreach (states[r]) begin
      string row;
      row = "";
      foreach (snoops[c]) begin
        cache_state_e      next;
        snoop_answer_e     kind;
        logic [RESP_W-1:0] resp;
        logic [RESP_W-1:0] fwd_state;
        string             token;
        snoop_answer(states[r], snoops[c], next, kind, resp, fwd_state);
        case (kind)
          ANSWER_RESP:     token = $sformatf("R:%0d:%s", resp, state_name(next));
          ANSWER_DATA:     token = $sformatf("D:%0d:%s", resp, state_name(next));
          ANSWER_DATA_PTL: token = $sformatf("P:%0d:%s", resp, state_name(next));
          ANSWER_FWD:      token = $sformatf("F:%0d:%0d:%s", fwd_state, resp, state_name(next));
          default:         token = "?";
        endcase
        row = (c == 0) ? token : {row, " ", token};
      end
      if (row != rows[r])
        tb_error($sformatf("snoop answers from %s\n  model %s\n  table %s", state_name(states[r]),
                           row, rows[r]));
    end
  endfunction

  // ===========================================================================
  // Top level of a run
  // ===========================================================================
  task automatic run();
    check_snoop_table();

    // The memory TXDAT channel starts without credits, so a write's data
    // cannot leave the slice
    if (cfg.test_name == "reset_snf_write") env.snf.txdat.withhold = 1;
    fork
      env.run();
    join_none
    set_auto(0);
    @(posedge env.clock_vif.rst_n);
    if (!cfg.rxrsp1_on) turn_off_rxrsp1(0);
    wait_ready();
    check_registers();
    fork
      watch_reset();
    join_none

    case (cfg.test_name)
      "rand":              run_random();
      "link_deact":        run_link_deact();
      "accept":            run_accept();
      "retry_backlog":     run_retry_backlog();
      "latency":           run_latency();
      "latency_victim":    run_latency_victim();
      "victim_lines_short": run_victim_lines_short();
      "victim_mem_err":    run_victim_mem_err();
      "r1_same_set_b2b":   run_same_set_b2b();
      "r2_bi_cross_wb":    run_bi_cross_wb();
      "r3_bi_woken_read":  run_bi_woken_read();
      "r10_hot_set":       run_hot_set();
      "retry_bound":       run_retry_bound(0);
      "retry_storm":       run_retry_bound(1);
      "no_grant_resend":   run_no_grant_resend();
      "reset_snf_write":   run_reset_snf_write();
      "r4_excl_shared_dmt": run_excl_shared_dmt();
      "excl_hit_sc":       run_excl_hit_sc();
      "excl_store_after_write": run_excl_store_after_write();
      "dct_dirty_forward": run_dct_dirty_forward();
      "dct_compack_early": run_dct_compack_early();
      "makeunique_peer_ud": run_makeunique_peer_ud();
      "dmt_mem_error":     run_dmt_mem_error();
      "model_compack_new_request":  run_model_compack_new_request();
      "model_full_set_lost_wakeup": run_model_full_set_lost_wakeup();
      "model_pin_register_stage":   run_model_pin_register_stage();
      "model_reserved_way_hit":     run_model_reserved_way_hit();
      "model_victim_line_behind_bi": run_model_victim_line_behind_bi();
      "set_wait_order":    run_set_wait_order();
      "err_wuptl_udp":     run_err_wuptl_udp();
      "atomic_ops":        run_atomic_ops();
      "err_atomic_udp":    run_err_atomic_udp();
      "deact_credit":      run_deact_credit();
      "bi_wait":           run_bi_wait();
      "snoop_triple":      run_snoop_triple();
      "compack_pairs":     run_compack_pairs();
      "clean_shared_sd":   run_clean_shared_sd();
      default: begin
        bit found_flow;
        bit found_error;
        run_flow_test(cfg.test_name, found_flow);
        run_error_test(cfg.test_name, found_error);
        if (!found_flow && !found_error) tb_error($sformatf("unknown test %s", cfg.test_name));
      end
    endcase

    finish();
  endtask

  // A reset in mid-traffic: an access on every port in the first cycle
  // after it, then the links come back and the registers hold their reset
  // values
  task automatic watch_reset();
    forever begin
      @(negedge env.clock_vif.rst_n);
      tb_info("reset in mid-traffic");
      resets_seen++;
      @(posedge env.clock_vif.rst_n);
      first_cycle_accesses();
      wait_ready();
      check_registers();
      expect_logged(ERR_LINK_PROTOCOL, FIRST_CYCLE_NODE, {FIRST_CYCLE_LINE, 6'b0},
                    "REQ flit in the first cycle after reset");
      tb_info("slice back after reset");
      resets_done++;
    end
  endtask

  // ===========================================================================
  // First cycle after reset
  // ===========================================================================
  // Called as rst_n rises, so everything driven here is seen in cycle 1
  task automatic first_cycle_accesses();
    req_flit_t flit;
    flit              = '0;
    flit.tgt_id       = NODEID_W'(cfg.home_id);
    flit.src_id       = NODEID_W'(FIRST_CYCLE_NODE);
    flit.txn_id       = TXNID_W'('hABC);
    flit.opcode       = REQ_READ_SHARED;
    flit.size         = SIZE_64B;
    flit.addr         = {FIRST_CYCLE_LINE, 6'b0};
    flit.allow_retry  = 1'b1;
    flit.exp_comp_ack = 1'b1;

    // The REQ flit has no credit, since every link starts in STOP, so the
    // slice must drop it and log ERR_LINK_PROTOCOL
    env.link.rxreq.vif.flitpend <= 1'b1;
    env.link.rxreq.vif.flitv    <= 1'b1;
    env.link.rxreq.vif.flit     <= flit;
    env.snf.ctl.activate_now();
    if (cfg.rxrsp1_on) begin
      env.link.ctl.activate_now();
      fork
        env.apb.read_first_cycle(REG_ID, ID_VALUE);
        watch_first_link_cycles();
      join
    end else begin
      fork
        turn_off_rxrsp1(1);
        watch_first_link_cycles();
      join
    end
  endtask

  // One RSP channel: CTRL.RXRSP1_EN is cleared while the requester RX link
  // is in STOP, and only then may the testbench raise its LINKACTIVEREQ.
  // now: write in the first cycle after reset.
  task automatic turn_off_rxrsp1(bit now);
    logic [APB_DATA_W-1:0] unused;
    logic [APB_DATA_W-1:0] ctrl;
    ctrl = 32'h7;
    ctrl[CTRL_RXRSP1_EN] = 1'b0;
    if (env.link.ctl.out_state != LINK_STOP || !env.link.ctl.hold_stop)
      tb_error("requester RX link left STOP before CTRL.RXRSP1_EN was cleared");
    env.apb.transfer(1, REG_CTRL, ctrl, 0, unused, now);
    env.link.ctl.hold_stop = 0;
  endtask

  // Links in STOP in cycle 1, TX LINKACTIVEREQ raised in cycle 2
  task automatic watch_first_link_cycles();
    @(posedge env.clock_vif.clk);
    if (env.link.ctl.vif.tx_req !== 1'b0 || env.snf.ctl.vif.tx_req !== 1'b0 ||
        env.link.ctl.vif.rx_ack !== 1'b0 || env.snf.ctl.vif.rx_ack !== 1'b0)
      tb_error($sformatf("cycle 1 after reset: TX LINKACTIVEREQ %b %b, RX LINKACTIVEACK %b %b",
                         env.link.ctl.vif.tx_req, env.snf.ctl.vif.tx_req,
                         env.link.ctl.vif.rx_ack, env.snf.ctl.vif.rx_ack));
    @(posedge env.clock_vif.clk);
    if (env.link.ctl.vif.tx_req !== 1'b1 || env.snf.ctl.vif.tx_req !== 1'b1)
      tb_error($sformatf("cycle 2 after reset: TX LINKACTIVEREQ %b %b, expected high",
                         env.link.ctl.vif.tx_req, env.snf.ctl.vif.tx_req));
  endtask

  // One logged error of a type, from a source and at an address, then clear
  task automatic expect_logged(err_type_e kind, int source, logic [ADDR_W-1:0] addr,
                               string what);
    logic [APB_DATA_W-1:0] info;
    info       = '0;
    info[0]    = 1'b1;
    info[7:4]  = kind;
    info[14:8] = NODEID_W'(source);
    env.apb.expect_read(REG_ERR_INFO, 32'h0000_7FF3, info, {what, ": ERR_INFO"});
    env.apb.expect_read(REG_ERR_ADDR_LO, '1, addr[31:0], {what, ": ERR_ADDR_LO"});
    env.apb.expect_read(REG_ERR_ADDR_HI, '1, APB_DATA_W'(addr[ADDR_W-1:32]),
                        {what, ": ERR_ADDR_HI"});
    env.apb.expect_read(REG_ERR_COUNT, '1, 32'h1, {what, ": ERR_COUNT"});
    env.apb.expect_read(REG_IRQ_STATUS, '1, 32'h1 << kind, {what, ": IRQ_STATUS"});
    env.apb.write(REG_ERR_CLEAR, 32'h1);
    env.apb.write(REG_IRQ_STATUS, 32'h1 << kind);
    env.apb.expect_read(REG_ERR_INFO, '1, '0, {what, ": ERR_INFO after clear"});
    env.apb.expect_read(REG_ERR_COUNT, '1, '0, {what, ": ERR_COUNT after clear"});
    env.apb.expect_read(REG_IRQ_STATUS, '1, '0, {what, ": IRQ_STATUS after clear"});
  endtask

  task automatic finish();
    if (cfg.flush) begin
      set_auto(0);
      foreach (env.rnf[k]) env.rnf[k].start_flush();
      for (int pass = 0; pass < 64 && flushing(); pass++) wait_quiet("flush", 50000);
      if (flushing()) tb_error("flush did not finish");
    end
    cycles(50);
    if ($test$plusargs("RESET_AT") && resets_seen == 0) tb_error("the mid-traffic reset never came");
    check_rsp_spread();
    env.check_memory();
    check_error_log();
    env.report();
  endtask

  // Both RSP channels carry traffic when both are on, and RXRSP1 none when it
  // is off
  function void check_rsp_spread();
    longint total;
    total = env.link.rsp_sent[0] + env.link.rsp_sent[1];
    tb_info($sformatf("RSP flits: %0d on RXRSP0, %0d on RXRSP1", env.link.rsp_sent[0],
                      env.link.rsp_sent[1]));
    if (!cfg.rxrsp1_on && env.link.rsp_sent[1] != 0)
      tb_error($sformatf("%0d RSP flits on RXRSP1 while it is off", env.link.rsp_sent[1]));
    if (cfg.rxrsp1_on && total >= 200 && (env.link.rsp_sent[0] == 0 || env.link.rsp_sent[1] == 0))
      tb_error("RSP traffic used only one of the two channels");
  endfunction

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  task automatic run_random();
    set_auto(1);
    forever begin
      bit done;
      cycles(64);
      done = 1;
      foreach (env.requesters[k]) if (env.requesters[k].issued < env.requesters[k].quota) done = 0;
      if (done) break;
    end
    wait_quiet("random traffic", 50000);
  endtask

  // ===========================================================================
  // Random traffic while links go down and come back
  // ===========================================================================
  bit stop_toggling;
  bit toggling;
  int link_downs;

  task automatic run_link_deact();
    stop_toggling = 0;
    fork
      toggle_links();
    join_none
    run_random();
    stop_toggling = 1;
    while (toggling) cycles(1);
    wait_quiet("traffic after the last link toggle", 50000);
    tb_info($sformatf("%0d link deactivations", link_downs));
    if (link_downs == 0) tb_error("no link was deactivated");
  endtask

  // One link down at a time: the slice's TX links through CTRL, its RX links
  // by dropping the testbench's LINKACTIVEREQ. Each must reach STOP.
  task automatic toggle_links();
    logic [APB_DATA_W-1:0] ctrl;
    toggling = 1;
    ctrl     = cfg.ctrl_value();
    while (!stop_toggling) begin
      int which;
      int stops;
      int waited;
      cycles($urandom_range(1200, 300));
      if (stop_toggling) break;
      which = $urandom_range(3);
      case (which)
        0: begin
          stops = env.link.ctl.in_stops;
          env.apb.write(REG_CTRL, ctrl | (32'h1 << CTRL_REQ_TX_DEACT));
        end
        1: begin
          stops = env.snf.ctl.in_stops;
          env.apb.write(REG_CTRL, ctrl | (32'h1 << CTRL_MEM_TX_DEACT));
        end
        2: begin
          stops = env.link.ctl.out_stops;
          env.link.ctl.want_down = 1;
        end
        default: begin
          stops = env.snf.ctl.out_stops;
          env.snf.ctl.want_down = 1;
        end
      endcase

      waited = 0;
      while (link_stops(which) == stops && waited < 2000) begin
        cycles(1);
        waited++;
      end
      if (waited == 2000) tb_error($sformatf("link %0d did not reach STOP", which));
      link_downs++;
      cycles($urandom_range(200, 10));

      case (which)
        0, 1: env.apb.write(REG_CTRL, ctrl);
        2: env.link.ctl.want_down = 0;
        default: env.snf.ctl.want_down = 0;
      endcase
      waited = 0;
      while (!env.ready() && waited < 2000) begin
        cycles(1);
        waited++;
      end
      if (waited == 2000) tb_error($sformatf("link %0d did not come back to RUN", which));
    end
    toggling = 0;
  endtask

  function int link_stops(int which);
    case (which)
      0: return env.link.ctl.in_stops;
      1: return env.snf.ctl.in_stops;
      2: return env.link.ctl.out_stops;
      default: return env.snf.ctl.out_stops;
    endcase
  endfunction

  // ===========================================================================
  // Acceptance rate: the requesters take turns offering one address-disjoint
  // ReadShared per cycle, optionally after enough misses to fill every
  // filter way. Acceptance is counted at RXREQ: first sends inside the
  // window that got no RetryAck.
  // ===========================================================================
  localparam int ACCEPT_WINDOW  = 20000;
  localparam int ACCEPT_WARMUP  = 1000;
  localparam int ACCEPT_TARGET  = 95;
  localparam int ACCEPT_READERS = 4;

  task automatic run_accept();
    int              prefill;
    int              readers;
    int unsigned     accepted;
    int unsigned     done_before;
    int unsigned     bi_before;
    int unsigned     done_in_window;
    int unsigned     bi_in_window;
    longint unsigned start;
    bit              window_open;
    bit              window_closed;
    if (!$value$plusargs("ACCEPT_PREFILL=%d", prefill)) prefill = 0;
    readers = env.rnf.size();
    if (readers < ACCEPT_READERS)
      tb_error($sformatf("acceptance run with %0d requesters, at least %0d needed", readers,
                         ACCEPT_READERS));

    // Fill the filter, overshooting the entry count because sets fill unevenly
    for (int n = 0; n < prefill; n++)
      agent(n % readers).request(REQ_READ_SHARED, line_t'('h100_0000 + n));
    if (prefill > 0) begin
      wait_quiet("filter fill", prefill * 4);
      check_filter_full(line_t'('h100_0000), prefill);
    end

    start                  = cycle + ACCEPT_WARMUP;
    env.link.window_start  = start;
    env.link.window_end    = start + ACCEPT_WINDOW;
    done_before            = 0;
    bi_before              = 0;
    done_in_window         = 0;
    bi_in_window           = 0;
    window_open            = 0;
    window_closed          = 0;
    for (int n = 0; n < ACCEPT_WINDOW + 2 * ACCEPT_WARMUP; n++) begin
      agent(n % readers).request(REQ_READ_SHARED, line_t'('h200_0000 + n));
      cycles(1);
      if (!window_open && cycle >= start) begin
        window_open = 1;
        done_before = completions();
        bi_before   = env.sb.bi_snoops;
      end
      if (!window_closed && cycle >= start + ACCEPT_WINDOW) begin
        window_closed  = 1;
        done_in_window = completions() - done_before;
        bi_in_window   = env.sb.bi_snoops - bi_before;
      end
    end
    wait_quiet("acceptance run", 4 * ACCEPT_WINDOW);

    accepted = env.link.window_first_sends - env.link.window_retried;
    $display("ACCEPT_RATE %0d.%02d%% (%0d of %0d cycles, %0d retried, filter fill %0d, %0d requesters)",
             accepted * 100 / ACCEPT_WINDOW, (accepted * 10000 / ACCEPT_WINDOW) % 100, accepted,
             ACCEPT_WINDOW, env.link.window_retried, prefill, readers);
    $display("READS_COMPLETED_PER_CYCLE %0.3f, BACK_INVALIDATION_SNOOPS_PER_CYCLE %0.3f",
             real'(done_in_window) / ACCEPT_WINDOW, real'(bi_in_window) / ACCEPT_WINDOW);
    if (prefill > 0)
      $display("EVICTING_READS_PER_CYCLE %0.3f", real'(done_in_window) / ACCEPT_WINDOW);
    if (accepted * 100 < ACCEPT_TARGET * ACCEPT_WINDOW)
      tb_error($sformatf("%0d requests accepted in %0d cycles, below %0d%%", accepted,
                         ACCEPT_WINDOW, ACCEPT_TARGET));
  endtask

  function int unsigned completions();
    int unsigned done;
    done = 0;
    foreach (env.requesters[k]) done += env.requesters[k].completed;
    return done;
  endfunction

  // Every filter way holds one of the prefilled lines, read through the
  // filter peek by the testbench top
  task automatic check_filter_full(line_t base, int lines);
    int unsigned ways;
    ways = cfg.sf_sets * cfg.sf_ways;
    fill_check_base  = base;
    fill_check_lines = lines;
    fill_check_done  = 0;
    fill_check_ask   = 1;
    while (!fill_check_done) cycles(1);
    tb_info($sformatf("filter after the prefill: %0d of %0d ways hold a prefilled line",
                      fill_check_present, ways));
    if (fill_check_present < ways)
      tb_error($sformatf("filter not full after the prefill: %0d of %0d ways valid",
                         fill_check_present, ways));
  endtask

  // ===========================================================================
  // One requester far ahead of the pool: every retried request must still be
  // granted and its resend accepted, however many credits it is owed
  // ===========================================================================
  task automatic run_retry_backlog();
    int requests;
    if (!$value$plusargs("ROUNDS=%d", requests)) requests = 2000;
    for (int n = 0; n < requests; n++) agent(0).request(REQ_READ_SHARED, line_t'('h300_0000 + n));
    wait_quiet("retry backlog", requests * 40);
    tb_info($sformatf("%0d requests, %0d retried", requests, agent(0).retry_count));
    if (agent(0).retry_count == 0) tb_error("no request was retried");
  endtask

  // ===========================================================================
  // Idle latency: miss to ReadNoSnp, single-owner hit to SnpSharedFwd
  // ===========================================================================
  task automatic run_latency();
    int unsigned worst_miss;
    int unsigned worst_fwd;
    worst_miss = 0;
    worst_fwd  = 0;
    cycles(100);
    for (int trial = 0; trial < 8; trial++) begin
      line_t miss_line;
      line_t hit_line;
      miss_line = line_t'('h4_0000 + trial);
      hit_line  = line_t'('h4_1000 + trial);

      // Filter miss on an idle slice
      latency_miss.delete();
      agent(0).request(REQ_READ_SHARED, miss_line);
      wait_quiet("latency miss");
      if (latency_miss.size() != 1) tb_error($sformatf("miss %h: %0d ReadNoSnp samples",
                                                       miss_line, latency_miss.size()));
      else if (latency_miss[0] > worst_miss) worst_miss = latency_miss[0];
      cycles(40);

      // Single-owner hit: RN-F 1 owns the line in UC
      agent(1).request(REQ_READ_UNIQUE, hit_line);
      wait_quiet("latency owner");
      cycles(40);
      latency_fwd.delete();
      agent(0).request(REQ_READ_SHARED, hit_line);
      wait_quiet("latency hit");
      if (latency_fwd.size() != 1) tb_error($sformatf("hit %h: %0d SnpSharedFwd samples",
                                                      hit_line, latency_fwd.size()));
      else if (latency_fwd[0] > worst_fwd) worst_fwd = latency_fwd[0];
      cycles(40);
    end

    $display("LATENCY_MISS %0d", worst_miss);
    $display("LATENCY_FWD %0d", worst_fwd);
    if (worst_miss > LATENCY_TARGET)
      tb_error($sformatf("filter-miss latency %0d above %0d", worst_miss, LATENCY_TARGET));
    if (worst_fwd > LATENCY_TARGET)
      tb_error($sformatf("single-owner-hit latency %0d above %0d", worst_fwd, LATENCY_TARGET));
  endtask

  // ===========================================================================
  // Idle latency of a miss that takes a valid victim
  // ===========================================================================
  localparam int VICTIM_READER = 0;
  localparam int VICTIM_OWNER  = 1;
  localparam int VICTIM_SHARER = 2;
  localparam int VICTIM_IDLE   = 30;

  // Per round a full set whose pseudo-LRU victim is held in UC by one RN-F,
  // or in SC by two, then a ReadShared of a new line of the set on an idle
  // slice. Worst cycles are kept per variant, UC first.
  task automatic run_latency_victim();
    int          rounds;
    int unsigned worst_read[2];
    int unsigned worst_snoop[2];
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    if (2 * rounds + 1 > cfg.sf_sets) begin
      tb_error($sformatf("latency_victim: %0d rounds need more than %0d sets", rounds,
                         cfg.sf_sets));
      return;
    end
    if (!cfg.dmt_on) tb_error("latency_victim: DMT must be enabled");
    worst_read  = '{0, 0};
    worst_snoop = '{0, 0};
    cycles(100);
    flit_log_on = 1;

    for (int holders = 1; holders <= 2; holders++) begin
      for (int r = 0; r < rounds; r++) begin
        int    set;
        line_t miss;
        set  = 1 + r + (holders - 1) * rounds;
        miss = env.set_line(set, 1 + cfg.sf_ways);
        fill_victim_set(set, holders);
        cycles(VICTIM_IDLE);

        clear_flit_log();
        agent(VICTIM_READER).request(REQ_READ_SHARED, miss);
        wait_quiet("read with a valid victim");
        check_victim_round(set, holders, miss, worst_read[holders-1], worst_snoop[holders-1]);
      end
    end
    flit_log_on = 0;

    $display("LATENCY_VICTIM_UC %0d", worst_read[0]);
    $display("LATENCY_VICTIM_SC %0d", worst_read[1]);
    $display("LATENCY_VICTIM_SNOOP %0d", (worst_snoop[0] > worst_snoop[1]) ? worst_snoop[0]
                                                                          : worst_snoop[1]);
  endtask

  // Every way of the set read by the owner, and in turn by the sharer
  task automatic fill_victim_set(int set, int holders);
    cache_state_e expected;
    expected = (holders == 1) ? CS_UC : CS_SC;
    for (int k = 0; k < cfg.sf_ways; k++) begin
      line_t line;
      line = env.set_line(set, 1 + k);
      agent(VICTIM_OWNER).request(REQ_READ_SHARED, line);
      wait_quiet("victim set fill");
      if (holders == 2) begin
        agent(VICTIM_SHARER).request(REQ_READ_SHARED, line);
        wait_quiet("victim set fill");
      end
      if (agent(VICTIM_OWNER).state_of(line) != expected ||
          (holders == 2 && agent(VICTIM_SHARER).state_of(line) != expected))
        tb_error($sformatf("set %0d: line %h held in %s and %s, expected %s", set, line,
                           state_name(agent(VICTIM_OWNER).state_of(line)),
                           state_name(agent(VICTIM_SHARER).state_of(line)),
                           state_name(expected)));
    end
  endtask

  function void clear_flit_log();
    logged_requests.delete();
    logged_mem_reads.delete();
    logged_snoops.delete();
    logged_snoop_answers.delete();
    logged_comp_data.delete();
  endfunction

  // ReadNoSnp and first SnpCleanInvalid by cycle 6, one snoop per holder, and
  // CompData only after the last snoop answer, when the way can be rewritten
  task automatic check_victim_round(int set, int holders, line_t miss,
                                    inout int unsigned worst_read,
                                    inout int unsigned worst_snoop);
    string           where;
    flit_event_t     request;
    flit_event_t     read;
    int              found;
    int              targets;
    line_t           victim;
    bit              in_set;
    bit              home_bound;
    int unsigned     read_cycle;
    int unsigned     snoop_cycle;
    longint unsigned answered_at;
    int              answers;
    bit              data_seen;
    longint unsigned data_at;

    where       = $sformatf("set %0d, %s victim, miss %h", set, (holders == 1) ? "UC" : "SC",
                             miss);
    read_cycle  = 0;
    snoop_cycle = 0;
    home_bound  = 0;

    // ReadShared of the reader
    found = 0;
    foreach (logged_requests[k]) begin
      if (logged_requests[k].line == miss && logged_requests[k].node == VICTIM_READER) begin
        request = logged_requests[k];
        found++;
      end
    end
    if (found != 1) begin
      tb_error($sformatf("%s: %0d ReadShared seen on RXREQ", where, found));
      return;
    end

    // Memory read, found by address
    found = 0;
    foreach (logged_mem_reads[k]) begin
      if (logged_mem_reads[k].line == miss) begin
        read = logged_mem_reads[k];
        found++;
      end
    end
    if (found != 1) begin
      tb_error($sformatf("%s: %0d ReadNoSnp seen on MEM TXREQ", where, found));
    end else begin
      read_cycle = int'(read.at - request.at);
      if (read_cycle > worst_read) worst_read = read_cycle;
      if (read_cycle > LATENCY_TARGET)
        tb_error($sformatf("%s: ReadNoSnp in cycle %0d, above %0d", where, read_cycle,
                           LATENCY_TARGET));
      home_bound = read.node == cfg.home_id;
      if (!home_bound)
        tb_error($sformatf("%s: ReadNoSnp with ReturnNID %0d, expected the home %0d", where,
                           read.node, cfg.home_id));
    end

    // Back-invalidation snoops of one line of the set, one per holder
    if (logged_snoops.size() == 0) begin
      tb_error($sformatf("%s: no SnpCleanInvalid, so the set was not full", where));
      return;
    end
    victim = logged_snoops[0].line;
    in_set = 0;
    for (int k = 0; k < cfg.sf_ways; k++) if (env.set_line(set, 1 + k) == victim) in_set = 1;
    if (!in_set) tb_error($sformatf("%s: victim %h is no line of the set", where, victim));
    snoop_cycle = int'(logged_snoops[0].at - request.at);
    if (snoop_cycle > worst_snoop) worst_snoop = snoop_cycle;
    if (snoop_cycle > LATENCY_TARGET)
      tb_error($sformatf("%s: first SnpCleanInvalid in cycle %0d, above %0d", where,
                         snoop_cycle, LATENCY_TARGET));
    targets = 0;
    foreach (logged_snoops[k]) begin
      if (logged_snoops[k].line != victim)
        tb_error($sformatf("%s: SnpCleanInvalid of %h beside the victim %h", where,
                           logged_snoops[k].line, victim));
      else if (logged_snoops[k].node == VICTIM_OWNER ||
               (holders == 2 && logged_snoops[k].node == VICTIM_SHARER))
        targets++;
      else
        tb_error($sformatf("%s: SnpCleanInvalid of %h to RN-F %0d", where, victim,
                           logged_snoops[k].node));
    end
    if (targets != holders || logged_snoops.size() != holders)
      tb_error($sformatf("%s: %0d SnpCleanInvalid of %h, expected %0d", where,
                         logged_snoops.size(), victim, holders));

    // Last answer of a holder, then the CompData of the reader
    answered_at = 0;
    answers     = 0;
    foreach (logged_snoop_answers[a]) begin
      foreach (logged_snoops[k]) begin
        if (logged_snoop_answers[a].txn_id == logged_snoops[k].txn_id &&
            logged_snoop_answers[a].node == logged_snoops[k].node) begin
          answers++;
          if (logged_snoop_answers[a].at > answered_at) answered_at = logged_snoop_answers[a].at;
        end
      end
    end
    data_seen = 0;
    data_at   = 0;
    foreach (logged_comp_data[k]) begin
      if (!data_seen && logged_comp_data[k].node == VICTIM_READER &&
          logged_comp_data[k].txn_id == request.txn_id) begin
        data_seen = 1;
        data_at   = logged_comp_data[k].at;
      end
    end
    if (answers != logged_snoops.size())
      tb_error($sformatf("%s: %0d snoop answers for %0d snoops", where, answers,
                         logged_snoops.size()));
    if (!data_seen && home_bound)
      tb_error($sformatf("%s: no CompData from the home to RN-F %0d", where, VICTIM_READER));
    else if (data_seen && data_at <= answered_at)
      tb_error($sformatf("%s: CompData in cycle %0d, not after the last snoop answer in cycle %0d",
                         where, data_at - request.at, answered_at - request.at));

    // Victim gone from its holders, and the read done
    if (agent(VICTIM_OWNER).state_of(victim) != CS_I ||
        agent(VICTIM_SHARER).state_of(victim) != CS_I)
      tb_error($sformatf("%s: victim %h still held after its back-invalidation", where, victim));
    if (!agent(VICTIM_READER).last_done.exists(miss) || done_at(VICTIM_READER, miss) == 0)
      tb_error($sformatf("%s: read of RN-F %0d not done", where, VICTIM_READER));

    tb_info($sformatf("%s: victim %h, ReadNoSnp in cycle %0d, SnpCleanInvalid in cycle %0d, %s",
                      where, victim, read_cycle, snoop_cycle,
                      data_seen ? $sformatf("CompData in cycle %0d", data_at - request.at)
                                : "no CompData on TXDAT"));
  endtask

  // ===========================================================================
  // Reads over valid victims with the data lines short, and with failing
  // memory reads
  // ===========================================================================
  localparam int SHORT_COPY_BACKS  = 11;
  localparam int SHORT_MISSES      = 4;
  localparam int SHORT_HOLD        = 700;
  localparam int SHORT_MEM_LATENCY = 400;
  localparam int SHORT_GAP         = 20;

  // Eleven CopyBacks whose data is held keep 11 data lines, and each of the
  // first three misses keeps two (its read and its owner victim, whose
  // answers are held), so the misses find 21, 19, 17 and 15 lines free. The
  // first three must read through the home before their victims answer, and
  // the last must wait for its way and read by DMT. Memory is slow, so the
  // early reads keep their lines until the answers are let go.
  task automatic run_victim_lines_short();
    logic [REQ_OPCODE_W-1:0] opcodes    [SHORT_MISSES];
    int                      readers    [SHORT_MISSES];
    line_t                   misses     [SHORT_MISSES];
    int                      writers    [SHORT_COPY_BACKS];
    line_t                   copy_backs [SHORT_COPY_BACKS];
    longint unsigned         release_at;
    int unsigned             latency_min;
    int unsigned             latency_max;

    if (!cfg.dmt_on) tb_error("victim_lines_short: DMT must be enabled");
    opcodes = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE, REQ_READ_SHARED};
    readers = '{VICTIM_READER, 2, 3, 4};
    for (int k = 0; k < SHORT_MISSES; k++) begin
      fill_victim_set(1 + k, 1);
      misses[k] = env.set_line(1 + k, 1 + cfg.sf_ways);
    end

    // Lines in UD for the CopyBacks, three per RN-F from 5 to 7 and one
    // each for RN-Fs 2 and 3
    for (int k = 0; k < SHORT_COPY_BACKS; k++) begin
      writers[k]    = (k < 9) ? 5 + k / 3 : k - 7;
      copy_backs[k] = env.set_line(20 + k, 1);
      agent(writers[k]).request(REQ_READ_UNIQUE, copy_backs[k]);
    end
    wait_quiet("CopyBack lines");
    for (int k = 0; k < SHORT_COPY_BACKS; k++) begin
      void'(agent(writers[k]).try_store(copy_backs[k], 1));
      if (agent(writers[k]).state_of(copy_backs[k]) != CS_UD)
        tb_error($sformatf("%h: RN-F %0d holds %s, expected UD", copy_backs[k], writers[k],
                           state_name(agent(writers[k]).state_of(copy_backs[k]))));
    end

    // Victim answers held, memory slow
    release_at = cycle + SHORT_HOLD;
    for (int k = 0; k < SHORT_MISSES; k++)
      for (int w = 0; w < cfg.sf_ways; w++)
        hold_snoop(VICTIM_OWNER, env.set_line(1 + k, 1 + w), release_at, -1);
    latency_min     = cfg.mem_lat_min;
    latency_max     = cfg.mem_lat_max;
    cfg.mem_lat_min = SHORT_MEM_LATENCY;
    cfg.mem_lat_max = SHORT_MEM_LATENCY;

    // CopyBacks that keep their lines
    for (int k = 0; k < SHORT_COPY_BACKS; k++) begin
      agent(writers[k]).copy_back_delay[copy_backs[k]] = SHORT_HOLD;
      agent(writers[k]).request(REQ_WRITE_BACK_FULL, copy_backs[k]);
    end
    cycles(2 * SHORT_GAP);

    // Misses, far enough apart that each sees the lines of the one before
    clear_flit_log();
    flit_log_on = 1;
    for (int k = 0; k < SHORT_MISSES; k++) begin
      agent(readers[k]).request(opcodes[k], misses[k]);
      cycles(SHORT_GAP);
    end
    wait_quiet("misses with the data lines short");
    flit_log_on = 0;

    cfg.mem_lat_min = latency_min;
    cfg.mem_lat_max = latency_max;
    for (int k = 0; k < SHORT_MISSES; k++)
      for (int w = 0; w < cfg.sf_ways; w++)
        free_snoop(VICTIM_OWNER, env.set_line(1 + k, 1 + w));

    for (int k = 0; k < SHORT_MISSES; k++)
      check_short_miss(misses[k], 1 + k, readers[k], k < SHORT_MISSES - 1);
  endtask

  // Memory read of one miss against the answers of its own victim
  function void check_short_miss(line_t miss, int set, int reader, bit early);
    string           where;
    int              found;
    flit_event_t     read;
    longint unsigned first_answer;
    longint unsigned last_answer;
    int              answers;

    where = $sformatf("set %0d, miss %h of RN-F %0d", set, miss, reader);
    found = 0;
    foreach (logged_mem_reads[k]) begin
      if (logged_mem_reads[k].line == miss) begin
        read = logged_mem_reads[k];
        found++;
      end
    end
    if (found != 1) begin
      tb_error($sformatf("%s: %0d ReadNoSnp seen on MEM TXREQ", where, found));
      return;
    end

    first_answer = '1;
    last_answer  = 0;
    answers      = 0;
    foreach (logged_snoops[s]) begin
      bit in_set;
      in_set = 0;
      for (int w = 0; w < cfg.sf_ways; w++)
        if (logged_snoops[s].line == env.set_line(set, 1 + w)) in_set = 1;
      if (!in_set) continue;
      foreach (logged_snoop_answers[a]) begin
        if (logged_snoop_answers[a].txn_id != logged_snoops[s].txn_id ||
            logged_snoop_answers[a].node != logged_snoops[s].node)
          continue;
        answers++;
        if (logged_snoop_answers[a].at < first_answer) first_answer = logged_snoop_answers[a].at;
        if (logged_snoop_answers[a].at > last_answer) last_answer = logged_snoop_answers[a].at;
      end
    end
    if (answers == 0) begin
      tb_error($sformatf("%s: no answer to a SnpCleanInvalid of the set", where));
      return;
    end

    if (early && (read.node != cfg.home_id || read.at >= first_answer))
      tb_error($sformatf("%s: ReadNoSnp with ReturnNID %0d %0d cycles after the first victim answer, expected a home-bound read before it",
                         where, read.node, longint'(read.at) - longint'(first_answer)));
    if (!early && (read.node != reader || read.at <= last_answer))
      tb_error($sformatf("%s: ReadNoSnp with ReturnNID %0d %0d cycles after the last victim answer, expected a DMT read after it",
                         where, read.node, longint'(read.at) - longint'(last_answer)));
    if (!agent(reader).last_done.exists(miss) || done_at(reader, miss) == 0)
      tb_error($sformatf("%s: read not done", where));
    tb_info($sformatf("%s: %s ReadNoSnp %0d cycles %s the last victim answer", where,
                      (read.node == cfg.home_id) ? "home-bound" : "DMT",
                      (read.at > last_answer) ? read.at - last_answer : last_answer - read.at,
                      (read.at > last_answer) ? "after" : "before"));
  endfunction

  // A miss over an owner victim whose early home-bound read fails with DERR,
  // then one with NDERR. The CompData from the home carries the error, and
  // DERR data is poisoned.
  task automatic run_victim_mem_err();
    logic [REQ_OPCODE_W-1:0] opcodes[2];
    opcodes = '{REQ_READ_CLEAN, REQ_READ_UNIQUE};
    for (int pass = 0; pass < 2; pass++) begin
      logic [RESP_ERR_W-1:0] injected;
      line_t                 miss;
      bh_tb_txn              txn;
      int                    home_reads;
      injected = (pass == 0) ? RESP_ERR_DERR : RESP_ERR_NDERR;
      fill_victim_set(1 + pass, 1);
      miss = env.set_line(1 + pass, 1 + cfg.sf_ways);

      cfg.mem_derr_pct  = (pass == 0) ? 100 : 0;
      cfg.mem_nderr_pct = (pass == 0) ? 0 : 100;
      clear_flit_log();
      flit_log_on = 1;
      agent(VICTIM_READER).request(opcodes[pass], miss);
      wait_quiet("miss with a failing early read");
      flit_log_on       = 0;
      cfg.mem_derr_pct  = 0;
      cfg.mem_nderr_pct = 0;

      home_reads = 0;
      foreach (logged_mem_reads[k])
        if (logged_mem_reads[k].line == miss && logged_mem_reads[k].node == cfg.home_id)
          home_reads++;
      if (home_reads != 1 || logged_snoops.size() == 0)
        tb_error($sformatf("%h: %0d home-bound ReadNoSnp and %0d SnpCleanInvalid, expected an early read beside a back-invalidation",
                           miss, home_reads, logged_snoops.size()));
      if (!agent(VICTIM_READER).last_done.exists(miss)) begin
        tb_error($sformatf("%h: read not done", miss));
        continue;
      end
      txn = agent(VICTIM_READER).last_done[miss];
      if (txn.resp_err != injected || txn.data_src != cfg.home_id)
        tb_error($sformatf("%s: RespErr %0d from node %0d, expected %0d from the home",
                           txn.describe(), txn.resp_err, txn.data_src, injected));
      if (injected == RESP_ERR_DERR && txn.poison == '0)
        tb_error($sformatf("%s: DERR data without Poison", txn.describe()));
      void'(agent(VICTIM_READER).try_drop(miss));
    end
  endtask

  // ===========================================================================
  // Directed tests on one filter set
  // ===========================================================================
  // Fill `count` ways of a set in order, so the first line filled is the LRU way
  task automatic fill_set(int set, int first_tag, int holder_base, int count);
    for (int k = 0; k < count; k++) begin
      agent(holder_base + (k % 3)).request(REQ_READ_SHARED, env.set_line(set, first_tag + k));
      wait_quiet("set fill");
    end
  endtask

  // A miss in a full set must start a back-invalidation. Without one the set
  // was not full and the test did not reach its case
  function void expect_back_invalidation(int unsigned bi_before, string what);
    if (env.sb.bi_snoops == bi_before)
      tb_error($sformatf("%s: no back-invalidation seen, so the set was not full", what));
  endfunction

  // Two lookups of one set in consecutive cycles: hit after victim, miss after miss
  task automatic run_same_set_b2b();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      int          set;
      int unsigned bi_before;
      line_t       victim;
      longint unsigned at;
      set    = 1 + r;
      victim = env.set_line(set, 1 + (r % 4));
      fill_set(set, 1, 5, cfg.sf_ways);

      // Hit after victim
      bi_before = env.sb.bi_snoops;
      at     = cycle + 2;
      env.schedule(at, 1, REQ_READ_SHARED, env.set_line(set, 40));
      env.schedule(at + 1, 2, REQ_READ_SHARED, victim);
      wait_quiet("hit after victim");
      expect_back_invalidation(bi_before, "hit after victim");
      agent(3).request(REQ_READ_UNIQUE, victim);
      wait_quiet("unique after victim");

      // Miss after miss
      bi_before = env.sb.bi_snoops;
      at     = cycle + 2;
      env.schedule(at, 1, REQ_READ_SHARED, env.set_line(set, 41));
      env.schedule(at + 1, 2, REQ_READ_SHARED, env.set_line(set, 42));
      wait_quiet("miss after miss");
      expect_back_invalidation(bi_before, "miss after miss");
      agent(3).request(REQ_READ_UNIQUE, env.set_line(set, 41));
      agent(4).request(REQ_READ_UNIQUE, env.set_line(set, 42));
      wait_quiet("unique after misses");
    end
  endtask

  // A back-invalidation of Y crossing a WriteBackFull of Y from its SD owner
  task automatic run_bi_cross_wb();
    int iterations;
    int unsigned crossings_before;
    if (!$value$plusargs("ROUNDS=%d", iterations)) iterations = 16;
    crossings_before = agent(1).crossing_count;
    for (int it = 0; it < iterations; it++) begin
      int              set;
      int              offset;
      int              wb_delay;
      int              miss_delay;
      int unsigned     bi_before;
      line_t           y;
      longint unsigned at;
      set = 20 + it;
      y   = env.set_line(set, 1);

      // RN-F 1 ends in SD on Y, RN-F 2 in SC
      agent(1).request(REQ_READ_UNIQUE, y);
      wait_quiet("owner read");
      void'(agent(1).try_store(y, 1));
      agent(2).request(REQ_READ_SHARED, y);
      wait_quiet("sharer read");
      fill_set(set, 2, 5, cfg.sf_ways - 1);

      // Sweep the WriteBack from six cycles after the miss to nine bi_before it
      bi_before = env.sb.bi_snoops;
      offset     = it - 6;
      wb_delay   = (offset > 0) ? offset : 0;
      miss_delay = (offset < 0) ? -offset : 0;
      at         = cycle + 12;
      if (it % 2 == 1) env.schedule(at - 2, 4, REQ_READ_SHARED, y);
      env.schedule(at + longint'(wb_delay), 1, REQ_WRITE_BACK_FULL, y);
      env.schedule(at + longint'(miss_delay), 3, REQ_READ_SHARED, env.set_line(set, 40));
      wait_quiet("back-invalidation against WriteBack");
      expect_back_invalidation(bi_before, "crossing");
      if (agent(1).state_of(y) != CS_I)
        tb_error($sformatf("RN-F 1 still holds %h in %s", y, state_name(agent(1).state_of(y))));
    end
    tb_info($sformatf("%0d snoops met a CopyBack in flight",
                      agent(1).crossing_count - crossings_before));
    if (agent(1).crossing_count == crossings_before)
      tb_error("no snoop met the WriteBack in flight");
  endtask

  // A back-invalidation taking a line while a read on it has just been woken
  task automatic run_bi_woken_read();
    int iterations;
    if (!$value$plusargs("ROUNDS=%d", iterations)) iterations = 16;
    for (int it = 0; it < iterations; it++) begin
      int              set;
      int unsigned     bi_before;
      line_t           a;
      longint unsigned at;
      set = 40 + (it % 20);
      a   = env.set_line(set, 1 + 20 * (it / 20));
      fill_set(set, 1 + 20 * (it / 20), 5, cfg.sf_ways);

      bi_before = env.sb.bi_snoops;
      at     = cycle + 2;
      env.schedule(at, 1, REQ_READ_UNIQUE, a);
      env.schedule(at + 1, 2, REQ_READ_UNIQUE, a);
      env.schedule(at + it, 3, REQ_READ_SHARED, env.set_line(set, 50 + (it / 20)));
      wait_quiet("woken read");
      expect_back_invalidation(bi_before, "woken read");
    end
  endtask

  // Two RN-Fs alternate ReadUnique on A and three churn B lines while a
  // fourth misses in the same full set. Each miss must finish within the bound.
  task automatic run_hot_set();
    int          set;
    int          misses;
    int unsigned worst;
    line_t       hot[int];
    set = 60;
    if (!$value$plusargs("ROUNDS=%d", misses)) misses = 8;
    fill_set(set, 1, 5, cfg.sf_ways);
    hot[1] = env.set_line(set, 1);
    hot[2] = env.set_line(set, 1);
    hot[4] = env.set_line(set, 2);
    hot[5] = env.set_line(set, 3);
    hot[6] = env.set_line(set, 4);
    worst  = 0;

    for (int m = 0; m < misses; m++) begin
      line_t           target;
      longint unsigned start;
      bh_tb_rnf_agent  reader;
      reader = agent(3);
      target = env.set_line(set, 30 + m);
      start  = 0;
      while (1) begin
        cycles(1);
        foreach (hot[node]) hammer(agent(node), hot[node]);
        if (start == 0 && cycle > 64) begin
          start = cycle;
          reader.request(REQ_READ_SHARED, target);
        end
        if (start != 0 && reader.done_cycle.exists(target) && reader.done_cycle[target] >= start)
          break;
        if (start != 0 && cycle - start > longint'(cfg.hot_bound) * 2) break;
      end
      if (!reader.done_cycle.exists(target)) begin
        tb_error($sformatf("hot set miss %h did not complete", target));
      end else begin
        int unsigned took;
        took = int'(reader.done_cycle[target] - start);
        if (took > worst) worst = took;
        if (took > cfg.hot_bound)
          tb_error($sformatf("hot set miss %h took %0d cycles, bound %0d", target, took,
                             cfg.hot_bound));
      end
    end
    $display("HOT_SET_MAX %0d", worst);
    wait_quiet("hot set drain");
  endtask

  // One step of churn on a line: read it unique, dirty it, write it back
  function void hammer(bh_tb_rnf_agent node, line_t line);
    if (node.busy(line) || node.directed_op.size() > 0 || node.outstanding() > 0) return;
    case (node.state_of(line))
      CS_I:         node.request(REQ_READ_UNIQUE, line);
      CS_UC:        void'(node.try_store(line, 1));
      CS_UD, CS_SD: node.request(REQ_WRITE_BACK_FULL, line);
      default:      void'(node.try_drop(line));
    endcase
  endfunction

  // ===========================================================================
  // Retry grant bound at the saturation load
  // ===========================================================================
  // RN-F 0 keeps QoS 0. The others draw QoS from 0 to 15, or all use 15 in
  // the storm, so the lowest QoS must win its credits through aging.
  task automatic run_retry_bound(bit storm);
    int              requests;
    int              worst;
    int unsigned     grants_before;
    int unsigned     completed_before;
    int unsigned     completed_after;
    longint unsigned start;
    longint unsigned elapsed;
    if (!$value$plusargs("ROUNDS=%d", requests)) requests = 200;

    cfg.saturation      = 1;
    cfg.store_pct       = 0;
    cfg.drop_pct        = 0;
    cfg.read_no_snp_pct = 0;
    cfg.issue_pct       = 100;
    cfg.pcrd_return_pct = 0;
    foreach (retry_worst[q]) begin
      retry_worst[q]   = 0;
      retry_samples[q] = 0;
    end
    foreach (env.rnf[k]) begin
      env.rnf[k].quota     = requests;
      env.rnf[k].qos_fixed = (k == 0) ? 0 : (storm ? 15 : -1);
    end

    grants_before    = grant_count;
    completed_before = 0;
    foreach (env.rnf[k]) completed_before += env.rnf[k].completed;
    start = cycle;
    run_random();
    elapsed         = cycle - start;
    completed_after = 0;
    foreach (env.rnf[k]) completed_after += env.rnf[k].completed;

    worst = 0;
    for (int q = 0; q < 16; q++) begin
      if (retry_samples[q] == 0) continue;
      $display("RETRY_WORST_QOS%0d %0d", q, retry_worst[q]);
      if (retry_worst[q] > worst) worst = retry_worst[q];
      if (retry_worst[q] > GRANT_BOUND)
        tb_error($sformatf("QoS %0d waited %0d cycles from RetryAck to PCrdGrant, bound %0d", q,
                           retry_worst[q], GRANT_BOUND));
    end
    $display("RETRY_GRANT_RATE %0d grants in %0d cycles (%0d.%03d per cycle)",
             grant_count - grants_before, elapsed,
             (grant_count - grants_before) / elapsed,
             ((grant_count - grants_before) * 1000 / elapsed) % 1000);
    $display("RETRY_COMPLETION_RATE %0d requests in %0d cycles", completed_after -
             completed_before, elapsed);
    $display("RETRY_WORST %0d", worst);

    if (grant_count == grants_before) tb_error("no request was retried, so the load did not saturate");
    if (storm && retry_samples[0] == 0) tb_error("the QoS 0 requester was never retried");
  endtask

  // ===========================================================================
  // AllowRetry 0 with no grant on record: one Comp with NDERR, logged, and
  // traffic goes on
  // ===========================================================================
  task automatic run_no_grant_resend();
    int                      nodes[3];
    logic [REQ_OPCODE_W-1:0] opcodes[3];
    nodes   = '{1, 2, cfg.use_io ? cfg.io_id : 3};
    opcodes = '{REQ_READ_SHARED, REQ_WRITE_UNIQUE_FULL, REQ_READ_ONCE};

    foreach (nodes[k]) begin
      line_t          line;
      bh_tb_rnf_agent requester;
      longint         dat_before;
      line       = line_t'('h5_0000 + k);
      requester  = agent(nodes[k]);
      dat_before = env.link.rxdat.sent;
      requester.request(opcodes[k], line, OPT_NO_GRANT);
      wait_quiet("request without a grant");
      if (!requester.last_done.exists(line) || !requester.last_done[line].expect_bad)
        tb_error($sformatf("node %0d %s without a grant did not complete", nodes[k],
                           opcode_name(opcodes[k])));
      if (env.link.rxdat.sent != dat_before)
        tb_error($sformatf("node %0d: write data sent for a request answered NDERR", nodes[k]));
      expect_logged(ERR_NO_GRANT, nodes[k], {line, 6'b0}, opcode_name(opcodes[k]));
    end

    // The same lines in normal use afterwards
    foreach (nodes[k]) begin
      line_t line;
      line = line_t'('h5_0000 + k);
      agent(1).request(REQ_READ_UNIQUE, line);
      agent(2).request(REQ_READ_SHARED, line);
    end
    wait_quiet("requests after the bad ones");
    run_random();
  endtask

  // ===========================================================================
  // Reset between the SN-F's DBIDResp and the write data. The memory TXDAT
  // channel gets no credit, so the write data cannot leave the slice.
  // ===========================================================================
  task automatic run_reset_snf_write();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 3;
    for (int r = 0; r < rounds; r++) begin
      line_t           line;
      int              waited;
      int              done_before;
      longint unsigned back;
      line = line_t'('h6_0000 + r);

      agent(1).request(REQ_READ_UNIQUE, line);
      wait_quiet("owner read");
      if (!agent(1).try_store(line, r % 2 == 0)) tb_error($sformatf("no store into %h", line));
      agent(1).request(REQ_WRITE_BACK_FULL, line);

      // DBIDResp delivered, data held
      waited = 0;
      while (!(env.snf.writes_waiting_data() > 0 && env.snf.rsp_due.size() == 0 &&
               env.snf.rxrsp.idle()) && waited < 2000) begin
        cycles(1);
        waited++;
      end
      if (waited == 2000) begin
        tb_error($sformatf("round %0d: the memory write never got its DBIDResp", r));
        return;
      end
      cycles(10);
      if (env.snf.writes_waiting_data() == 0)
        tb_error($sformatf("round %0d: write data reached the SN-F without a credit", r));

      done_before   = resets_done;
      reset_request = 1;
      while (resets_done == done_before) cycles(1);
      back = cycle;

      // A read of the same line completes from memory
      agent(2).request(REQ_READ_SHARED, line);
      wait_quiet("read after the reset");
      if (!agent(2).last_done.exists(line) || agent(2).last_done[line].done_at < back)
        tb_error($sformatf("round %0d: read of %h after the reset did not complete", r, line));
    end

    // Write data flows once the channel has credits again
    env.snf.txdat.withhold = 0;
    agent(3).request(REQ_READ_UNIQUE, line_t'('h6_1000));
    wait_quiet("owner read");
    void'(agent(3).try_store(line_t'('h6_1000), 1));
    agent(3).request(REQ_WRITE_BACK_FULL, line_t'('h6_1000));
    agent(4).request(REQ_READ_SHARED, line_t'('h6_1000));
    wait_quiet("write after the reset");
  endtask

  // ===========================================================================
  // Review R4: exclusive ReadShared with two SC sharers, granted SC with EXOK
  // by DMT
  // ===========================================================================
  task automatic run_excl_shared_dmt();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
    for (int r = 0; r < rounds; r++) begin
      line_t                   line;
      logic [REQ_OPCODE_W-1:0] opcode;
      bh_tb_txn                txn;
      bit                      found;
      line   = line_t'('h7_0000 + r);
      opcode = (r % 2 == 0) ? REQ_READ_SHARED : REQ_READ_CLEAN;

      agent(2).request(REQ_READ_SHARED, line);
      wait_quiet("first sharer");
      agent(3).request(REQ_READ_SHARED, line);
      wait_quiet("second sharer");
      if (agent(2).state_of(line) != CS_SC || agent(3).state_of(line) != CS_SC)
        tb_error($sformatf("%h: sharers hold %s and %s, expected SC", line,
                           state_name(agent(2).state_of(line)), state_name(agent(3).state_of(line))));

      env.snf.read_log.delete();
      agent(1).request(opcode, line, OPT_EXCL);
      wait_quiet("exclusive read");
      txn = agent(1).last_done[line];
      if (txn.resp != RESP_SC || txn.resp_err != RESP_ERR_EXOK || txn.data_src != cfg.snf_id)
        tb_error($sformatf("%s: Resp %0d RespErr %0d from node %0d, expected SC EXOK from the SN-F",
                           txn.describe(), txn.resp, txn.resp_err, txn.data_src));
      found = 0;
      foreach (env.snf.read_log[k]) begin
        req_flit_t read;
        read = env.snf.read_log[k];
        if (int'(read.return_nid) != 1 || int'(read.return_txn_id) != txn.txn_id) continue;
        found = 1;
        if (read.dmt_resp != RESP_SC || read.dmt_resp_err != RESP_ERR_EXOK)
          tb_error($sformatf("%s: ReadNoSnp DMTResp %0d DMTRespErr %0d, expected SC EXOK",
                             txn.describe(), read.dmt_resp, read.dmt_resp_err));
      end
      if (!found) tb_error($sformatf("%s: no DMT ReadNoSnp seen", txn.describe()));
      if (agent(2).state_of(line) != CS_SC || agent(3).state_of(line) != CS_SC)
        tb_error($sformatf("%h: a sharer lost its copy", line));
    end
  endtask

  // ===========================================================================
  // Exclusives
  // ===========================================================================
  // Exclusive CleanUnique from the current state. pass: 1 expects Comp_UC
  // with EXOK, 0 expects Comp SC with OK and no state change.
  task automatic excl_clean_unique(int node, line_t line, bit pass, int lpid = 0);
    cache_state_e start_state;
    bh_tb_txn     txn;
    start_state = agent(node).state_of(line);
    agent(node).request(REQ_CLEAN_UNIQUE, line, OPT_EXCL | (lpid * OPT_LPID1));
    wait_quiet("exclusive CleanUnique");
    txn = agent(node).last_done[line];
    if (pass && (txn.comp_resp != RESP_UC || txn.resp_err != RESP_ERR_EXOK))
      tb_error($sformatf("%s: Resp %0d RespErr %0d, expected a pass (UC, EXOK)", txn.describe(),
                         txn.comp_resp, txn.resp_err));
    if (!pass && (txn.comp_resp != RESP_SC || txn.resp_err != RESP_ERR_OK))
      tb_error($sformatf("%s: Resp %0d RespErr %0d, expected a failure (SC, OK)", txn.describe(),
                         txn.comp_resp, txn.resp_err));
    if (!pass && agent(node).state_of(line) != start_state)
      tb_error($sformatf("%s: failed CleanUnique moved the line from %s to %s", txn.describe(),
                         state_name(start_state), state_name(agent(node).state_of(line))));
  endtask

  // A load that hit in SC set no monitor: the first exclusive CleanUnique
  // fails and sets it, the second passes
  task automatic run_excl_hit_sc();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
    for (int r = 0; r < rounds; r++) begin
      line_t       line;
      int unsigned snoops_before;
      int          lpid;
      line = line_t'('h8_0000 + r);
      lpid = r % 2;

      // Round parity picks SC or SD for RN-F 1, beside RN-F 2 in SC
      if (r < 2) begin
        agent(2).request(REQ_READ_SHARED, line);
        wait_quiet("sharer");
        agent(1).request(REQ_READ_SHARED, line);
        wait_quiet("load");
      end else begin
        agent(1).request(REQ_READ_UNIQUE, line);
        wait_quiet("owner");
        void'(agent(1).try_store(line, 0));
        agent(2).request(REQ_READ_SHARED, line);
        wait_quiet("sharer");
      end
      if (!(agent(1).state_of(line) inside {CS_SC, CS_SD}))
        tb_error($sformatf("%h: RN-F 1 holds %s", line, state_name(agent(1).state_of(line))));

      snoops_before = agent(2).snoop_count;
      excl_clean_unique(1, line, 0, lpid);
      if (agent(2).snoop_count != snoops_before)
        tb_error($sformatf("%h: failed exclusive CleanUnique snooped RN-F 2", line));
      excl_clean_unique(1, line, 1, lpid);
      if (agent(2).state_of(line) != CS_I)
        tb_error($sformatf("%h: RN-F 2 kept %s after a passing CleanUnique", line,
                           state_name(agent(2).state_of(line))));
      void'(agent(1).try_store(line, 0));
      agent(3).request(REQ_READ_SHARED, line);
      wait_quiet("reader");
    end
  endtask

  // An exclusive store after another processor's write fails and changes no
  // state
  task automatic run_excl_store_after_write();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
    for (int r = 0; r < rounds; r++) begin
      line_t           race;
      line_t           later;
      longint unsigned at;
      int              winner;
      int              loser;
      bh_tb_txn        first;
      bh_tb_txn        second;
      int unsigned     snoops_before;
      race  = line_t'('h9_0000 + r);
      later = line_t'('h9_1000 + r);

      // Two exclusive sequences race: the CleanUnique serialized second fails
      agent(2).request(REQ_READ_SHARED, race, OPT_EXCL);
      wait_quiet("exclusive load");
      agent(1).request(REQ_READ_SHARED, race, OPT_EXCL);
      wait_quiet("exclusive load");
      at = cycle + 2;
      env.schedule(at, 2, REQ_CLEAN_UNIQUE, race, OPT_EXCL);
      env.schedule(at + 1, 1, REQ_CLEAN_UNIQUE, race, OPT_EXCL);
      wait_quiet("racing CleanUniques");
      first  = agent(2).last_done[race];
      second = agent(1).last_done[race];
      if (first.comp_resp == RESP_UC && second.comp_resp == RESP_SC) begin
        winner = 2;
        loser  = 1;
      end else if (first.comp_resp == RESP_SC && second.comp_resp == RESP_UC) begin
        winner = 1;
        loser  = 2;
      end else begin
        tb_error($sformatf("%h: racing exclusive CleanUniques answered %0d/%0d and %0d/%0d", race,
                           first.comp_resp, first.resp_err, second.comp_resp, second.resp_err));
        continue;
      end
      if (agent(loser).last_done[race].resp_err != RESP_ERR_OK ||
          agent(winner).last_done[race].resp_err != RESP_ERR_EXOK)
        tb_error($sformatf("%h: RespErr %0d for the winner, %0d for the loser", race,
                           agent(winner).last_done[race].resp_err,
                           agent(loser).last_done[race].resp_err));
      if (agent(loser).state_of(race) != CS_I || !is_unique(agent(winner).state_of(race)))
        tb_error($sformatf("%h: winner in %s, loser in %s", race,
                           state_name(agent(winner).state_of(race)),
                           state_name(agent(loser).state_of(race))));
      void'(agent(winner).try_store(race, 0));
      agent(3).request(REQ_READ_SHARED, race);
      wait_quiet("reader after the race");

      // A write by RN-F 3 clears the monitor set by RN-F 1's exclusive load
      agent(1).request(REQ_READ_SHARED, later, OPT_EXCL);
      wait_quiet("exclusive load");
      agent(3).request(REQ_WRITE_UNIQUE_PTL, later);
      wait_quiet("intervening write");
      agent(1).request(REQ_READ_SHARED, later);
      agent(2).request(REQ_READ_SHARED, later);
      wait_quiet("plain loads");
      snoops_before = agent(2).snoop_count;
      excl_clean_unique(1, later, 0);
      if (agent(2).snoop_count != snoops_before || agent(2).state_of(later) != CS_SC)
        tb_error($sformatf("%h: failed exclusive CleanUnique changed RN-F 2", later));
    end
  endtask

  // ===========================================================================
  // DCT corner cases
  // ===========================================================================
  // SnpUniqueFwd to an owner that went UC to UD silently: the requester gets
  // UD_PD and a later read sees the store
  task automatic run_dct_dirty_forward();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      line_t    line;
      bh_tb_txn txn;
      line = line_t'('hA_0000 + r);
      agent(1).request(REQ_READ_UNIQUE, line);
      wait_quiet("owner read");
      if (agent(1).state_of(line) != CS_UC)
        tb_error($sformatf("%h: owner holds %s, expected UC", line,
                           state_name(agent(1).state_of(line))));
      void'(agent(1).try_store(line, r % 2 == 0));

      agent(2).request(REQ_READ_UNIQUE, line);
      wait_quiet("forwarded ReadUnique");
      txn = agent(2).last_done[line];
      if (txn.resp != RESP_UD_PD || txn.data_src != 1 || agent(2).state_of(line) != CS_UD)
        tb_error($sformatf("%s: Resp %0d from node %0d, state %s, expected UD_PD from RN-F 1",
                           txn.describe(), txn.resp, txn.data_src,
                           state_name(agent(2).state_of(line))));
      if (agent(1).state_of(line) != CS_I)
        tb_error($sformatf("%h: forwarder kept %s", line, state_name(agent(1).state_of(line))));

      agent(3).request(REQ_READ_SHARED, line);
      wait_quiet("reader");
    end
  endtask

  // The forwarder holds its SnpRespFwded, so the CompAck reaches the home first
  task automatic run_dct_compack_early();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    agent(1).fwded_delay = 48;
    for (int r = 0; r < rounds; r++) begin
      line_t                   line;
      logic [REQ_OPCODE_W-1:0] opcode;
      line   = line_t'('hB_0000 + r);
      opcode = (r % 2 == 0) ? REQ_READ_SHARED : REQ_READ_UNIQUE;
      agent(1).request(REQ_READ_UNIQUE, line);
      wait_quiet("owner read");
      if (r % 4 >= 2) void'(agent(1).try_store(line, 1));

      agent(2).request(opcode, line);
      env.schedule(cycle + 4, 3, REQ_READ_SHARED, line);
      wait_quiet("forwarded read");
      if (agent(2).last_done[line].data_src != 1)
        tb_error($sformatf("%s: data from node %0d, expected a forward from RN-F 1",
                           agent(2).last_done[line].describe(), agent(2).last_done[line].data_src));
      else if (agent(2).comp_ack_at >= agent(1).fwded_sent_at)
        tb_error($sformatf("%h: CompAck at %0d did not lead SnpRespFwded at %0d", line,
                           agent(2).comp_ack_at, agent(1).fwded_sent_at));
    end
    agent(1).fwded_delay = 0;
  endtask

  // CleanShared snoops an owner in SD, which answers SC_PD. The owner is
  // cleared, so a later ReadClean goes to memory. Every other round the SC
  // sharer evicts first and leaves the owner as the only holder.
  task automatic run_clean_shared_sd();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      line_t    line;
      bh_tb_txn txn;
      line = line_t'('hD_0000 + r);
      agent(1).request(REQ_READ_UNIQUE, line);
      wait_quiet("owner read");
      void'(agent(1).try_store(line, r % 4 < 2));
      agent(2).request(REQ_READ_CLEAN, line);
      wait_quiet("forwarded ReadClean");
      if (agent(1).state_of(line) != CS_SD)
        tb_error($sformatf("%h: owner holds %s, expected SD", line,
                           state_name(agent(1).state_of(line))));
      if (r % 2 == 0) begin
        agent(2).request(REQ_EVICT, line);
        wait_quiet("sharer Evict");
      end

      agent(3).request(REQ_CLEAN_SHARED, line);
      wait_quiet("CleanShared");
      if (agent(1).state_of(line) != CS_SC)
        tb_error($sformatf("%h: CleanShared left the owner in %s, expected SC", line,
                           state_name(agent(1).state_of(line))));

      agent(4).request(REQ_READ_CLEAN, line);
      wait_quiet("reader");
      txn = agent(4).last_done[line];
      if (txn.data_src == 1)
        tb_error($sformatf("%s: data forwarded by RN-F 1, which holds SC and owns nothing",
                           txn.describe()));
    end
  endtask

  // MakeUnique while a peer holds UD, alone or crossing the peer's WriteBack
  task automatic run_makeunique_peer_ud();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      line_t           line;
      longint unsigned at;
      line = line_t'('hC_0000 + r);
      agent(1).request(REQ_READ_UNIQUE, line);
      wait_quiet("owner read");
      void'(agent(1).try_store(line, r % 3 == 0));
      if (agent(1).state_of(line) != CS_UD)
        tb_error($sformatf("%h: peer holds %s, expected UD", line,
                           state_name(agent(1).state_of(line))));

      at = cycle + 4;
      env.schedule(at, 2, REQ_MAKE_UNIQUE, line);
      if (r % 2 == 1) env.schedule(at + longint'(r / 2) - 1, 1, REQ_WRITE_BACK_FULL, line);
      wait_quiet("MakeUnique");
      if (agent(2).state_of(line) != CS_UD || agent(1).state_of(line) != CS_I)
        tb_error($sformatf("%h: MakeUnique left RN-F 2 in %s and RN-F 1 in %s", line,
                           state_name(agent(2).state_of(line)),
                           state_name(agent(1).state_of(line))));
      agent(3).request(REQ_READ_SHARED, line);
      wait_quiet("reader");
    end
  endtask

  // ===========================================================================
  // Memory errors on DMT reads: the SN-F replaces the RespErr, and the
  // requester sees the error, never EXOK
  // ===========================================================================
  task automatic run_dmt_mem_error();
    logic [REQ_OPCODE_W-1:0] opcodes[5];
    int                      options[5];
    opcodes = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_ONCE};
    options = '{OPT_EXCL, OPT_EXCL | OPT_LPID1, 0, 0, 0};
    for (int pass = 0; pass < 2; pass++) begin
      logic [RESP_ERR_W-1:0] injected;
      injected          = (pass == 0) ? RESP_ERR_DERR : RESP_ERR_NDERR;
      cfg.mem_derr_pct  = (pass == 0) ? 100 : 0;
      cfg.mem_nderr_pct = (pass == 0) ? 0 : 100;
      foreach (opcodes[k]) begin
        line_t    line;
        bh_tb_txn txn;
        bit       found;
        line = line_t'('hD_0000 + pass * 16 + k);
        env.snf.read_log.delete();
        agent(1).request(opcodes[k], line, options[k]);
        wait_quiet("read with a memory error");
        txn = agent(1).last_done[line];
        if (txn.resp_err != injected || txn.data_src != cfg.snf_id)
          tb_error($sformatf("%s: RespErr %0d from node %0d, expected %0d from the SN-F",
                             txn.describe(), txn.resp_err, txn.data_src, injected));
        if (injected == RESP_ERR_DERR && txn.poison == '0)
          tb_error($sformatf("%s: DERR data without Poison", txn.describe()));
        found = 0;
        foreach (env.snf.read_log[n]) begin
          req_flit_t read;
          read = env.snf.read_log[n];
          if (int'(read.return_nid) != 1 || int'(read.return_txn_id) != txn.txn_id) continue;
          found = 1;
          if (read.dmt_resp_err != (((options[k] & OPT_EXCL) != 0) ? RESP_ERR_EXOK : RESP_ERR_OK))
            tb_error($sformatf("%s: DMTRespErr %0d", txn.describe(), read.dmt_resp_err));
        end
        if (!found) tb_error($sformatf("%s: no DMT ReadNoSnp seen", txn.describe()));
      end
    end
    cfg.mem_derr_pct  = 0;
    cfg.mem_nderr_pct = 0;

    // Good reads of the same lines afterwards, once RN-F 1 has dropped its
    // poisoned copies
    for (int k = 0; k < 5; k++) begin
      void'(agent(1).try_drop(line_t'('hD_0000 + k)));
      agent(2).request(REQ_READ_SHARED, line_t'('hD_0000 + k));
    end
    wait_quiet("reads after the errors");
  endtask

  // ===========================================================================
  // Model-checker counterexamples
  // ===========================================================================
  // Every request issued and answered, while CompAcks may still be held
  task automatic wait_answered(string what, int limit = 20000);
    int waited;
    waited = 0;
    while (1) begin
      bit busy;
      busy = env.planned_cycle.size() > 0;
      foreach (env.requesters[k])
        if (env.requesters[k].outstanding() > 0 || env.requesters[k].directed_op.size() > 0)
          busy = 1;
      if (!busy) return;
      cycles(1);
      waited++;
      if (waited == limit) begin
        tb_error($sformatf("%s: requests still open after %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // Pin `count` ways of a set with ReadShareds whose CompAcks are held until
  // `release_at`, spread over RN-Fs 3 to 7
  task automatic pin_ways(int set, int first_tag, int count, longint unsigned release_at);
    for (int k = 0; k < count; k++) begin
      line_t line;
      int    node;
      line = env.set_line(set, first_tag + k);
      node = 3 + (k % 5);
      hold_comp_ack(node, line, release_at);
      agent(node).request(REQ_READ_SHARED, line);
    end
    wait_answered("pinning reads");
  endtask

  function void hold_comp_ack(int node, line_t line, longint unsigned release_at);
    bh_tb_rnf_agent holder;
    holder = agent(node);
    holder.comp_ack_release[line] = release_at;
  endfunction

  function void delay_comp_ack(int node, line_t line, int delay);
    bh_tb_rnf_agent holder;
    holder = agent(node);
    holder.comp_ack_delay[line] = delay;
  endfunction

  // Cycle at which a line's last request completed at the requester, or 0
  function longint unsigned done_at(int node, line_t line);
    return agent(node).done_cycle.exists(line) ? agent(node).done_cycle[line] : 0;
  endfunction

  // Wait for a read to complete, but no later than `deadline`
  task automatic wait_done(int node, line_t line, longint unsigned after,
                           longint unsigned deadline, string what);
    while (done_at(node, line) <= after && cycle < deadline) cycles(1);
    if (done_at(node, line) <= after)
      tb_error($sformatf("%s: %h from RN-F %0d not done by cycle %0d", what, line, node,
                         deadline));
  endtask

  // MakeUnique, then WriteBackFull from the same RN-F while its CompAck is held
  task automatic run_model_compack_new_request();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      line_t       x;
      bh_tb_txn    back;
      bh_tb_txn    reader;
      int unsigned snoops_before;
      int          writes;
      x = line_t'('hE_0000 + r);
      env.snf.write_log.delete();

      delay_comp_ack(2, x, 6 + r);
      agent(2).request(REQ_MAKE_UNIQUE, x);
      agent(2).request(REQ_WRITE_BACK_FULL, x);
      wait_quiet("MakeUnique and WriteBackFull");
      back = agent(2).last_done[x];
      if (back.opcode != REQ_WRITE_BACK_FULL) begin
        tb_error($sformatf("%h: last request of RN-F 2 is %s", x, back.describe()));
        continue;
      end
      if (back.issue_cycle >= agent(2).comp_ack_at)
        tb_error($sformatf("%s: sent at %0d, not ahead of the CompAck at %0d", back.describe(),
                           back.issue_cycle, agent(2).comp_ack_at));
      if (back.done_at <= agent(2).comp_ack_at)
        tb_error($sformatf("%s: CompDBIDResp at %0d before the CompAck at %0d", back.describe(),
                           back.done_at, agent(2).comp_ack_at));
      if (agent(2).state_of(x) != CS_I)
        tb_error($sformatf("%h: RN-F 2 holds %s", x, state_name(agent(2).state_of(x))));

      // The filter no longer lists RN-F 2, so the read is not snooped
      snoops_before = agent(2).snoop_count;
      agent(0).request(REQ_READ_SHARED, x);
      wait_quiet("read after the WriteBack");
      reader = agent(0).last_done[x];
      if (agent(2).snoop_count != snoops_before)
        tb_error($sformatf("%h: RN-F 2 snooped after its WriteBack", x));
      if (reader.resp != RESP_UC || reader.data_src != cfg.snf_id)
        tb_error($sformatf("%s: Resp %0d from node %0d, expected UC from the SN-F",
                           reader.describe(), reader.resp, reader.data_src));

      // The CopyBack landed as one full write before the read
      writes = 0;
      foreach (env.snf.write_log[k]) begin
        if (env.snf.write_log[k].line != x) continue;
        writes++;
        if (env.snf.write_log[k].req.opcode != REQ_WRITE_NO_SNP_FULL)
          tb_error($sformatf("%h: memory write opcode %0h", x, env.snf.write_log[k].req.opcode));
      end
      if (writes != 1) tb_error($sformatf("%h: %0d memory writes, expected one", x, writes));
      if (env.snf.read_mem(x) != env.sb.value(x))
        tb_error($sformatf("%h: memory holds %h\n  expected %h", x, env.snf.read_mem(x),
                           env.sb.value(x)));
    end
  endtask

  // A and B hold both free ways and free in consecutive cycles while C looks
  // the set up. C must not be parked with every way free.
  task automatic run_model_full_set_lost_wakeup();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
    for (int r = 0; r < rounds; r++) begin
      int              set;
      line_t           a;
      line_t           b;
      line_t           c;
      longint unsigned start;
      longint unsigned free_at;
      longint unsigned pins_end;
      set      = r % 16;
      a        = env.set_line(set, 20 + r);
      b        = env.set_line(set, 40 + r);
      c        = env.set_line(set, 60 - r);
      pins_end = cycle + 900;
      pin_ways(set, 1 + r, cfg.sf_ways - 2, pins_end);
      start    = cycle;
      free_at  = start + 300;

      hold_comp_ack(2, a, free_at);
      hold_comp_ack(1, b, free_at + 1);
      env.schedule(start + 100, 2, REQ_READ_SHARED, a);
      env.schedule(start + 101, 1, REQ_READ_SHARED, b);
      env.schedule(free_at - 6 + longint'(r), 0, REQ_READ_SHARED, c);
      wait_done(0, c, start, pins_end - 50, "read into the set as it unpins");
      wait_quiet("lost wakeup round");
    end
  endtask

  // Two lookups fill the last two ways one cycle apart, and a third lookup of
  // the set follows two or three cycles later. It must wait, not victimize.
  task automatic run_model_pin_register_stage();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
    for (int r = 0; r < rounds; r++) begin
      int              set;
      line_t           line0;
      line_t           line1;
      line_t           line2;
      longint unsigned start;
      longint unsigned free_at;
      longint unsigned pins_end;
      int unsigned     bi_before;
      set      = r % 16;
      line0    = env.set_line(set, 20 + r);
      line1    = env.set_line(set, 40 + r);
      line2    = env.set_line(set, 60 - r);
      pins_end = cycle + 900;
      pin_ways(set, 1 + r, cfg.sf_ways - 2, pins_end);
      start    = cycle;
      free_at  = start + 400;

      hold_comp_ack(2, line1, free_at);
      hold_comp_ack(0, line0, free_at);
      env.schedule(start + 100, 2, REQ_READ_SHARED, line1);
      env.schedule(start + 101, 0, REQ_READ_SHARED, line0);
      env.schedule(start + 102 + longint'(r % 3), 1, REQ_READ_SHARED, line2);
      bi_before = env.sb.bi_snoops;
      while (cycle < free_at) cycles(1);
      if (env.sb.bi_snoops != bi_before)
        tb_error($sformatf("set %0d: back-invalidation while every way was pinned", set));
      if (done_at(1, line2) > start)
        tb_error($sformatf("%h: read completed while every way of its set was pinned", line2));
      wait_done(1, line2, start, pins_end - 50, "read after the unpin");
      if (agent(2).state_of(line1) != CS_I && agent(0).state_of(line0) != CS_I)
        tb_error($sformatf("set %0d: no victim among the two freed ways", set));
      wait_quiet("pin register round");
    end
  endtask

  // A read hits a way that was just reserved for a waiting miss
  task automatic run_model_reserved_way_hit();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
    for (int r = 0; r < rounds; r++) begin
      int              set;
      line_t           x;
      line_t           z;
      longint unsigned start;
      longint unsigned ack_at;
      longint unsigned pins_end;
      bh_tb_txn        miss;
      bh_tb_txn        late;
      set      = r % 16;
      x        = env.set_line(set, 40 + r);
      z        = env.set_line(set, 60 - r);
      pins_end = cycle + 900;
      pin_ways(set, 1 + r, cfg.sf_ways - 1, pins_end);
      start    = cycle;
      ack_at   = start + 200;

      hold_comp_ack(1, x, ack_at);
      env.schedule(start + 20, 1, REQ_MAKE_UNIQUE, x);
      env.schedule(start + 100, 0, REQ_READ_SHARED, z);
      env.schedule(ack_at + longint'(r), 2, REQ_READ_SHARED, x);
      wait_done(2, x, start, pins_end - 50, "read of the reserved way's line");
      wait_done(0, z, start, pins_end - 50, "waiting miss");

      if (!agent(0).last_done.exists(z) || !agent(2).last_done.exists(x)) continue;
      miss = agent(0).last_done[z];
      late = agent(2).last_done[x];

      // Z takes the way of x, which is valid, so it may read early through the home
      if (miss.resp != RESP_UC || !(miss.data_src inside {cfg.snf_id, cfg.home_id}))
        tb_error($sformatf("%s: Resp %0d from node %0d, expected UC from the SN-F or the home",
                           miss.describe(), miss.resp, miss.data_src));
      if (late.done_at < miss.done_at)
        tb_error($sformatf("%h: ReadShared from RN-F 2 done at %0d, before the waiting miss at %0d",
                           x, late.done_at, miss.done_at));
      if (agent(1).state_of(x) != CS_I)
        tb_error($sformatf("%h: RN-F 1 kept %s", x, state_name(agent(1).state_of(x))));
      wait_quiet("reserved way round");
    end
  endtask

  // The victim line is read one cycle after the lookup that chose it
  task automatic run_model_victim_line_behind_bi();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 9;
    for (int r = 0; r < rounds; r++) begin
      int              set;
      line_t           y;
      line_t           z;
      int unsigned     bi_before;
      longint unsigned at;
      set = 30 + r;
      y   = env.set_line(set, 1);
      z   = env.set_line(set, 40);

      // Y is the oldest way, held in SC by RN-F 0 and RN-F 3
      agent(0).request(REQ_READ_SHARED, y);
      wait_quiet("first holder");
      agent(3).request(REQ_READ_SHARED, y);
      wait_quiet("second holder");
      if (agent(0).state_of(y) != CS_SC)
        tb_error($sformatf("%h: RN-F 0 holds %s, expected SC", y, state_name(agent(0).state_of(y))));
      fill_set(set, 2, 5, cfg.sf_ways - 1);

      bi_before = env.sb.bi_snoops;
      at        = cycle + 2;
      env.schedule(at, 1, REQ_READ_SHARED, z);
      env.schedule(at + 1 + longint'(r % 3), 2, REQ_READ_SHARED, y);
      wait_quiet("victim line read");
      expect_back_invalidation(bi_before, "victim line read");
      if (agent(0).state_of(y) != CS_I)
        tb_error($sformatf("%h: RN-F 0 kept %s, so Y was not the victim", y,
                           state_name(agent(0).state_of(y))));
      if (!(agent(2).state_of(y) inside {CS_SC, CS_UC}) || agent(1).state_of(z) == CS_I)
        tb_error($sformatf("set %0d: RN-F 2 holds Y in %s, RN-F 1 holds Z in %s", set,
                           state_name(agent(2).state_of(y)), state_name(agent(1).state_of(z))));
    end
  endtask

  // ===========================================================================
  // Wait order on a full set
  // ===========================================================================
  // Round timing in cycles
  localparam int SET_WAIT_SETS     = 16;
  localparam int SET_WAIT_PIN_TIME = 400;
  localparam int SET_WAIT_LEAD     = 200;
  localparam int SET_WAIT_FILLER   = 120;
  localparam int SET_WAIT_SERVE    = 240;

  // Every way of a set pinned and K misses waiting on it, then K ways unpin
  // one at a time, far apart. Unpin k must serve waiter k. From round 4 on
  // the last waiter is sent 0 to 11 cycles after the first CompAck is
  // released, so it races the first waiter for a way that must already be
  // reserved.
  task automatic run_set_wait_order();
    int          rounds;
    int unsigned worst;
    int          inverted;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = SET_WAIT_SETS;
    if (rounds > SET_WAIT_SETS) begin
      tb_error($sformatf("set_wait_order: %0d rounds asked, one mapped set each allows %0d",
                         rounds, SET_WAIT_SETS));
      rounds = SET_WAIT_SETS;
    end
    worst    = 0;
    inverted = 0;

    for (int r = 0; r < rounds; r++) begin
      int              set;
      int              waiters;
      int              spacing;
      int              gap;
      int              late;
      bit              filler;
      line_t           miss[$];
      int              miss_node[$];
      line_t           unpin_line[$];
      int              unpin_node[$];
      longint unsigned send_at[$];
      longint unsigned free_at[$];
      int              dbid[$];
      longint unsigned start;
      longint unsigned last_end;
      longint unsigned pins_end;
      longint unsigned victim_snoop;
      string           served;

      set     = r;
      waiters = 2 + r % 3;
      spacing = 240 + 120 * ((r / 3) % 3);
      gap     = 6 + 10 * (r % 4);
      late    = (r >= 4) ? r - 4 : -1;
      filler  = (r % 2) == 1;
      start   = cycle + SET_WAIT_PIN_TIME;

      // Waiter send times and CompAck releases
      for (int k = 0; k < waiters; k++) begin
        if (k == 0) send_at.push_back(start);
        else send_at.push_back(send_at[k - 1] + ((k == 1 && filler) ? SET_WAIT_FILLER : gap));
      end
      free_at.push_back(send_at[(late >= 0) ? waiters - 2 : waiters - 1] + SET_WAIT_LEAD);
      for (int k = 1; k < waiters; k++) free_at.push_back(free_at[k - 1] + spacing);
      if (late >= 0) send_at[waiters - 1] = free_at[0] + longint'(late);
      last_end = free_at[waiters - 1] + SET_WAIT_SERVE;
      pins_end = last_end + 20;

      // Pin the set: ways held to the end, then the ways that unpin in turn
      pin_ways(set, 1, cfg.sf_ways - waiters, pins_end);
      for (int k = 0; k < waiters; k++) begin
        unpin_line.push_back(env.set_line(set, 30 + k));
        unpin_node.push_back(3 + (r + k) % 5);
        hold_comp_ack(unpin_node[k], unpin_line[k], free_at[k]);
        agent(unpin_node[k]).request(REQ_READ_SHARED, unpin_line[k]);
      end
      wait_answered("reads that unpin in turn");
      if (cycle + 10 > start)
        tb_error($sformatf("set %0d: pinning ended at cycle %0d, too late for the first waiter at %0d",
                           set, cycle, start));

      // Waiters, CompAcks held to the end
      for (int k = 0; k < waiters; k++) begin
        miss.push_back(env.set_line(set, 45 + k));
        miss_node.push_back((r + k) % 3);
        hold_comp_ack(miss_node[k], miss[k], pins_end);
        env.schedule(send_at[k], miss_node[k], REQ_READ_SHARED, miss[k]);
      end

      // A short ReadNoSnp just ahead of the first waiter frees its entry
      // before the second waiter arrives, so the DBIDs need not follow the
      // wait order
      if (filler)
        env.schedule(send_at[0] - 2, 7, REQ_READ_NO_SNP,
                     (line_t'(1) << NC_REGION_BIT) | line_t'(r));
      while (cycle < last_end) cycles(1);

      // Waiter k is served after release k and before release k+1
      served = "";
      for (int k = 0; k < waiters; k++) begin
        longint unsigned done;
        longint unsigned window_end;
        done       = done_at(miss_node[k], miss[k]);
        window_end = (k + 1 < waiters) ? free_at[k + 1] : last_end;
        if (done != 0) dbid.push_back(agent(miss_node[k]).last_done[miss[k]].dbid);
        if (done <= free_at[k] || done > window_end) begin
          tb_error($sformatf("set %0d: waiter %0d of %0d (line %h, RN-F %0d) %s, expected in cycles %0d to %0d",
                             set, k + 1, waiters, miss[k], miss_node[k],
                             (done == 0) ? "not done" : $sformatf("done at cycle %0d", done),
                             free_at[k] + 1, window_end));
          continue;
        end
        if (done - free_at[k] > worst) worst = int'(done - free_at[k]);
        served = {served, $sformatf(" %0d", done - free_at[k])};
        if (agent(unpin_node[k]).state_of(unpin_line[k]) != CS_I)
          tb_error($sformatf("set %0d: RN-F %0d keeps %h in %s, so waiter %0d took another way",
                             set, unpin_node[k], unpin_line[k],
                             state_name(agent(unpin_node[k]).state_of(unpin_line[k])), k + 1));
      end

      // First snoop of the way that unpinned first, to place the late waiter
      victim_snoop = 0;
      foreach (env.sb.bi_snoop_line[k])
        if (env.sb.bi_snoop_line[k] == unpin_line[0] && victim_snoop == 0)
          victim_snoop = env.sb.bi_snoop_cycle[k];

      // Count a round only when every waiter has a DBID
      if (dbid.size() == waiters) begin
        foreach (dbid[k]) begin
          if (k > 0 && dbid[k] < dbid[k - 1]) begin
            inverted++;
            break;
          end
        end
      end
      tb_info($sformatf("set %0d: %0d waiters, releases %0d apart, served%s cycles after release, DBIDs %p",
                        set, waiters, spacing, served, dbid));
      if (late >= 0 && victim_snoop > free_at[0])
        tb_info($sformatf("set %0d: last waiter sent %0d cycles after release 1, victim snoop %0d after",
                          set, late, victim_snoop - free_at[0]));
      wait_quiet("set wait order round");
    end

    $display("SET_WAIT_SERVE_MAX %0d", worst);
    $display("SET_WAIT_DBID_INVERTED %0d of %0d rounds", inverted, rounds);

    // Without an inverted round, DBID order would pass every round
    if (inverted == 0)
      tb_error({"set_wait_order: no round had DBIDs out of wait order, so the order check ",
                "could not tell wait order from DBID order"});
  endtask

  // ===========================================================================
  // WriteUniquePtl over a UDP line while memory reads fail
  // ===========================================================================
  task automatic run_err_wuptl_udp();
    int    rounds;
    string kind;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
    if (!$value$plusargs("WUPTL_ERR=%s", kind)) kind = "DERR";
    if (!cfg.use_io) begin
      tb_error("the test needs the I/O requester");
      return;
    end
    for (int r = 0; r < rounds; r++) begin
      line_t           line;
      longint unsigned at;
      bh_tb_txn        write;
      line_mask_t      held;
      line_mask_t      merged;
      int              writes;
      line = line_t'('hF_0000 + r);

      // RN-F 1 loses its SC copy to RN-F 2's CleanUnique while its own is
      // outstanding, so its Comp_UC finds the line in I and makes UCE
      agent(1).request(REQ_READ_SHARED, line);
      wait_quiet("first sharer");
      agent(2).request(REQ_READ_SHARED, line);
      wait_quiet("second sharer");
      at = cycle + 2;
      env.schedule(at, 2, REQ_CLEAN_UNIQUE, line);
      env.schedule(at + 1, 1, REQ_CLEAN_UNIQUE, line);
      wait_quiet("racing CleanUniques");
      if (agent(1).state_of(line) != CS_UCE) begin
        tb_error($sformatf("%h: RN-F 1 holds %s, expected UCE", line,
                           state_name(agent(1).state_of(line))));
        continue;
      end
      void'(agent(1).try_store(line, 0));
      if (agent(1).state_of(line) != CS_UDP) begin
        tb_error($sformatf("%h: partial store left %s", line, state_name(agent(1).state_of(line))));
        continue;
      end

      held = agent(1).lines[line].valid;

      // Any memory read of the line now fails
      cfg.mem_derr_pct  = (kind == "DERR") ? 100 : 0;
      cfg.mem_nderr_pct = (kind == "DERR") ? 0 : 100;
      env.snf.read_log.delete();
      env.snf.write_log.delete();
      agent(cfg.io_id).request(REQ_WRITE_UNIQUE_PTL, line);
      wait_quiet("WriteUniquePtl over UDP");
      cfg.mem_derr_pct  = 0;
      cfg.mem_nderr_pct = 0;

      write = agent(cfg.io_id).last_done[line];
      if (write.resp_err != RESP_ERR_OK)
        tb_error($sformatf("%s: RespErr %0d", write.describe(), write.resp_err));
      foreach (env.snf.read_log[k])
        if (env.snf.read_log[k].addr[ADDR_W-1:LINE_OFFSET_W] == line)
          tb_error($sformatf("%h: memory read for a WriteUniquePtl over UDP data", line));
      if (agent(1).state_of(line) != CS_I)
        tb_error($sformatf("%h: RN-F 1 kept %s", line, state_name(agent(1).state_of(line))));

      // The read is serialized behind the memory write
      agent(3).request(REQ_READ_SHARED, line);
      wait_quiet("read after the merge");

      // One write of exactly the merged bytes, partial unless they cover the line
      merged = held | write.write_mask;
      writes = 0;
      foreach (env.snf.write_log[k]) begin
        bh_tb_mem_op op;
        op = env.snf.write_log[k];
        if (op.line != line) continue;
        writes++;
        if (op.req.opcode != ((merged == '1) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL) ||
            op.be != merged || op.poison != '0)
          tb_error($sformatf("%h: memory write opcode %0h BE %h poison %h, expected BE %h",
                             line, op.req.opcode, op.be, op.poison, merged));
      end
      if (writes != 1) tb_error($sformatf("%h: %0d memory writes, expected one", line, writes));
      if (env.snf.read_mem(line) != env.sb.value(line))
        tb_error($sformatf("%h: memory holds %h\n  expected %h", line, env.snf.read_mem(line),
                           env.sb.value(line)));
      if (env.snf.read_poison(line) != '0)
        tb_error($sformatf("%h: memory poison %h", line, env.snf.read_poison(line)));
    end
  endtask

  // ===========================================================================
  // Atomics: every class, operation, size and byte order, from an RN-F and
  // from the I/O requester, over a line in memory or held dirty by a peer.
  // The old value is checked at the answer and memory after the write-back.
  // ===========================================================================
  task automatic atomic_once(bh_tb_rnf_agent node, logic [REQ_OPCODE_W-1:0] opcode, int size,
                             bit endian, bit dirty_peer, line_t line);
    int offset;
    int align;
    align  = (opcode == REQ_ATOMIC_COMPARE) ? (1 << size) / 2 : 1 << size;
    offset = $urandom_range(63) & ~(align - 1);
    if (dirty_peer) begin
      agent(2).request(REQ_READ_UNIQUE, line);
      wait_quiet("peer read");
      void'(agent(2).try_store(line, $urandom_range(1) != 0));
      if (agent(2).state_of(line) != CS_UD)
        tb_error($sformatf("%h: peer holds %s, expected UD", line,
                           state_name(agent(2).state_of(line))));
    end
    node.request(opcode, line, atomic_option(size, offset, endian, node.is_rnf &&
                                                                   $urandom_range(1) != 0));
    wait_quiet("atomic");
    if (agent(2).state_of(line) != CS_I)
      tb_error($sformatf("%h: peer still holds %s after %s", line,
                         state_name(agent(2).state_of(line)), opcode_name(opcode)));
    if (env.snf.read_mem(line) != env.sb.value(line))
      tb_error($sformatf("%h: memory after %s size %0d offset %0d endian %0d\n  seen     %h\n  expected %h",
                         line, opcode_name(opcode), size, offset, endian, env.snf.read_mem(line),
                         env.sb.value(line)));
  endtask

  task automatic run_atomic_ops();
    int count;
    count = 0;
    for (int who = 0; who < 2; who++) begin
      bh_tb_rnf_agent node;
      node = (who == 0) ? agent(1) : env.io;
      for (int endian = 0; endian < 2; endian++) begin
        for (int op = 0; op < 8; op++) begin
          for (int size = 0; size < 4; size++) begin
            atomic_once(node, REQ_ATOMIC_STORE + REQ_OPCODE_W'(op), size, endian, count % 2 == 0,
                        line_t'('hE_0000 + count));
            count++;
            atomic_once(node, REQ_ATOMIC_LOAD + REQ_OPCODE_W'(op), size, endian, count % 2 == 0,
                        line_t'('hE_0000 + count));
            count++;
          end
        end
        for (int size = 0; size < 4; size++) begin
          atomic_once(node, REQ_ATOMIC_SWAP, size, endian, count % 2 == 0,
                      line_t'('hE_0000 + count));
          count++;
        end
        for (int size = 1; size < 6; size++) begin
          atomic_once(node, REQ_ATOMIC_COMPARE, size, endian, count % 2 == 0,
                      line_t'('hE_0000 + count));
          count++;
          // A compare that matches: the operand is made equal to the line
          atomic_match(node, size, endian, line_t'('hE_0000 + count));
          count++;
        end
      end
    end
    if (agent(1).atomics_checked + env.io.atomics_checked != count)
      tb_error($sformatf("%0d atomics checked of %0d", agent(1).atomics_checked +
                         env.io.atomics_checked, count));
  endtask

  // AtomicCompare whose compare value equals the line, so the swap is taken
  task automatic atomic_match(bh_tb_rnf_agent node, int size, bit endian, line_t line);
    bh_tb_txn   txn;
    line_data_t line_before;
    int         offset;
    int         half;
    half   = (1 << size) / 2;
    offset = $urandom_range(63) & ~(half - 1);
    line_before = env.sb.value(line);
    txn    = node.issue(REQ_ATOMIC_COMPARE, line, atomic_option(size, offset, endian, 0));
    // The operand is sent at DBIDResp, so it can still be fixed here
    for (int b = 0; b < half; b++)
      txn.write_data[(offset+b)*8+:8] = line_before[(offset+b)*8+:8];
    wait_quiet("matching compare");
    if (env.sb.value(line) == line_before)
      tb_error($sformatf("%h: matching AtomicCompare size %0d left the line unchanged", line,
                         size));
    if (env.snf.read_mem(line) != env.sb.value(line))
      tb_error($sformatf("%h: memory after a matching AtomicCompare\n  seen     %h\n  expected %h",
                         line, env.snf.read_mem(line), env.sb.value(line)));
  endtask

  // ===========================================================================
  // AtomicStore ADD over a line held UDP, with the home-bound read failing.
  // DERR poisons the filled granules and the result built on them. NDERR
  // performs nothing and writes back only the holder's dirty bytes.
  // ===========================================================================
  task automatic run_err_atomic_udp();
    for (int pass = 0; pass < 2; pass++) begin
      line_t      line;
      line_data_t line_before;
      bh_tb_txn   txn;
      line_mask_t held;
      line = line_t'('hF_0000 + pass);
      agent(1).request(REQ_CLEAN_UNIQUE, line);
      wait_quiet("CleanUnique to UCE");
      void'(agent(1).try_store(line, 0));
      if (agent(1).state_of(line) != CS_UDP)
        tb_error($sformatf("%h: holder in %s, expected UDP", line,
                           state_name(agent(1).state_of(line))));
      held   = agent(1).get_line(line).valid;
      line_before = env.snf.read_mem(line);
      cfg.mem_derr_pct       = (pass == 0) ? 100 : 0;
      cfg.mem_nderr_pct      = (pass == 0) ? 0 : 100;
      cfg.mem_derr_no_poison = 1;
      txn = env.io.issue(REQ_ATOMIC_STORE + REQ_OPCODE_W'(ATOMIC_ADD), line,
                         atomic_option(3, 0, 0, 0));
      wait_quiet("AtomicStore over UDP");
      cfg.mem_derr_pct       = 0;
      cfg.mem_nderr_pct      = 0;
      cfg.mem_derr_no_poison = 0;
      if (txn.resp_err != ((pass == 0) ? RESP_ERR_DERR : RESP_ERR_NDERR))
        tb_error($sformatf("%s: RespErr %0d", txn.describe(), txn.resp_err));
      // With NDERR the operation is not performed, and only the holder's
      // dirty bytes are written, so memory holds the last stores and no poison
      if (pass == 1) begin
        if (env.snf.read_mem(line) != env.sb.value(line))
          tb_error($sformatf("%h: memory after an NDERR atomic\n  seen     %h\n  expected %h",
                             line, env.snf.read_mem(line), env.sb.value(line)));
        if (env.snf.read_poison(line) != '0)
          tb_error($sformatf("%h: memory poison %b after an NDERR atomic", line,
                             env.snf.read_poison(line)));
        if ((env.snf.read_mem(line) & ~mask_bits(held)) != (line_before & ~mask_bits(held)))
          tb_error($sformatf("%h: NDERR atomic changed bytes the holder did not write", line));
      end else begin
        line_poison_t filled;
        filled = '0;
        for (int g = 0; g < GRANULES; g++)
          if (held[g*8+:8] != '1) filled[g] = 1'b1;
        if (env.snf.read_poison(line) != filled)
          tb_error($sformatf("%h: filled granules %b, memory poison %b", line, filled,
                             env.snf.read_poison(line)));
      end
    end
  endtask

  // ===========================================================================
  // Deactivation with a credit in flight: the partner drops LINKACTIVEREQ
  // 0 to 9 cycles after each RX link reaches RUN, while the slice is still
  // handing out its first credits. Each RX channel must see an LCRDV in the
  // partner's first DEACTIVATE cycle, which the partner counts and returns.
  // Random traffic with links going down afterwards shows that no credit was
  // lost.
  // ===========================================================================
  localparam int LINK_BOUND = 2000;

  task automatic run_deact_credit();
    int    rounds;
    string counts;
    int unsigned seen[6];
    string names[6];
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 40;
    for (int r = 0; r < rounds; r++) begin
      bh_tb_link_ctl ctl;
      int            stops;
      ctl   = (r % 2 == 0) ? env.link.ctl : env.snf.ctl;
      stops = ctl.out_stops;
      ctl.want_down = 1;
      wait_stops(ctl, stops + 1);
      ctl.drop_after = (r / 2) % 10;
      ctl.want_down  = 0;
      wait_stops(ctl, stops + 2);
      wait_up("link after the early drop");
    end

    seen  = '{env.link.rxreq.first_deact_credits, env.link.rxrsp.first_deact_credits,
              env.link.rxrsp1.first_deact_credits, env.link.rxdat.first_deact_credits,
              env.snf.rxrsp.first_deact_credits, env.snf.rxdat.first_deact_credits};
    names = '{"RXREQ", "RXRSP0", "RXRSP1", "RXDAT", "MEM_RXRSP", "MEM_RXDAT"};
    counts = "";
    foreach (seen[c]) counts = {counts, $sformatf(" %s %0d", names[c], seen[c])};
    $display("DEACT_CREDITS%s", counts);
    foreach (seen[c]) begin
      if (c == 2 && !cfg.rxrsp1_on) continue;
      if (seen[c] == 0)
        tb_error($sformatf("%s: no credit given in the partner's first DEACTIVATE cycle",
                           names[c]));
    end
    run_link_deact();
  endtask

  task automatic wait_stops(bh_tb_link_ctl ctl, int stops);
    int waited;
    waited = 0;
    while (ctl.out_stops < stops && waited < LINK_BOUND) begin
      cycles(1);
      waited++;
    end
    if (waited == LINK_BOUND)
      tb_error($sformatf("%s: RX link did not reach STOP within %0d cycles", ctl.name, LINK_BOUND));
  endtask

  task automatic wait_up(string what);
    int waited;
    waited = 0;
    while (!env.ready() && waited < LINK_BOUND) begin
      cycles(1);
      waited++;
    end
    if (waited == LINK_BOUND) tb_error($sformatf("%s: not in RUN after %0d cycles", what, LINK_BOUND));
  endtask

  // ===========================================================================
  // Dirty victims faster than back-invalidations finish. Every way of a group
  // of sets holds a line in UD, then one miss per set is sent at once. The
  // wait of a miss for its back-invalidation entry is taken from its last
  // send on RXREQ to the first back-invalidation snoop of its set, and must
  // stay within BI_WAIT_BOUND.
  // ===========================================================================
  localparam int BI_WAIT_FIRST_SET = 4;
  localparam int BI_WAIT_SETS      = 24;
  localparam int BI_WAIT_QUEUED    = 24;

  task automatic run_bi_wait();
    int              set_of_line[line_t];
    int unsigned     worst;
    int unsigned     waited_long;
    int unsigned     measured;
    line_t           held[$];
    int              holder[$];

    // Dirty lines in every way
    for (int s = 0; s < BI_WAIT_SETS; s++) begin
      for (int w = 0; w < cfg.sf_ways; w++) begin
        line_t line;
        int    node;
        line = env.set_line(BI_WAIT_FIRST_SET + s, 1 + w);
        node = (s * cfg.sf_ways + w) % cfg.num_agents;
        set_of_line[line] = BI_WAIT_FIRST_SET + s;
        held.push_back(line);
        holder.push_back(node);
        agent(node).request(REQ_READ_UNIQUE, line);
      end
    end
    wait_quiet("dirty fill", 200000);
    foreach (held[k]) begin
      void'(agent(holder[k]).try_store(held[k], 1));
      if (agent(holder[k]).state_of(held[k]) != CS_UD)
        tb_error($sformatf("%h: holder %0d in %s, expected UD", held[k], holder[k],
                           state_name(agent(holder[k]).state_of(held[k]))));
    end

    // One miss per set, all offered at once
    for (int s = 0; s < BI_WAIT_SETS; s++) begin
      line_t line;
      line = env.set_line(BI_WAIT_FIRST_SET + s, 40);
      set_of_line[line] = BI_WAIT_FIRST_SET + s;
      agent(s % cfg.num_agents).request(REQ_READ_SHARED, line);
    end
    wait_quiet("misses over dirty victims");

    worst       = 0;
    waited_long = 0;
    measured    = 0;
    for (int s = 0; s < BI_WAIT_SETS; s++) begin
      line_t           line;
      bh_tb_txn        txn;
      longint unsigned snooped;
      line = env.set_line(BI_WAIT_FIRST_SET + s, 40);
      if (!agent(s % cfg.num_agents).last_done.exists(line)) begin
        tb_error($sformatf("miss %h did not complete", line));
        continue;
      end
      txn     = agent(s % cfg.num_agents).last_done[line];
      snooped = 0;
      foreach (env.sb.bi_snoop_line[k]) begin
        if (env.sb.bi_snoop_cycle[k] >= txn.issue_cycle &&
            set_of_line.exists(env.sb.bi_snoop_line[k]) &&
            set_of_line[env.sb.bi_snoop_line[k]] == BI_WAIT_FIRST_SET + s) begin
          snooped = env.sb.bi_snoop_cycle[k];
          break;
        end
      end
      if (snooped == 0) begin
        tb_error($sformatf("miss %h: no back-invalidation of its set", line));
        continue;
      end
      measured++;
      if (snooped - txn.issue_cycle > worst) worst = int'(snooped - txn.issue_cycle);
      if (snooped - txn.issue_cycle > BI_WAIT_QUEUED) waited_long++;
      if (snooped - txn.issue_cycle > cfg.bi_wait_bound)
        tb_error($sformatf("miss %h waited %0d cycles for its back-invalidation, bound %0d", line,
                           snooped - txn.issue_cycle, cfg.bi_wait_bound));
    end
    $display("BI_WAIT_MAX %0d (bound %0d, %0d misses measured, %0d waited over %0d cycles)",
             worst, cfg.bi_wait_bound, measured, waited_long, BI_WAIT_QUEUED);
    if (waited_long == 0)
      tb_error("no miss waited for a back-invalidation entry, so the test did not reach its case");
  endtask

  // ===========================================================================
  // Three updates of one snoop context in one cycle. A back-invalidation of a
  // line held SD by RN-F 1 and SC by RN-Fs 2 and 3 gets SnpResp from RN-F 2
  // on RXRSP0, SnpResp from RN-F 3 on RXRSP1 and the second SnpRespData flit
  // of RN-F 1 on RXDAT in one cycle. The answers are held and released with
  // offsets around that alignment.
  // ===========================================================================
  task automatic run_snoop_triple();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      int              set;
      int unsigned     bi_before;
      line_t           y;
      longint unsigned release_at;
      set = 30 + r;
      y   = env.set_line(set, 1);

      agent(1).request(REQ_READ_UNIQUE, y);
      wait_quiet("owner read");
      void'(agent(1).try_store(y, 1));
      agent(2).request(REQ_READ_SHARED, y);
      wait_quiet("first sharer");
      agent(3).request(REQ_READ_SHARED, y);
      wait_quiet("second sharer");
      if (agent(1).state_of(y) != CS_SD || agent(2).state_of(y) != CS_SC ||
          agent(3).state_of(y) != CS_SC) begin
        tb_error($sformatf("%h: holders in %s %s %s, expected SD SC SC", y,
                           state_name(agent(1).state_of(y)), state_name(agent(2).state_of(y)),
                           state_name(agent(3).state_of(y))));
        continue;
      end
      fill_set(set, 2, 5, cfg.sf_ways - 1);

      // The data is released at release_at, so its second flit is on RXDAT two
      // cycles later, and the SnpResps one cycle after release_at
      bi_before  = env.sb.bi_snoops;
      release_at = cycle + 40;
      hold_snoop(1, y, release_at, -1);
      hold_snoop(2, y, release_at + longint'(r % 3), 0);
      hold_snoop(3, y, release_at + longint'(r % 3), 1);
      env.schedule(cycle + 2, 4, REQ_READ_SHARED, env.set_line(set, 40));
      wait_quiet("back-invalidation of the shared line");
      expect_back_invalidation(bi_before, "three holders");
      for (int node = 1; node <= 3; node++) begin
        if (agent(node).state_of(y) != CS_I)
          tb_error($sformatf("RN-F %0d still holds %h in %s", node, y,
                             state_name(agent(node).state_of(y))));
        free_snoop(node, y);
      end
    end
    $display("SNOOP_MEETS three %0d, response and data %0d", meet_triple, meet_resp_data);
    if (meet_triple == 0)
      tb_error("two SnpResps and a SnpRespData flit of one back-invalidation never met in one cycle");
  endtask

  // ===========================================================================
  // CompAcks that meet in one cycle: two CompAcks of different reads, and a
  // CompAck beside the SnpRespFwded of its own DCT read, which is the last
  // snoop response of the entry. Both flits are held to one release cycle
  // and put on different channels, in both orders.
  // ===========================================================================
  task automatic run_compack_pairs();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      line_t           first;
      line_t           second;
      line_t           shared;
      longint unsigned release_at;
      int              channel;
      channel = r % 2;

      // Two reads from memory, CompAcks held to one cycle
      first      = line_t'('h5_0000 + r);
      second     = line_t'('h5_1000 + r);
      release_at = cycle + 200;
      hold_comp_ack(1, first, release_at);
      hold_comp_ack(2, second, release_at);
      steer_comp_ack(1, first, channel);
      steer_comp_ack(2, second, 1 - channel);
      agent(1).request(REQ_READ_SHARED, first);
      agent(2).request(REQ_READ_SHARED, second);
      wait_quiet("two held CompAcks");

      // A DCT read whose CompAck meets the forwarder's SnpRespFwded
      shared = line_t'('h5_2000 + r);
      agent(3).request(REQ_READ_UNIQUE, shared);
      wait_quiet("owner read");
      release_at = cycle + 120;
      hold_snoop(3, shared, release_at, channel);
      hold_comp_ack(4, shared, release_at);
      steer_comp_ack(4, shared, 1 - channel);
      agent(4).request((r % 4 < 2) ? REQ_READ_SHARED : REQ_READ_UNIQUE, shared);
      wait_quiet("DCT read with a held CompAck");
      free_snoop(3, shared);
    end
    $display("COMPACK_MEETS two CompAcks %0d, CompAck with its snoop response %0d", meet_two_acks,
             meet_ack_snoop);
    if (meet_two_acks == 0) tb_error("two CompAcks never met in one cycle");
    if (meet_ack_snoop == 0)
      tb_error("a CompAck never met the last snoop response of its entry in one cycle");
  endtask

  // Snoop answers of a line held to a cycle and put on a channel (-1 either)
  function void hold_snoop(int node, line_t line, longint unsigned release_at, int channel);
    bh_tb_rnf_agent holder;
    holder = agent(node);
    holder.snoop_release[line] = release_at;
    if (channel >= 0) holder.snoop_channel[line] = channel;
  endfunction

  function void free_snoop(int node, line_t line);
    bh_tb_rnf_agent holder;
    holder = agent(node);
    holder.snoop_release.delete(line);
    holder.snoop_channel.delete(line);
  endfunction

  function void steer_comp_ack(int node, line_t line, int channel);
    bh_tb_rnf_agent holder;
    holder = agent(node);
    holder.comp_ack_channel[line] = channel;
  endfunction

  // Flow and error-path scenarios
  `include "bh_tb_test_flows.svh"
  `include "bh_tb_test_errors.svh"

endclass
