// =============================================================================
// bh_dvm_test_review.svh : DVM node capture edges and Sync scope
// =============================================================================
// Included in the body of bh_dvm_test.

task automatic run_review_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "review_capture_edge": review_capture_edge(0);
    "review_enable_edge":  review_capture_edge(1);
    "review_self_sync":    review_self_sync();
    "review_enable_sync":  review_enable_sync();
    default:               found = 1'b0;
  endcase
endtask

// =============================================================================
// SYSCOREQ, ENABLE and CTRL changed beside a payload
// =============================================================================
// Node 1 sends a TLBI and a Sync to nodes 0 and 2. Each round changes one
// input a set number of cycles after the TLBI's payload reaches the port, so
// that the sweep crosses the cycle in which the broadcast captures the member
// vector and the cycle in which the entry latches CTRL.EARLY_COMP. The
// scoreboard judges every outcome. The ENABLE sweep runs as a test of its own,
// with a TLBI that names an address and that node 0 finishes long after its
// answer, as a target in the domain may.
localparam int REVIEW_OFFSETS = 8;
localparam int REVIEW_LATE_FINISH = 300;

typedef enum int {
  REVIEW_SYSCOREQ,
  REVIEW_ENABLE,
  REVIEW_EARLY_COMP
} review_change_e;

task automatic review_capture_edge(bit enable_only);
  int        leaver;
  int        stayer;
  bit        early;
  node_vec_t without;
  bh_dvm_op  op;
  bh_dvm_op  sync;
  longint    changed;

  leaver          = cfg.node_id(0);
  stayer          = cfg.node_id(2);
  early           = cfg.early_comp;
  without         = cfg.enable;
  without[leaver] = 1'b0;

  bring_up(0);
  env.sysco.enter(leaver);
  env.sysco.enter(stayer);
  wait_settled();

  for (int change = REVIEW_SYSCOREQ; change <= REVIEW_EARLY_COMP; change++) begin
    if (enable_only != (change == REVIEW_ENABLE)) continue;
    for (int offset = 0; offset < REVIEW_OFFSETS; offset++) begin
      if (change == REVIEW_ENABLE) begin
        do begin
          op = env.nodes[1].make_op(DVM_TLBI);
        end while (!op.part1[DVM_P1_ADDR_VALID]);
        env.nodes[1].enqueue(op);
        env.nodes[0].late_part1[op.part1] = REVIEW_LATE_FINISH;
      end else begin
        op = push_op(1, DVM_TLBI);
      end
      sync = push_op(1, DVM_SYNC);
      while (!op.payload_in) cycles(1);
      cycles(offset);

      // Change one input
      changed = longint'(cycle);
      case (review_change_e'(change))
        REVIEW_SYSCOREQ: env.sysco.depart(leaver);
        REVIEW_ENABLE:   write_enable(without);
        default: begin
          early = !early;
          write_early(early);
        end
      endcase

      wait_op(op);
      wait_op(sync);
      tb_info($sformatf(
              "change %0d offset %0d: payload %0d, change from %0d, node %0d answered %0d, finished %0d, Sync Comp %0d",
              change,
              offset,
              op.payload_cycle,
              changed,
              leaver,
              op.answer_sent.exists(leaver) ? op.answer_sent[leaver] : -1,
              op.finish_at.exists(leaver) ? op.finish_at[leaver] : -1,
              sync.comp_cycle
              ));
      expect_comp_err(op, RESP_ERR_OK);
      expect_comp_err(sync, RESP_ERR_OK);

      // Restore
      case (review_change_e'(change))
        REVIEW_SYSCOREQ: begin
          wait_settled();
          env.sysco.enter(leaver);
          wait_settled();
        end
        REVIEW_ENABLE: begin
          write_enable(cfg.enable);
          env.nodes[0].late_part1.delete(op.part1);
        end
        default: ;
      endcase
      wait_quiet($sformatf("change %0d at offset %0d", change, offset));
    end
  end

  final_syncs();
  check_counters();
  check_log();
endtask

// =============================================================================
// Sync of a requester that holds an unfinished pair of another requester
// =============================================================================
// Node 1 sends X to nodes 0 and 2. Node 0 answers X at once but finishes it
// only long after, as a target may, and sends a Sync once X's payload is in.
// X is allocated before the Sync's group closes, so the Sync covers it. The
// group holds Syncs of node 0 alone, which its broadcast leaves out. The
// Sync's Comp promises X finished at node 2, and nothing at node 0.
localparam int REVIEW_SELF_ROUNDS = 4;

task automatic review_self_sync();
  logic     [DVM_TYPE_W-1:0] kinds[4] = '{DVM_TLBI, DVM_BPI, DVM_PICI, DVM_VICI};
  bh_dvm_op                  x;
  bh_dvm_op                  sync;
  int                        unfinished_at_comp;

  bring_up(0);
  env.sysco.enter(cfg.node_id(0));
  env.sysco.enter(cfg.node_id(2));
  wait_settled();

  unfinished_at_comp = 0;
  for (int round = 0; round < REVIEW_SELF_ROUNDS; round++) begin
    x = push_op(1, kinds[round]);
    env.nodes[0].late_part1[x.part1] = REVIEW_LATE_FINISH;
    while (!x.payload_in) cycles(1);

    sync = push_op(0, DVM_SYNC);
    wait_op(sync);
    if (!x.finish_at.exists(cfg.node_id(2)) || x.finish_at[cfg.node_id(2)] > sync.comp_cycle)
      tb_error($sformatf(
               "round %0d: Comp of %s before node %0d has finished %s",
               round,
               sync.name(),
               cfg.node_id(2),
               x.name()
               ));
    if (!x.finish_at.exists(cfg.node_id(0)) || x.finish_at[cfg.node_id(0)] > sync.comp_cycle)
      unfinished_at_comp++;
    tb_info($sformatf(
            "round %0d: %s answered by node %0d at %0d, finished at %0d, Sync Comp at %0d",
            round,
            x.name(),
            cfg.node_id(0),
            x.answer_sent.exists(cfg.node_id(0)) ? x.answer_sent[cfg.node_id(0)] : -1,
            x.finish_at.exists(cfg.node_id(0)) ? x.finish_at[cfg.node_id(0)] : -1,
            sync.comp_cycle
            ));
    wait_quiet($sformatf("round %0d", round));
    env.nodes[0].late_part1.delete(x.part1);
  end
  tb_info($sformatf(
          "%0d of %0d Syncs completed while their requester still held the covered operation",
          unfinished_at_comp,
          REVIEW_SELF_ROUNDS
          ));

  final_syncs();
  check_log();
endtask

// =============================================================================
// Sync after the ENABLE bit of a target that still holds an operation
// =============================================================================
// Requester A (node model 1) sends a TLBI that names an address to targets T0
// and T1 (models 0 and 2), which answer at once. T1 finishes it only
// REVIEW_ENABLE_FINISH cycles after its answer. Software then clears the
// ENABLE bit of T1 while its SYSCOREQ and SYSCOACK stay high, and A sends a
// Sync. T1 answered the TLBI while connected and has answered no Sync since,
// so the Sync broadcast must reach it, and the Sync completes only after T1
// has finished the TLBI. With early Comp off the TLBI has freed its entry
// before the write. With early Comp on, T1 holds its answer, so the entry is
// still allocated when ENABLE is written and the Sync waits at its barrier.
localparam int REVIEW_ENABLE_FINISH = 2000;
localparam int REVIEW_ENABLE_HOLD = 300;
localparam int REVIEW_ENABLE_TLBI_TXN = 809;
localparam int REVIEW_ENABLE_TLBI_QOS = 3;
localparam int REVIEW_ENABLE_SYNC_TXN = 148;

task automatic review_enable_sync();
  int               kept;
  int               cleared;
  bit               held;
  int               waited;
  node_vec_t        without;
  bh_dvm_op         op;
  bh_dvm_op         sync;
  bh_dvm_sync_bcast bcast;

  kept             = cfg.node_id(0);
  cleared          = cfg.node_id(2);
  held             = cfg.early_comp;
  without          = cfg.enable;
  without[cleared] = 1'b0;

  bring_up(0);
  env.sysco.enter(kept);
  env.sysco.enter(cleared);
  wait_settled();

  // TLBI from A, finished late at T1
  do begin
    op = env.nodes[1].make_op(DVM_TLBI);
  end while (!op.part1[DVM_P1_ADDR_VALID]);
  op.qos = REVIEW_ENABLE_TLBI_QOS;
  env.nodes[2].late_part1[op.part1] = REVIEW_ENABLE_FINISH;
  if (held) env.nodes[2].hold_part1[op.part1] = cycle + REVIEW_ENABLE_HOLD;
  env.nodes[1].next_txn = REVIEW_ENABLE_TLBI_TXN;
  env.nodes[1].enqueue(op);

  // Early Comp off: the Comp after both answers. Early Comp on: the Comp at
  // the payload, and both parts at T1 before the write.
  wait_op(op);
  waited = 0;
  while (held && !(op.p1_to.exists(cleared) && op.p2_to.exists(cleared)) && waited < 1000) begin
    cycles(1);
    waited++;
  end
  expect_comp_err(op, RESP_ERR_OK);
  if (!(op.p1_to.exists(cleared) && op.p2_to.exists(cleared)))
    tb_error($sformatf("%s did not reach node %0d", op.name(), cleared));
  if (held == op.answer_at.exists(cleared))
    tb_error($sformatf(
             "%s %s answered by node %0d when ENABLE is written",
             op.name(),
             held ? "is already" : "is not yet",
             cleared
             ));
  if (op.finish_at.exists(cleared))
    tb_error($sformatf("node %0d finished %s before ENABLE is written", cleared, op.name()));

  // ENABLE bit of T1 cleared, its handshake untouched, then the Sync
  write_enable(without);
  sync = env.nodes[1].make_op(DVM_SYNC);
  env.nodes[1].next_txn = REVIEW_ENABLE_SYNC_TXN;
  env.nodes[1].enqueue(sync);
  wait_op(sync, 0, 2 * REVIEW_ENABLE_FINISH + REVIEW_ENABLE_HOLD);
  if (env.dom_vif.syscoack[cleared] !== 1'b1 || env.dom_vif.syscoreq[cleared] !== 1'b1)
    tb_error($sformatf("node %0d left the domain during the test", cleared));

  // The Sync pair reached T1, and the Comp came after T1 finished the TLBI
  bcast = null;
  foreach (env.ref_model.sync_history[k]) begin
    if (env.ref_model.sync_history[k].start > sync.payload_cycle)
      bcast = env.ref_model.sync_history[k];
  end
  if (bcast == null || !bcast.p1_to.exists(cleared) || !bcast.p2_to.exists(cleared))
    tb_error($sformatf("the Sync broadcast of %s leaves out node %0d", sync.name(), cleared));
  if (sync.comp_seen && (!op.finish_at.exists(cleared) || op.finish_at[cleared] > sync.comp_cycle))
    tb_error($sformatf(
             "Comp of %s (RespErr %0d) at cycle %0d, before node %0d has finished %s",
             sync.name(),
             sync.comp_err,
             sync.comp_cycle,
             cleared,
             op.name()
             ));
  expect_comp_err(sync, RESP_ERR_OK);
  tb_info($sformatf(
          "%s answered by node %0d at %0d and finished at %0d, %s Comp at %0d",
          op.name(),
          cleared,
          op.answer_sent.exists(cleared) ? op.answer_sent[cleared] : -1,
          op.finish_at.exists(cleared) ? op.finish_at[cleared] : -1,
          sync.name(),
          sync.comp_cycle
          ));

  wait_quiet("TLBI and Sync around the ENABLE write");
  write_enable(cfg.enable);
  env.nodes[2].late_part1.delete(op.part1);
  final_syncs();
  check_counters();
  check_log();
endtask
