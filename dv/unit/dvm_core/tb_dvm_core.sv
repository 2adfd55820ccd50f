// =============================================================================
// tb_dvm_core.sv : DVM operation core unit testbench
// =============================================================================

module tb_dvm_core;
  import bh_pkg::*;
  import bh_dvm_pkg::*;

  parameter int DVM_ENTRIES = 32;

  localparam int E = DVM_ENTRIES;
  localparam int SYNC_CTX = DVM_ENTRIES;
  localparam int WATCHDOG = 400000;
  localparam int NODES = DVM_NODES;
  localparam int COUNT_W = $clog2(E + 1);
  localparam logic [NODEID_W-1:0] NODE_ID = 7'd90;
  localparam logic [DVM_PART_W-1:0] SYNC_P1 = DVM_PART_W'(DVM_SYNC);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  bh_dvm_alloc_if #(.ENTRIES(E)) alloc ();
  bh_dvm_dom_if dom ();
  bh_dvm_cfg_if #(.ENTRIES(E)) cfg ();
  bh_dat_chan_if rxdat ();
  bh_rsp_chan_if rxrsp ();
  bh_rsp_chan_if txrsp ();
  bh_snp_chan_if txsnp ();
  bh_err_if err ();

  bh_dvm_core #(
      .DVM_ENTRIES(E)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(NODE_ID),
      .alloc  (alloc.op_table),
      .dom    (dom.core),
      .cfg    (cfg.core),
      .rxdat  (rxdat.dst),
      .rxrsp  (rxrsp.dst),
      .txrsp  (txrsp.src),
      .txsnp  (txsnp.src),
      .err    (err.src)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================
  typedef struct {
    int                  src;
    int                  txn;
    int                  qos;
    bit [DVM_PART_W-1:0] part1;
    bit [DVM_PART_W-1:0] part2;
    bit                  sync;
    bit                  bad;
    int                  dbid;
    bit                  dbid_seen;
    int                  t_dbid;
    bit                  payload_sent;
    int                  t_payload;
    bit                  early;
    bit                  broadcast;
    bit [NODES-1:0]      targets;
    bit [NODES-1:0]      p1_seen;
    bit [NODES-1:0]      p2_seen;
    bit [NODES-1:0]      answered;
    bit                  any_err;
    int                  t_last_answer;
    bit                  comp_seen;
    bit                  comp_nderr;
    int                  answer_delay;
    bit                  answer_err;
    int                  covered[$];
  } op_t;

  // One Sync broadcast as seen on TXSNP
  typedef struct {
    int             start;
    bit [NODES-1:0] targets;
    bit [NODES-1:0] p2_seen;
    bit [NODES-1:0] answered;
    bit             any_err;
    int             excluded;
    bit             served;
  } sync_bcast_t;


  typedef struct {
    int        due;
    bit        stray;
    rsp_flit_t flit;
  } answer_t;

  typedef struct {
    int        due;
    int        op;
    bit        stray;
    dat_flit_t flit;
  } payload_t;

  // A target holds the pairs it has and answers a Sync only after every
  // non-sync pair it held before the Sync's P2 has been answered
  typedef struct {
    int ctx;
    int op;
    int due;
    bit is_sync;
    int waits[$];
  } pending_t;

  int                      cycle = 0;
  int                      errors = 0;
  op_t                     ops                       [int];
  int                      next_op = 0;
  int                      by_dbid                   [int];
  int                      by_txn                    [int];
  int                      txn_next                  [int];
  payload_t                payloads                  [$];
  answer_t                 answers                   [$];
  pending_t                pending                   [int] [$];
  sync_bcast_t             sync_bcasts               [$];
  // Errors of early-Comp operations by requester: op id to a flag that is
  // set once an NDERR may already have reported it
  bit                      errored_early             [int] [int];
  int                      sampled_by                [int];
  int                      err_expected = 0;
  int                      err_seen = 0;
  int                      comps = 0;
  int                      snoops = 0;
  int                      allocs = 0;

  // Knobs
  int                      alloc_pct = 40;
  int                      sync_pct = 15;
  int                      bad_pct = 0;
  int                      resp_err_pct = 0;
  bit                      sync_answer_errors = 1'b1;
  int                      stray_pct = 0;
  int                      txrsp_ready_pct = 100;
  int                      txsnp_ready_pct = 100;
  int                      early_flip_pct = 0;
  int                      answer_delay_max = 12;
  int                      payload_delay_max = 6;
  int                      requesters                [$];
  logic        [NODES-1:0] member_set;
  bit                      traffic_on = 1'b0;

  // Last latency measurements
  int                      t_alloc_last;
  int                      t_payload_arrive_last;
  int                      t_answer_last;
  int                      lat_dbid = -1;
  int                      lat_p1 = -1;
  int                      lat_comp = -1;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  function automatic int txn_key(input int src, input int txn);
    return src * 4096 + txn;
  endfunction

  function automatic logic [DVM_PAYLOAD_BYTES-1:0] payload_check(input logic [63:0] data);
    logic [DVM_PAYLOAD_BYTES-1:0] check;
    for (int i = 0; i < DVM_PAYLOAD_BYTES; i++) check[i] = ~(^data[i*8+:8]);
    return check;
  endfunction

  function automatic logic [NODES-1:0] without(input logic [NODES-1:0] set, input int node);
    logic [NODES-1:0] result;
    result = set;
    result[node] = 1'b0;
    return result;
  endfunction

  // ===========================================================================
  // Requesters
  // ===========================================================================
  function automatic bit all_dbid_seen(input int src);
    foreach (ops[id]) begin
      if (ops[id].src == src && !ops[id].dbid_seen) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int new_op(input int src, input bit sync, input bit bad);
    op_t op;
    int  id;
    id = next_op++;
    op.src = src;
    if (!txn_next.exists(src)) txn_next[src] = 0;
    op.txn = txn_next[src];
    txn_next[src] = (txn_next[src] + 1) % 4096;
    op.qos = $urandom_range(0, 15);
    if (sync) begin
      op.part1 = SYNC_P1;
      op.part2 = '0;
    end else begin
      op.part1 = {$urandom, $urandom};
      op.part1[DVM_TYPE_W-1:0] = DVM_TYPE_W'($urandom_range(0, 3));
      op.part2 = {$urandom, $urandom};
    end
    op.sync = sync;
    op.bad = bad;
    op.dbid = -1;
    op.t_last_answer = -1;
    op.answer_delay = -1;
    op.answer_err = 1'b0;
    op.targets = '0;
    op.p1_seen = '0;
    op.p2_seen = '0;
    op.answered = '0;
    ops[id] = op;
    by_txn[txn_key(src, op.txn)] = id;
    return id;
  endfunction

  // Pending allocations, one per cycle while an entry is free
  int alloc_queue[$];

  initial begin
    alloc.alloc_valid = 1'b0;
    alloc.alloc_src = '0;
    alloc.alloc_txn_id = '0;
    alloc.alloc_qos = '0;
    alloc.alloc_part1 = '0;
    forever begin
      @(posedge clk);
      if (rst_n && alloc.alloc_valid) begin
        allocs++;
        t_alloc_last = cycle;
        void'(alloc_queue.pop_front());
      end
      #1;
      if (traffic_on && alloc_queue.size() == 0 && $urandom_range(0, 99) < alloc_pct) begin
        int src;
        bit sync;
        src  = requesters[$urandom_range(0, requesters.size()-1)];
        sync = ($urandom_range(0, 99) < sync_pct) && all_dbid_seen(src);
        alloc_queue.push_back(new_op(src, sync, $urandom_range(0, 99) < bad_pct));
      end
      alloc.alloc_valid = rst_n && alloc_queue.size() != 0 && alloc.free_count != '0;
      if (alloc_queue.size() != 0) begin
        alloc.alloc_src    = NODEID_W'(ops[alloc_queue[0]].src);
        alloc.alloc_txn_id = TXNID_W'(ops[alloc_queue[0]].txn);
        alloc.alloc_qos    = QOS_W'(ops[alloc_queue[0]].qos);
        alloc.alloc_part1  = ops[alloc_queue[0]].part1;
      end
    end
  end

  // ===========================================================================
  // Payloads
  // ===========================================================================
  function automatic dat_flit_t make_payload(input int id);
    dat_flit_t flit;
    flit = '0;
    flit.qos = QOS_W'(ops[id].qos);
    flit.tgt_id = NODE_ID;
    flit.src_id = NODEID_W'(ops[id].src);
    flit.txn_id = TXNID_W'(ops[id].dbid);
    flit.opcode = DAT_NON_COPY_BACK_WR_DATA;
    flit.be = BE_W'(8'hFF);
    flit.data[DVM_PART_W-1:0] = ops[id].part2;
    flit.data_check = data_check_gen(flit.data);
    if (ops[id].bad) begin
      if ($urandom_range(0, 1)) flit.poison[0] = 1'b1;
      else flit.data_check[$urandom_range(0, 7)] ^= 1'b1;
    end
    return flit;
  endfunction

  initial begin
    rxdat.valid = 1'b0;
    rxdat.flit  = '0;
    forever begin
      @(posedge clk);
      if (rst_n && rxdat.valid) begin
        payload_t item;
        int       pick;
        pick = -1;
        foreach (payloads[i]) begin
          if (payloads[i].flit == rxdat.flit && pick < 0) pick = i;
        end
        item = payloads[pick];
        payloads.delete(pick);
        if (item.stray) begin
          expect_err(ERR_UNKNOWN_DBID);
          expect_field(ERR_UNKNOWN_DBID, int'(item.flit.src_id), '0);
        end else begin
          ops[item.op].payload_sent = 1'b1;
          ops[item.op].t_payload = cycle;
          ops[item.op].early = cfg.early_comp;
          t_payload_arrive_last = cycle;
          payload_arrived(item.op);
        end
      end
      #1;
      rxdat.valid = 1'b0;
      if (rst_n) begin
        int ready[$];
        ready.delete();
        foreach (payloads[i]) if (payloads[i].due <= cycle) ready.push_back(i);
        if (ready.size() != 0) begin
          rxdat.valid = 1'b1;
          rxdat.flit  = payloads[ready[$urandom_range(0, ready.size()-1)]].flit;
        end
      end
    end
  end

  // Expected outcome fixed when the payload arrives
  task automatic payload_arrived(input int id);
    if (ops[id].sync) begin
      // Every operation whose DBIDResp came before this payload is covered
      foreach (ops[other]) begin
        if (!ops[other].sync && ops[other].dbid_seen && ops[other].t_dbid < cycle) begin
          ops[id].covered.push_back(other);
        end
      end
      if (ops[id].bad) begin
        expect_err(ERR_REQ_DATA_CHECK);
        expect_field(ERR_REQ_DATA_CHECK, ops[id].src, ADDR_W'(ops[id].part1));
      end
      return;
    end
    if (ops[id].bad) begin
      expect_err(ERR_REQ_DATA_CHECK);
      expect_field(ERR_REQ_DATA_CHECK, ops[id].src, ADDR_W'(ops[id].part1));
      ops[id].targets = '0;
      return;
    end
    ops[id].targets   = without(member_set, ops[id].src);
    ops[id].broadcast = ops[id].targets != '0;
  endtask

  // ===========================================================================
  // TXRSP: DBIDResp and Comp
  // ===========================================================================
  initial begin
    txrsp.ready = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && txrsp.valid && txrsp.ready) txrsp_flit(txrsp.flit);
      #1;
      txrsp.ready = $urandom_range(0, 99) < txrsp_ready_pct;
    end
  end

  task automatic txrsp_flit(input rsp_flit_t flit);
    int          key;
    int          id;
    rsp_opcode_e opcode;
    opcode = rsp_opcode_e'(flit.opcode);
    key = txn_key(flit.tgt_id, flit.txn_id);
    if (!by_txn.exists(key)) begin
      fail($sformatf(
           "%s to %0d TxnID %0d names no operation", opcode.name(), flit.tgt_id, flit.txn_id));
      return;
    end
    id = by_txn[key];
    if (flit.src_id != NODE_ID) fail("response SrcID is not the node");
    if (flit.qos != QOS_W'(ops[id].qos)) fail($sformatf("op %0d response QoS %0d", id, flit.qos));
    case (flit.opcode)
      RSP_DBID_RESP: begin
        int d;
        d = int'(flit.dbid);
        lat_dbid = cycle - t_alloc_last;
        if (ops[id].dbid_seen) fail($sformatf("op %0d second DBIDResp", id));
        if (d >= E) fail($sformatf("op %0d DBID %0d out of range", id, d));
        if (by_dbid.exists(d)) begin
          int prev;
          prev = by_dbid[d];
          if (!ops[prev].comp_seen || (ops[prev].answered != ops[prev].targets)) begin
            fail($sformatf("DBID %0d given to op %0d while op %0d still holds it", d, id, prev));
          end
        end
        by_dbid[d] = id;
        ops[id].dbid = d;
        ops[id].dbid_seen = 1'b1;
        ops[id].t_dbid = cycle;
        payloads.push_back('{due: cycle + $urandom_range(1, payload_delay_max), op: id,
                           stray: 1'b0, flit: '0});
        payloads[$].flit = make_payload(id);
      end
      RSP_COMP: begin
        comps++;
        lat_comp = cycle - t_answer_last;
        if (ops[id].comp_seen) fail($sformatf("op %0d second Comp", id));
        if (!ops[id].dbid_seen || !ops[id].payload_sent) fail($sformatf("op %0d Comp early", id));
        if (flit.dbid != TXNID_W'(ops[id].dbid)) fail($sformatf("op %0d Comp DBID", id));
        ops[id].comp_seen  = 1'b1;
        ops[id].comp_nderr = flit.resp_err == RESP_ERR_NDERR;
        if (ops[id].sync) check_sync_comp(id, flit.resp_err == RESP_ERR_NDERR);
        else check_op_comp(id, flit.resp_err == RESP_ERR_NDERR);
      end
      default: fail($sformatf("unexpected TXRSP opcode %s", opcode.name()));
    endcase
  endtask

  task automatic check_op_comp(input int id, input bit nderr);
    if (ops[id].bad) begin
      if (!nderr) fail($sformatf("op %0d bad payload, Comp OK", id));
      if (ops[id].p1_seen != '0) fail($sformatf("op %0d bad payload was broadcast", id));
      return;
    end
    if (!ops[id].broadcast || ops[id].early) begin
      if (nderr) fail($sformatf("op %0d early or targetless Comp carries NDERR", id));
      return;
    end
    if (ops[id].answered != ops[id].targets) begin
      fail($sformatf("op %0d Comp with answers %h of %h", id, ops[id].answered, ops[id].targets));
    end
    if (nderr != ops[id].any_err)
      fail($sformatf("op %0d Comp NDERR %0d, answers %0d", id, nderr, ops[id].any_err));
  endtask

  // A Sync completes only after every operation it covers has been answered
  // by every target, before the Sync broadcast that served it started
  task automatic check_sync_comp(input int id, input bit nderr);
    int bcast;
    bit errored  [int];
    bit must_err;
    bit may_err;
    int src;
    src   = ops[id].src;
    bcast = -1;
    if (sync_bcasts.size() != 0 && sync_bcasts[$].start > ops[id].t_payload) begin
      bcast = sync_bcasts.size() - 1;
    end
    if (bcast >= 0) begin
      sync_bcasts[bcast].served = 1'b1;
      if (sync_bcasts[bcast].answered != sync_bcasts[bcast].targets) begin
        fail($sformatf("Sync op %0d Comp before its broadcast was answered", id));
      end
      if (sync_bcasts[bcast].excluded >= 0 && sync_bcasts[bcast].excluded != src) begin
        fail($sformatf(
             "Sync op %0d served by a broadcast that left out node %0d",
             id,
             sync_bcasts[bcast].excluded
             ));
      end
    end else if (without(member_set, src) != '0) begin
      fail($sformatf("Sync op %0d completed without a Sync broadcast", id));
    end
    foreach (ops[id].covered[i]) begin
      int other;
      other = ops[id].covered[i];
      if (ops[other].bad || !ops[other].broadcast) continue;
      if (ops[other].answered != ops[other].targets || !ops[other].payload_sent) begin
        fail($sformatf("Sync op %0d completed before covered op %0d was answered", id, other));
      end else if (bcast >= 0 && ops[other].t_last_answer >= sync_bcasts[bcast].start) begin
        fail($sformatf(
             "Sync op %0d broadcast at %0d before op %0d was answered at %0d",
             id,
             sync_bcasts[bcast].start,
             other,
             ops[other].t_last_answer
             ));
      end
    end

    must_err = ops[id].bad || (bcast >= 0 && sync_bcasts[bcast].any_err);
    // Syncs of one requester in one group share the sample
    may_err  = must_err || (sampled_by.exists(src) && sampled_by[src] == bcast);
    if (errored_early.exists(src)) begin
      errored = errored_early[src];
      foreach (errored[other]) begin
        if (ops[other].t_last_answer < cycle) may_err = 1'b1;
      end
    end
    if (must_err && !nderr) fail($sformatf("Sync op %0d Comp OK despite an error", id));
    if (nderr && !may_err) begin
      fail($sformatf(
           "Sync op %0d of %0d Comp NDERR without a cause (bcast %0d of %0d, payload %0d)",
           id,
           src,
           bcast,
           sync_bcasts.size(),
           ops[id].t_payload
           ));
      if (errored_early.exists(src)) begin
        errored = errored_early[src];
        foreach (errored[other])
        $display(
            "  errored op %0d flag %0d last answer %0d",
            other,
            errored[other],
            ops[other].t_last_answer
        );
      end else $display("  none for %0d", src);
    end

    // An NDERR reports every covered error of its requester. An error that
    // is in but not covered may or may not have been sampled yet, so it can
    // still explain a later NDERR but need not cause one.
    if (nderr) sampled_by[src] = bcast;
    if (nderr && errored_early.exists(src)) begin
      foreach (ops[id].covered[i]) begin
        if (errored_early[src].exists(ops[id].covered[i]))
          errored_early[src].delete(ops[id].covered[i]);
      end
      errored = errored_early[src];
      foreach (errored[other]) begin
        if (ops[other].t_last_answer < cycle) errored_early[src][other] = 1'b1;
      end
    end
    foreach (ops[id].covered[i]) begin
      int other;
      other = ops[id].covered[i];
      if (errored_early.exists(
              src
          ) && errored_early[src].exists(
              other
          ) && !errored_early[src][other]) begin
        fail($sformatf("Sync op %0d does not report the error of covered op %0d", id, other));
      end
    end
  endtask

  // ===========================================================================
  // TXSNP and targets
  // ===========================================================================
  initial begin
    txsnp.ready = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && txsnp.valid && txsnp.ready) txsnp_flit(txsnp.flit);
      #1;
      txsnp.ready = $urandom_range(0, 99) < txsnp_ready_pct;
    end
  end

  int last_tgt = -1;
  int last_ctx = -1;
  int last_op = -1;
  int first_snoop = -1;
  int last_snoop = -1;

  task automatic txsnp_flit(input snp_flit_t flit);
    int ctx;
    int tgt;
    bit p2;
    ctx = int'(flit.txn_id);
    tgt = int'(flit.tgt_id);
    p2  = flit.opcode == SNP_DVM_OP_P2;
    snoops++;
    if (flit.opcode != SNP_DVM_OP_P1 && !p2) fail("TXSNP opcode is not SnpDVMOp");
    if (flit.src_id != NODE_ID) fail("snoop SrcID is not the node");
    if (!dom.owed[tgt]) fail($sformatf("snoop to node %0d not shown in owed", tgt));
    if (!p2 && lat_p1 < 0) lat_p1 = cycle - t_payload_arrive_last;

    if (first_snoop < 0) first_snoop = cycle;
    last_snoop = cycle;

    // Targets are walked in ascending order within one broadcast
    if (!p2 && ctx == SYNC_CTX && sync_bcast_new()) last_ctx = -1;
    if (!p2 && ctx != SYNC_CTX && by_dbid.exists(ctx) && by_dbid[ctx] != last_op) last_ctx = -1;
    if (!p2 && ctx != SYNC_CTX && by_dbid.exists(ctx)) last_op = by_dbid[ctx];
    if (!p2) begin
      if (ctx == last_ctx && tgt <= last_tgt)
        fail($sformatf("ctx %0d target %0d after %0d", ctx, tgt, last_tgt));
      last_ctx = ctx;
      last_tgt = tgt;
    end

    if (ctx == SYNC_CTX) begin
      sync_snoop(flit, tgt, p2);
      return;
    end
    if (!by_dbid.exists(ctx)) begin
      fail($sformatf("snoop for ctx %0d with no operation", ctx));
      return;
    end
    begin
      int id;
      id = by_dbid[ctx];
      if (!ops[id].payload_sent || ops[id].bad || ops[id].sync) begin
        fail($sformatf("snoop for op %0d that must not be broadcast", id));
        return;
      end
      if (!ops[id].targets[tgt]) fail($sformatf("op %0d snoop to non-target %0d", id, tgt));
      if (flit.addr != (p2 ? ops[id].part2 : ops[id].part1)) fail($sformatf("op %0d part", id));
      if (flit.qos != QOS_W'(ops[id].qos)) fail($sformatf("op %0d snoop QoS", id));
      if (p2) begin
        if (ops[id].p2_seen[tgt] || !ops[id].p1_seen[tgt]) fail($sformatf("op %0d P2 order", id));
        ops[id].p2_seen[tgt] = 1'b1;
        target_pair(tgt, ctx, id, 1'b0);
      end else begin
        if (ops[id].p1_seen[tgt]) fail($sformatf("op %0d second P1 to %0d", id, tgt));
        ops[id].p1_seen[tgt] = 1'b1;
      end
    end
  endtask

  // The next Sync group closes only after every Comp of the one before
  function automatic bit sync_bcast_new();
    return sync_bcasts.size() == 0 || sync_bcasts[$].served;
  endfunction

  task automatic sync_snoop(input snp_flit_t flit, input int tgt, input bit p2);
    if (flit.addr != (p2 ? '0 : SYNC_P1)) fail("Sync snoop part");
    if (!p2 && sync_bcast_new()) begin
      sync_bcast_t bcast;
      bcast.start = cycle;
      bcast.targets = '0;
      bcast.p2_seen = '0;
      bcast.answered = '0;
      bcast.any_err = 1'b0;
      bcast.excluded = -1;
      bcast.served = 1'b0;
      sync_bcasts.push_back(bcast);
    end
    if (!p2) begin
      if (!member_set[tgt]) fail($sformatf("Sync snoop to non-member %0d", tgt));
      sync_bcasts[$].targets[tgt] = 1'b1;
    end else begin
      sync_bcasts[$].p2_seen[tgt] = 1'b1;
      target_pair(tgt, SYNC_CTX, -1, 1'b1);
    end
  endtask

  // After the last P2 the left-out node, if any, is known. A broadcast cut
  // short by reset is not checked.
  always @(posedge clk) begin
    if (rst_n && sync_bcasts.size() != 0 && sync_bcasts[$].excluded < 0
        && sync_bcasts[$].p2_seen == sync_bcasts[$].targets && sync_bcasts[$].targets != member_set
        && !(txsnp.valid && txsnp.flit.txn_id == TXNID_W'(SYNC_CTX))) begin
      logic [NODES-1:0] missing;
      missing = member_set & ~sync_bcasts[$].targets;
      if ($countones(missing) != 1)
        fail($sformatf("Sync broadcast left out %0d members", $countones(missing)));
      foreach (missing[n]) if (missing[n]) sync_bcasts[$].excluded = n;
    end
  end

  task automatic target_pair(input int tgt, input int ctx, input int id, input bit is_sync);
    pending_t item;
    item.ctx = ctx;
    item.op = id;
    item.is_sync = is_sync;
    item.due = cycle + $urandom_range(2, answer_delay_max);
    if (!is_sync && ops[id].answer_delay >= 0) item.due = cycle + ops[id].answer_delay;
    if (is_sync && pending.exists(tgt)) begin
      for (int i = 0; i < pending[tgt].size(); i++)
      if (!pending[tgt][i].is_sync) item.waits.push_back(pending[tgt][i].op);
    end
    pending[tgt].push_back(item);
  endtask

  // Answers move from the targets into one RXRSP stream
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (pending[tgt]) begin
        for (int i = 0; i < pending[tgt].size(); i++) begin
          if (pending[tgt][i].due <= cycle && pending[tgt][i].waits.size() == 0) begin
            rsp_flit_t flit;
            flit = '0;
            flit.qos = '0;
            flit.tgt_id = NODE_ID;
            flit.src_id = NODEID_W'(tgt);
            flit.txn_id = TXNID_W'(pending[tgt][i].ctx);
            flit.opcode = RSP_SNP_RESP;
            flit.resp = RESP_I;
            flit.resp_err = ($urandom_range(0, 99) < resp_err_pct &&
                             (sync_answer_errors || !pending[tgt][i].is_sync)) ?
                RESP_ERR_W'($urandom_range(1, 3)) : RESP_ERR_OK;
            if (!pending[tgt][i].is_sync && ops[pending[tgt][i].op].answer_err) begin
              flit.resp_err = RESP_ERR_NDERR;
            end
            answers.push_back('{due: cycle, stray: 1'b0, flit: flit});
            pending[tgt].delete(i);
            break;
          end
        end
      end
      if (traffic_on && $urandom_range(0, 999) < stray_pct) begin
        rsp_flit_t flit;
        flit = '0;
        flit.tgt_id = NODE_ID;
        flit.src_id = 7'd126;
        flit.txn_id = TXNID_W'($urandom_range(0, E + 3));
        flit.opcode = RSP_SNP_RESP;
        answers.push_back('{due: cycle, stray: 1'b1, flit: flit});
      end
      // Payloads that name no waiting entry: out of range, a wrong source
      // or an opcode the node never waits for
      if (traffic_on && $urandom_range(0, 999) < stray_pct) begin
        dat_flit_t flit;
        flit = '0;
        flit.tgt_id = NODE_ID;
        flit.src_id = 7'd125;
        flit.txn_id = TXNID_W'($urandom_range(0, E + 3));
        flit.opcode = $urandom_range(0, 1) ? DAT_NON_COPY_BACK_WR_DATA : DAT_COPY_BACK_WR_DATA;
        flit.data[15:0] = 16'($urandom);
        payloads.push_back('{due: cycle, op: -1, stray: 1'b1, flit: flit});
      end
    end
  end

  initial begin
    rxrsp.valid = 1'b0;
    rxrsp.flit  = '0;
    forever begin
      @(posedge clk);
      if (rst_n && rxrsp.valid) begin
        answer_t item;
        item = answers.pop_front();
        if (item.stray) begin
          expect_err(ERR_STRAY_SNP_RESP);
          expect_field(ERR_STRAY_SNP_RESP, int'(item.flit.src_id), '0);
        end else begin
          answer_arrived(item.flit);
        end
      end
      #1;
      rxrsp.valid = rst_n && answers.size() != 0;
      if (answers.size() != 0) rxrsp.flit = answers[0].flit;
    end
  end

  task automatic answer_arrived(input rsp_flit_t flit);
    int ctx;
    int tgt;
    bit is_err;
    ctx = int'(flit.txn_id);
    tgt = int'(flit.src_id);
    is_err = flit.resp_err != RESP_ERR_OK;
    t_answer_last = cycle;
    if (is_err) begin
      expect_err(ERR_SNP_RESP_ERR);
      expect_field(ERR_SNP_RESP_ERR, tgt,
                   ctx == SYNC_CTX ? ADDR_W'(SYNC_P1) : ADDR_W'(ops[by_dbid[ctx]].part1));
    end
    if (ctx == SYNC_CTX) begin
      sync_bcasts[$].answered[tgt] = 1'b1;
      if (is_err) sync_bcasts[$].any_err = 1'b1;
      return;
    end
    begin
      int id;
      id = by_dbid[ctx];
      ops[id].answered[tgt] = 1'b1;
      if (is_err) ops[id].any_err = 1'b1;
      if (ops[id].answered == ops[id].targets) begin
        ops[id].t_last_answer = cycle;
        if (ops[id].any_err && ops[id].early) errored_early[ops[id].src][id] = 1'b0;
      end
      // Syncs waiting on this answer at the same target
      for (int i = 0; i < pending[tgt].size(); i++) begin
        for (int k = pending[tgt][i].waits.size() - 1; k >= 0; k--) begin
          if (pending[tgt][i].waits[k] == id) pending[tgt][i].waits.delete(k);
        end
      end
    end
  endtask

  // ===========================================================================
  // Error log events
  // ===========================================================================
  int err_type_seen[int];
  int err_type_expected[int];

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      err_seen += int'(err.count);
      if (err.count == ERR_EVENTS_W'(2) && $countones(err.type_mask) == 1) begin
        err_type_seen[int'(err.err_type)] += 2;
      end else begin
        for (int t = 0; t < ERR_TYPES; t++) if (err.type_mask[t]) err_type_seen[t] += 1;
      end
      if (err.type_mask[ERR_TYPES-1:0] == '0) fail("error event without a type");
    end
  end

  task automatic expect_err(input err_type_e kind);
    err_expected++;
    err_type_expected[int'(kind)] += 1;
  endtask

  // Logged fields. Of two events in one cycle the lower type is logged. The
  // answers and payloads of this testbench never raise the same type.
  typedef struct {
    err_type_e         kind;
    int                src;
    logic [ADDR_W-1:0] addr;
  } field_t;

  field_t fields_due[int][$];

  task automatic expect_field(input err_type_e kind, input int src, input logic [ADDR_W-1:0] addr);
    fields_due[cycle].push_back('{kind: kind, src: src, addr: addr});
  endtask

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      if (fields_due.exists(cycle - 1)) begin
        field_t pick;
        pick = fields_due[cycle-1][0];
        foreach (fields_due[cycle-1][i]) begin
          if (fields_due[cycle-1][i].kind < pick.kind) pick = fields_due[cycle-1][i];
        end
        if (err.err_type != pick.kind || int'(err.src_id) != pick.src || err.addr != pick.addr) begin
          fail($sformatf(
               "logged type %0d src %0d addr %h, expected type %0d src %0d addr %h",
               err.err_type,
               err.src_id,
               err.addr,
               pick.kind,
               pick.src,
               pick.addr
               ));
        end
      end else begin
        fail("error event with no cause in the cycle before");
      end
    end
    if (fields_due.exists(cycle - 1)) fields_due.delete(cycle - 1);
  end

  // ===========================================================================
  // Counter events
  // ===========================================================================
  // OP_COUNT, SYNC_COUNT and SYNC_BCAST take one pulse per freed non-sync
  // entry, Sync Comp and started Sync broadcast.
  int op_done_seen = 0;
  int sync_done_seen = 0;
  int sync_start_seen = 0;
  int sync_comps = 0;
  int ops_freed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      op_done_seen += int'(cfg.op_done);
      sync_done_seen += int'(cfg.sync_done_count);
      sync_start_seen += int'(cfg.sync_bcast_start);
    end
  end

  task automatic check_counters();
    ops_freed  = 0;
    sync_comps = 0;
    foreach (ops[id]) begin
      if (ops[id].comp_seen && ops[id].sync) sync_comps++;
      if (ops[id].comp_seen && !ops[id].sync) ops_freed++;
    end
    if (op_done_seen != ops_freed)
      fail($sformatf("OP_COUNT pulses %0d, non-sync entries freed %0d", op_done_seen, ops_freed));
    if (sync_done_seen != sync_comps)
      fail($sformatf("SYNC_COUNT pulses %0d, Sync Comps %0d", sync_done_seen, sync_comps));
    if (sync_start_seen != sync_bcasts.size())
      fail($sformatf(
           "SYNC_BCAST pulses %0d, Sync broadcasts %0d", sync_start_seen, sync_bcasts.size()));
    if (cfg.busy_count != '0) fail($sformatf("STATUS.BUSY %0d when idle", cfg.busy_count));
    if (cfg.sync_open || cfg.sync_bcast) fail("Sync status set when idle");
  endtask

  // ===========================================================================
  // Control
  // ===========================================================================
  initial begin
    cfg.early_comp = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      if (traffic_on && $urandom_range(0, 999) < early_flip_pct) cfg.early_comp = !cfg.early_comp;
    end
  end

  // Every node is enabled here, so the connected vector is the member vector
  assign dom.members   = member_set;
  assign dom.connected = member_set;

  task automatic drain(input int limit);
    int start;
    start = cycle;
    traffic_on = 1'b0;
    while (cycle - start < limit) begin
      bit busy;
      busy = alloc_queue.size() != 0 || payloads.size() != 0 || answers.size() != 0;
      foreach (pending[tgt]) if (pending[tgt].size() != 0) busy = 1'b1;
      foreach (ops[id]) if (!ops[id].comp_seen) busy = 1'b1;
      if (!busy) break;
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    foreach (ops[id]) begin
      if (!ops[id].comp_seen)
        fail($sformatf("op %0d (src %0d sync %0d) never completed", id, ops[id].src, ops[id].sync));
    end
    if (alloc.free_count != COUNT_W'(E))
      fail($sformatf("%0d entries still in use", E - int'(alloc.free_count)));
    if (dom.owed != '0) fail("owed not clear when idle");
    check_counters();
  endtask


  // Issue one operation now and wait for its Comp
  task automatic run_one(input int src, input bit sync, input bit bad, input int limit);
    int id;
    id = new_op(src, sync, bad);
    alloc_queue.push_back(id);
    for (int i = 0; i < limit && !ops[id].comp_seen; i++) @(posedge clk);
    if (!ops[id].comp_seen) fail($sformatf("op %0d not complete after %0d cycles", id, limit));
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    ops.delete();
    by_dbid.delete();
    by_txn.delete();
    payloads.delete();
    answers.delete();
    pending.delete();
    sync_bcasts.delete();
    errored_early.delete();
    sampled_by.delete();
    alloc_queue.delete();
    err_expected = 0;
    err_seen = 0;
    err_type_seen.delete();
    err_type_expected.delete();
    fields_due.delete();
    op_done_seen = 0;
    sync_done_seen = 0;
    sync_start_seen = 0;
    last_ctx = -1;
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_latency();
    requesters = '{1};
    member_set = '0;
    member_set[3] = 1'b1;
    member_set[70] = 1'b1;
    member_set[1] = 1'b1;
    payload_delay_max = 1;
    answer_delay_max = 2;
    lat_p1 = -1;
    run_one(1, 1'b0, 1'b0, 200);
    // Pin budgets of 3, 4 and 3 cycles, less one RX and one TX link cycle
    if (lat_dbid != 1) fail($sformatf("DBIDResp %0d cycles after the allocation", lat_dbid));
    if (lat_p1 != 2) fail($sformatf("first P1 %0d cycles after the payload", lat_p1));
    if (lat_comp != 1) fail($sformatf("Comp %0d cycles after the last answer", lat_comp));
    $display("latency: DBIDResp %0d, P1 %0d, Comp %0d", lat_dbid, lat_p1, lat_comp);

    // No target: Comp with OK and no snoop
    member_set = '0;
    member_set[1] = 1'b1;
    snoops = 0;
    run_one(1, 1'b0, 1'b0, 100);
    if (snoops != 0) fail("operation with no target was broadcast");
    run_one(1, 1'b1, 1'b0, 100);
    if (snoops != 0) fail("Sync group with no target was broadcast");
    drain(500);
  endtask

  // Back-to-back broadcasts keep TXSNP busy
  task automatic test_stream();
    int busy;
    requesters = '{1};
    member_set = '0;
    for (int n = 8; n < 13; n++) member_set[n] = 1'b1;
    answer_delay_max = 30;
    for (int i = 0; i < E; i++) alloc_queue.push_back(new_op(1, 1'b0, 1'b0));
    first_snoop = -1;
    wait (snoops == 2 * 5 * E);
    // Payloads arrive faster than broadcasts drain, so no cycle may idle
    busy = last_snoop - first_snoop + 1;
    if (busy != snoops) fail($sformatf("%0d snoops took %0d cycles", snoops, busy));
    $display("stream: %0d snoops in %0d cycles", snoops, busy);
    drain(2000);
  endtask

  // Payloads in reverse order around Syncs, with early Comp and errors
  task automatic test_sync_order();
    int ids[$];
    requesters = '{1, 2};
    member_set = '0;
    for (int n = 0; n < 6; n++) member_set[n] = 1'b1;
    member_set[127] = 1'b1;
    cfg.early_comp = 1'b1;
    resp_err_pct = 30;
    // Only the operations' answers carry errors, so each Sync NDERR comes
    // from the sticky bits or a bad payload
    sync_answer_errors = 1'b0;
    payload_delay_max = 20;
    answer_delay_max = 40;
    for (int i = 0; i < 4; i++) ids.push_back(new_op(1, 1'b0, 1'b0));
    foreach (ids[i]) alloc_queue.push_back(ids[i]);
    wait (ops[ids[3]].dbid_seen);
    // Sync of requester 2 right after the last DBIDResp; its payload comes
    // first
    alloc_queue.push_back(new_op(2, 1'b1, 1'b0));
    wait (alloc_queue.size() == 0);
    alloc_queue.push_back(new_op(1, 1'b1, 1'b0));
    drain(3000);
    cfg.early_comp = 1'b0;
    resp_err_pct   = 0;
  endtask

  // Sync S1 of requester 1 closes its group behind a slow operation X of
  // requester 4. Y of requester 1 is allocated after the close, completes
  // early, is answered with RespErr and frees before the barrier of S1
  // clears. Y is not covered by S1, so S1 completes OK and the next Sync S2
  // of requester 1, which covers Y, completes with NDERR.
  task automatic test_late_error();
    int x;
    int s1;
    int y;
    int s2;
    requesters = '{1, 4};
    member_set = '0;
    member_set[2] = 1'b1;
    member_set[3] = 1'b1;
    cfg.early_comp = 1'b1;
    payload_delay_max = 2;
    answer_delay_max = 4;

    x = new_op(4, 1'b0, 1'b0);
    ops[x].answer_delay = 300;
    alloc_queue.push_back(x);
    wait (ops[x].p2_seen == ops[x].targets && ops[x].targets != '0);

    s1 = new_op(1, 1'b1, 1'b0);
    alloc_queue.push_back(s1);
    wait (ops[s1].payload_sent);
    repeat (5) @(posedge clk);
    if (!cfg.sync_bcast) fail("group of S1 not closed");

    y = new_op(1, 1'b0, 1'b0);
    ops[y].answer_delay = 3;
    ops[y].answer_err = 1'b1;
    alloc_queue.push_back(y);
    wait (ops[y].comp_seen && ops[y].answered == ops[y].targets);
    repeat (5) @(posedge clk);
    if (ops[x].answered != '0) fail("X answered before Y freed");
    if (alloc.free_count != COUNT_W'(E - 2)) fail("Y still holds its entry");

    wait (ops[s1].comp_seen);
    if (ops[s1].comp_nderr) fail("S1 reports the error of Y, which it does not cover");
    s2 = new_op(1, 1'b1, 1'b0);
    alloc_queue.push_back(s2);
    wait (ops[s2].comp_seen);
    if (!ops[s2].comp_nderr) fail("S2 covers Y and completes OK");
    drain(2000);
    cfg.early_comp = 1'b0;
  endtask

  task automatic test_random(input int cycles);
    requesters = '{0, 1, 2, 3, 4, 5, 6, 7, 100};
    member_set = '0;
    for (int n = 0; n < 12; n++) member_set[n] = $urandom_range(0, 1);
    member_set[64] = 1'b1;
    member_set[127] = $urandom_range(0, 1);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    drain(20000);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    requesters = '{1};
    member_set = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);

    case (test)
      "latency": test_latency();
      "stream": test_stream();
      "sync_order": test_sync_order();
      "late_error": test_late_error();
      "random": begin
        txrsp_ready_pct = 80;
        txsnp_ready_pct = 85;
        test_random(20000);
      end
      "errors": begin
        txrsp_ready_pct = 70;
        txsnp_ready_pct = 70;
        bad_pct = 10;
        resp_err_pct = 10;
        stray_pct = 5;
        early_flip_pct = 5;
        sync_pct = 25;
        test_random(20000);
      end
      "reset": begin
        txrsp_ready_pct = 80;
        txsnp_ready_pct = 80;
        early_flip_pct = 3;
        traffic_on = 1'b1;
        requesters = '{0, 1, 2, 3};
        member_set = 128'hF0F;
        repeat (3000) @(posedge clk);
        traffic_on = 1'b0;
        reset_all();
        test_random(8000);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (err_seen != err_expected)
      fail($sformatf("%0d error events logged, %0d expected", err_seen, err_expected));
    foreach (err_type_expected[t]) begin
      if (!err_type_seen.exists(t) || err_type_seen[t] != err_type_expected[t]) begin
        fail($sformatf(
             "error type %0d: %0d logged, %0d expected",
             t,
             err_type_seen.exists(
                 t
             ) ? err_type_seen[t] : 0,
             err_type_expected[t]
             ));
      end
    end
    foreach (err_type_seen[t]) begin
      if (!err_type_expected.exists(t)) fail($sformatf("error type %0d logged, none expected", t));
    end
    $display("%0d allocations, %0d Comps, %0d snoops, %0d error events", allocs, comps, snoops,
             err_seen);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
