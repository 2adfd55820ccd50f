// =============================================================================
// bh_dvm_test_cover.svh : DVM node scenarios for cover points
// =============================================================================
// Included in the body of bh_dvm_test.

task automatic run_cover_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "cover_op_kinds":    cover_op_kinds();
    "cover_sync_groups": cover_sync_groups();
    "cover_retry_qos":   cover_retry_qos();
    "cover_sysco":       cover_sysco();
    "cover_errors":      cover_errors();
    "cover_meet":        cover_meet();
    default:             found = 1'b0;
  endcase
endtask

// =============================================================================
// Every operation type and every way a Comp can come
// =============================================================================
task automatic cover_op_kinds();
  logic     [DVM_TYPE_W-1:0] kinds[4] = '{DVM_TLBI, DVM_BPI, DVM_PICI, DVM_VICI};
  bh_dvm_op                  op;
  bh_dvm_op                  sync;
  bring_up();
  write_early(0);

  // Early Comp off: answered by every target, answered with RespErr, and
  // a poisoned payload that is never broadcast
  foreach (kinds[k]) begin
    op = push_op(0, kinds[k]);
    wait_op(op);
    expect_comp_err(op, RESP_ERR_OK);
    if (op.first_snoop < 0) tb_error($sformatf("%s reached no target", op.name()));

    op = push_op(1, kinds[k]);
    env.nodes[2].err_part1[op.part1] = 1;
    wait_op(op);
    expect_comp_err(op, RESP_ERR_NDERR);
    check_log();

    op = push_op(2, kinds[k]);
    op.poison = 1;
    wait_op(op);
    expect_comp_err(op, RESP_ERR_NDERR);
    if (op.first_snoop >= 0) tb_error($sformatf("%s with a bad payload was broadcast", op.name()));
    check_log();
  end

  // Syncs with early Comp off: answered OK, answered with RespErr, and
  // with a poisoned payload
  sync = push_op(1, DVM_SYNC);
  wait_op(sync);
  expect_comp_err(sync, RESP_ERR_OK);
  sync = push_op(0, DVM_SYNC);
  env.nodes[3].err_part1[sync.part1] = 1;
  wait_op(sync);
  expect_comp_err(sync, RESP_ERR_NDERR);
  env.nodes[3].err_part1.delete(sync.part1);
  check_log();
  sync = push_op(2, DVM_SYNC);
  sync.poison = 1;
  wait_op(sync);
  expect_comp_err(sync, RESP_ERR_NDERR);
  check_log();

  // Early Comp on, and a target RespErr after an early Comp, which the
  // requester's next Sync reports
  write_early(1);
  cycles(4);
  foreach (kinds[k]) begin
    op = push_op(3, kinds[k]);
    wait_op(op);
    expect_comp_err(op, RESP_ERR_OK);
    if (!op.went_early) tb_error($sformatf("%s had no early Comp", op.name()));
  end
  op = push_op(0, DVM_BPI);
  env.nodes[1].err_part1[op.part1] = 1;
  wait_op(op);
  expect_comp_err(op, RESP_ERR_OK);
  while (op.answers_done() < 0) cycles(1);
  cycles(10);
  sync = push_op(0, DVM_SYNC);
  wait_op(sync);
  expect_comp_err(sync, RESP_ERR_NDERR);
  check_log();
  sync = push_op(1, DVM_SYNC);
  wait_op(sync);
  expect_comp_err(sync, RESP_ERR_OK);
  wait_quiet("early Comp round");

  // Only the requester is a member, so nothing has a target, in both modes
  for (int n = 1; n < cfg.nodes; n++) env.sysco.depart(cfg.node_id(n));
  wait_settled();
  for (int mode = 1; mode >= 0; mode--) begin
    write_early(mode[0]);
    cycles(4);
    foreach (kinds[k]) begin
      op = push_op(0, kinds[k]);
      wait_op(op);
      expect_comp_err(op, RESP_ERR_OK);
      if (op.first_snoop >= 0) tb_error($sformatf("%s with no target was broadcast", op.name()));
    end
    sync = push_op(0, DVM_SYNC);
    wait_op(sync);
    expect_comp_err(sync, RESP_ERR_OK);
  end
  wait_quiet("operations with no target");

  // A bad request and a resend with no grant
  op = push_op(1, DVM_TLBI);
  op.opcode = REQ_EVICT;
  wait_op(op);
  expect_comp_err(op, RESP_ERR_NDERR);
  check_log();
  op = push_op(1, DVM_TLBI);
  op.no_grant = 1;
  wait_op(op);
  expect_comp_err(op, RESP_ERR_NDERR);
  check_log();

  for (int n = 1; n < cfg.nodes; n++) env.sysco.enter(cfg.node_id(n));
  wait_settled();
  traffic(6, "traffic after the Comp kinds");
  final_syncs();
  check_counters();
  check_log();
endtask

// =============================================================================
// Sync groups of one to five requesters, and barriers that wait or not
// =============================================================================
task automatic cover_sync_groups();
  localparam int HOLD = 150;
  bh_dvm_op x;
  bh_dvm_op first;
  bh_dvm_op syncs     [$];
  int       baseline  [$];
  int       expected  [$];
  int       broadcasts;
  int       lead;
  int       holder;
  bring_up();
  lead   = cfg.nodes - 1;
  holder = cfg.nodes - 2;

  for (int size = 1; size <= 4; size++) begin
    count_sync_snoops(baseline);
    broadcasts = env.sb.sync_broadcasts;

    // The lead node's Sync alone, held by a TLBI that one target answers late
    x = push_op(lead, DVM_TLBI);
    env.nodes[holder].hold_part1[x.part1] = cycle + HOLD;
    wait_op(x, 1);
    first = push_op(lead, DVM_SYNC);
    while (!first.payload_in) cycles(1);
    cycles(20);
    if (first.comp_seen) tb_error($sformatf("%s completes before %s", first.name(), x.name()));

    // Syncs of that many requesters gather in the next group, the last with
    // two Syncs of node 0
    syncs.delete();
    for (int r = 0; r < size; r++) syncs.push_back(push_op(r, DVM_SYNC));
    if (size == 4) syncs.push_back(push_op(0, DVM_SYNC));
    wait_quiet($sformatf("Sync group of %0d requesters", size));

    // The lead node is left out of its own group's broadcast, and node 0
    // of a group that is its own
    expected.delete();
    foreach (env.nodes[k]) begin
      expected.push_back((k == lead ? 0 : 1) + (size == 1 && k == 0 ? 0 : 1));
    end
    expect_sync_snoops(baseline, expected, $sformatf("groups of 1 and %0d requesters", size));
    if (env.sb.sync_broadcasts - broadcasts != 2)
      tb_error($sformatf(
               "%0d Sync broadcasts for two groups", env.sb.sync_broadcasts - broadcasts));
    foreach (syncs[k]) begin
      expect_comp_err(syncs[k], RESP_ERR_OK);
      if (syncs[k].comp_cycle < first.comp_cycle)
        tb_error($sformatf("%s completes before %s", syncs[k].name(), first.name()));
    end
    if (first.comp_cycle < x.comp_cycle)
      tb_error($sformatf("%s completes before %s", first.name(), x.name()));
  end

  // A barrier held by an operation whose payload comes after the group closed
  x = push_op(1, DVM_VICI);
  x.hold_payload = 1;
  wait_op(x, 1);
  first = push_op(1, DVM_SYNC);
  while (!first.payload_in) cycles(1);
  cycles(40);
  if (first.comp_seen) tb_error($sformatf("%s completes before %s has a payload", first.name(),
                                          x.name()));
  x.hold_payload = 0;
  wait_op(first);
  expect_comp_err(first, RESP_ERR_OK);
  if (first.comp_cycle < x.comp_cycle)
    tb_error($sformatf("%s completes before %s", first.name(), x.name()));
  wait_quiet("barrier on a payload");
  check_counters();
  check_log();
endtask

// =============================================================================
// RetryAck and PCrdGrant at every QoS, and grants after aging
// =============================================================================
logic [QOS_W-1:0] cover_grant_qos   [$];
int               cover_grant_node  [$];
bit               cover_grant_watch;

task automatic cover_watch_grants();
  cover_grant_watch = 1;
  fork
    while (cover_grant_watch) begin
      rsp_flit_t flit;
      @(posedge env.clock_vif.clk);
      if (env.sb.txrsp_vif.flitv === 1'b1) begin
        flit = rsp_flit_t'(env.sb.txrsp_vif.flit);
        if (flit.opcode == RSP_PCRD_GRANT) begin
          cover_grant_qos.push_back(flit.qos);
          cover_grant_node.push_back(int'(flit.tgt_id));
        end
      end
    end
  join_none
endtask

task automatic cover_retry_with_qos(int node, int qos, ref bh_dvm_op ops[$]);
  bh_dvm_op op;
  op = push_op(node, DVM_TLBI);
  op.qos = qos;
  ops.push_back(op);
  while (op.retries == 0 && !op.have_dbid) cycles(1);
  if (op.retries == 0) tb_error($sformatf("%s got an entry while every entry was taken", op.name()));
endtask

// Index of the next PCrdGrant, or -1 when none comes
task automatic cover_next_grant(output int index);
  localparam int GRANT_WAIT_LIMIT = 2000;
  int seen;
  seen  = cover_grant_qos.size();
  index = -1;
  for (int waited = 0; waited < GRANT_WAIT_LIMIT && cover_grant_qos.size() == seen; waited++)
    cycles(1);
  if (cover_grant_qos.size() > seen) index = seen;
endtask

task automatic cover_retry_qos();
  localparam int QOS_LEVELS = 16;
  localparam int THRESHOLD = 200;
  bh_dvm_op held   [$];
  bh_dvm_op retried[$];
  int       first;
  if (cfg.nodes < QOS_LEVELS + 2) begin
    tb_error($sformatf("cover_retry_qos needs %0d nodes", QOS_LEVELS + 2));
    return;
  end
  bring_up();
  cover_watch_grants();

  // One retried request per QoS, none of them aged: grants in QoS order
  env.apb.write(DVM_REG_AGING, 32'h0000_FFFF);
  held.delete();
  fill_entries(0, held);
  for (int qos = 0; qos < QOS_LEVELS; qos++) cover_retry_with_qos(qos + 2, qos, retried);
  first = cover_grant_qos.size();
  foreach (held[k]) held[k].hold_payload = 0;
  wait_quiet("grants in QoS order");
  if (cover_grant_qos.size() - first != QOS_LEVELS)
    tb_error($sformatf("%0d grants for %0d retries", cover_grant_qos.size() - first, QOS_LEVELS));
  for (int k = first; k < cover_grant_qos.size(); k++) begin
    int node;
    node = cover_grant_node[k];
    if (int'(cover_grant_qos[k]) != node - 2)
      tb_error($sformatf("PCrdGrant to node %0d with QoS %0d, its request had %0d", node,
                         cover_grant_qos[k], node - 2));
    if (k > first && cover_grant_qos[k] >= cover_grant_qos[k-1])
      tb_error($sformatf("PCrdGrant at QoS %0d after one at QoS %0d with nothing aged",
                         cover_grant_qos[k], cover_grant_qos[k-1]));
  end

  // An aged record at QoS 0 is served before fresh records at QoS 15. The
  // granted requests hold their payloads, so that every grant waits for one
  // of the entries released below.
  env.apb.write(DVM_REG_AGING, THRESHOLD);
  retried.delete();
  held.delete();
  fill_entries(0, held);
  cover_retry_with_qos(2, 0, retried);
  cycles(THRESHOLD + 60);
  for (int node = 3; node < 6; node++) cover_retry_with_qos(node, QOS_LEVELS - 1, retried);
  foreach (retried[k]) retried[k].hold_payload = 1;
  cycles(10);
  held[0].hold_payload = 0;
  cover_next_grant(first);
  if (first < 0 || cover_grant_node[first] != 2)
    tb_error("the aged record at QoS 0 was not granted first");

  // The records at QoS 15 age in turn and are served as aged records
  cycles(THRESHOLD + 60);
  held[1].hold_payload = 0;
  cover_next_grant(first);
  if (first < 0 || cover_grant_node[first] < 3 || cover_grant_node[first] > 5)
    tb_error("no aged record at QoS 15 was granted");
  foreach (held[k]) held[k].hold_payload = 0;
  foreach (retried[k]) retried[k].hold_payload = 0;
  wait_quiet("grants after aging");
  cover_grant_watch = 0;
  env.apb.write(DVM_REG_AGING, APB_DATA_W'(AGING_RESET));
  check_counters();
  check_log();
endtask

// =============================================================================
// Every SYSCOREQ and SYSCOACK step, idle and with operations in flight
// =============================================================================
// A one-cycle request from a node outside the domain. The port is forced at
// falling edges, and the driver's held flag stays set meanwhile, so that it
// accepts an acknowledge that rises after the request fell (datasheet
// section 6.1). The reference model never sees the request, so the node is
// never expected as a target.
task automatic cover_short_request(int node);
  localparam int RISE_LIMIT = 3;
  localparam int FALL_LIMIT = 5;
  int rise_at;
  int fall_at;
  if (env.sysco.state[node] != bh_dvm_sysco::SYSCO_OUT || env.dom_vif.syscoack[node] !== 1'b0)
  begin
    tb_error($sformatf("node %0d is not out of the domain for a short request", node));
    return;
  end
  @(negedge env.clock_vif.clk);
  env.sysco.req_now[node]    = 1;
  env.sysco.rejoin[node]     = 1;
  env.dom_vif.syscoreq[node] = 1'b1;
  @(negedge env.clock_vif.clk);
  env.dom_vif.syscoreq[node] = 1'b0;
  // Cycles after the request was sampled high, seen after each rising edge
  rise_at = -1;
  fall_at = -1;
  for (int waited = 1; waited <= 20 && fall_at < 0; waited++) begin
    @(negedge env.clock_vif.clk);
    env.dom_vif.syscoreq[node] = 1'b0;
    if (env.dom_vif.syscoack[node] === 1'b1 && rise_at < 0) rise_at = waited;
    if (env.dom_vif.syscoack[node] === 1'b0 && rise_at >= 0) fall_at = waited;
  end
  env.sysco.req_now[node] = 0;
  env.sysco.rejoin[node]  = 0;
  if (rise_at < 0) tb_error($sformatf("SYSCOACK[%0d] never rose after a short request", node));
  else if (rise_at > RISE_LIMIT)
    tb_error($sformatf("SYSCOACK[%0d] rose %0d cycles after a short request", node, rise_at));
  if (rise_at >= 0 && fall_at < 0)
    tb_error($sformatf("SYSCOACK[%0d] stays high after a short request", node));
  else if (fall_at - 1 > FALL_LIMIT)
    tb_error($sformatf("SYSCOACK[%0d] fell %0d cycles after its request fell", node, fall_at - 1));
endtask

// Leave with the request raised again before the acknowledge falls
task automatic cover_held_request(int node);
  int rejoins;
  int saved;
  saved = cfg.rejoin_pct;
  cfg.rejoin_pct = 100;
  rejoins = env.sysco.rejoins;
  for (int attempt = 0; attempt < 10 && env.sysco.rejoins == rejoins; attempt++) begin
    env.sysco.enter(node);
    wait_settled();
    env.sysco.depart(node);
    while (env.sysco.state[node] == bh_dvm_sysco::SYSCO_IN) cycles(1);
    wait_settled();
  end
  cfg.rejoin_pct = saved;
  if (env.sysco.rejoins == rejoins)
    tb_error($sformatf("node %0d never raised SYSCOREQ again before SYSCOACK fell", node));
endtask

task automatic cover_join_and_leave(int node, int dwell = 0);
  env.sysco.enter(node);
  wait_settled();
  cycles(dwell);
  env.sysco.depart(node);
  wait_settled();
endtask

task automatic cover_sysco();
  localparam int OUTSIDE_ID = 100;
  int busy_nodes[3] = '{0, 4, 5};
  int steps;
  bring_up(0);

  // Idle: a full handshake, a held request and a short request
  cover_join_and_leave(cfg.node_id(1));
  cover_held_request(cfg.node_id(2));
  env.sysco.depart(cfg.node_id(2));
  wait_settled();
  cover_short_request(cfg.node_id(3));
  cycles(10);

  // A NodeID outside rn_strap, with no node model, is never acknowledged
  if (cfg.strap[OUTSIDE_ID]) tb_error($sformatf("NodeID %0d is in rn_strap", OUTSIDE_ID));
  env.sysco.enter(OUTSIDE_ID);
  cycles(20);
  if (env.dom_vif.syscoack[OUTSIDE_ID] !== 1'b0)
    tb_error($sformatf("SYSCOACK[%0d] rose outside rn_strap", OUTSIDE_ID));
  env.sysco.depart(OUTSIDE_ID);
  wait_settled();

  // The same with operations in flight and slow answers
  foreach (busy_nodes[k]) env.sysco.enter(cfg.node_id(busy_nodes[k]));
  wait_settled();
  foreach (busy_nodes[k]) env.nodes[busy_nodes[k]].ops_left = cfg.ops_per_node;
  cycles(100);
  steps = 0;
  while (!env.quiet() && steps < 4) begin
    cover_join_and_leave(cfg.node_id(1), 60);
    cover_held_request(cfg.node_id(2));
    env.sysco.depart(cfg.node_id(2));
    wait_settled();
    cover_short_request(cfg.node_id(3));
    steps++;
  end
  if (steps < 2) tb_error($sformatf("only %0d rounds of handshakes during traffic", steps));
  wait_quiet("traffic with handshakes");
  final_syncs();
  report_traffic();
  check_counters();
  check_log();
endtask

// =============================================================================
// Every error type, in the log, in IRQ_STATUS and on irq
// =============================================================================
task automatic cover_errors();
  bh_dvm_op  op;
  req_flit_t request;
  dat_flit_t payload;
  rsp_flit_t answer;

  // A 16th TXSNP credit
  env.mesh.txsnp.depth    = MAX_LCRD + 1;
  env.mesh.txsnp.hold_pct = 0;
  bring_up();
  cycles(40);
  env.ref_model.expect_event(ERR_LINK_PROTOCOL, 0);
  check_log();

  // Unsupported opcode, then AllowRetry 0 with no grant
  op = push_op(1, DVM_TLBI);
  op.opcode = REQ_READ_SHARED;
  wait_op(op);
  expect_comp_err(op, RESP_ERR_NDERR);
  check_log();
  op = push_op(2, DVM_VICI);
  op.no_grant = 1;
  wait_op(op);
  expect_comp_err(op, RESP_ERR_NDERR);
  check_log();

  // PCrdReturn with no credit granted
  request           = '0;
  request.tgt_id    = cfg.home_id[NODEID_W-1:0];
  request.src_id    = 3;
  request.opcode    = REQ_PCRD_RETURN;
  request.pcrd_type = DVM_PCRD_TYPE;
  env.mesh.rxreq.push(request);
  cycles(20);
  check_log();

  // Payload for a DBID beyond the entries
  payload            = '0;
  payload.tgt_id     = cfg.home_id[NODEID_W-1:0];
  payload.src_id     = 4;
  payload.txn_id     = TXNID_W'(cfg.entries + 3);
  payload.opcode     = DAT_NON_COPY_BACK_WR_DATA;
  payload.be         = BE_W'(8'hFF);
  payload.data_check = data_check_gen(payload.data);
  env.sb.unknown_payload_expected++;
  env.mesh.rxdat.push(payload);
  cycles(20);
  check_log();

  // DataCheck error on the payload
  op = push_op(1, DVM_PICI);
  op.bad_check = 1;
  wait_op(op);
  expect_comp_err(op, RESP_ERR_NDERR);
  check_log();

  // Target RespErr
  op = push_op(0, DVM_TLBI);
  env.nodes[5].err_part1[op.part1] = 1;
  wait_op(op);
  expect_comp_err(op, RESP_ERR_NDERR);
  check_log();

  // SnpResp on the Sync context, which owes nothing
  answer        = '0;
  answer.tgt_id = cfg.home_id[NODEID_W-1:0];
  answer.src_id = 2;
  answer.txn_id = TXNID_W'(cfg.entries);
  answer.opcode = RSP_SNP_RESP;
  env.sb.stray_expected++;
  env.mesh.rxrsp.push(answer);
  cycles(20);
  check_log();

  traffic(6, "traffic after the errors");
  check_counters();
  check_log();
endtask

// =============================================================================
// Changes that meet operations in flight
// =============================================================================
// Targets finish every pair before answering it (+LAZY_PCT=0 in the list).
// An ENABLE bit may be cleared at any time (datasheet section 6.2).
task automatic cover_meet();
  localparam int ROUNDS = 4;
  node_vec_t mask;
  int        rounds;
  bit        early;

  // Few TXSNP credits, so that a P2 sometimes waits for one
  env.mesh.txsnp.depth    = 3;
  env.mesh.txsnp.hold_pct = 30;
  bring_up();
  foreach (env.nodes[k]) env.nodes[k].ops_left = cfg.ops_per_node;
  early  = cfg.early_comp;
  rounds = 0;
  while (!env.quiet() && rounds < ROUNDS) begin
    cycles($urandom_range(60, 20));
    early = !early;
    write_early(early);

    // One node leaves the enable mask for a while
    mask = '1;
    mask[cfg.node_id(rounds % cfg.nodes)] = 1'b0;
    write_enable(mask);
    cycles($urandom_range(60, 20));
    write_enable('1);

    // The TX link, then the RX link, taken down and up again
    env.apb.write(DVM_REG_CTRL, (APB_DATA_W'(1) << DVM_CTRL_TX_DEACT) |
                  (APB_DATA_W'(early) << DVM_CTRL_EARLY_COMP));
    cycles($urandom_range(40, 10));
    env.apb.write(DVM_REG_CTRL, APB_DATA_W'(early) << DVM_CTRL_EARLY_COMP);
    cycles($urandom_range(60, 20));
    env.mesh.ctl.want_down = 1;
    cycles($urandom_range(40, 10));
    env.mesh.ctl.want_down = 0;
    rounds++;
  end
  if (rounds < ROUNDS) tb_error($sformatf("traffic ended after %0d rounds of changes", rounds));
  if (env.mesh.ctl.in_stops == 0 || env.mesh.ctl.out_stops == 0) tb_error("a link never reached STOP");
  wait_quiet("traffic with changes");
  final_syncs();
  report_traffic();
  check_counters();
  check_log();
endtask
