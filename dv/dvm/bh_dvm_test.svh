// =============================================================================
// bh_dvm_test.svh : DVM node test scenarios
// =============================================================================

class bh_dvm_test;
  bh_dvm_cfg cfg;
  bh_dvm_env env;

  // Budgets of the node's pipeline, in cycles from the input FLITV
  localparam int DBID_BUDGET = 3;
  localparam int P1_BUDGET = 4;
  localparam int COMP_BUDGET = 3;
  localparam int BUSY_TARGET_PCT = 95;
  localparam int SYNC_MERGE_LIMIT = 2;

  logic [15:0] irq_enable = 16'h0;

  function new(bh_dvm_cfg cfg, bh_dvm_env env);
    this.cfg = cfg;
    this.env = env;
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic cycles(int count);
    repeat (count) @(posedge env.clock_vif.clk);
  endtask

  task automatic wait_out_of_reset();
    do cycles(1); while (env.clock_vif.rst_n !== 1'b1);
  endtask

  task automatic wait_links();
    int waited;
    waited = 0;
    while (!env.links_up()) begin
      cycles(1);
      waited++;
      if (waited == 2000) begin
        tb_error("mesh links not in RUN 2000 cycles after reset");
        return;
      end
    end
  endtask

  // Each register takes effect on its own write
  task automatic write_enable(node_vec_t value);
    node_vec_t now;
    now = env.ref_model.enable_value[$];
    for (int w = 0; w < DVM_NODES / APB_DATA_W; w++) begin
      env.apb.write(DVM_REG_ENABLE0 + APB_ADDR_W'(4 * w), value[w*APB_DATA_W+:APB_DATA_W]);
      now[w*APB_DATA_W+:APB_DATA_W] = value[w*APB_DATA_W+:APB_DATA_W];
      env.ref_model.note_enable(now);
    end

    // Every bit reads back, those outside rn_strap included
    for (int w = 0; w < DVM_NODES / APB_DATA_W; w++)
      env.apb.expect_read(DVM_REG_ENABLE0 + APB_ADDR_W'(4 * w), '1, value[w*APB_DATA_W+:APB_DATA_W],
                          "ENABLE after a write");
  endtask

  task automatic write_early(bit value);
    env.apb.write(DVM_REG_CTRL, APB_DATA_W'(value) << DVM_CTRL_EARLY_COMP);
    env.ref_model.note_early(value);
  endtask

  task automatic wait_settled();
    int waited;
    waited = 0;
    while (!env.sysco.settled()) begin
      cycles(1);
      waited++;
      if (waited == 4000) begin
        tb_error("SYSCOACK did not follow SYSCOREQ within 4000 cycles");
        return;
      end
    end
  endtask

  task automatic bring_up(bit join_all = 1);
    wait_links();
    check_reset_values();
    write_enable(cfg.enable);
    write_early(cfg.early_comp);
    env.apb.write(DVM_REG_IRQ_ENABLE, 32'hFFFF);
    irq_enable = 16'hFFFF;
    if (join_all) begin
      for (int n = 0; n < cfg.nodes; n++) begin
        if (cfg.members >= 0 ? n < cfg.members : $urandom_range(99) < cfg.start_in_pct)
          env.sysco.enter(cfg.node_id(n));
      end
      wait_settled();
    end
    env.sysco.churn_on = 1;
  endtask

  // Membership stops changing, for checks of the member vector
  task automatic stop_churn();
    env.sysco.churn_on = 0;
    wait_settled();
  endtask

  // Registers as reset leaves them
  task automatic check_reset_values();
    logic      [APB_DATA_W-1:0] config0;
    node_vec_t                  members;
    config0 = {16'h0, 8'(DVM_NODES), 8'(cfg.entries)};
    env.apb.expect_read(DVM_REG_ID, '1, DVM_ID_VALUE, "ID");
    env.apb.expect_read(DVM_REG_VERSION, '1, 32'h0001_0101, "VERSION");
    env.apb.expect_read(DVM_REG_CONFIG0, '1, config0, "CONFIG0");
    env.apb.expect_read(DVM_REG_NODE_ID, '1, APB_DATA_W'(cfg.home_id), "NODE_ID");
    env.apb.expect_read(DVM_REG_CTRL, '1, '0, "CTRL");
    env.apb.expect_read(DVM_REG_AGING, '1, APB_DATA_W'(AGING_RESET), "AGING");
    wait_settled();
    members = member_vector('1);
    for (int w = 0; w < DVM_NODES / APB_DATA_W; w++) begin
      env.apb.expect_read(DVM_REG_ENABLE0 + APB_ADDR_W'(4 * w), '1, '1, "ENABLE");
      env.apb.expect_read(DVM_REG_MEMBER0 + APB_ADDR_W'(4 * w), '1,
                          members[w*APB_DATA_W+:APB_DATA_W], "MEMBER");
    end
    env.apb.expect_read(DVM_REG_OP_COUNT, '1, '0, "OP_COUNT");
    env.apb.expect_read(DVM_REG_SYNC_COUNT, '1, '0, "SYNC_COUNT");
    env.apb.expect_read(DVM_REG_SYNC_BCAST, '1, '0, "SYNC_BCAST");
    env.apb.read_unmapped(12'h0FC);

    // Writable registers read back, and a read-only one ignores a write
    env.apb.write(DVM_REG_AGING, 32'h0000_1234);
    env.apb.expect_read(DVM_REG_AGING, '1, 32'h0000_1234, "AGING after a write");
    env.apb.write(DVM_REG_AGING, APB_DATA_W'(AGING_RESET));
    env.apb.write(DVM_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    env.apb.expect_read(DVM_REG_IRQ_ENABLE, '1, 32'h0000_FFFF, "IRQ_ENABLE after a write");
    env.apb.write(DVM_REG_IRQ_ENABLE, '0);
    env.apb.write(DVM_REG_ID, '0);
    env.apb.expect_read(DVM_REG_ID, '1, DVM_ID_VALUE, "ID after a write");
  endtask

  function node_vec_t member_vector(node_vec_t enable);
    node_vec_t members;
    for (int n = 0; n < DVM_NODES; n++) begin
      members[n] = cfg.strap[n] && env.sysco.is_in(n) && enable[n];
    end
    return members;
  endfunction

  // Members and counters once traffic has drained
  task automatic check_counters();
    int        ops;
    int        syncs;
    node_vec_t members;
    ops   = 0;
    syncs = 0;
    foreach (env.ref_model.registered[k]) begin
      bh_dvm_op op;
      op = env.ref_model.registered[k];
      if (op.dbid_cycle < 0) continue;
      if (op.is_sync) syncs++;
      else ops++;
    end
    stop_churn();
    members = member_vector(cfg.enable);
    env.apb.expect_read(DVM_REG_OP_COUNT, '1, APB_DATA_W'(ops), "OP_COUNT");
    env.apb.expect_read(DVM_REG_SYNC_COUNT, '1, APB_DATA_W'(syncs), "SYNC_COUNT");
    env.apb.expect_read(DVM_REG_SYNC_BCAST, '1, APB_DATA_W'(env.sb.sync_broadcasts), "SYNC_BCAST");
    for (int w = 0; w < DVM_NODES / APB_DATA_W; w++)
      env.apb.expect_read(DVM_REG_MEMBER0 + APB_ADDR_W'(4 * w), '1,
                          members[w*APB_DATA_W+:APB_DATA_W], "MEMBER");
    env.apb.expect_read(DVM_REG_STATUS, 32'h33FF, 32'h3000, "STATUS");
  endtask

  // A phase may run as long as the whole test (+CYCLE_LIMIT) unless a
  // shorter limit is given
  task automatic wait_quiet(string what, longint limit = 0);
    longint waited;
    longint bound;
    int     calm;
    bound  = limit > 0 ? limit : cfg.cycle_limit;
    waited = 0;
    calm   = 0;
    while (calm < 8) begin
      cycles(1);
      waited++;
      calm = env.quiet() ? calm + 1 : 0;
      if (waited == bound) begin
        tb_error($sformatf("%s: still busy after %0d cycles", what, bound));
        return;
      end
    end
  endtask

  task automatic traffic(int ops, string what);
    foreach (env.nodes[k]) env.nodes[k].ops_left = ops;
    wait_quiet(what);
  endtask

  // Every node ends with a Sync, so every early-Comp error is reported
  task automatic final_syncs();
    foreach (env.nodes[k]) env.nodes[k].enqueue(env.nodes[k].make_op(DVM_SYNC));
    wait_quiet("final Syncs");
    env.sb.check_reported();
  endtask

  task automatic wait_op(bh_dvm_op op, bit dbid_only = 0, int limit = 20000);
    int waited;
    waited = 0;
    while (!(dbid_only ? op.have_dbid : op.done)) begin
      cycles(1);
      waited++;
      if (waited == limit) begin
        tb_error($sformatf(
                 "%s: no %s after %0d cycles", op.name(), dbid_only ? "DBIDResp" : "Comp", limit));
        return;
      end
    end
  endtask

  function bh_dvm_op push_op(int node, logic [DVM_TYPE_W-1:0] kind);
    bh_dvm_op op;
    op = env.nodes[node].make_op(kind);
    env.nodes[node].enqueue(op);
    return op;
  endfunction

  // Every entry taken by an operation of the node whose payload is held
  task automatic fill_entries(int node, ref bh_dvm_op held[$]);
    for (int k = 0; k < cfg.entries; k++) begin
      bh_dvm_op op;
      op = env.nodes[node].make_op(DVM_PICI);
      op.hold_payload = 1;
      env.nodes[node].enqueue(op);
      held.push_back(op);
    end
    foreach (held[k]) wait_op(held[k], 1);
  endtask

  function void expect_comp_err(bh_dvm_op op, logic [RESP_ERR_W-1:0] err);
    if (!op.comp_seen) tb_error($sformatf("%s has no Comp", op.name()));
    else if (op.comp_err !== err)
      tb_error($sformatf("%s completes with RespErr %0d, expected %0d", op.name(), op.comp_err, err
               ));
  endfunction

  // ---------------------------------------------------------------------------
  // Error log, compared with the events the reference model expects
  // ---------------------------------------------------------------------------
  task automatic check_log(bit clear = 1);
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] count;
    logic [APB_DATA_W-1:0] irq_status;
    logic [APB_DATA_W-1:0] types;
    logic [APB_DATA_W-1:0] addr_lo;
    logic [APB_DATA_W-1:0] addr_hi;
    int                    events;
    int                    first;
    cycles(16);
    events = env.ref_model.event_type.size();
    types  = '0;
    first  = -1;
    foreach (env.ref_model.event_type[k]) begin
      types[env.ref_model.event_type[k]] = 1'b1;
      if (first < 0 || env.ref_model.event_cycle[k] < env.ref_model.event_cycle[first] ||
          (env.ref_model.event_cycle[k] == env.ref_model.event_cycle[first] &&
           env.ref_model.event_type[k] < env.ref_model.event_type[first]))
        first = k;
    end
    env.apb.read(DVM_REG_ERR_COUNT, count);
    env.apb.read(DVM_REG_ERR_INFO, info);
    env.apb.read(DVM_REG_IRQ_STATUS, irq_status);
    env.apb.read(DVM_REG_ERR_ADDR_LO, addr_lo);
    env.apb.read(DVM_REG_ERR_ADDR_HI, addr_hi);
    tb_info($sformatf(
            "error log: ERR_COUNT %0d, ERR_INFO %h, IRQ_STATUS %h; expected %0d events",
            count[15:0],
            info,
            irq_status,
            events
            ));
    if (count[15:0] !== 16'(events))
      tb_error($sformatf("ERR_COUNT reads %0d, expected %0d", count[15:0], events));
    if (irq_status[15:0] !== types[15:0])
      tb_error($sformatf("IRQ_STATUS reads %h, expected %h", irq_status[15:0], types[15:0]));
    if (info[0] !== (events > 0)) tb_error($sformatf("ERR_INFO.VALID reads %0d", info[0]));
    if (env.apb.vif.irq !== |(types[15:0] & irq_enable))
      tb_error($sformatf("irq is %b", env.apb.vif.irq));
    if (info[1] !== (events > 1)) tb_error($sformatf("ERR_INFO.OVERFLOW reads %0d", info[1]));
    if (first >= 0) begin
      if ($isunknown(info) || int'(info[7:4]) != env.ref_model.event_type[first])
        tb_error($sformatf(
                 "ERR_INFO.TYPE reads %0d, expected %0d", info[7:4], env.ref_model.event_type[first]
                 ));
      if (int'(info[14:8]) != env.ref_model.event_src[first])
        tb_error(
            $sformatf(
            "ERR_INFO.SOURCE reads %0d, expected %0d", info[14:8], env.ref_model.event_src[first]));
      if ({addr_hi[19:0], addr_lo} !== env.ref_model.event_addr[first])
        tb_error($sformatf(
                 "ERR_ADDR reads %h, expected %h",
                 {
                   addr_hi[19:0], addr_lo
                 },
                 env.ref_model.event_addr[first]
                 ));
    end
    if (!clear) return;
    env.apb.write(DVM_REG_ERR_CLEAR, 32'h1);
    env.apb.write(DVM_REG_IRQ_STATUS, 32'hFFFF);
    env.ref_model.event_type.delete();
    env.ref_model.event_src.delete();
    env.ref_model.event_addr.delete();
    env.ref_model.event_cycle.delete();
    env.apb.expect_read(DVM_REG_ERR_INFO, 32'h3, 32'h0, "ERR_INFO after clear");
    env.apb.expect_read(DVM_REG_ERR_COUNT, 32'hFFFF, 32'h0, "ERR_COUNT after clear");
    env.apb.expect_read(DVM_REG_IRQ_STATUS, 32'hFFFF, 32'h0, "IRQ_STATUS after clear");
    if (env.apb.vif.irq !== 1'b0) tb_error("irq stays high after the log is cleared");
  endtask

  // ===========================================================================
  // Test body
  // ===========================================================================
  task run();
    fork
      env.run();
    join_none
    wait_out_of_reset();

    case (cfg.test_name)
      "rand":                test_rand();
      "d1_payload_order":    test_d1();
      "d2_sync_after_dbid":  test_d2();
      "d3_early_comp_err":   test_d3();
      "d4_reset_mid":        test_d4_reset();
      "d4_stale_answer":     test_d4_stale();
      "d5_sysco_traffic":    test_d5();
      "minor_no_target":     test_no_target();
      "minor_early_toggle":  test_toggle();
      "minor_strap":         test_strap();
      "sync_targets":        test_sync_targets();
      "s3_leave_domain":     test_s3_leave();
      "enable_traffic":      test_enable();
      "link_deact":          test_link_deact();
      "err_bad_opcode":      test_err_request(0);
      "err_illegal_field":   test_err_request(1);
      "err_no_grant":        test_err_request(2);
      "err_bad_resend":      test_err_bad_resend();
      "err_stray_pcrd":      test_err_stray_pcrd();
      "err_poison_op":       test_err_payload(0, 0);
      "err_poison_sync":     test_err_payload(0, 1);
      "err_check_op":        test_err_payload(1, 0);
      "err_check_sync":      test_err_payload(1, 1);
      "err_resp_err":        test_err_resp(0);
      "err_resp_err_early":  test_err_resp(1);
      "err_stray_resp":      test_err_stray_resp();
      "err_unknown_payload": test_err_unknown_payload();
      "err_link":            test_err_link();
      "perf_latency":        test_latency();
      "perf_txsnp_busy":     test_busy();
      "perf_sync_merge":     test_sync_merge();
      "perf_retry_bound":    test_retry_bound();
      default: begin
        bit found;
        run_cover_test(cfg.test_name, found);
        if (!found) run_more_test(cfg.test_name, found);
        if (!found) run_line_test(cfg.test_name, found);
        if (!found) run_review_test(cfg.test_name, found);
        if (!found) tb_error($sformatf("unknown test %s", cfg.test_name));
      end
    endcase
    env.sb.final_check();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic, also the D2 run with its own knobs in the list
  // ---------------------------------------------------------------------------
  task automatic test_rand();
    bring_up();
    traffic(cfg.ops_per_node, "random traffic");
    stop_churn();
    final_syncs();
    report_traffic();
    check_counters();
    check_log();
  endtask

  function void report_traffic();
    int issued;
    int retries;
    int p2_first;
    issued   = 0;
    retries  = 0;
    p2_first = 0;
    foreach (env.nodes[k]) begin
      issued += env.nodes[k].issued;
      retries += env.nodes[k].retries;
      p2_first += env.nodes[k].p2_first;
    end
    tb_info($sformatf(
            "%0d operations, %0d Comps, %0d retries, %0d grants, %0d Sync broadcasts",
            issued,
            env.sb.comps,
            retries,
            env.sb.grant_count,
            env.sb.sync_broadcasts
            ));
    tb_info($sformatf(
            "%0d pairs reached their target P2 first, %0d P2 flits after a gap, %0d early-Comp errors reported",
            p2_first,
            env.sb.p2_gaps,
            env.sb.sticky_reports
            ));
    tb_info($sformatf(
            "SYSCO: %0d joins, %0d leaves, %0d requests held, acknowledge after %0d and %0d cycles at worst",
            env.sysco.joins,
            env.sysco.leaves,
            env.sysco.rejoins,
            env.sysco.rise_worst,
            env.sysco.fall_worst
            ));
    tb_info($sformatf("Comp coverage %0.1f%%", env.sb.comp_cg.get_inst_coverage()));
  endfunction

  // ---------------------------------------------------------------------------
  // D1: payloads out of order around Syncs of two requesters
  // ---------------------------------------------------------------------------
  task automatic test_d1();
    bring_up();
    for (int round = 0; round < 12; round++) begin
      bh_dvm_op x;
      bh_dvm_op y;
      bh_dvm_op sync_a;
      bh_dvm_op sync_b;
      bh_dvm_op held[$];
      x = push_op(0, DVM_TLBI);
      y = push_op(2, DVM_TLBI);
      x.hold_payload = 1;
      y.hold_payload = 1;
      wait_op(x, 1);
      wait_op(y, 1);
      sync_a = push_op(0, DVM_SYNC);
      sync_b = push_op(1, DVM_SYNC);
      sync_b.hold_payload = (round % 2 == 0);
      wait_op(sync_a, 1);
      wait_op(sync_b, 1);
      cycles($urandom_range(30, 10));
      held = '{x, y, sync_b};
      held.shuffle();
      foreach (held[k]) begin
        held[k].hold_payload = 0;
        cycles($urandom_range(30));
      end
      wait_quiet($sformatf("D1 round %0d", round));
      if (sync_a.comp_cycle < x.comp_cycle)
        tb_error($sformatf("round %0d: Sync of node 0 completes before its TLBI", round));
    end
    traffic(20, "D1 random tail");
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // D2: Syncs sent in the cycle of the last DBIDResp their node waits for,
  // so that the Sync's payload often overtakes that of an operation it
  // covers, some of which were retried first
  // ---------------------------------------------------------------------------
  task automatic test_d2();
    int crossed;
    int crossed_retried;
    test_rand();
    crossed = 0;
    crossed_retried = 0;
    foreach (env.ref_model.registered[k]) begin
      bh_dvm_op sync;
      sync = env.ref_model.registered[k];
      if (!sync.is_sync || !sync.payload_in) continue;
      foreach (sync.rule_cover[c]) begin
        if (sync.rule_cover[c].is_sync || sync.rule_cover[c].payload_cycle < sync.payload_cycle)
          continue;
        crossed++;
        if (sync.rule_cover[c].retries > 0) crossed_retried++;
      end
    end
    tb_info($sformatf(
            "%0d covered payloads after their Sync's payload, %0d of them retried first",
            crossed,
            crossed_retried
            ));
    if (crossed == 0 || crossed_retried == 0)
      tb_error("no Sync overtook the payload of a retried operation it covers");
  endtask

  // ---------------------------------------------------------------------------
  // D3: an early Comp, then a target RespErr before or after the Sync
  // ---------------------------------------------------------------------------
  task automatic test_d3();
    bh_dvm_op x;
    bh_dvm_op sync;
    bh_dvm_op next;
    int       errors;
    bring_up();
    errors = 0;

    // RespErr lands before the Sync arrives
    x = push_op(0, DVM_TLBI);
    env.nodes[2].err_part1[x.part1] = 1;
    wait_op(x);
    while (x.answers_done() < 0) cycles(1);
    cycles(20);
    expect_comp_err(x, RESP_ERR_OK);
    sync = push_op(0, DVM_SYNC);
    wait_op(sync);
    expect_comp_err(sync, RESP_ERR_NDERR);
    next = push_op(0, DVM_SYNC);
    wait_op(next);
    expect_comp_err(next, RESP_ERR_OK);
    errors++;

    // RespErr lands after the Sync arrives: the target holds it
    x = push_op(0, DVM_TLBI);
    env.nodes[3].err_part1[x.part1] = 1;
    env.nodes[3].hold_part1[x.part1] = cycle + 300;
    sync = push_op(0, DVM_SYNC);
    wait_op(sync);
    expect_comp_err(x, RESP_ERR_OK);
    expect_comp_err(sync, RESP_ERR_NDERR);
    if (x.comp_cycle > sync.comp_cycle) tb_error("the TLBI completes after its Sync");
    next = push_op(0, DVM_SYNC);
    wait_op(next);
    expect_comp_err(next, RESP_ERR_OK);
    errors++;

    // Another requester's Sync does not take node 0's error
    x = push_op(0, DVM_TLBI);
    env.nodes[4].err_part1[x.part1] = 1;
    env.nodes[4].hold_part1[x.part1] = cycle + 100;
    wait_op(x, 1);
    sync = push_op(1, DVM_SYNC);
    wait_op(sync);
    expect_comp_err(sync, RESP_ERR_OK);
    next = push_op(0, DVM_SYNC);
    wait_op(next);
    expect_comp_err(next, RESP_ERR_NDERR);
    errors++;

    wait_quiet("D3");
    tb_info($sformatf("%0d early-Comp errors reported through Syncs", errors));
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // D4: reset of the node and its partners in mid-traffic
  // ---------------------------------------------------------------------------
  // Returns as rst_n rises, so the caller drives the first cycle after reset
  task automatic reset_now();
    reset_request = 1;
    irq_enable    = '0;
    do cycles(1); while (env.clock_vif.rst_n !== 1'b0);
    @(posedge env.clock_vif.rst_n);
  endtask

  // An APB read whose setup phase is the last cycle of reset gets one wait
  // state. The port is driven at falling edges, after the environment has
  // parked it for the cycle.
  task automatic reset_with_setup();
    logic ready_first;
    reset_request = 1;
    irq_enable    = '0;
    do cycles(1); while (env.clock_vif.rst_n !== 1'b0);
    cycles(RESET_CYCLES - 2);
    @(negedge env.clock_vif.clk);
    if (env.clock_vif.rst_n !== 1'b0) tb_error("the setup phase did not fall in reset");
    env.apb.vif.psel    = 1'b1;
    env.apb.vif.penable = 1'b0;
    env.apb.vif.pwrite  = 1'b0;
    env.apb.vif.paddr   = DVM_REG_ID;
    @(negedge env.clock_vif.clk);
    if (env.clock_vif.rst_n !== 1'b1) tb_error("reset did not end after the setup phase");
    env.apb.vif.psel    = 1'b1;
    env.apb.vif.penable = 1'b1;

    // The first access cycle is the wait state, the second completes
    ready_first = env.apb.vif.pready;
    @(negedge env.clock_vif.clk);
    if (ready_first !== 1'b0 || env.apb.vif.pready !== 1'b1)
      tb_error($sformatf(
               "APB read set up in reset: PREADY %b then %b, expected one wait state",
               ready_first,
               env.apb.vif.pready
               ));
    else if (env.apb.vif.prdata !== DVM_ID_VALUE)
      tb_error($sformatf("APB read set up in reset reads %h", env.apb.vif.prdata));
    env.apb.vif.psel    = 1'b0;
    env.apb.vif.penable = 1'b0;
  endtask

  task automatic test_d4_reset();
    bring_up();
    foreach (env.nodes[k]) env.nodes[k].ops_left = cfg.ops_per_node;
    cycles($urandom_range(1500, 600));
    tb_info("reset in mid-traffic");
    reset_now();

    // First cycle after reset: a REQ flit finds no credit and is dropped and
    // logged, SYSCOREQ of node 1 starts a handshake, and an APB read is taken
    begin
      req_flit_t flit;
      flit        = '0;
      flit.tgt_id = cfg.home_id[NODEID_W-1:0];
      flit.src_id = 4;
      flit.txn_id = 9;
      flit.opcode = REQ_DVM_OP;
      flit.size   = DVM_SIZE;
      flit.addr   = part_t'(DVM_TLBI) | part_t'('h5A00);
      env.mesh.rxreq.vif.flitv <= 1'b1;
      env.mesh.rxreq.vif.flit  <= flit;
      env.sb.req_drop_expected++;
      env.ref_model.expect_event(ERR_LINK_PROTOCOL, 4, flit.addr);
      env.sysco.raise_now(cfg.node_id(1));
    end
    env.apb.read_first_cycle(DVM_REG_ID, DVM_ID_VALUE);
    check_log();
    bring_up();
    traffic(cfg.ops_per_node, "traffic after reset");
    final_syncs();
    report_traffic();
    check_log();
  endtask

  // A stale answer names a context that owes nothing to its source
  task automatic test_d4_stale();
    rsp_flit_t flit;
    bit        sent;
    bring_up();
    cfg.answer_delay_min = 20;
    cfg.answer_delay_max = 60;
    foreach (env.nodes[k]) env.nodes[k].ops_left = 20;

    // From the requester of a live broadcast, which is never its target
    sent = 0;
    for (int waited = 0; waited < 20000 && !sent; waited++) begin
      cycles(1);
      foreach (env.ref_model.active[k]) begin
        bh_dvm_op op;
        op = env.ref_model.active[k];
        if (!sent && op.first_snoop >= 0 && op.owed() > 0 && !op.is_sync) begin
          flit        = '0;
          flit.tgt_id = cfg.home_id[NODEID_W-1:0];
          flit.src_id = op.src[NODEID_W-1:0];
          flit.txn_id = op.dbid[TXNID_W-1:0];
          flit.opcode = RSP_SNP_RESP;
          env.sb.stray_expected++;
          env.mesh.rxrsp.push(flit);
          tb_info($sformatf("stale answer from node %0d on the context of %s", op.src, op.name()));
          sent = 1;
        end
      end
    end
    if (!sent) tb_error("no broadcast in flight to answer stale");
    wait_quiet("traffic around the stale answer");
    check_log();

    // After a reset, an answer to a context of the old traffic. The reset
    // ends under an APB read whose setup phase fell in it.
    foreach (env.nodes[k]) env.nodes[k].ops_left = 20;
    cycles(300);
    reset_with_setup();
    bring_up();
    flit        = '0;
    flit.tgt_id = cfg.home_id[NODEID_W-1:0];
    flit.src_id = 2;
    flit.txn_id = 3;
    flit.opcode = RSP_SNP_RESP;
    env.sb.stray_expected++;
    env.mesh.rxrsp.push(flit);
    traffic(20, "traffic after the reset");
    final_syncs();
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // D5: nodes join and leave the domain during traffic
  // ---------------------------------------------------------------------------
  task automatic test_d5();
    bring_up();
    traffic(cfg.ops_per_node, "traffic with churn");
    stop_churn();
    final_syncs();
    report_traffic();
    check_counters();
    if (env.sysco.joins < 4 || env.sysco.leaves < 4)
      tb_error($sformatf(
               "only %0d joins and %0d leaves during traffic", env.sysco.joins, env.sysco.leaves));
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // Minor: an operation and a Sync group with no target
  // ---------------------------------------------------------------------------
  task automatic test_no_target();
    bh_dvm_op ops[$];
    bring_up(0);

    // The requester is the only member
    env.sysco.enter(cfg.node_id(0));
    wait_settled();
    for (int round = 0; round < 4; round++) begin
      ops.push_back(push_op(0, DVM_TLBI));
      ops.push_back(push_op(0, DVM_BPI));
      ops.push_back(push_op(0, DVM_SYNC));
    end
    wait_quiet("only the requester is a member");

    // No member at all
    env.sysco.depart(cfg.node_id(0));
    wait_settled();
    for (int round = 0; round < 4; round++) begin
      ops.push_back(push_op(1, DVM_PICI));
      ops.push_back(push_op(1, DVM_SYNC));
      ops.push_back(push_op(2, DVM_SYNC));
    end
    wait_quiet("no member");
    foreach (ops[k]) expect_comp_err(ops[k], RESP_ERR_OK);
    if (env.sb.snoop_cycles.size() != 0)
      tb_error($sformatf("%0d snoops with no target", env.sb.snoop_cycles.size()));

    // A member that is not the requester gets both kinds
    env.sysco.enter(cfg.node_id(0));
    wait_settled();
    ops.delete();
    ops.push_back(push_op(1, DVM_VICI));
    ops.push_back(push_op(1, DVM_SYNC));
    wait_quiet("one member");
    if (env.nodes[0].snoops != 4)
      tb_error($sformatf("node 0 got %0d snoops, expected 4", env.nodes[0].snoops));
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // Minor: CTRL early Comp changed while operations are in flight
  // ---------------------------------------------------------------------------
  task automatic test_toggle();
    bit early;
    int writes;
    int early_comps;
    bring_up();
    early  = cfg.early_comp;
    writes = 0;
    foreach (env.nodes[k]) env.nodes[k].ops_left = cfg.ops_per_node;
    while (!env.quiet()) begin
      cycles($urandom_range(cfg.toggle_period, 1));
      early = !early;
      write_early(early);
      writes++;
    end
    wait_quiet("traffic with early Comp toggled");

    // Both modes must have been taken by some operation
    early_comps = 0;
    foreach (env.ref_model.registered[k]) if (env.ref_model.registered[k].went_early) early_comps++;
    tb_info($sformatf("%0d CTRL writes, %0d early Comps", writes, early_comps));
    if (writes < 4 || early_comps == 0 || early_comps == env.ref_model.registered.size())
      tb_error("early Comp was not toggled while operations were in flight");
    final_syncs();
    report_traffic();
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // Minor: NodeIDs outside the strap never join
  // ---------------------------------------------------------------------------
  task automatic test_strap();
    bring_up(0);
    for (int n = 0; n < cfg.nodes; n++) env.sysco.enter(cfg.node_id(n));
    wait_settled();
    traffic(cfg.ops_per_node, "traffic with NodeIDs outside the strap");
    final_syncs();
    for (int n = 0; n < cfg.nodes; n++) begin
      if (!cfg.strap[cfg.node_id(n)] && env.nodes[n].snoops != 0)
        tb_error($sformatf("node %0d, outside the strap, got %0d snoops", n, env.nodes[n].snoops));
      if (!cfg.strap[cfg.node_id(n)] && env.nodes[n].completed == 0)
        tb_error($sformatf("node %0d, outside the strap, completed nothing", n));
    end
    report_traffic();
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // S3: the target of X joins just in time for X's broadcast and leaves right
  // after answering it, so the Sync broadcast that covers X finds no member
  // ---------------------------------------------------------------------------
  task automatic test_s3_leave();
    localparam int ROUNDS = 12;
    localparam int CAPTURE_MARGIN = 4;
    localparam int WAIT_LIMIT = 4000;
    logic       [DVM_TYPE_W-1:0] kinds        [4] = '{DVM_TLBI, DVM_BPI, DVM_PICI, DVM_VICI};
    bh_dvm_op                    x;
    bh_dvm_op                    sync;
    bh_dvm_node                  target;
    int                          id;
    int                          snoops;
    int                          sync_snoops;
    int                          waited;
    bit                          address_tlbi;
    bring_up(0);
    target = env.nodes[1];
    id     = target.id;

    for (int round = 0; round < ROUNDS; round++) begin
      snoops         = target.snoops;
      sync_snoops    = env.sb.sync_p1_to.exists(id) ? env.sb.sync_p1_to[id] : 0;

      // X with its payload held, then S, whose group closes with X in it
      x              = push_op(0, kinds[round%4]);
      x.hold_payload = 1;
      wait_op(x, 1);
      sync   = push_op(0, DVM_SYNC);
      waited = 0;
      while (!sync.payload_in && waited < WAIT_LIMIT) begin
        cycles(1);
        waited++;
      end
      if (!sync.payload_in)
        tb_error($sformatf("round %0d: %s sent no payload", round, sync.name()));
      cycles(20);
      if (sync.comp_seen)
        tb_error($sformatf(
                 "round %0d: %s completes before the covered %s has a payload",
                 round,
                 sync.name(),
                 x.name()
                 ));

      // T1 joins, then X's payload goes, so X is broadcast to T1 alone
      env.sysco.enter(id);
      wait_settled();
      address_tlbi = dvm_type(x.part1) == DVM_TLBI && x.part1[DVM_P1_ADDR_VALID];
      if (address_tlbi) target.tlb.load(x.part1, x.part2);
      target.late_part1[x.part1] = $urandom_range(8, 1);
      cycles(CAPTURE_MARGIN);
      x.hold_payload = 0;

      // T1 answers X before finishing it, and asks to leave at once
      waited = 0;
      while (!x.answer_sent.exists(
          id
      ) && waited < WAIT_LIMIT) begin
        cycles(1);
        waited++;
      end
      env.sysco.depart(id);
      wait_op(sync);
      wait_settled();
      wait_quiet($sformatf("S3 round %0d", round));
      target.late_part1.delete(x.part1);

      // The sequence was built as intended
      if (!x.answer_sent.exists(id) || !x.finish_at.exists(id)) begin
        tb_error($sformatf("round %0d: node %0d never answered or finished %s", round, id, x.name()
                 ));
        continue;
      end
      if (x.finish_at[id] <= x.answer_sent[id])
        tb_error($sformatf(
                 "round %0d: node %0d finished %s before answering it", round, id, x.name()));
      if (target.snoops - snoops != 2)
        tb_error($sformatf(
                 "round %0d: node %0d got %0d snoops, expected both parts of %s only",
                 round,
                 id,
                 target.snoops - snoops,
                 x.name()
                 ));
      if ((env.sb.sync_p1_to.exists(id) ? env.sb.sync_p1_to[id] : 0) != sync_snoops)
        tb_error($sformatf("round %0d: the Sync broadcast reached node %0d after it left", round, id
                 ));

      // S completes OK and only after X is finished at T1
      expect_comp_err(x, RESP_ERR_OK);
      expect_comp_err(sync, RESP_ERR_OK);
      if (sync.comp_cycle <= x.finish_at[id])
        tb_error($sformatf(
                 "round %0d: Comp of %s at cycle %0d, %s finished at node %0d at %0d",
                 round,
                 sync.name(),
                 sync.comp_cycle,
                 x.name(),
                 id,
                 x.finish_at[id]
                 ));
      if (address_tlbi && target.tlb.holds(x.part1, x.part2))
        tb_error($sformatf(
                 "round %0d: node %0d still holds the translation of %s", round, id, x.name()));
    end
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // Targets of a Sync broadcast: its requester is left out only when every
  // Sync of the group is its own
  // ---------------------------------------------------------------------------
  task automatic count_sync_snoops(ref int counts[$]);
    counts.delete();
    foreach (env.nodes[k]) begin
      int id;
      id = env.nodes[k].id;
      counts.push_back(env.sb.sync_p1_to.exists(id) ? env.sb.sync_p1_to[id] : 0);
    end
  endtask

  task automatic expect_sync_snoops(int baseline[$], int expected[$], string what);
    int now[$];
    count_sync_snoops(now);
    foreach (now[k]) begin
      if (now[k] - baseline[k] != expected[k])
        tb_error($sformatf(
                 "%s: node %0d got %0d Sync broadcasts, expected %0d",
                 what,
                 env.nodes[k].id,
                 now[k] - baseline[k],
                 expected[k]
                 ));
    end
  endtask

  task automatic test_sync_targets();
    bh_dvm_op x;
    bh_dvm_op syncs   [$];
    int       baseline[$];
    bring_up();
    for (int round = 0; round < 3; round++) begin
      // Node 2's Sync alone, held in flight by a TLBI that node 3 answers late,
      // while the Syncs of nodes 0 and 1 gather in the next group
      count_sync_snoops(baseline);
      x = push_op(2, DVM_TLBI);
      env.nodes[3].hold_part1[x.part1] = cycle + 200;
      wait_op(x, 1);
      syncs.delete();
      syncs.push_back(push_op(2, DVM_SYNC));
      wait_op(syncs[0], 1);
      cycles(40);
      syncs.push_back(push_op(0, DVM_SYNC));
      syncs.push_back(push_op(1, DVM_SYNC));
      wait_quiet("Sync groups of one and of two requesters");
      expect_sync_snoops(baseline, '{2, 2, 1, 2, 2},
                         "one group of node 2, then one of nodes 0 and 1");

      // Node 0 alone
      count_sync_snoops(baseline);
      syncs.delete();
      syncs.push_back(push_op(0, DVM_SYNC));
      wait_quiet("Sync of node 0 alone");
      expect_sync_snoops(baseline, '{0, 1, 1, 1, 1}, "one group of node 0");
    end
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // ENABLE bits changed during traffic
  // ---------------------------------------------------------------------------
  task automatic test_enable();
    node_vec_t mask;
    int        writes;
    bring_up();
    writes = 0;
    foreach (env.nodes[k]) env.nodes[k].ops_left = cfg.ops_per_node;
    while (!env.quiet()) begin
      cycles($urandom_range(300, 60));
      mask = {$urandom(), $urandom(), $urandom(), $urandom()};
      write_enable(mask);
      writes++;
    end
    write_enable('1);
    cfg.enable = '1;
    wait_quiet("traffic with ENABLE changes");
    tb_info($sformatf("%0d ENABLE writes during traffic", writes));
    if (writes < 4) tb_error($sformatf("only %0d ENABLE writes during traffic", writes));
    final_syncs();
    report_traffic();
    check_counters();
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // Both TX and RX links taken down and up again during traffic
  // ---------------------------------------------------------------------------
  task automatic test_link_deact();
    int downs;
    bring_up();
    downs = 0;
    foreach (env.nodes[k]) env.nodes[k].ops_left = cfg.ops_per_node;
    while (!env.quiet()) begin
      cycles($urandom_range(400, 100));
      if ($urandom_range(1)) begin
        env.apb.write(DVM_REG_CTRL,
                      (APB_DATA_W'(1) << DVM_CTRL_TX_DEACT) |
                      (APB_DATA_W'(cfg.early_comp) << DVM_CTRL_EARLY_COMP));
        cycles($urandom_range(80, 10));
        env.apb.write(DVM_REG_CTRL, APB_DATA_W'(cfg.early_comp) << DVM_CTRL_EARLY_COMP);
      end else begin
        env.mesh.ctl.want_down = 1;
        cycles($urandom_range(80, 10));
        env.mesh.ctl.want_down = 0;
      end
      downs++;
    end
    wait_quiet("traffic with link changes");
    tb_info($sformatf(
            "%0d link deactivations, %0d TX and %0d RX stops",
            downs,
            env.mesh.ctl.in_stops,
            env.mesh.ctl.out_stops
            ));
    if (env.mesh.ctl.in_stops == 0 || env.mesh.ctl.out_stops == 0)
      tb_error("a link never reached STOP");
    final_syncs();
    report_traffic();
    check_counters();
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // Error table
  // ---------------------------------------------------------------------------
  // kind 0: unsupported opcode, 1: illegal DVM type, 2: AllowRetry 0 without
  // a grant
  task automatic test_err_request(int kind);
    bh_dvm_op op;
    bring_up();
    for (int round = 0; round < 4; round++) begin
      op = push_op(round + 1, DVM_TLBI);
      case (kind)
        0:
        op.opcode = (round == 0) ? REQ_READ_SHARED : (round == 1) ? REQ_WRITE_UNIQUE_FULL :
                       (round == 2) ? REQ_ATOMIC_SWAP : REQ_EVICT;
        1: begin
          if (round < 2) op.part1[DVM_P1_TYPE_LSB+:DVM_TYPE_W] = DVM_TYPE_W'(5 + 2 * round);
          else if (round == 2) op.size = 3'd6;
          else op.excl = 1;
        end
        default: op.no_grant = 1;
      endcase
      wait_op(op);
      expect_comp_err(op, RESP_ERR_NDERR);
      if (op.have_dbid) tb_error($sformatf("%s got a DBIDResp", op.name()));
      check_log();
    end
    traffic(10, "traffic after the bad requests");
    check_log();
  endtask

  // A retried DVMOp resent with AllowRetry 0 and an illegal type uses up its
  // credit, and the promised entry is released
  task automatic test_err_bad_resend();
    bh_dvm_op op;
    bh_dvm_op held[$];
    bring_up();
    for (int round = 0; round < 2; round++) begin
      held.delete();
      for (int k = 0; k < cfg.entries; k++) begin
        op = push_op(1, DVM_PICI);
        op.hold_payload = 1;
        held.push_back(op);
      end
      foreach (held[k]) wait_op(held[k], 1);
      op = push_op(2 + round, DVM_TLBI);
      op.bad_resend = 1;
      while (op.retries == 0 && !op.have_dbid) cycles(1);
      if (op.retries == 0) tb_error("the DVMOp meant to be retried got an entry");
      foreach (held[k]) held[k].hold_payload = 0;
      wait_op(op);
      expect_comp_err(op, RESP_ERR_NDERR);
      wait_quiet("bad resend round");
      check_log();
    end
    traffic(10, "traffic after the bad resends");
    check_counters();
    check_log();
  endtask

  task automatic test_err_stray_pcrd();
    req_flit_t flit;
    bring_up();
    flit           = '0;
    flit.tgt_id    = cfg.home_id[NODEID_W-1:0];
    flit.src_id    = 5;
    flit.opcode    = REQ_PCRD_RETURN;
    flit.pcrd_type = DVM_PCRD_TYPE;
    env.mesh.rxreq.push(flit);
    cycles(20);
    check_log();

    // A PCrdType other than 0 is stray too
    flit.src_id    = 6;
    flit.pcrd_type = 4'd3;
    env.mesh.rxreq.push(flit);
    cycles(20);
    check_log();
    traffic(10, "traffic after the stray PCrdReturn");
    check_log();
  endtask

  // check 0: Poison on the payload, 1: a DataCheck error in bytes 0 to 7
  task automatic test_err_payload(bit check, bit sync);
    bh_dvm_op x;
    bh_dvm_op bad;
    bh_dvm_op after;
    bring_up();
    for (int round = 0; round < 3; round++) begin
      // An earlier operation held at one target, so the Sync has a barrier
      x = push_op(1, DVM_TLBI);
      env.nodes[2].hold_part1[x.part1] = cycle + 200;
      wait_op(x, 1);
      bad = push_op(1, sync ? DVM_SYNC : DVM_TLBI);
      if (check) bad.bad_check = 1;
      else bad.poison = 1;

      // Both faults on one payload are one event
      if (round == 2) begin
        bad.bad_check = 1;
        bad.poison    = 1;
      end
      wait_op(bad);
      expect_comp_err(bad, RESP_ERR_NDERR);
      if (bad.first_snoop >= 0)
        tb_error($sformatf("%s with a bad payload was broadcast", bad.name()));
      if (sync && bad.comp_cycle < x.comp_cycle)
        tb_error("a Sync with a bad payload completes before the operation it covers");
      after = push_op(1, sync ? DVM_SYNC : DVM_TLBI);
      wait_op(after);
      expect_comp_err(after, RESP_ERR_OK);
      wait_quiet("payload error round");
      check_log();
    end
    traffic(10, "traffic after the payload errors");
    check_log();
  endtask

  task automatic test_err_resp(bit early);
    bh_dvm_op x;
    bh_dvm_op sync;
    cfg.early_comp = early;
    bring_up();
    for (int round = 0; round < 3; round++) begin
      x = push_op(0, DVM_TLBI);
      env.nodes[round+1].err_part1[x.part1] = 1;
      wait_op(x);
      expect_comp_err(x, early ? RESP_ERR_OK : RESP_ERR_NDERR);
      sync = push_op(0, DVM_SYNC);
      wait_op(sync);
      expect_comp_err(sync, early ? RESP_ERR_NDERR : RESP_ERR_OK);
      check_log();
    end

    // RespErr on the Sync broadcast itself
    sync = push_op(0, DVM_SYNC);
    env.nodes[3].err_part1[sync.part1] = 1;
    wait_op(sync);
    expect_comp_err(sync, RESP_ERR_NDERR);
    env.nodes[3].err_part1.delete();
    check_log();
    traffic(10, "traffic after the answer errors");
    check_log();
  endtask

  task automatic test_err_stray_resp();
    rsp_flit_t flit;
    bring_up();
    for (int round = 0; round < 3; round++) begin
      flit        = '0;
      flit.tgt_id = cfg.home_id[NODEID_W-1:0];
      flit.src_id = NODEID_W'(round + 3);
      flit.txn_id = TXNID_W'((round == 2) ? cfg.entries : round * 3);
      flit.opcode = RSP_SNP_RESP;
      env.sb.stray_expected++;
      env.mesh.rxrsp.push(flit);
      cycles(20);
      check_log();
    end
    traffic(10, "traffic after the stray answers");
    check_log();
  endtask

  task automatic test_err_unknown_payload();
    dat_flit_t flit;
    bring_up();
    for (int round = 0; round < 3; round++) begin
      flit            = '0;
      flit.tgt_id     = cfg.home_id[NODEID_W-1:0];
      flit.src_id     = NODEID_W'(round + 2);
      flit.txn_id     = TXNID_W'((round == 2) ? cfg.entries + 5 : round + 1);
      flit.opcode     = DAT_NON_COPY_BACK_WR_DATA;
      flit.be         = BE_W'(8'hFF);
      flit.data       = DATA_W'(52'h1234);
      flit.data_check = data_check_gen(flit.data);
      env.sb.unknown_payload_expected++;
      env.mesh.rxdat.push(flit);
      cycles(20);
      check_log();
    end

    // A DAT and an RSP opcode that the node never waits for
    begin
      dat_flit_t data;
      rsp_flit_t answer;
      data            = '0;
      data.tgt_id     = cfg.home_id[NODEID_W-1:0];
      data.src_id     = 1;
      data.opcode     = DAT_COPY_BACK_WR_DATA;
      data.data_check = data_check_gen(data.data);
      env.sb.unknown_payload_expected++;
      env.mesh.rxdat.push(data);
      cycles(20);
      check_log();
      answer        = '0;
      answer.tgt_id = cfg.home_id[NODEID_W-1:0];
      answer.src_id = 2;
      answer.opcode = RSP_COMP_ACK;
      env.sb.unknown_payload_expected++;
      env.mesh.rxrsp.push(answer);
      cycles(20);
      check_log();
    end
    traffic(10, "traffic after the unknown payloads");
    check_log();
  endtask

  // A 16th TXSNP credit is ignored and logged
  task automatic test_err_link();
    env.mesh.txsnp.depth = MAX_LCRD + 1;
    env.mesh.txsnp.hold_pct = 0;
    bring_up();
    cycles(40);
    env.ref_model.expect_event(ERR_LINK_PROTOCOL, 0);
    check_log();
    traffic(20, "traffic after the excess credit");
    check_log();
  endtask

  // ---------------------------------------------------------------------------
  // Measurements
  // ---------------------------------------------------------------------------
  function automatic int worst(int samples[$]);
    int value;
    value = -1;
    foreach (samples[k]) if (samples[k] > value) value = samples[k];
    return value;
  endfunction

  task automatic test_latency();
    bh_dvm_op op;
    bh_dvm_op held         [$];
    int       p1_samples;
    int       comp_samples;
    int       dbid_samples;
    bring_up();

    // Broadcasts to the other members, and Syncs of one requester
    for (int round = 0; round < 16; round++) begin
      op = push_op(round % cfg.nodes, DVM_TYPE_W'(round % 4));
      wait_op(op);
      wait_quiet("latency round");
      cycles(10);
    end
    for (int round = 0; round < 4; round++) begin
      op = push_op(round % cfg.nodes, DVM_SYNC);
      wait_op(op);
      wait_quiet("Sync latency round");
      cycles(10);
    end

    // Bad requests, early Comps and payload errors
    for (int round = 0; round < 2; round++) begin
      op = push_op(1, DVM_TLBI);
      op.opcode = REQ_EVICT;
      wait_op(op);
      cycles(10);
      op = push_op(2, DVM_BPI);
      op.poison = 1;
      wait_op(op);
      cycles(10);
    end
    write_early(1);
    for (int round = 0; round < 4; round++) begin
      op = push_op(round % cfg.nodes, DVM_TYPE_W'(round % 4));
      wait_op(op);
      wait_quiet("early Comp round");
      cycles(10);
    end
    write_early(0);

    // Every entry waits for its payload, so one more DVMOp is retried. The
    // queue and TXRSP then fill, so only the RetryAck of this round is a
    // sample.
    p1_samples   = env.sb.lat_p1.size();
    comp_samples = env.sb.lat_comp.size();
    dbid_samples = env.sb.lat_dbid.size();
    for (int k = 0; k < cfg.entries; k++) begin
      op = push_op(1, DVM_PICI);
      op.hold_payload = 1;
      held.push_back(op);
    end
    foreach (held[k]) wait_op(held[k], 1);
    cycles(10);
    op = push_op(2, DVM_TLBI);
    while (env.sb.lat_retry_ack.size() == 0 && !op.have_dbid) cycles(1);
    foreach (held[k]) held[k].hold_payload = 0;
    wait_quiet("retry round");
    while (env.sb.lat_p1.size() > p1_samples) void'(env.sb.lat_p1.pop_back());
    while (env.sb.lat_comp.size() > comp_samples) void'(env.sb.lat_comp.pop_back());
    while (env.sb.lat_dbid.size() > dbid_samples) void'(env.sb.lat_dbid.pop_back());

    // No target: the requester is the only member
    env.sysco.depart(cfg.node_id(1));
    env.sysco.depart(cfg.node_id(2));
    wait_settled();
    for (int round = 0; round < 4; round++) begin
      op = push_op(0, DVM_TYPE_W'(round % 4));
      wait_op(op);
      cycles(10);
    end

    report_latency("DBIDRESP", env.sb.lat_dbid, DBID_BUDGET, 20);
    report_latency("RETRYACK", env.sb.lat_retry_ack, DBID_BUDGET, 1);
    report_latency("BAD_REQUEST_COMP", env.sb.lat_bad_comp, DBID_BUDGET, 2);
    report_latency("FIRST_P1", env.sb.lat_p1, P1_BUDGET, 20);
    report_latency("QUICK_COMP", env.sb.lat_quick_comp, P1_BUDGET, 10);
    report_latency("COMP", env.sb.lat_comp, COMP_BUDGET, 16);
    report_latency("SYNC_COMP", env.sb.lat_sync_comp, COMP_BUDGET, 4);
    check_log();
  endtask

  function void report_latency(string what, int samples[$], int budget, int least);
    int value;
    value = worst(samples);
    $display("DVM_LATENCY_%s %0d (budget %0d, %0d samples)", what, value, budget, samples.size());
    if (samples.size() < least)
      tb_error($sformatf("%s: %0d samples, expected at least %0d", what, samples.size(), least));
    else if (value > budget)
      tb_error($sformatf("%s after %0d cycles, budget %0d", what, value, budget));
  endfunction

  // TXSNP busy in the cycles in which some operation has its payload in and
  // has not sent its last snoop
  task automatic test_busy();
    bit ready[longint];
    int busy;
    bring_up();
    traffic(cfg.ops_per_node, "broadcast load");
    foreach (env.ref_model.registered[k]) begin
      bh_dvm_op op;
      op = env.ref_model.registered[k];
      if (op.is_sync || op.last_snoop < 0) continue;
      for (longint c = op.payload_cycle + 1; c <= op.last_snoop; c++) ready[c] = 1;
    end
    busy = 0;
    foreach (env.sb.snoop_cycles[k]) if (ready.exists(env.sb.snoop_cycles[k])) busy++;
    $display("DVM_TXSNP_BUSY %0d of %0d ready cycles (%0d%%, target %0d%%)", busy, ready.size(),
             ready.size() ? busy * 100 / ready.size() : 0, BUSY_TARGET_PCT);
    if (ready.size() < 2000) tb_error($sformatf("only %0d ready cycles measured", ready.size()));
    else if (busy * 100 < BUSY_TARGET_PCT * ready.size())
      tb_error("TXSNP busy below the target while broadcasts are ready");
    check_log();
  endtask

  // One Sync from each of DVM_ENTRIES nodes at once, with every node a member
  task automatic test_sync_merge();
    int most;
    int senders;
    bring_up();
    senders = (cfg.entries < cfg.nodes) ? cfg.entries : cfg.nodes;
    for (int n = 0; n < senders; n++) void'(push_op(n, DVM_SYNC));
    wait_quiet("Syncs from many nodes");
    most = 0;
    foreach (env.sb.sync_p1_to[n]) if (env.sb.sync_p1_to[n] > most) most = env.sb.sync_p1_to[n];
    $display(
        "DVM_SYNC_MERGE %0d Syncs from %0d of %0d nodes, %0d Sync broadcasts, at most %0d per target (limit %0d)",
        env.sb.comps, senders, cfg.nodes, env.sb.sync_broadcasts, most, SYNC_MERGE_LIMIT);
    if (env.sb.comps != senders)
      tb_error($sformatf("%0d Comps for %0d Syncs", env.sb.comps, senders));
    if (most > SYNC_MERGE_LIMIT || env.sb.sync_broadcasts > SYNC_MERGE_LIMIT)
      tb_error("more Sync broadcasts than the limit");
    check_log();
  endtask

  // Saturation load: every node keeps its requests outstanding with
  // AllowRetry set, node 0 at QoS 0
  task automatic test_retry_bound();
    bring_up();
    traffic(cfg.ops_per_node, "saturation load");
    $display("DVM_RETRY_WORST %0d cycles (bound %0d), %0d retries, %0d grants", env.sb.grant_worst,
             cfg.retry_bound, env.sb.retry_count, env.sb.grant_count);
    if (cfg.qos_zero_node >= 0) begin
      if (!env.sb.grant_worst_node.exists(cfg.qos_zero_node))
        tb_error($sformatf("node %0d at QoS 0 was never retried", cfg.qos_zero_node));
      else
        $display(
            "DVM_RETRY_WORST_QOS0 %0d cycles (node %0d)",
            env.sb.grant_worst_node[cfg.qos_zero_node],
            cfg.qos_zero_node
        );
    end
    if (env.sb.retry_count < 100)
      tb_error($sformatf("only %0d retries at saturation", env.sb.retry_count));
    if (env.sb.grant_worst > cfg.retry_bound) tb_error("a retried DVMOp waited past the bound");
    check_log();
  endtask

  // ===========================================================================
  // Further scenarios
  // ===========================================================================
  `include "bh_dvm_test_cover.svh"
  `include "bh_dvm_test_more.svh"
  `include "bh_dvm_test_lines.svh"
  `include "bh_dvm_test_review.svh"

endclass
