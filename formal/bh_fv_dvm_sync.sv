// =============================================================================
// bh_fv_dvm_sync.sv : proof harness of the DVM Sync barrier
// =============================================================================

module bh_fv_dvm_sync
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = 2,
    parameter int NODES       = 3,
    parameter bit SPLIT       = 1'b0,
    parameter int ENTRY_W     = $clog2(DVM_ENTRIES),
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1),
    parameter int NODE_W      = $clog2(NODES + 1)
) (
    input logic clk,

    // Admission and control
    input logic              alloc_valid,
    input logic [NODE_W-1:0] alloc_src,
    input logic              alloc_sync,
    input logic              early_comp,

    // Payloads
    input logic               dat_valid,
    input logic [ENTRY_W-1:0] dat_entry,
    input logic [ NODE_W-1:0] dat_src,
    input logic               dat_poison,

    // Answers
    input logic              rsp_valid,
    input logic [ CTX_W-1:0] rsp_ctx,
    input logic [NODE_W-1:0] rsp_src,
    input logic              rsp_error,

    input logic             txrsp_ready,
    input logic             txsnp_ready,
    input logic [NODES-1:0] members,
    input logic [NODES-1:0] connected
);

  localparam int E = DVM_ENTRIES;
  localparam int CONTEXTS = E + 1;
  localparam int IDS = 2 ** NODE_W;
  localparam logic [CTX_W-1:0] SYNC_CTX = CTX_W'(E);
  localparam logic [NODEID_W-1:0] MN_ID = NODEID_W'(100);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_n = reset_count_q != 2'd0;

  // ===========================================================================
  // Design
  // ===========================================================================
  // NodeIDs at and above NODES are never members, and NodeIDs from IDS up
  // never request or answer. The member and connected vectors are otherwise
  // free each cycle, with every member connected.
  bh_dvm_alloc_if #(.ENTRIES(E)) alloc ();
  bh_dvm_dom_if dom ();
  bh_dvm_cfg_if #(.ENTRIES(E)) cfg ();
  bh_dat_chan_if rxdat ();
  bh_rsp_chan_if rxrsp ();
  bh_rsp_chan_if txrsp ();
  bh_snp_chan_if txsnp ();
  bh_err_if err ();

  assign alloc.alloc_valid  = alloc_valid;
  assign alloc.alloc_src    = NODEID_W'(alloc_src);
  assign alloc.alloc_txn_id = '0;
  assign alloc.alloc_qos    = '0;
  assign alloc.alloc_part1  = alloc_sync ? DVM_PART_W'(DVM_SYNC) : '0;
  assign dom.members        = DVM_NODES'(members);
  assign dom.connected      = DVM_NODES'(connected);
  assign cfg.early_comp     = early_comp;
  assign txrsp.ready        = txrsp_ready;
  assign txsnp.ready        = txsnp_ready;

  // Payload bytes are zero, so every check bit is one
  always_comb begin
    rxdat.valid           = dat_valid;
    rxdat.flit            = '0;
    rxdat.flit.opcode     = DAT_NON_COPY_BACK_WR_DATA;
    rxdat.flit.src_id     = NODEID_W'(dat_src);
    rxdat.flit.txn_id     = TXNID_W'(dat_entry);
    rxdat.flit.data_check = '1;
    rxdat.flit.poison     = POISON_W'(dat_poison);
  end

  always_comb begin
    rxrsp.valid         = rsp_valid;
    rxrsp.flit          = '0;
    rxrsp.flit.opcode   = RSP_SNP_RESP;
    rxrsp.flit.src_id   = NODEID_W'(rsp_src);
    rxrsp.flit.txn_id   = TXNID_W'(rsp_ctx);
    rxrsp.flit.resp_err = rsp_error ? RESP_ERR_NDERR : RESP_ERR_OK;
  end

  bh_dvm_core #(
      .DVM_ENTRIES(E)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(MN_ID),
      .alloc  (alloc),
      .dom    (dom),
      .cfg    (cfg),
      .rxdat  (rxdat),
      .rxrsp  (rxrsp),
      .txrsp  (txrsp),
      .txsnp  (txsnp),
      .err    (err)
  );

  // ===========================================================================
  // Internal events
  // ===========================================================================
  // Which entry an allocation takes and when an entry frees are not visible
  // at the ports. Both are read from the table, the capture of the member
  // vector from the broadcast unit, and the close of a group from the Sync
  // unit.
  logic [        E-1:0] alloc_onehot;
  logic [        E-1:0] free;
  logic                 capture_valid;
  logic [    CTX_W-1:0] capture_ctx;
  logic [DVM_NODES-1:0] capture_targets;
  logic                 close;
  logic                 sync_push;
  logic [        E-1:0] rtl_snap;

  assign alloc_onehot    = u_core.u_table.alloc_onehot;
  assign free            = u_core.u_table.free;
  assign capture_valid   = u_core.capture_valid;
  assign capture_ctx     = u_core.capture_ctx;
  assign capture_targets = u_core.capture_targets;
  assign close           = u_core.u_sync.close;
  assign sync_push       = u_core.sync_push;
  assign rtl_snap        = u_core.u_sync.snap_q;

  // ===========================================================================
  // Shadow of entries, group and contexts
  // ===========================================================================
  logic                         snoop_fire;
  logic [   CTX_W-1:0]          snoop_ctx;
  logic [  NODE_W-1:0]          snoop_target;
  logic                         snoop_p2;
  logic                         answer_early;
  logic                         snoop_legal;
  logic                         snoop_sync;
  logic                         comp_fire;
  logic [ ENTRY_W-1:0]          comp_entry;
  logic                         sync_comp;
  logic [       E-1:0]          take;
  logic [       E-1:0]          join_now;

  logic [       E-1:0]          valid_q;
  logic [       E-1:0]          sync_q;
  logic [       E-1:0]          data_q;
  logic [  NODE_W-1:0]          src_q        [E];
  logic [       E-1:0]          open_q;
  logic [       E-1:0]          group_q;
  logic [       E-1:0]          snap_q;
  logic                         queued_q;
  logic                         snapped_q;
  logic [CONTEXTS-1:0][IDS-1:0] owed_q;
  logic [CONTEXTS-1:0][IDS-1:0] p1_q;
  logic [CONTEXTS-1:0][IDS-1:0] p2_q;

  assign snoop_fire = txsnp.valid && txsnp.ready;
  assign snoop_ctx = CTX_W'(txsnp.flit.txn_id);
  assign snoop_target = NODE_W'(txsnp.flit.tgt_id);
  assign snoop_p2 = txsnp.flit.opcode == SNP_DVM_OP_P2;

  // An answer before both parts, and a part that its target may take
  assign answer_early = rsp_valid && int'(rsp_ctx) < CONTEXTS && owed_q[rsp_ctx][rsp_src]
                     && !p2_q[rsp_ctx][rsp_src];
  assign snoop_legal = int'(txsnp.flit.txn_id) < CONTEXTS && int'(txsnp.flit.tgt_id) < IDS
                    && owed_q[snoop_ctx][snoop_target]
                    && (snoop_p2 ? p1_q[snoop_ctx][snoop_target] && !p2_q[snoop_ctx][snoop_target]
                                 : !p1_q[snoop_ctx][snoop_target]);
  assign snoop_sync = txsnp.valid && snoop_ctx == SYNC_CTX;

  assign comp_fire = txrsp.valid && txrsp.ready && txrsp.flit.opcode == RSP_COMP;
  assign comp_entry = ENTRY_W'(txrsp.flit.dbid);
  assign sync_comp = comp_fire && sync_q[comp_entry];

  always_comb begin
    for (int e = 0; e < E; e++) begin
      take[e] = dat_valid && dat_entry == ENTRY_W'(e) && valid_q[e] && !data_q[e]
             && dat_src == src_q[e];
      join_now[e] = take[e] && sync_q[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      sync_q    <= '0;
      data_q    <= '0;
      open_q    <= '0;
      group_q   <= '0;
      snap_q    <= '0;
      queued_q  <= 1'b0;
      snapped_q <= 1'b0;
      owed_q    <= '0;
      p1_q      <= '0;
      p2_q      <= '0;
    end else begin
      for (int e = 0; e < E; e++) begin
        if (alloc_onehot[e]) begin
          valid_q[e] <= 1'b1;
          sync_q[e]  <= alloc_sync;
          data_q[e]  <= 1'b0;
        end else begin
          if (free[e]) valid_q[e] <= 1'b0;
          if (take[e]) data_q[e] <= 1'b1;
        end
      end

      // Group close and snapshot as the specification states them
      if (close) begin
        group_q   <= open_q;
        open_q    <= join_now;
        snap_q    <= valid_q & ~sync_q & ~free;
        snapped_q <= (valid_q & ~sync_q & ~free) != '0;
      end else begin
        group_q <= group_q & ~(sync_comp ? (E'(1) << comp_entry) : '0);
        open_q  <= open_q | join_now;
        snap_q  <= snap_q & ~free;
      end

      if (sync_push) queued_q <= 1'b1;
      else if (capture_valid && capture_ctx == SYNC_CTX) queued_q <= 1'b0;

      for (int c = 0; c < CONTEXTS; c++) begin
        for (int n = 0; n < IDS; n++) begin
          if (capture_valid && capture_ctx == CTX_W'(c)) begin
            owed_q[c][n] <= capture_targets[n];
            p1_q[c][n]   <= 1'b0;
            p2_q[c][n]   <= 1'b0;
          end else begin
            if (rsp_valid && rsp_ctx == CTX_W'(c) && rsp_src == NODE_W'(n)) owed_q[c][n] <= 1'b0;
            if (snoop_fire && snoop_ctx == CTX_W'(c) && snoop_target == NODE_W'(n)) begin
              if (snoop_p2) p2_q[c][n] <= 1'b1;
              else p1_q[c][n] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < E; e++) begin
      if (alloc_onehot[e]) src_q[e] <= alloc_src;
    end
  end

  // Nodes that owe a Sync answer, as the specification defines them from the
  // answers taken, the Sync captures and the connected vector
  logic           answer_taken;
  logic [IDS-1:0] answer_node;
  logic [IDS-1:0] op_answer;
  logic [IDS-1:0] sync_answer;
  logic [IDS-1:0] sync_capture;
  logic [IDS-1:0] sync_owed_q;
  logic [IDS-1:0] settles_q;

  assign answer_taken = rsp_valid && int'(rsp_ctx) < CONTEXTS && owed_q[rsp_ctx][rsp_src];
  assign answer_node = answer_taken ? (IDS'(1) << rsp_src) : '0;
  assign op_answer = rsp_ctx != SYNC_CTX ? answer_node : '0;
  assign sync_answer = rsp_ctx == SYNC_CTX ? answer_node : '0;
  assign sync_capture = capture_valid && capture_ctx == SYNC_CTX ? IDS'(capture_targets) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_owed_q <= '0;
      settles_q   <= '0;
    end else begin
      sync_owed_q <= (sync_owed_q | op_answer) & ~(sync_answer & settles_q) & IDS'(connected);
      settles_q   <= (settles_q | sync_capture) & ~op_answer;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Targets answer a pair only after holding both parts. Answers that no
  // context owes are allowed and must be dropped.
  m_alloc_room :
  assume property (@(posedge clk) !alloc_valid || alloc.free_count != '0);

  m_member_connected :
  assume property (@(posedge clk) (members & ~connected) == '0);

  m_answer_after_parts :
  assume property (@(posedge clk) !answer_early);

  m_reset_quiet :
  assume property (@(posedge clk) rst_n || (!alloc_valid && !dat_valid && !rsp_valid));

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The proof takes every property in one assertion, because PDR closed on
  // the conjunction faster and more steadily than on the properties one by
  // one. SPLIT gives one assertion per property, as the simulator runs them.
  logic ok_snoop_barrier;
  logic ok_comp_barrier;
  logic ok_push_barrier;
  logic ok_snapshot;
  logic ok_free_answered;
  logic ok_comp_group;
  logic ok_close_idle;
  logic ok_sync_capture;
  logic ok_status;
  logic ok_snoop_parts;
  logic ok_sync_targets;
  logic ok_all;

  // No SnpDVMOp of the Sync context and no Sync Comp while a snapshot entry
  // has not freed, and the Sync broadcast joins the queue only once it has
  assign ok_snoop_barrier = !snoop_sync || snap_q == '0;
  assign ok_comp_barrier = !sync_comp || snap_q == '0;
  assign ok_push_barrier = !sync_push || snap_q == '0;

  // The snapshot bit of an entry clears when it frees, never earlier and
  // never on a later use of the index
  assign ok_snapshot = rtl_snap == snap_q;

  // An entry frees only once every target that its broadcast captured has
  // answered, so a freed snapshot entry owes nothing
  always_comb begin
    ok_free_answered = 1'b1;
    for (int e = 0; e < E; e++) begin
      if (free[e] && owed_q[e] != '0) ok_free_answered = 1'b0;
    end
  end

  // A Sync completes only in a closed group, after its broadcast has been
  // answered by every target it captured
  assign ok_comp_group = !sync_comp || (group_q[comp_entry] && !queued_q && owed_q[SYNC_CTX] == '0);

  // At most one Sync broadcast in flight: a group closes only after every
  // Comp of the previous one, and the Sync context is captured only for a
  // group in flight and with nothing owed from its previous use
  assign ok_close_idle = !close || (group_q == '0 && !queued_q && owed_q[SYNC_CTX] == '0);
  assign ok_sync_capture = !(capture_valid && capture_ctx == SYNC_CTX)
                        || (group_q != '0 && queued_q && owed_q[SYNC_CTX] == '0);
  assign ok_status = cfg.sync_bcast == (group_q != '0);

  // Each target of a context gets P1 and then P2 once per capture
  assign ok_snoop_parts = !snoop_fire || snoop_legal;

  // A Sync broadcast captures every member and every connected node that
  // owes a Sync answer. Its requester is left out only when every Sync of the
  // group comes from it.
  logic [IDS-1:0] group_nodes;
  logic [IDS-1:0] left_out;
  logic [IDS-1:0] sync_expected;

  always_comb begin
    group_nodes = '0;
    for (int e = 0; e < E; e++) begin
      if (group_q[e]) group_nodes |= IDS'(1) << src_q[e];
    end
  end

  assign left_out = (group_nodes & (group_nodes - 1'b1)) == '0 ? group_nodes : '0;
  assign sync_expected = (IDS'(members) | (sync_owed_q & IDS'(connected))) & ~left_out;
  assign ok_sync_targets = !(capture_valid && capture_ctx == SYNC_CTX)
                        || capture_targets == DVM_NODES'(sync_expected);

  assign ok_all = ok_snoop_barrier && ok_comp_barrier && ok_push_barrier && ok_snapshot
               && ok_free_answered && ok_comp_group && ok_close_idle && ok_sync_capture
               && ok_status && ok_snoop_parts && ok_sync_targets;

  if (SPLIT) begin : g_split
    a_snoop_barrier :
    assert property (@(posedge clk) !rst_n || ok_snoop_barrier);

    a_comp_barrier :
    assert property (@(posedge clk) !rst_n || ok_comp_barrier);

    a_push_barrier :
    assert property (@(posedge clk) !rst_n || ok_push_barrier);

    a_snapshot :
    assert property (@(posedge clk) !rst_n || ok_snapshot);

    a_free_answered :
    assert property (@(posedge clk) !rst_n || ok_free_answered);

    a_comp_group :
    assert property (@(posedge clk) !rst_n || ok_comp_group);

    a_close_idle :
    assert property (@(posedge clk) !rst_n || ok_close_idle);

    a_sync_capture :
    assert property (@(posedge clk) !rst_n || ok_sync_capture);

    a_status_in_flight :
    assert property (@(posedge clk) !rst_n || ok_status);

    a_snoop_parts :
    assert property (@(posedge clk) !rst_n || ok_snoop_parts);

    a_sync_targets :
    assert property (@(posedge clk) !rst_n || ok_sync_targets);
  end else begin : g_all
    a_sync :
    assert property (@(posedge clk) !rst_n || ok_all);
  end

  c_sync_after_snapshot :
  cover property (@(posedge clk) rst_n && snoop_fire && snoop_sync && snapped_q);

  c_comp_after_snapshot :
  cover property (@(posedge clk) rst_n && sync_comp && snapped_q);

  c_sync_owing_node :
  cover property (@(posedge clk) rst_n && (sync_capture & ~IDS'(members)) != '0);

endmodule
