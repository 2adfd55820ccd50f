// =============================================================================
// bh_dvm_test_more.svh : further DVM node scenarios
// =============================================================================
// Included in the body of bh_dvm_test.

task automatic run_more_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "grant_order":     test_grant_order();
    "enable_barrier":  test_enable_barrier();
    "strap_toggle":    test_strap_toggle();
    "sync_group_qos":  test_sync_group_qos();
    "sticky_deferred": test_sticky_deferred();
    "error_priority":  test_error_priority();
    "sysco_pulse":     test_sysco_pulse();
    "reg_map":         test_reg_map();
    default:           found = 1'b0;
  endcase
endtask

// =============================================================================
// P-credit grant order
// =============================================================================
// Every entry holds an operation whose payload is held, so each request of a
// phase is retried. Entries are then freed one at a time, and each free entry
// gives exactly one grant, whose NodeID is compared with the ledger rules.
localparam int GRANT_WAIT_LIMIT = 2000;
localparam int GRANT_SPACING = 2;
localparam int AGING_OFF = 16'hFFFF;

int       grant_log        [$];
int       grant_qos        [$];
longint   grant_cycle      [$];
int       grant_asks;
bh_dvm_op grant_pool       [$];
bh_dvm_op grant_asked      [$];

// Ledger records as the datasheet keeps them: owed count and the highest QoS
// retried since the record last became owed
int       record_owed[int];
int       record_qos[int];

task automatic watch_grants();
  fork
    forever begin
      rsp_flit_t flit;
      @(posedge env.clock_vif.clk);
      flit = env.sb.txrsp_vif.flit;
      if (env.clock_vif.rst_n === 1'b1 && env.sb.txrsp_vif.flitv === 1'b1 &&
          flit.opcode == RSP_PCRD_GRANT)
        note_grant(int'(flit.tgt_id), int'(flit.qos));
    end
  join_none
endtask

function void note_grant(int node, int qos);
  if (grant_cycle.size() > 0 && cycle - grant_cycle[$] < GRANT_SPACING)
    tb_error(
        $sformatf(
        "PCrdGrant to node %0d %0d cycle after the previous one", node, cycle - grant_cycle[$]));
  if (record_owed.exists(node) && record_owed[node] > 0) begin
    if (qos != record_qos[node])
      tb_error(
          $sformatf(
          "PCrdGrant to node %0d with QoS %0d, its record holds %0d", node, qos, record_qos[node]
          ));
    record_owed[node]--;
  end
  grant_log.push_back(node);
  grant_qos.push_back(qos);
  grant_cycle.push_back(cycle);
endfunction

function bh_dvm_op ask_credit(int node, int qos);
  bh_dvm_op op;
  op              = env.nodes[node].make_op(DVM_TLBI);
  op.qos          = qos;
  op.hold_payload = 1;
  env.nodes[node].enqueue(op);
  grant_asked.push_back(op);
  grant_asks++;
  if (!record_owed.exists(op.src) || record_owed[op.src] == 0) begin
    record_owed[op.src] = 0;
    record_qos[op.src]  = qos;
  end else if (qos > record_qos[op.src]) record_qos[op.src] = qos;
  record_owed[op.src]++;
  return op;
endfunction

// Every request of the phase has had its RetryAck
task automatic wait_retried(string what);
  int waited;
  foreach (grant_asked[k]) begin
    waited = 0;
    while (grant_asked[k].retries == 0 && !grant_asked[k].have_dbid && waited < GRANT_WAIT_LIMIT)
    begin
      cycles(1);
      waited++;
    end
    if (grant_asked[k].retries == 0)
      tb_error($sformatf("%s: %s was not retried", what, grant_asked[k].name()));
  end
endtask

// Frees one entry and returns the NodeID of the grant it gives, once the
// granted request has been resent and taken the entry
task automatic free_one(string what, output int granted);
  bh_dvm_op freed;
  int       logged;
  int       waited;
  granted = -1;
  logged = grant_log.size();
  freed = grant_pool.pop_front();
  freed.hold_payload = 0;
  waited = 0;
  while (grant_log.size() == logged && waited < GRANT_WAIT_LIMIT) begin
    cycles(1);
    waited++;
  end
  if (grant_log.size() == logged) begin
    tb_error($sformatf("%s: no PCrdGrant %0d cycles after an entry was freed", what, waited));
    return;
  end
  granted = grant_log[logged];

  // The resend takes the promised entry and keeps it
  waited  = 0;
  while (waited < GRANT_WAIT_LIMIT) begin
    foreach (grant_asked[k]) begin
      if (grant_asked[k].have_dbid) begin
        if (grant_asked[k].src != granted)
          tb_error(
              $sformatf(
              "%s: %s took the entry granted to node %0d", what, grant_asked[k].name(), granted));
        grant_pool.push_back(grant_asked[k]);
        grant_asked.delete(k);
        return;
      end
    end
    cycles(1);
    waited++;
  end
  tb_error($sformatf("%s: the request granted to node %0d never took its entry", what, granted));
endtask

function automatic string node_list(int ids[$]);
  string text;
  text = "";
  foreach (ids[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", ids[k])};
  return text;
endfunction

task automatic expect_grants(int expected[$], string what);
  int granted;
  int seen   [$];
  wait_retried(what);
  foreach (expected[k]) begin
    free_one(what, granted);
    seen.push_back(granted);
  end
  tb_info($sformatf("%s: grants to nodes %s", what, node_list(seen)));
  foreach (expected[k]) begin
    if (seen[k] != expected[k]) begin
      tb_error($sformatf(
               "%s: grants to nodes %s, expected %s", what, node_list(seen), node_list(expected)
               ));
      break;
    end
  end
endtask

// Aged records: one credit per record per turn, in ascending NodeID order
// from wherever the turn starts
task automatic expect_round_robin(int owed[int], int total, string what);
  int granted;
  int seen[$];
  int next;
  wait_retried(what);
  for (int k = 0; k < total; k++) begin
    free_one(what, granted);
    seen.push_back(granted);
    if (k > 0) begin
      next = -1;
      for (int step = 1; step <= DVM_NODES && next < 0; step++) begin
        int id;
        id = (seen[k-1] + step) % DVM_NODES;
        if (owed.exists(id) && owed[id] > 0) next = id;
      end
      if (granted != next)
        tb_error($sformatf(
                 "%s: grant %0d to node %0d after node %0d, expected node %0d",
                 what,
                 k,
                 granted,
                 seen[k-1],
                 next
                 ));
    end
    if (owed.exists(granted)) owed[granted]--;
  end
  tb_info($sformatf("%s: grants to nodes %s", what, node_list(seen)));
endtask

// Several entries freed at once: one grant per entry, highest QoS first
task automatic expect_burst(int expected[$], string what);
  int logged;
  int waited;
  int seen[$];
  int gaps[$];
  wait_retried(what);
  logged = grant_log.size();
  foreach (expected[k]) begin
    bh_dvm_op freed;
    freed = grant_pool.pop_front();
    freed.hold_payload = 0;
  end
  waited = 0;
  while ((grant_log.size() < logged + expected.size() || grant_asked.size() > 0) &&
         waited < GRANT_WAIT_LIMIT) begin
    cycles(1);
    waited++;
    foreach (grant_asked[k]) begin
      if (grant_asked[k].have_dbid) begin
        grant_pool.push_back(grant_asked[k]);
        grant_asked.delete(k);
        break;
      end
    end
  end
  for (int k = logged; k < grant_log.size(); k++) begin
    seen.push_back(grant_log[k]);
    if (k > logged) gaps.push_back(int'(grant_cycle[k] - grant_cycle[k-1]));
  end
  tb_info($sformatf(
          "%s: grants to nodes %s, cycles between them %s", what, node_list(seen), node_list(gaps)
          ));
  if (seen.size() != expected.size() || grant_asked.size() > 0)
    tb_error($sformatf(
             "%s: %0d grants for %0d freed entries, %0d requests left",
             what,
             seen.size(),
             expected.size(),
             grant_asked.size()
             ));
  else
    foreach (expected[k]) begin
      if (seen[k] != expected[k]) begin
        tb_error($sformatf(
                 "%s: grants to nodes %s, expected %s", what, node_list(seen), node_list(expected)
                 ));
        break;
      end
    end
endtask

// Every entry is allocated between phases
task automatic expect_all_busy(string what);
  env.apb.expect_read(DVM_REG_STATUS, 32'hFF, APB_DATA_W'(cfg.entries), $sformatf(
                      "STATUS.BUSY %s", what));
endtask

task automatic test_grant_order();
  int qos_of  [$];
  int expected[$];
  int owed    [int];
  bring_up(0);
  watch_grants();
  fill_entries(0, grant_pool);
  expect_all_busy("with every entry held");

  // Sixteen records at sixteen QoS values, highest first
  env.apb.write(DVM_REG_AGING, AGING_OFF);
  for (int q = 0; q < 16; q++) qos_of.push_back(q);
  qos_of.shuffle();
  for (int n = 1; n <= 16; n++) void'(ask_credit(n, qos_of[n-1]));
  for (int q = 15; q >= 0; q--) begin
    foreach (qos_of[k]) if (qos_of[k] == q) expected.push_back(k + 1);
  end
  expect_grants(expected, "sixteen QoS values");

  // Ties go round-robin after the NodeID last granted
  void'(ask_credit(4, 15));
  void'(ask_credit(2, 7));
  void'(ask_credit(6, 7));
  void'(ask_credit(9, 7));
  void'(ask_credit(11, 3));
  expect_grants('{4, 6, 9, 2, 11}, "QoS ties");

  // A record keeps the highest QoS retried since it became owed
  void'(ask_credit(3, 2));
  void'(ask_credit(3, 14));
  void'(ask_credit(8, 10));
  expect_grants('{3, 3, 8}, "record QoS");

  // An aged record at QoS 0 goes ahead of younger ones at higher QoS
  env.apb.write(DVM_REG_AGING, 32'd300);
  void'(ask_credit(5, 0));
  wait_retried("aged record");
  cycles(350);
  void'(ask_credit(7, 15));
  void'(ask_credit(10, 11));
  void'(ask_credit(12, 13));
  expect_grants('{5, 7, 12, 10}, "aged record");

  // Every record aged: round-robin by NodeID whatever the QoS
  env.apb.write(DVM_REG_AGING, 32'd2);
  void'(ask_credit(1, 0));
  void'(ask_credit(1, 0));
  void'(ask_credit(6, 8));
  void'(ask_credit(6, 8));
  void'(ask_credit(13, 15));
  void'(ask_credit(13, 15));
  void'(ask_credit(16, 4));
  owed[1]  = 2;
  owed[6]  = 2;
  owed[13] = 2;
  owed[16] = 1;
  wait_retried("aged round-robin");
  cycles(16);
  expect_round_robin(owed, 7, "aged round-robin");

  // Six entries freed together, grants at most one every two cycles
  env.apb.write(DVM_REG_AGING, AGING_OFF);
  void'(ask_credit(9, 6));
  void'(ask_credit(2, 12));
  void'(ask_credit(15, 1));
  void'(ask_credit(7, 9));
  void'(ask_credit(11, 14));
  void'(ask_credit(4, 3));
  expect_burst('{11, 2, 7, 9, 4, 15}, "six entries freed at once");
  expect_all_busy("after the grants");

  // Drain
  env.apb.write(DVM_REG_AGING, APB_DATA_W'(AGING_RESET));
  foreach (grant_pool[k]) grant_pool[k].hold_payload = 0;
  wait_quiet("grant order drain");
  if (grant_asked.size() != 0)
    tb_error($sformatf("%0d retried requests were never granted", grant_asked.size()));
  if (grant_log.size() != grant_asks)
    tb_error($sformatf("%0d PCrdGrants for %0d retried requests", grant_log.size(), grant_asks));
  check_log();
endtask

// =============================================================================
// ENABLE written while a Sync waits at its barrier
// =============================================================================
// Node 0 sends X and then a Sync. One target of X holds its answer, so the
// group closes with X in its snapshot and waits. ENABLE is rewritten during
// the wait: X still goes to exactly the members of the old mask and waits for
// every answer. The Sync broadcast starts once the held answer arrives and
// goes to exactly the members of the new mask and the nodes that answered X,
// which owe a Sync whatever their ENABLE bit.
task automatic test_enable_barrier();
  localparam int ROUNDS = 10;
  localparam int HOLD_CYCLES = 400;
  node_vec_t                  old_mask;
  node_vec_t                  new_mask;
  node_vec_t                  members;
  int                         holder;
  int                         targets;
  int                         baseline [$];
  int                         expected [$];
  int                         waited;
  bh_dvm_op                   x;
  bh_dvm_op                   sync;
  logic      [APB_DATA_W-1:0] status;
  bring_up();
  for (int round = 0; round < ROUNDS; round++) begin
    old_mask = '1;
    new_mask = '1;
    for (int k = 1; k < cfg.nodes; k++) begin
      old_mask[cfg.node_id(k)] = $urandom_range(1);
      new_mask[cfg.node_id(k)] = $urandom_range(1);
    end
    holder = cfg.node_id($urandom_range(cfg.nodes - 1, 1));
    old_mask[holder] = 1'b1;
    if (round == 0) new_mask[holder] = 1'b0;
    if (round == 1) new_mask[holder] = 1'b1;
    write_enable(old_mask);
    cycles(8);
    count_sync_snoops(baseline);

    // X reaches the old members, and all but the holder answer it
    x = push_op(0, DVM_TLBI);
    env.nodes[holder].hold_part1[x.part1] = cycle + HOLD_CYCLES;
    targets = 0;
    for (int k = 1; k < cfg.nodes; k++) if (old_mask[cfg.node_id(k)]) targets++;
    waited = 0;
    while ((x.p2_to.size() < targets || x.answer_at.size() < targets - 1) && waited < 1000) begin
      cycles(1);
      waited++;
    end
    sync   = push_op(0, DVM_SYNC);
    waited = 0;
    while (!sync.payload_in && waited < 1000) begin
      cycles(1);
      waited++;
    end
    cycles(8);

    // The group has closed and its barrier waits for the holder
    env.apb.read(DVM_REG_STATUS, status);
    if (status[DVM_STATUS_SYNC_BCAST] !== 1'b1 || status[DVM_STATUS_SYNC_OPEN] !== 1'b0)
      tb_error($sformatf(
               "round %0d: STATUS reads %h while a Sync waits at its barrier", round, status));
    write_enable(new_mask);
    members = member_vector(new_mask);
    env.apb.expect_read(DVM_REG_MEMBER0, '1, members[APB_DATA_W-1:0],
                        "MEMBER0 during the barrier");
    if (sync.comp_seen || x.answer_at.exists(holder))
      tb_error($sformatf("round %0d: the barrier cleared before ENABLE was written", round));
    wait_op(sync);
    wait_quiet($sformatf("ENABLE barrier round %0d", round));

    // X went to the old mask, the Sync broadcast to both masks
    for (int k = 1; k < cfg.nodes; k++) begin
      int id;
      id = cfg.node_id(k);
      if (x.p1_to.exists(id) != old_mask[id] || x.p2_to.exists(id) != old_mask[id])
        tb_error($sformatf(
                 "round %0d: %s reached node %0d %0d times, ENABLE bit %0d",
                 round,
                 x.name(),
                 id,
                 x.p1_to.exists(
                     id
                 ) + x.p2_to.exists(
                     id
                 ),
                 old_mask[id]
                 ));
    end
    expected.delete();
    foreach (env.nodes[k])
      expected.push_back((k != 0 && (new_mask[env.nodes[k].id] || old_mask[env.nodes[k].id])) ? 1 : 0);
    expect_sync_snoops(baseline, expected, $sformatf(
                       "round %0d, Sync after an ENABLE write", round));
    if (!x.answer_at.exists(holder) || sync.comp_cycle <= x.answer_at[holder])
      tb_error($sformatf(
               "round %0d: %s completes before node %0d answers %s",
               round,
               sync.name(),
               holder,
               x.name()
               ));
    expect_comp_err(x, RESP_ERR_OK);
    expect_comp_err(sync, RESP_ERR_OK);
    tb_info($sformatf(
            "round %0d: node %0d holds its answer, ENABLE0 %h before the Sync, %h after",
            round,
            holder,
            old_mask[APB_DATA_W-1:0],
            new_mask[APB_DATA_W-1:0]
            ));
  end
  write_enable('1);
  traffic(10, "traffic after the ENABLE rounds");
  final_syncs();
  check_counters();
  check_log();
endtask

// =============================================================================
// NodeIDs outside rn_strap toggle SYSCOREQ and issue operations
// =============================================================================
// The strap changes only while rst_n is low, so the node is reset first.
task automatic test_strap_toggle();
  int outside [$];
  int toggles;
  int pick;
  outside = '{2, 5, 6};
  reset_request = 1;
  do cycles(1); while (env.clock_vif.rst_n !== 1'b0);
  foreach (outside[k]) cfg.strap[cfg.node_id(outside[k])] = 1'b0;
  env.dom_vif.rn_strap = cfg.strap;
  @(posedge env.clock_vif.rst_n);
  bring_up();

  foreach (env.nodes[k]) env.nodes[k].ops_left = cfg.ops_per_node;
  toggles = 0;
  while (!env.quiet()) begin
    cycles($urandom_range(12, 1));
    pick = cfg.node_id(outside[$urandom_range(outside.size()-1)]);
    if (env.sysco.want_in[pick]) env.sysco.depart(pick);
    else env.sysco.enter(pick);
    toggles++;
  end
  wait_quiet("traffic with SYSCOREQ toggling outside the strap");
  tb_info($sformatf("%0d SYSCOREQ toggles outside the strap", toggles));
  if (toggles < 20) tb_error($sformatf("only %0d SYSCOREQ toggles outside the strap", toggles));

  final_syncs();
  foreach (outside[k]) begin
    bh_dvm_node node;
    node = env.nodes[outside[k]];
    if (node.snoops != 0)
      tb_error($sformatf("node %0d, outside the strap, got %0d snoops", node.id, node.snoops));
    if (node.completed == 0)
      tb_error($sformatf("node %0d, outside the strap, completed nothing", node.id));
  end
  report_traffic();
  check_counters();
  check_log();
endtask

// =============================================================================
// QoS and targets of Sync broadcasts
// =============================================================================
// Node 3's Sync is held at its barrier by a TLBI that node 4 answers late,
// while further Syncs gather in the next group: from nodes 0, 1 and 2 in even
// rounds, two from node 0 in odd rounds. Every flit of a Sync broadcast
// carries the highest QoS of its group.
localparam int SYNC_HOLD_CYCLES = 200;

longint sync_flit_cycle[$];
int     sync_flit_qos  [$];

task automatic watch_sync_flits();
  fork
    forever begin
      snp_flit_t flit;
      @(posedge env.clock_vif.clk);
      flit = env.sb.txsnp_vif.flit;
      if (env.clock_vif.rst_n === 1'b1 && env.sb.txsnp_vif.flitv === 1'b1 &&
          int'(flit.txn_id) == cfg.entries &&
          (flit.opcode == SNP_DVM_OP_P1 || flit.opcode == SNP_DVM_OP_P2)) begin
        sync_flit_cycle.push_back(cycle);
        sync_flit_qos.push_back(int'(flit.qos));
      end
    end
  join_none
endtask

// QoS of every Sync flit from the start of broadcast `first` on
task automatic expect_sync_qos(int first, int expected[$], string what);
  bh_dvm_sync_bcast history[$];
  longint           start;
  longint           stop;
  history = env.ref_model.sync_history;
  if (history.size() - first != expected.size()) begin
    tb_error(
        $sformatf(
        "%s: %0d Sync broadcasts, expected %0d", what, history.size() - first, expected.size()));
    return;
  end
  foreach (expected[k]) begin
    start = history[first+k].start;
    stop  = (first + k + 1 < history.size()) ? history[first+k+1].start : cycle + 1;
    foreach (sync_flit_cycle[f]) begin
      if (sync_flit_cycle[f] < start || sync_flit_cycle[f] >= stop) continue;
      if (sync_flit_qos[f] != expected[k]) begin
        tb_error($sformatf(
                 "%s: Sync broadcast %0d carries QoS %0d, expected %0d",
                 what,
                 k,
                 sync_flit_qos[f],
                 expected[k]
                 ));
        break;
      end
    end
  end
endtask

task automatic test_sync_group_qos();
  localparam int ROUNDS = 8;
  bh_dvm_op                  x;
  bh_dvm_op                  first;
  bh_dvm_op                  later   [$];
  int                        baseline[$];
  int                        expected[$];
  int                        bcasts;
  int                        most;
  int                        waited;
  logic     [APB_DATA_W-1:0] status;
  bring_up();
  watch_sync_flits();
  for (int round = 0; round < ROUNDS; round++) begin
    count_sync_snoops(baseline);
    bcasts = env.ref_model.sync_history.size();

    // The first group: node 3 alone, waiting for X
    x = push_op(3, DVM_TLBI);
    env.nodes[4].hold_part1[x.part1] = cycle + SYNC_HOLD_CYCLES;
    wait_op(x, 1);
    first  = push_op(3, DVM_SYNC);
    waited = 0;
    while (!first.payload_in && waited < 1000) begin
      cycles(1);
      waited++;
    end
    cycles(8);

    // The next group gathers while the first is in flight
    later.delete();
    for (int k = 0; k < ((round % 2 == 0) ? 3 : 2); k++) begin
      bh_dvm_op op;
      op     = env.nodes[(round%2==0)?k : 0].make_op(DVM_SYNC);
      op.qos = $urandom_range(15);
      env.nodes[(round%2==0)?k : 0].enqueue(op);
      later.push_back(op);
    end
    most = 0;
    foreach (later[k]) begin
      if (later[k].qos > most) most = later[k].qos;
      waited = 0;
      while (!later[k].payload_in && waited < 1000) begin
        cycles(1);
        waited++;
      end
    end
    cycles(4);
    env.apb.read(DVM_REG_STATUS, status);
    if (status[DVM_STATUS_SYNC_OPEN] !== 1'b1 || status[DVM_STATUS_SYNC_BCAST] !== 1'b1)
      tb_error($sformatf(
               "round %0d: STATUS reads %h with one group waiting behind another", round, status
               ));
    if (first.comp_seen)
      tb_error($sformatf("round %0d: %s completes before X", round, first.name()));
    foreach (later[k]) wait_op(later[k]);
    wait_quiet($sformatf("Sync group round %0d", round));

    // Two broadcasts, each at its group's QoS
    expect_sync_qos(bcasts, '{first.qos, most}, $sformatf("round %0d", round));
    expected = (round % 2 == 0) ? '{2, 2, 2, 1, 2, 2} : '{1, 2, 2, 1, 2, 2};
    expect_sync_snoops(baseline, expected, $sformatf("round %0d", round));
    expect_comp_err(first, RESP_ERR_OK);
    foreach (later[k]) begin
      expect_comp_err(later[k], RESP_ERR_OK);
      if (later[k].comp_cycle <= first.comp_cycle)
        tb_error($sformatf(
                 "round %0d: %s completes before %s of the earlier group",
                 round,
                 later[k].name(),
                 first.name()
                 ));
    end
    tb_info($sformatf("round %0d: groups at QoS %0d and %0d", round, first.qos, most));
  end
  check_counters();
  check_log();
endtask

// =============================================================================
// Early-Comp errors around a pending Sync barrier
// =============================================================================
// Node 0's Sync S1 waits at its barrier for X of node 1, which node 4 answers
// late. Y of node 0 is answered with RespErr after an early Comp and frees
// while the barrier is pending. In odd rounds Y is allocated before S1, so S1
// covers it and reports NDERR. In even rounds Y is allocated after S1's group
// closed, so S1 completes OK and the next Sync of node 0 reports the error.
// In the last rounds the Sync of node 0 is the second to join a group that
// waits behind another, and it alone reports the error.
localparam int STICKY_HOLD_CYCLES = 300;
localparam int STICKY_Y_HOLD_CYCLES = 100;

task automatic test_sticky_deferred();
  localparam int ROUNDS = 6;
  bh_dvm_op x;
  bh_dvm_op y;
  bh_dvm_op s1;
  bh_dvm_op s2;
  bh_dvm_op s3;
  bit       covered;
  int       waited;
  bring_up();
  if (!cfg.early_comp) tb_error("sticky_deferred needs +EARLY_COMP=1");
  for (int round = 0; round < ROUNDS; round++) begin
    covered = round % 2;
    x = push_op(1, DVM_TLBI);
    env.nodes[4].hold_part1[x.part1] = cycle + STICKY_HOLD_CYCLES;
    wait_op(x, 1);
    if (covered) begin
      y = push_op(0, DVM_TLBI);
      env.nodes[2].err_part1[y.part1] = 1;
      env.nodes[2].hold_part1[y.part1] = cycle + STICKY_Y_HOLD_CYCLES;
      wait_op(y, 1);
    end
    s1 = push_op(0, DVM_SYNC);
    waited = 0;
    while (!s1.payload_in && waited < 1000) begin
      cycles(1);
      waited++;
    end
    cycles(8);
    if (!covered) begin
      y = push_op(0, DVM_TLBI);
      env.nodes[2].err_part1[y.part1] = 1;
    end

    // Y frees while the barrier of S1 is pending
    waited = 0;
    while (y.answers_done() < 0 && waited < 1000) begin
      cycles(1);
      waited++;
    end
    cycles(8);
    if (s1.comp_seen || x.answer_at.size() == x.p1_to.size())
      tb_error($sformatf(
               "round %0d: the barrier of %s cleared before %s freed", round, s1.name(), y.name()
               ));
    wait_op(s1);
    s2 = push_op(0, DVM_SYNC);
    wait_op(s2);
    s3 = push_op(0, DVM_SYNC);
    wait_op(s3);
    wait_quiet($sformatf("sticky round %0d", round));
    expect_comp_err(y, RESP_ERR_OK);
    expect_comp_err(s1, covered ? RESP_ERR_NDERR : RESP_ERR_OK);
    expect_comp_err(s2, covered ? RESP_ERR_OK : RESP_ERR_NDERR);
    expect_comp_err(s3, RESP_ERR_OK);
    env.nodes[2].err_part1.delete();
    tb_info($sformatf(
            "round %0d: Y %s S1, Syncs complete with RespErr %0d %0d %0d",
            round,
            covered ? "before" : "after",
            s1.comp_err,
            s2.comp_err,
            s3.comp_err
            ));
    check_log();
  end
  for (int round = ROUNDS; round < ROUNDS + 4; round++) sticky_shared_round(round);
endtask

// Node 3's Sync holds the Sync broadcast in flight while Y of node 0 frees
// with its error, then Syncs of nodes 1 and 0 join the next group in that order
task automatic sticky_shared_round(int round);
  bh_dvm_op x;
  bh_dvm_op y;
  bh_dvm_op first;
  bh_dvm_op other;
  bh_dvm_op own;
  bh_dvm_op next;
  int       waited;
  x = push_op(3, DVM_TLBI);
  env.nodes[4].hold_part1[x.part1] = cycle + STICKY_HOLD_CYCLES;
  wait_op(x, 1);
  first  = push_op(3, DVM_SYNC);
  waited = 0;
  while (!first.payload_in && waited < 1000) begin
    cycles(1);
    waited++;
  end
  cycles(8);
  y = push_op(0, DVM_TLBI);
  env.nodes[2].err_part1[y.part1] = 1;
  waited = 0;
  while (y.answers_done() < 0 && waited < 1000) begin
    cycles(1);
    waited++;
  end
  other  = push_op(1, DVM_SYNC);
  waited = 0;
  while (!other.payload_in && waited < 1000) begin
    cycles(1);
    waited++;
  end
  own    = push_op(0, DVM_SYNC);
  waited = 0;
  while (!own.payload_in && waited < 1000) begin
    cycles(1);
    waited++;
  end
  if (first.comp_seen)
    tb_error($sformatf(
             "round %0d: %s completed before the next group gathered", round, first.name()));
  wait_op(other);
  wait_op(own);
  next = push_op(0, DVM_SYNC);
  wait_op(next);
  wait_quiet($sformatf("sticky round %0d", round));
  expect_comp_err(y, RESP_ERR_OK);
  expect_comp_err(first, RESP_ERR_OK);
  expect_comp_err(other, RESP_ERR_OK);
  expect_comp_err(own, RESP_ERR_NDERR);
  expect_comp_err(next, RESP_ERR_OK);
  env.nodes[2].err_part1.delete();
  tb_info($sformatf(
          "round %0d: shared group, Syncs of nodes 3, 1, 0, 0 with RespErr %0d %0d %0d %0d",
          round,
          first.comp_err,
          other.comp_err,
          own.comp_err,
          next.comp_err
          ));
  check_log();
endtask

// =============================================================================
// Error log capture among events of one cycle
// =============================================================================
// Flits that raise errors are presented on several RX channels in the same
// cycle. The log captures the lowest type, and between equal types the first
// of RXREQ, RXRSP and RXDAT.
localparam int CHAN_REQ = 1;
localparam int CHAN_RSP = 2;
localparam int CHAN_DAT = 3;
localparam logic [ADDR_W-1:0] STRAY_PCRD_ADDR = 52'h0_0ABC_DEF1_2345;

task automatic push_fault(int channel, int kind, int source);
  case (channel)
    CHAN_REQ: begin
      req_flit_t flit;
      flit           = '0;
      flit.tgt_id    = cfg.home_id[NODEID_W-1:0];
      flit.src_id    = NODEID_W'(source);
      flit.opcode    = REQ_PCRD_RETURN;
      flit.pcrd_type = DVM_PCRD_TYPE;
      flit.addr      = STRAY_PCRD_ADDR;
      env.mesh.rxreq.push(flit);
    end
    CHAN_RSP: begin
      rsp_flit_t flit;
      flit        = '0;
      flit.tgt_id = cfg.home_id[NODEID_W-1:0];
      flit.src_id = NODEID_W'(source);
      if (kind == ERR_STRAY_SNP_RESP) begin
        flit.opcode = RSP_SNP_RESP;
        flit.txn_id = TXNID_W'(cfg.entries);
        env.sb.stray_expected++;
      end else begin
        flit.opcode = RSP_COMP_ACK;
        env.sb.unknown_payload_expected++;
      end
      env.mesh.rxrsp.push(flit);
    end
    default: begin
      dat_flit_t flit;
      flit            = '0;
      flit.tgt_id     = cfg.home_id[NODEID_W-1:0];
      flit.src_id     = NODEID_W'(source);
      flit.txn_id     = TXNID_W'(cfg.entries - 1);
      flit.opcode     = DAT_NON_COPY_BACK_WR_DATA;
      flit.be         = BE_W'(8'hFF);
      flit.data_check = data_check_gen(flit.data);
      env.sb.unknown_payload_expected++;
      env.mesh.rxdat.push(flit);
    end
  endcase
endtask

// channels, kinds and sources describe one flit each
task automatic priority_case(int channels[$], int kinds[$], int sources[$], string what);
  logic [APB_DATA_W-1:0] info;
  logic [APB_DATA_W-1:0] count;
  logic [APB_DATA_W-1:0] irq_status;
  logic [APB_DATA_W-1:0] addr_lo;
  logic [APB_DATA_W-1:0] addr_hi;
  logic [    ADDR_W-1:0] addr;
  logic [          15:0] types;
  int                    logged;
  int                    pick;
  logged = env.ref_model.event_type.size();
  foreach (channels[k]) push_fault(channels[k], kinds[k], sources[k]);
  cycles(24);

  // Every event was taken in one cycle
  if (env.ref_model.event_type.size() != logged + channels.size()) begin
    tb_error($sformatf(
             "%s: %0d events seen, %0d flits sent",
             what,
             env.ref_model.event_type.size() - logged,
             channels.size()
             ));
    return;
  end
  for (int k = logged + 1; k < env.ref_model.event_cycle.size(); k++) begin
    if (env.ref_model.event_cycle[k] != env.ref_model.event_cycle[logged]) begin
      tb_error($sformatf("%s: the flits did not reach the node in one cycle", what));
      return;
    end
  end

  // Lowest type, then channel order
  pick  = 0;
  types = '0;
  foreach (channels[k]) begin
    types[kinds[k]] = 1'b1;
    if (kinds[k] < kinds[pick] || (kinds[k] == kinds[pick] && channels[k] < channels[pick]))
      pick = k;
  end
  addr = (channels[pick] == CHAN_REQ) ? STRAY_PCRD_ADDR : '0;
  env.apb.read(DVM_REG_ERR_COUNT, count);
  env.apb.read(DVM_REG_ERR_INFO, info);
  env.apb.read(DVM_REG_IRQ_STATUS, irq_status);
  env.apb.read(DVM_REG_ERR_ADDR_LO, addr_lo);
  env.apb.read(DVM_REG_ERR_ADDR_HI, addr_hi);
  tb_info(
      $sformatf(
      "%s: ERR_INFO %h, ERR_COUNT %0d, IRQ_STATUS %h", what, info, count[15:0], irq_status[15:0]
      ));
  if (count[15:0] !== 16'(channels.size()))
    tb_error($sformatf("%s: ERR_COUNT reads %0d, expected %0d", what, count[15:0], channels.size()
             ));
  if (info[1:0] !== 2'b11)
    tb_error($sformatf("%s: ERR_INFO VALID and OVERFLOW read %b", what, info[1:0]));
  if (int'(info[7:4]) != kinds[pick] || int'(info[14:8]) != sources[pick])
    tb_error($sformatf(
             "%s: ERR_INFO holds type %0d from node %0d, expected type %0d from node %0d",
             what,
             info[7:4],
             info[14:8],
             kinds[pick],
             sources[pick]
             ));
  if ({addr_hi[19:0], addr_lo} !== addr)
    tb_error($sformatf("%s: ERR_ADDR reads %h, expected %h", what, {addr_hi[19:0], addr_lo}, addr
             ));
  if (irq_status[15:0] !== types)
    tb_error($sformatf("%s: IRQ_STATUS reads %h, expected %h", what, irq_status[15:0], types));

  // Clear the log and the model's events together
  env.apb.write(DVM_REG_ERR_CLEAR, 32'h1);
  env.apb.write(DVM_REG_IRQ_STATUS, 32'hFFFF);
  env.ref_model.event_type.delete();
  env.ref_model.event_src.delete();
  env.ref_model.event_addr.delete();
  env.ref_model.event_cycle.delete();
  env.apb.expect_read(DVM_REG_ERR_INFO, 32'h3, 32'h0, "ERR_INFO after clear");
endtask

task automatic test_error_priority();
  localparam int ROUNDS = 3;
  bring_up();
  env.mesh.rxreq.gap_pct = 0;
  env.mesh.rxrsp.gap_pct = 0;
  env.mesh.rxdat.gap_pct = 0;
  cycles(20);
  for (int round = 0; round < ROUNDS; round++) begin
    priority_case('{CHAN_DAT, CHAN_RSP}, '{ERR_UNKNOWN_DBID, ERR_UNKNOWN_DBID}, '{3, 2},
                  "equal types on RXRSP and RXDAT");
    priority_case('{CHAN_RSP, CHAN_DAT}, '{ERR_STRAY_SNP_RESP, ERR_UNKNOWN_DBID}, '{4, 5},
                  "stray answer and unknown payload");
    priority_case('{CHAN_RSP, CHAN_REQ}, '{ERR_UNKNOWN_DBID, ERR_STRAY_PCRD}, '{2, 1},
                  "unknown response and stray PCrdReturn");
    priority_case('{CHAN_DAT, CHAN_RSP, CHAN_REQ},
                  '{ERR_UNKNOWN_DBID, ERR_STRAY_SNP_RESP, ERR_STRAY_PCRD}, '{3, 4, 6},
                  "all three RX channels");
  end
  traffic(10, "traffic after the error rounds");
  final_syncs();
  check_log();
endtask

// =============================================================================
// SYSCOREQ that falls before its acknowledge
// =============================================================================
// SYSCOREQ of one NodeID is high for one to three cycles from OFF. SYSCOACK
// must still rise and then fall, and must not rise again. The bit is driven
// at falling edges over the handshake model, which keeps its request high
// with a held-request flag so that it accepts both edges of the acknowledge.
localparam int PULSE_RISE_MAX = 3;
localparam int PULSE_FALL_MAX = 5;
localparam int PULSE_SLACK = 2;
localparam int PULSE_WATCH = 40;

task automatic test_sysco_pulse();
  localparam int ROUNDS = 9;
  int node;
  int width;
  int rise;
  int fall;
  int again;
  bit ack;
  bit left;
  bring_up(0);
  for (int round = 0; round < ROUNDS; round++) begin
    node  = cfg.node_id(1 + round % 3);
    width = 1 + round / 3;
    rise  = -1;
    fall  = -1;
    again = -1;
    left  = 0;
    @(negedge env.clock_vif.clk);
    env.dom_vif.syscoreq[node] = 1'b1;
    env.sysco.enter(node);
    env.sysco.rejoin[node] = 1'b1;

    // Edge t samples the request driven before it, so the node sees it high
    // at edges 1 to width and low from edge width + 1
    for (int t = 1; t <= PULSE_WATCH || !left; t++) begin
      @(posedge env.clock_vif.clk);
      ack = env.dom_vif.syscoack[node];
      if (ack && rise < 0) rise = t;
      else if (!ack && rise >= 0 && fall < 0) begin
        fall = t;
        env.sysco.depart(node);
      end else if (ack && fall >= 0 && again < 0) again = t;
      if (fall >= 0 && env.sysco.req_now[node] == 1'b0) left = 1;
      if (t > 4 * PULSE_WATCH) break;
      @(negedge env.clock_vif.clk);
      env.dom_vif.syscoreq[node] = (t < width);
    end
    env.sysco.rejoin[node] = 1'b0;
    wait_settled();
    tb_info($sformatf(
            "round %0d: SYSCOREQ[%0d] high for %0d cycles, SYSCOACK seen at %0d to %0d",
            round,
            node,
            width,
            rise,
            fall
            ));

    if (rise < 0) tb_error($sformatf("round %0d: SYSCOACK[%0d] never rose", round, node));
    else if (rise > PULSE_RISE_MAX + PULSE_SLACK)
      tb_error($sformatf(
               "round %0d: SYSCOACK[%0d] rose %0d cycles after the request", round, node, rise));
    if (fall < 0) tb_error($sformatf("round %0d: SYSCOACK[%0d] never fell", round, node));
    else if (fall > ((rise > width + 1) ? rise : width + 1) + PULSE_FALL_MAX + PULSE_SLACK)
      tb_error($sformatf(
               "round %0d: SYSCOACK[%0d] fell at %0d, request low from %0d",
               round,
               node,
               fall,
               width + 1
               ));
    if (again >= 0)
      tb_error(
          $sformatf(
          "round %0d: SYSCOACK[%0d] rose again at %0d with the request low", round, node, again));
    if (!left) tb_error($sformatf("round %0d: the handshake model never left", round));
    cycles(8);
  end

  // The member vector is empty and traffic runs as before
  env.apb.expect_read(DVM_REG_MEMBER0, '1, '0, "MEMBER0 after the pulses");
  for (int k = 0; k < cfg.nodes; k++) env.sysco.enter(cfg.node_id(k));
  wait_settled();
  traffic(20, "traffic after the pulses");
  final_syncs();
  check_log();
endtask

// =============================================================================
// Register map over the whole APB space
// =============================================================================
// Every offset is read, and every unlisted offset and read-only register is
// written with all ones. Listed offsets keep their values and raise no
// PSLVERR, unlisted ones raise PSLVERR and read zero, and no write lands in
// another register.
localparam int APB_SPACE = 1 << APB_ADDR_W;

function automatic void listed_registers(output logic [APB_DATA_W-1:0] value[int],
                                         output bit read_only[int]);
  node_vec_t members;
  members = member_vector(cfg.enable);
  value.delete();
  read_only.delete();
  value[DVM_REG_ID]          = DVM_ID_VALUE;
  value[DVM_REG_VERSION]     = DVM_VERSION_VALUE;
  value[DVM_REG_CONFIG0]     = {16'h0, 8'(DVM_NODES), 8'(cfg.entries)};
  value[DVM_REG_NODE_ID]     = APB_DATA_W'(cfg.home_id);
  value[DVM_REG_CTRL]        = '0;
  value[DVM_REG_AGING]       = APB_DATA_W'(AGING_RESET);
  value[DVM_REG_STATUS]      = APB_DATA_W'((1 << DVM_STATUS_TX_RUN) | (1 << DVM_STATUS_RX_RUN));
  value[DVM_REG_ERR_INFO]    = '0;
  value[DVM_REG_ERR_ADDR_LO] = '0;
  value[DVM_REG_ERR_ADDR_HI] = '0;
  value[DVM_REG_ERR_CLEAR]   = '0;
  value[DVM_REG_IRQ_ENABLE]  = APB_DATA_W'(irq_enable);
  value[DVM_REG_IRQ_STATUS]  = '0;
  value[DVM_REG_ERR_COUNT]   = '0;
  for (int w = 0; w < DVM_NODES / APB_DATA_W; w++) begin
    value[DVM_REG_ENABLE0+4*w] = cfg.enable[w*APB_DATA_W+:APB_DATA_W];
    value[DVM_REG_MEMBER0+4*w] = members[w*APB_DATA_W+:APB_DATA_W];
    read_only[DVM_REG_MEMBER0+4*w] = 1;
  end
  value[DVM_REG_OP_COUNT]   = '0;
  value[DVM_REG_SYNC_COUNT] = '0;
  value[DVM_REG_SYNC_BCAST] = '0;
  foreach (value[offset]) begin
    if (offset == DVM_REG_CTRL || offset == DVM_REG_AGING || offset == DVM_REG_IRQ_ENABLE ||
        (offset >= DVM_REG_ENABLE0 && offset <= DVM_REG_ENABLE3))
      continue;
    read_only[offset] = 1;
  end
endfunction

task automatic sweep_reads(logic [APB_DATA_W-1:0] value[int], string what);
  logic [APB_DATA_W-1:0] data;
  logic [APB_DATA_W-1:0] expected;
  int                    wrong;
  wrong = 0;
  for (int offset = 0; offset < APB_SPACE; offset += 4) begin
    expected = value.exists(offset) ? value[offset] : '0;
    env.apb.transfer(0, APB_ADDR_W'(offset), '0, !value.exists(offset), data);
    if (data !== expected) begin
      if (wrong < 8)
        tb_error($sformatf("%s: offset %h reads %h, expected %h", what, offset, data, expected));
      wrong++;
    end
  end
  tb_info($sformatf("%s: %0d offsets read, %0d wrong", what, APB_SPACE / 4, wrong));
endtask

task automatic test_reg_map();
  logic [APB_DATA_W-1:0] value    [int];
  bit                    read_only[int];
  logic [APB_DATA_W-1:0] unused;
  bring_up(0);
  listed_registers(value, read_only);
  sweep_reads(value, "after reset");

  // All ones to every unlisted offset and every read-only register
  for (int offset = 0; offset < APB_SPACE; offset += 4) begin
    if (value.exists(offset) && !read_only.exists(offset)) continue;
    env.apb.transfer(1, APB_ADDR_W'(offset), '1, !value.exists(offset), unused);
  end
  cycles(8);
  sweep_reads(value, "after writes to unlisted and read-only offsets");

  // Read-write registers hold only their listed bits
  env.apb.write(DVM_REG_CTRL, ~(APB_DATA_W'(1) << DVM_CTRL_TX_DEACT));
  env.apb.expect_read(DVM_REG_CTRL, '1, APB_DATA_W'(1) << DVM_CTRL_EARLY_COMP,
                      "CTRL after writing ones");
  env.apb.write(DVM_REG_CTRL, '0);
  env.apb.write(DVM_REG_AGING, '1);
  env.apb.expect_read(DVM_REG_AGING, '1, 32'h0000_FFFF, "AGING after writing ones");
  env.apb.write(DVM_REG_AGING, APB_DATA_W'(AGING_RESET));
  env.apb.write(DVM_REG_IRQ_STATUS, '1);
  env.apb.expect_read(DVM_REG_IRQ_STATUS, '1, '0, "IRQ_STATUS after writing ones with none set");

  // Traffic runs as before
  for (int k = 0; k < cfg.nodes; k++) env.sysco.enter(cfg.node_id(k));
  wait_settled();
  traffic(20, "traffic after the register sweep");
  final_syncs();
  check_counters();
  check_log();
endtask
