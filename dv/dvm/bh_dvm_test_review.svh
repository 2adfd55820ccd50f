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
// group holds Syncs of node 0 alone, which its broadcast leaves out.
localparam int REVIEW_SELF_ROUNDS = 4;

task automatic review_self_sync();
  logic     [DVM_TYPE_W-1:0] kinds[4] = '{DVM_TLBI, DVM_BPI, DVM_PICI, DVM_VICI};
  bh_dvm_op                  x;
  bh_dvm_op                  sync;

  bring_up(0);
  env.sysco.enter(cfg.node_id(0));
  env.sysco.enter(cfg.node_id(2));
  wait_settled();

  for (int round = 0; round < REVIEW_SELF_ROUNDS; round++) begin
    x = push_op(1, kinds[round]);
    env.nodes[0].late_part1[x.part1] = REVIEW_LATE_FINISH;
    while (!x.payload_in) cycles(1);

    sync = push_op(0, DVM_SYNC);
    wait_op(sync);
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

  final_syncs();
  check_log();
endtask
