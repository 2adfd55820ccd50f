// =============================================================================
// bh_dvm_cov_points.sv : test-plan cover points at the DVM node ports
// =============================================================================

module bh_dvm_cov_points
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = FULL_DVM_ENTRIES
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [DVM_NODES-1:0] rn_strap,

    input logic rx_linkactivereq,
    input logic tx_linkactivereq,


    input logic                  rxreq_flitv,
    input logic [REQ_FLIT_W-1:0] rxreq_flit,
    input logic                  rxrsp_flitv,
    input logic [RSP_FLIT_W-1:0] rxrsp_flit,
    input logic                  rxdat_flitv,
    input logic [DAT_FLIT_W-1:0] rxdat_flit,
    input logic                  txrsp_flitv,
    input logic [RSP_FLIT_W-1:0] txrsp_flit,
    input logic                  txsnp_flitv,
    input logic [SNP_FLIT_W-1:0] txsnp_flit,

    input logic [DVM_NODES-1:0] syscoreq,
    input logic [DVM_NODES-1:0] syscoack,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq
);

  typedef logic [DVM_NODES-1:0] node_vec_t;

  // Sync broadcast context
  localparam int SYNC_CONTEXT = DVM_ENTRIES;

  // Margins around a group close seen from the ports, and the quiet time
  // after which the Comps of a Sync group are taken as complete
  localparam int CLOSE_BEFORE = 4;
  localparam int CLOSE_AFTER = 8;
  localparam int GROUP_GAP = 64;

  // An operation done this close before a group closed counts as one that
  // the group's Syncs follow
  localparam int RECENT = 64;

  // Margin on the age of a ledger record seen from the ports
  localparam int AGE_FUZZ = 8;

  // Finished operations kept for the barrier check
  localparam longint HISTORY_CYCLES = 20000;

  // ===========================================================================
  // Outcomes
  // ===========================================================================
  localparam int COMP_NORMAL_OK = 0;
  localparam int COMP_NORMAL_NDERR = 1;
  localparam int COMP_EARLY_OK = 2;
  localparam int COMP_NO_TARGET_OK = 3;
  localparam int COMP_PAYLOAD_NDERR = 4;
  localparam int COMP_BAD_REQUEST_NDERR = 5;
  localparam int COMP_NO_GRANT_NDERR = 6;
  localparam int COMP_SYNC_OK = 7;
  localparam int COMP_SYNC_NDERR = 8;

  localparam int SYNC_OK_BROADCAST = 0;
  localparam int SYNC_OK_NO_TARGET = 1;
  localparam int SYNC_NDERR_ANSWER = 2;
  localparam int SYNC_NDERR_STICKY = 3;
  localparam int SYNC_NDERR_PAYLOAD = 4;

  localparam int BARRIER_NO_WAIT_IDLE = 0;
  localparam int BARRIER_NO_WAIT_ANSWERED = 1;
  localparam int BARRIER_WAIT_ANSWERS = 2;
  localparam int BARRIER_WAIT_PAYLOAD = 3;

  localparam int GRANT_ONLY_RECORD = 0;
  localparam int GRANT_HIGHEST_QOS = 1;
  localparam int GRANT_AGED = 2;
  localparam int GRANT_AGED_OVER_HIGHER_QOS = 3;

  localparam int STEP_REQ_RISE = 0;
  localparam int STEP_ACK_RISE = 1;
  localparam int STEP_REQ_FALL = 2;
  localparam int STEP_ACK_FALL = 3;
  localparam int STEP_REQ_FALL_BEFORE_ACK = 4;
  localparam int STEP_REQ_RISE_BEFORE_ACK_FALL = 5;
  localparam int STEP_REQ_OUTSIDE_STRAP = 6;

  localparam int HS_OFF = 0;
  localparam int HS_CONNECT = 1;
  localparam int HS_ON = 2;
  localparam int HS_DISCONNECT = 3;

  localparam int MEET_EARLY_ON_IN_FLIGHT = 0;
  localparam int MEET_EARLY_OFF_IN_FLIGHT = 1;
  localparam int MEET_ENABLE_CLEAR_OWING = 2;
  localparam int MEET_P2_NEXT_CYCLE = 3;
  localparam int MEET_P2_AFTER_GAP = 4;
  localparam int MEET_TX_DOWN_BUSY = 5;
  localparam int MEET_RX_DOWN_BUSY = 6;
  localparam int MEET_SYNC_PAYLOAD_FIRST = 7;
  localparam int MEET_PCRD_RETURN = 8;

  localparam int VIEW_LOG = 0;
  localparam int VIEW_STATUS = 1;
  localparam int VIEW_IRQ = 2;

  // ===========================================================================
  // Cover groups
  // ===========================================================================
  // Operation type against CTRL.EARLY_COMP as its payload arrived
  covergroup cg_dvm_op_mode with function sample (int kind, bit early);
    cp_type: coverpoint kind {
      bins tlbi = {DVM_TLBI};
      bins bpi = {DVM_BPI};
      bins pici = {DVM_PICI};
      bins vici = {DVM_VICI};
      bins sync = {DVM_SYNC};
    }
    cp_early: coverpoint early {bins off = {0}; bins on = {1};}
    type_x_early: cross cp_type, cp_early;
  endgroup

  // Non-sync operation type against the way its Comp came
  covergroup cg_dvm_op_comp with function sample (int kind, int outcome);
    cp_type: coverpoint kind {
      bins tlbi = {DVM_TLBI}; bins bpi = {DVM_BPI}; bins pici = {DVM_PICI}; bins vici = {DVM_VICI};
    }
    cp_outcome: coverpoint outcome {
      bins normal_ok = {COMP_NORMAL_OK};
      bins normal_nderr = {COMP_NORMAL_NDERR};
      bins early_ok = {COMP_EARLY_OK};
      bins no_target_ok = {COMP_NO_TARGET_OK};
      bins payload_nderr = {COMP_PAYLOAD_NDERR};
    }
    type_x_outcome: cross cp_type, cp_outcome;
  endgroup

  // Every kind of Comp
  covergroup cg_dvm_comp with function sample (int outcome);
    cp_kind: coverpoint outcome {
      bins normal_ok = {COMP_NORMAL_OK};
      bins normal_nderr = {COMP_NORMAL_NDERR};
      bins early_ok = {COMP_EARLY_OK};
      bins no_target_ok = {COMP_NO_TARGET_OK};
      bins payload_nderr = {COMP_PAYLOAD_NDERR};
      bins bad_request_nderr = {COMP_BAD_REQUEST_NDERR};
      bins no_grant_nderr = {COMP_NO_GRANT_NDERR};
      bins sync_group_ok = {COMP_SYNC_OK};
      bins sync_group_nderr = {COMP_SYNC_NDERR};
    }
  endgroup

  // Sync Comps by their cause
  covergroup cg_dvm_sync_comp with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins ok_broadcast = {SYNC_OK_BROADCAST};
      bins ok_no_target = {SYNC_OK_NO_TARGET};
      bins nderr_answer = {SYNC_NDERR_ANSWER};
      bins nderr_sticky = {SYNC_NDERR_STICKY};
      bins nderr_payload = {SYNC_NDERR_PAYLOAD};
    }
  endgroup

  // Requesters and Syncs that share one Sync broadcast
  covergroup cg_dvm_sync_group with function sample (int requesters, int syncs);
    cp_requesters: coverpoint requesters {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four_or_more = {[4 : DVM_NODES]};
    }
    cp_syncs: coverpoint syncs {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four_or_more = {[4 : DVM_NODES]};
    }
  endgroup

  // Whether a Sync broadcast waited for its barrier
  covergroup cg_dvm_barrier with function sample (int kind);
    cp_barrier: coverpoint kind {
      bins no_wait_idle = {BARRIER_NO_WAIT_IDLE};
      bins no_wait_answered = {BARRIER_NO_WAIT_ANSWERED};
      bins wait_answers = {BARRIER_WAIT_ANSWERS};
      bins wait_payload = {BARRIER_WAIT_PAYLOAD};
    }
  endgroup

  // RetryAck per QoS of the request, PCrdGrant per QoS of the ledger record
  covergroup cg_dvm_retry with function sample (logic [QOS_W-1:0] qos);
    cp_qos: coverpoint qos;
  endgroup

  covergroup cg_dvm_grant with function sample (logic [QOS_W-1:0] qos);
    cp_qos: coverpoint qos;
  endgroup

  // Which ledger rule chose the record of a PCrdGrant
  covergroup cg_dvm_grant_rule with function sample (int rule);
    cp_rule: coverpoint rule {
      bins only_record = {GRANT_ONLY_RECORD};
      bins highest_qos = {GRANT_HIGHEST_QOS};
      bins aged = {GRANT_AGED};
      bins aged_over_higher_qos = {GRANT_AGED_OVER_HIGHER_QOS};
    }
  endgroup

  // SYSCOREQ and SYSCOACK steps of one NodeID, with or without work in flight
  covergroup cg_dvm_sysco with function sample (int step, bit work);
    cp_step: coverpoint step {
      bins req_rise = {STEP_REQ_RISE};
      bins ack_rise = {STEP_ACK_RISE};
      bins req_fall = {STEP_REQ_FALL};
      bins ack_fall = {STEP_ACK_FALL};
      bins req_fall_before_ack = {STEP_REQ_FALL_BEFORE_ACK};
      bins req_rise_before_ack_fall = {STEP_REQ_RISE_BEFORE_ACK_FALL};
    }
    cp_busy: coverpoint work {bins idle = {0}; bins busy = {1};}
    step_x_busy: cross cp_step, cp_busy;
  endgroup

  // Leaving the domain while the node still owes an answer, and a request
  // from a NodeID outside rn_strap
  covergroup cg_dvm_leave with function sample (bit owing);
    cp_owing: coverpoint owing {bins clear = {0}; bins owing = {1};}
  endgroup

  covergroup cg_dvm_strap with function sample (int step);
    cp_step: coverpoint step {bins req_outside_strap = {STEP_REQ_OUTSIDE_STRAP};}
  endgroup

  // Error types seen in ERR_INFO, in IRQ_STATUS, and with irq asserted
  covergroup cg_dvm_error with function sample (int kind, int view);
    cp_type: coverpoint kind {
      bins bad_request = {ERR_BAD_REQUEST};
      bins no_grant = {ERR_NO_GRANT};
      bins stray_pcrd = {ERR_STRAY_PCRD};
      bins unknown_dbid = {ERR_UNKNOWN_DBID};
      bins req_data_check = {ERR_REQ_DATA_CHECK};
      bins link_protocol = {ERR_LINK_PROTOCOL};
      bins snp_resp_err = {ERR_SNP_RESP_ERR};
      bins stray_snp_resp = {ERR_STRAY_SNP_RESP};
    }
    cp_view: coverpoint view {
      bins log = {VIEW_LOG}; bins status = {VIEW_STATUS}; bins irq = {VIEW_IRQ};
    }
    type_x_view: cross cp_type, cp_view;
  endgroup

  // Places of the datasheet where operations meet a change or each other
  covergroup cg_dvm_meet with function sample (int place);
    cp_place: coverpoint place {
      bins early_on_in_flight = {MEET_EARLY_ON_IN_FLIGHT};
      bins early_off_in_flight = {MEET_EARLY_OFF_IN_FLIGHT};
      bins enable_clear_owing = {MEET_ENABLE_CLEAR_OWING};
      bins p2_next_cycle = {MEET_P2_NEXT_CYCLE};
      bins p2_after_gap = {MEET_P2_AFTER_GAP};
      bins tx_down_busy = {MEET_TX_DOWN_BUSY};
      bins rx_down_busy = {MEET_RX_DOWN_BUSY};
      bins sync_payload_first = {MEET_SYNC_PAYLOAD_FIRST};
      bins pcrd_return = {MEET_PCRD_RETURN};
    }
  endgroup

  cg_dvm_op_mode    op_mode_cov = new();
  cg_dvm_op_comp    op_comp_cov = new();
  cg_dvm_comp       comp_cov = new();
  cg_dvm_sync_comp  sync_comp_cov = new();
  cg_dvm_sync_group sync_group_cov = new();
  cg_dvm_barrier    barrier_cov = new();
  cg_dvm_retry      retry_cov = new();
  cg_dvm_grant      grant_cov = new();
  cg_dvm_grant_rule grant_rule_cov = new();
  cg_dvm_sysco      sysco_cov = new();
  cg_dvm_leave      leave_cov = new();
  cg_dvm_strap      strap_cov = new();
  cg_dvm_error      error_cov = new();
  cg_dvm_meet       meet_cov = new();

  // ===========================================================================
  // Operations, rebuilt from the flits
  // ===========================================================================
  typedef struct {
    int     src;
    int     txn;
    int     kind;
    bit     legal;
    bit     allocated;
    longint arrival;
  } request_t;

  typedef struct {
    int        src;
    int        txn;
    int        kind;
    longint    arrival;
    longint    dbid_cycle;
    longint    payload_cycle;
    bit        payload_bad;
    int        early;
    longint    comp_cycle;
    bit        comp_nderr;
    bit        pending_early;
    node_vec_t p1_to;
    node_vec_t answered;
    longint    last_answer;
    bit        answer_err;
  } op_t;

  typedef struct {
    bit        valid;
    longint    first_p1;
    longint    complete_cycle;
    node_vec_t p1_to;
    node_vec_t answered;
    bit        answer_err;
    int        syncs;
    node_vec_t requesters;
    longint    last_comp;
    bit        sampled;
  } group_t;

  longint           cycle;
  request_t         requests        [int];
  op_t              ops             [int];
  int               op_order        [        $];
  int               context_op      [int];
  int               serial;
  group_t           broadcast;
  group_t           no_target;
  longint           last_sync_comp;
  int               owed_answers;
  int               open_ops;
  int               owes_node       [int];
  int               granted         [int];
  longint           last_p1;
  bit               tx_req_seen;
  bit               rx_req_seen;
  node_vec_t        enable_now;

  // Registers as written over APB
  bit               early_now;
  bit               early_before;
  longint           early_write;
  int               aging_threshold;
  logic      [15:0] irq_enable;

  // Ledger records as seen from RetryAck and PCrdGrant
  int               owed            [int];
  int               record_qos      [int];
  longint           owed_since      [int];

  // Handshake of each NodeID
  int               handshake       [DVM_NODES];
  bit               req_seen        [DVM_NODES];

  function automatic int key(input int src, input int txn);
    return src * (1 << TXNID_W) + txn;
  endfunction

  function automatic int count_bits(input node_vec_t vector);
    int total;
    total = 0;
    for (int n = 0; n < DVM_NODES; n++) total += int'(vector[n]);
    return total;
  endfunction

  // CTRL.EARLY_COMP as a payload arriving in the given cycle latches it, or
  // -1 when a write of a new value falls too close to tell
  function automatic int early_at(input longint when);
    if (early_write >= 0 && when <= early_write + 2 && early_now != early_before) return -1;
    return int'(early_now);
  endfunction

  function automatic bit busy();
    return open_ops > 0 || owed_answers > 0;
  endfunction

  function automatic bit op_done(input op_t op);
    if (op.comp_cycle < 0 || op.pending_early) return 0;
    if (op.payload_bad) return 1;
    return (op.p1_to & ~op.answered) == '0;
  endfunction

  function automatic longint op_done_cycle(input op_t op);
    longint last;
    last = op.comp_cycle;
    if (op.payload_cycle > last) last = op.payload_cycle;
    if (op.last_answer > last) last = op.last_answer;
    return last;
  endfunction

  function automatic void clear_group(ref group_t group);
    group.valid          = 0;
    group.first_p1       = -1;
    group.complete_cycle = -1;
    group.p1_to          = '0;
    group.answered       = '0;
    group.answer_err     = 0;
    group.syncs          = 0;
    group.requesters     = '0;
    group.last_comp      = -1;
    group.sampled        = 0;
  endfunction

  function automatic void close_group(ref group_t group);
    if (group.syncs > 0 && !group.sampled)
      sync_group_cov.sample(count_bits(group.requesters), group.syncs);
    group.sampled = 1;
  endfunction

  function automatic void reset_state();
    requests.delete();
    ops.delete();
    op_order.delete();
    context_op.delete();
    owes_node.delete();
    owed.delete();
    record_qos.delete();
    owed_since.delete();
    granted.delete();
    last_p1     = -2;
    tx_req_seen = 0;
    rx_req_seen = 0;
    enable_now  = '1;
    clear_group(broadcast);
    clear_group(no_target);
    last_sync_comp  = -1;
    owed_answers    = 0;
    open_ops        = 0;
    early_now       = 0;
    early_before    = 0;
    early_write     = -1;
    aging_threshold = AGING_RESET;
    irq_enable      = '0;
    for (int n = 0; n < DVM_NODES; n++) begin
      handshake[n] = HS_OFF;
      req_seen[n]  = 0;
    end
  endfunction

  // ===========================================================================
  // Comp of a non-sync operation
  // ===========================================================================
  function automatic void note_op_comp(input int index);
    op_t op;
    int  outcome;
    op = ops[index];
    outcome = -1;
    if (op.payload_bad) begin
      if (op.comp_nderr) outcome = COMP_PAYLOAD_NDERR;
    end else if (op.p1_to != '0) begin
      if ((op.p1_to & ~op.answered) != '0 || op.early == 1) begin
        if (!op.comp_nderr) outcome = COMP_EARLY_OK;
      end else if (op.early == 0) begin
        outcome = op.comp_nderr ? COMP_NORMAL_NDERR : COMP_NORMAL_OK;
      end
    end else if (!op.comp_nderr) begin
      // With early Comp possible the broadcast may still follow, so the
      // outcome waits for a snoop or for the index to be handed out again
      if (op.early == 0) outcome = COMP_NO_TARGET_OK;
      else ops[index].pending_early = 1;
    end
    if (outcome >= 0) begin
      comp_cov.sample(outcome);
      op_comp_cov.sample(op.kind, outcome);
    end
  endfunction

  function automatic void resolve_pending(input int index, input bit snooped);
    if (!ops[index].pending_early) return;
    ops[index].pending_early = 0;
    comp_cov.sample(snooped ? COMP_EARLY_OK : COMP_NO_TARGET_OK);
    op_comp_cov.sample(ops[index].kind, snooped ? COMP_EARLY_OK : COMP_NO_TARGET_OK);
  endfunction

  // ===========================================================================
  // Comp of a Sync, and its group
  // ===========================================================================
  function automatic void note_sync_comp(input int index);
    op_t op;
    bit  in_broadcast;
    int  outcome;
    op = ops[index];
    last_sync_comp = cycle;
    comp_cov.sample(op.comp_nderr ? COMP_SYNC_NDERR : COMP_SYNC_OK);

    // The group of a broadcast completes after its last answer, and its
    // Syncs had their payloads before its first snoop
    in_broadcast = broadcast.valid && broadcast.complete_cycle >= 0 &&
        op.payload_cycle < broadcast.first_p1;
    if (in_broadcast) begin
      broadcast.syncs++;
      broadcast.requesters[op.src] = 1'b1;
      broadcast.last_comp = cycle;
    end else begin
      if (no_target.sampled || (no_target.syncs > 0 && cycle - no_target.last_comp > GROUP_GAP))
        clear_group(no_target);
      no_target.valid = 1;
      no_target.syncs++;
      no_target.requesters[op.src] = 1'b1;
      no_target.last_comp = cycle;
    end

    if (op.payload_bad) outcome = op.comp_nderr ? SYNC_NDERR_PAYLOAD : -1;
    else if (!op.comp_nderr) outcome = in_broadcast ? SYNC_OK_BROADCAST : SYNC_OK_NO_TARGET;
    else if (in_broadcast && broadcast.answer_err) outcome = SYNC_NDERR_ANSWER;
    else outcome = SYNC_NDERR_STICKY;
    if (outcome >= 0) sync_comp_cov.sample(outcome);
  endfunction

  // ===========================================================================
  // Barrier of a Sync broadcast, judged at its first snoop
  // ===========================================================================
  function automatic void note_barrier();
    longint earliest;
    longint close;
    bit     waited_answers;
    bit     waited_payload;
    bit     unsure;
    bit     recent;

    // The earliest open Sync is in this group, which closed no earlier
    // than its payload and the last Comp of the group before
    earliest = -1;
    foreach (ops[index]) begin
      if (ops[index].kind == DVM_SYNC && ops[index].payload_cycle >= 0 &&
          ops[index].comp_cycle < 0 && (earliest < 0 || ops[index].payload_cycle < earliest))
        earliest = ops[index].payload_cycle;
    end
    if (earliest < 0) return;
    close = (last_sync_comp > earliest) ? last_sync_comp : earliest;

    waited_answers = 0;
    waited_payload = 0;
    unsure = 0;
    recent = 0;
    foreach (ops[index]) begin
      op_t op;
      op = ops[index];
      if (op.kind == DVM_SYNC || op.dbid_cycle > close + CLOSE_AFTER) continue;
      if (op.dbid_cycle > close - CLOSE_BEFORE || op.comp_cycle < 0 || op.pending_early) begin
        unsure = 1;
        continue;
      end
      if (op_done_cycle(op) >= close + CLOSE_AFTER) begin
        if (op.payload_cycle >= close + CLOSE_AFTER) waited_payload = 1;
        else waited_answers = 1;
      end else if (op_done_cycle(op) > close - CLOSE_BEFORE) unsure = 1;
      else if (op_done_cycle(op) > close - RECENT) recent = 1;
    end
    if (waited_payload) barrier_cov.sample(BARRIER_WAIT_PAYLOAD);
    if (waited_answers) barrier_cov.sample(BARRIER_WAIT_ANSWERS);
    if (!waited_payload && !waited_answers && !unsure)
      barrier_cov.sample(recent ? BARRIER_NO_WAIT_ANSWERED : BARRIER_NO_WAIT_IDLE);
  endfunction

  // Drop finished operations that no later barrier can look at
  function automatic void prune();
    while (op_order.size() > 0) begin
      int index;
      index = op_order[0];
      if (!ops.exists(index)) begin
        void'(op_order.pop_front());
        continue;
      end
      if (!op_done(ops[index]) || op_done_cycle(ops[index]) + HISTORY_CYCLES > cycle) break;
      ops.delete(index);
      void'(op_order.pop_front());
    end
  endfunction

  // ===========================================================================
  // Grants
  // ===========================================================================
  function automatic void note_grant(input int target, input logic [QOS_W-1:0] qos);
    int     others;
    int     higher;
    int     other_highest;
    bit     aged;
    bit     fresh;
    bit     others_fresh;
    longint age;
    grant_cov.sample(qos);
    if (!owed.exists(target) || owed[target] == 0) return;

    age = cycle - owed_since[target];
    aged = age >= longint'(aging_threshold + AGE_FUZZ);
    fresh = age < longint'(aging_threshold - AGE_FUZZ);
    others = 0;
    higher = 0;
    other_highest = -1;
    others_fresh = 1;
    foreach (owed[node]) begin
      if (node == target || owed[node] == 0) continue;
      others++;
      if (record_qos[node] > record_qos[target]) higher++;
      if (record_qos[node] > other_highest) other_highest = record_qos[node];
      if (cycle - owed_since[node] >= longint'(aging_threshold - AGE_FUZZ)) others_fresh = 0;
    end
    if (others == 0) grant_rule_cov.sample(GRANT_ONLY_RECORD);
    else if (aged && higher > 0) grant_rule_cov.sample(GRANT_AGED_OVER_HIGHER_QOS);
    else if (aged) grant_rule_cov.sample(GRANT_AGED);
    else if (fresh && others_fresh && record_qos[target] > other_highest)
      grant_rule_cov.sample(GRANT_HIGHEST_QOS);

    owed[target]--;
    if (owed[target] == 0) record_qos[target] = 0;
  endfunction

  // ===========================================================================
  // Credits, ENABLE and links
  // ===========================================================================
  function automatic bit take_credit(input int source);
    if (!granted.exists(source) || granted[source] == 0) return 0;
    granted[source]--;
    return 1;
  endfunction

  // A cleared ENABLE bit of a node that still owes an answer
  function automatic void note_enable();
    int word;
    word = int'(paddr - DVM_REG_ENABLE0) / 4;
    for (int bit_index = 0; bit_index < APB_DATA_W; bit_index++) begin
      int node;
      node = word * APB_DATA_W + bit_index;
      if (enable_now[node] && !pwdata[bit_index] && owes_node.exists(node) && owes_node[node] > 0)
        meet_cov.sample(MEET_ENABLE_CLEAR_OWING);
      enable_now[node] = pwdata[bit_index];
    end
  endfunction

  task automatic sample_links();
    if (tx_req_seen && !tx_linkactivereq && busy()) meet_cov.sample(MEET_TX_DOWN_BUSY);
    if (rx_req_seen && !rx_linkactivereq && busy()) meet_cov.sample(MEET_RX_DOWN_BUSY);
    tx_req_seen = tx_linkactivereq;
    rx_req_seen = rx_linkactivereq;
  endtask

  // ===========================================================================
  // Monitor
  // ===========================================================================
  req_flit_t rxreq;
  rsp_flit_t rxrsp;
  dat_flit_t rxdat;
  rsp_flit_t txrsp;
  snp_flit_t txsnp;
  assign rxreq = req_flit_t'(rxreq_flit);
  assign rxrsp = rsp_flit_t'(rxrsp_flit);
  assign rxdat = dat_flit_t'(rxdat_flit);
  assign txrsp = rsp_flit_t'(txrsp_flit);
  assign txsnp = snp_flit_t'(txsnp_flit);

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      reset_state();
    end else begin
      cycle <= cycle + 1;
      sample_apb();
      sample_req();
      sample_dat();
      sample_snp_resp();
      sample_snp();
      sample_rsp();
      sample_sysco();
      sample_links();
      if (broadcast.syncs > 0 && !broadcast.sampled && cycle - broadcast.last_comp > GROUP_GAP)
        close_group(broadcast);
      if (no_target.syncs > 0 && !no_target.sampled && cycle - no_target.last_comp > GROUP_GAP)
        close_group(no_target);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task automatic sample_apb();
    if (!(psel && penable && pready) || pslverr) return;
    if (pwrite) begin
      case (paddr)
        DVM_REG_CTRL: begin
          if (busy() && pwdata[DVM_CTRL_EARLY_COMP] != early_now)
            meet_cov.sample(
                pwdata[DVM_CTRL_EARLY_COMP] ? MEET_EARLY_ON_IN_FLIGHT : MEET_EARLY_OFF_IN_FLIGHT);
          early_before = early_now;
          early_now    = pwdata[DVM_CTRL_EARLY_COMP];
          early_write  = cycle;
        end
        DVM_REG_AGING: aging_threshold = int'(pwdata[AGING_W-1:0]);
        DVM_REG_IRQ_ENABLE: irq_enable = pwdata[15:0];
        DVM_REG_ENABLE0, DVM_REG_ENABLE1, DVM_REG_ENABLE2, DVM_REG_ENABLE3: note_enable();
        default: ;
      endcase
      return;
    end
    case (paddr)
      DVM_REG_ERR_INFO: if (prdata[0]) error_cov.sample(int'(prdata[7:4]), VIEW_LOG);
      DVM_REG_IRQ_STATUS: begin
        for (int kind = 0; kind < 16; kind++) begin
          if (!prdata[kind]) continue;
          error_cov.sample(kind, VIEW_STATUS);
          if (irq && irq_enable[kind]) error_cov.sample(kind, VIEW_IRQ);
        end
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  task automatic sample_req();
    request_t request;
    if (!rxreq_flitv || rxreq.opcode == REQ_LCRD_RETURN) return;
    if (rxreq.opcode == REQ_PCRD_RETURN) begin
      if (rxreq.pcrd_type == DVM_PCRD_TYPE && take_credit(int'(rxreq.src_id)))
        meet_cov.sample(MEET_PCRD_RETURN);
      return;
    end
    if (rxreq.opcode == REQ_DVM_OP && !rxreq.allow_retry) void'(take_credit(int'(rxreq.src_id)));
    request.src = int'(rxreq.src_id);
    request.txn = int'(rxreq.txn_id);
    request.kind = int'(dvm_type(rxreq.addr));
    request.legal = rxreq.opcode == REQ_DVM_OP && dvm_type_legal(rxreq.addr) &&
        rxreq.size == DVM_SIZE && !rxreq.excl;
    request.allocated = 0;
    request.arrival = cycle;
    requests[key(request.src, request.txn)] = request;
  endtask

  // ---------------------------------------------------------------------------
  // Payloads
  // ---------------------------------------------------------------------------
  task automatic sample_dat();
    int                      index;
    int                      entry;
    logic [DATA_CHECK_W-1:0] check;
    if (!rxdat_flitv || rxdat.opcode != DAT_NON_COPY_BACK_WR_DATA) return;
    entry = int'(rxdat.txn_id);
    if (!context_op.exists(entry)) return;
    index = context_op[entry];
    if (!ops.exists(index) || ops[index].src != int'(rxdat.src_id) || ops[index].payload_cycle >= 0)
      return;
    check = data_check_gen(rxdat.data);
    ops[index].payload_cycle = cycle;
    ops[index].payload_bad = rxdat.poison[0] ||
        check[DVM_PAYLOAD_BYTES-1:0] != rxdat.data_check[DVM_PAYLOAD_BYTES-1:0];
    ops[index].early = early_at(cycle);

    // A Sync payload ahead of that of an earlier operation of its requester
    if (ops[index].kind == DVM_SYNC) begin
      foreach (ops[other]) begin
        if (ops[other].kind != DVM_SYNC && ops[other].src == ops[index].src &&
            ops[other].arrival < ops[index].arrival && ops[other].payload_cycle < 0) begin
          meet_cov.sample(MEET_SYNC_PAYLOAD_FIRST);
          break;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Snoop answers
  // ---------------------------------------------------------------------------
  task automatic sample_snp_resp();
    int source;
    int context_id;
    if (!rxrsp_flitv || rxrsp.opcode != RSP_SNP_RESP) return;
    source     = int'(rxrsp.src_id);
    context_id = int'(rxrsp.txn_id);
    if (context_id == SYNC_CONTEXT) begin
      if (!broadcast.valid || !broadcast.p1_to[source] || broadcast.answered[source]) return;
      broadcast.answered[source] = 1'b1;
      if (rxrsp.resp_err != RESP_ERR_OK) broadcast.answer_err = 1;
      if ((broadcast.p1_to & ~broadcast.answered) == '0) broadcast.complete_cycle = cycle;
    end else begin
      int index;
      if (!context_op.exists(context_id)) return;
      index = context_op[context_id];
      if (!ops.exists(index) || !ops[index].p1_to[source] || ops[index].answered[source]) return;
      ops[index].answered[source] = 1'b1;
      ops[index].last_answer = cycle;
      if (rxrsp.resp_err != RESP_ERR_OK) ops[index].answer_err = 1;
    end
    owed_answers--;
    if (owes_node.exists(source)) owes_node[source]--;
  endtask

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------
  task automatic sample_snp();
    int target;
    int context_id;
    if (!txsnp_flitv) return;
    if (txsnp.opcode == SNP_DVM_OP_P2 && last_p1 >= 0) begin
      meet_cov.sample(cycle == last_p1 + 1 ? MEET_P2_NEXT_CYCLE : MEET_P2_AFTER_GAP);
      last_p1 = -2;
    end
    if (txsnp.opcode != SNP_DVM_OP_P1) return;
    last_p1    = cycle;
    target     = int'(txsnp.tgt_id);
    context_id = int'(txsnp.txn_id);
    if (context_id == SYNC_CONTEXT) begin
      // A new broadcast starts once the group before has had its Comps
      if (!broadcast.valid || broadcast.p1_to[target] || broadcast.syncs > 0) begin
        close_group(broadcast);
        close_group(no_target);
        clear_group(broadcast);
        clear_group(no_target);
        broadcast.valid    = 1;
        broadcast.first_p1 = cycle;
        note_barrier();
        prune();
      end
      broadcast.p1_to[target]  = 1'b1;
      broadcast.complete_cycle = -1;
    end else begin
      int index;
      if (!context_op.exists(context_id)) return;
      index = context_op[context_id];
      if (!ops.exists(index) || ops[index].p1_to[target]) return;
      ops[index].p1_to[target] = 1'b1;
      resolve_pending(index, 1);
    end
    owed_answers++;
    if (owes_node.exists(target)) owes_node[target]++;
    else owes_node[target] = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Responses to requesters
  // ---------------------------------------------------------------------------
  task automatic sample_rsp();
    int request_key;
    int target;
    if (!txrsp_flitv) return;
    target      = int'(txrsp.tgt_id);
    request_key = key(target, int'(txrsp.txn_id));
    case (txrsp.opcode)
      RSP_DBID_RESP: begin
        op_t op;
        int  entry;
        if (!requests.exists(request_key)) return;
        entry = int'(txrsp.dbid);
        if (context_op.exists(entry) && ops.exists(context_op[entry]))
          resolve_pending(context_op[entry], 0);

        op.src           = target;
        op.txn           = int'(txrsp.txn_id);
        op.kind          = requests[request_key].kind;
        op.arrival       = requests[request_key].arrival;
        op.dbid_cycle    = cycle;
        op.payload_cycle = -1;
        op.payload_bad   = 0;
        op.early         = -1;
        op.comp_cycle    = -1;
        op.comp_nderr    = 0;
        op.pending_early = 0;
        op.p1_to         = '0;
        op.answered      = '0;
        op.last_answer   = -1;
        op.answer_err    = 0;
        ops[serial]      = op;
        op_order.push_back(serial);
        context_op[entry] = serial;
        requests[request_key].allocated = 1;
        serial++;
        open_ops++;
      end
      RSP_COMP: begin
        int entry;
        int index;
        if (requests.exists(request_key) && !requests[request_key].allocated) begin
          comp_cov.sample(
              requests[request_key].legal ? COMP_NO_GRANT_NDERR : COMP_BAD_REQUEST_NDERR);
          requests.delete(request_key);
          return;
        end
        entry = int'(txrsp.dbid);
        if (!context_op.exists(entry)) return;
        index = context_op[entry];
        if (!ops.exists(index) || ops[index].src != target || ops[index].comp_cycle >= 0) return;
        requests.delete(request_key);
        ops[index].comp_cycle = cycle;
        ops[index].comp_nderr = txrsp.resp_err == RESP_ERR_NDERR;
        open_ops--;
        if (ops[index].early >= 0) op_mode_cov.sample(ops[index].kind, ops[index].early[0]);
        if (ops[index].kind == DVM_SYNC) note_sync_comp(index);
        else note_op_comp(index);
      end
      RSP_RETRY_ACK: begin
        retry_cov.sample(txrsp.qos);
        if (!owed.exists(target) || owed[target] == 0) begin
          owed[target]       = 0;
          record_qos[target] = 0;
          owed_since[target] = cycle;
        end
        owed[target]++;
        if (int'(txrsp.qos) > record_qos[target]) record_qos[target] = int'(txrsp.qos);
      end
      RSP_PCRD_GRANT: begin
        note_grant(target, txrsp.qos);
        if (granted.exists(target)) granted[target]++;
        else granted[target] = 1;
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // System coherency handshakes
  // ---------------------------------------------------------------------------
  task automatic sample_sysco();
    bit work;
    work = busy();
    for (int n = 0; n < DVM_NODES; n++) begin
      bit request;
      bit acknowledge;
      request     = syscoreq[n];
      acknowledge = syscoack[n];
      if (!rn_strap[n]) begin
        if (request && !req_seen[n]) strap_cov.sample(STEP_REQ_OUTSIDE_STRAP);
        req_seen[n] = request;
        continue;
      end
      case (handshake[n])
        HS_OFF: begin
          if (request) begin
            sysco_cov.sample(STEP_REQ_RISE, work);
            handshake[n] = HS_CONNECT;
          end
        end
        HS_CONNECT: begin
          if (!request && req_seen[n]) sysco_cov.sample(STEP_REQ_FALL_BEFORE_ACK, work);
          if (acknowledge) begin
            sysco_cov.sample(STEP_ACK_RISE, work);
            handshake[n] = request ? HS_ON : HS_DISCONNECT;
          end
        end
        HS_ON: begin
          if (!request) begin
            sysco_cov.sample(STEP_REQ_FALL, work);
            leave_cov.sample(owes_node.exists(n) && owes_node[n] > 0);
            handshake[n] = HS_DISCONNECT;
          end
        end
        default: begin
          if (request && !req_seen[n]) sysco_cov.sample(STEP_REQ_RISE_BEFORE_ACK_FALL, work);
          if (!acknowledge) begin
            sysco_cov.sample(STEP_ACK_FALL, work);
            handshake[n] = HS_OFF;

            // A request held high across the fall starts again from OFF
            if (request) begin
              sysco_cov.sample(STEP_REQ_RISE, work);
              handshake[n] = HS_CONNECT;
            end
          end
        end
      endcase
      req_seen[n] = request;
    end
  endtask

endmodule
