// =============================================================================
// bh_sva_dvm_sync.sv : DVM Sync barrier proof properties as concurrent SVA
// =============================================================================

module bh_sva_dvm_sync
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = 32,
    parameter int ENTRY_W     = $clog2(DVM_ENTRIES),
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Table events
    input logic      [DVM_ENTRIES-1:0] alloc_onehot,
    input logic      [ DVM_PART_W-1:0] alloc_part1,
    input logic      [   NODEID_W-1:0] alloc_src,
    input logic      [DVM_ENTRIES-1:0] free,
    input logic                        rxdat_valid,
    input dat_flit_t                   rxdat_flit,
    input logic                        rxrsp_valid,
    input rsp_flit_t                   rxrsp_flit,
    input logic                        txrsp_valid,
    input logic                        txrsp_ready,
    input rsp_flit_t                   txrsp_flit,
    input logic                        txsnp_valid,
    input logic                        txsnp_ready,
    input snp_flit_t                   txsnp_flit,

    // Broadcast and Sync units
    input logic                   capture_valid,
    input logic [      CTX_W-1:0] capture_ctx,
    input logic [  DVM_NODES-1:0] capture_targets,
    input logic                   close,
    input logic                   sync_push,
    input logic [DVM_ENTRIES-1:0] rtl_snap,
    input logic                   sync_bcast,

    // Domain
    input logic [DVM_NODES-1:0] members,
    input logic [DVM_NODES-1:0] connected
);

  localparam int E = DVM_ENTRIES;
  localparam int CONTEXTS = E + 1;
  localparam logic [CTX_W-1:0] SYNC_CTX = CTX_W'(E);

  // ===========================================================================
  // Shadow of entries, group and contexts
  // ===========================================================================
  logic [       E-1:0]                valid_q;
  logic [       E-1:0]                sync_q;
  logic [       E-1:0]                data_q;
  logic [NODEID_W-1:0]                src_q      [E];
  logic [       E-1:0]                open_q;
  logic [       E-1:0]                group_q;
  logic [       E-1:0]                snap_q;
  logic                               queued_q;
  logic [CONTEXTS-1:0][DVM_NODES-1:0] owed_q;
  logic [CONTEXTS-1:0][DVM_NODES-1:0] captured_q;
  logic [CONTEXTS-1:0][DVM_NODES-1:0] p1_q;
  logic [CONTEXTS-1:0][DVM_NODES-1:0] p2_q;

  logic [       E-1:0]                take;
  logic [       E-1:0]                join_now;
  logic                               answer;
  logic [   CTX_W-1:0]                answer_ctx;
  logic                               snoop_fire;
  logic [   CTX_W-1:0]                snoop_ctx;
  logic                               snoop_p2;
  logic                               sync_comp;
  logic [ ENTRY_W-1:0]                comp_entry;

  always_comb begin
    for (int e = 0; e < E; e++) begin
      take[e] = rxdat_valid && rxdat_flit.opcode == DAT_NON_COPY_BACK_WR_DATA
             && rxdat_flit.txn_id == TXNID_W'(e) && valid_q[e] && !data_q[e]
             && rxdat_flit.src_id == src_q[e];
      join_now[e] = take[e] && sync_q[e];
    end
  end

  assign answer = rxrsp_valid && rxrsp_flit.opcode == RSP_SNP_RESP
               && rxrsp_flit.txn_id < TXNID_W'(CONTEXTS);
  assign answer_ctx = CTX_W'(rxrsp_flit.txn_id);
  assign snoop_fire = txsnp_valid && txsnp_ready;
  assign snoop_ctx = CTX_W'(txsnp_flit.txn_id);
  assign snoop_p2 = txsnp_flit.opcode == SNP_DVM_OP_P2;
  assign comp_entry = ENTRY_W'(txrsp_flit.dbid);
  assign sync_comp = txrsp_valid && txrsp_ready && txrsp_flit.opcode == RSP_COMP
                  && sync_q[comp_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= '0;
      sync_q     <= '0;
      data_q     <= '0;
      open_q     <= '0;
      group_q    <= '0;
      snap_q     <= '0;
      queued_q   <= 1'b0;
      owed_q     <= '0;
      captured_q <= '0;
      p1_q       <= '0;
      p2_q       <= '0;
    end else begin
      for (int e = 0; e < E; e++) begin
        if (alloc_onehot[e]) begin
          valid_q[e] <= 1'b1;
          sync_q[e]  <= dvm_is_sync(alloc_part1);
          data_q[e]  <= 1'b0;
        end else begin
          if (free[e]) valid_q[e] <= 1'b0;
          if (take[e]) data_q[e] <= 1'b1;
        end
      end

      if (close) begin
        group_q <= open_q;
        open_q  <= join_now;
        snap_q  <= valid_q & ~sync_q & ~free;
      end else begin
        if (sync_comp) group_q[comp_entry] <= 1'b0;
        open_q <= open_q | join_now;
        snap_q <= snap_q & ~free;
      end

      if (sync_push) queued_q <= 1'b1;
      else if (capture_valid && capture_ctx == SYNC_CTX) queued_q <= 1'b0;

      for (int c = 0; c < CONTEXTS; c++) begin
        if (capture_valid && capture_ctx == CTX_W'(c)) begin
          owed_q[c]     <= capture_targets;
          captured_q[c] <= capture_targets;
          p1_q[c]       <= '0;
          p2_q[c]       <= '0;
        end else begin
          if (answer && answer_ctx == CTX_W'(c)) owed_q[c][rxrsp_flit.src_id] <= 1'b0;
          if (snoop_fire && snoop_ctx == CTX_W'(c)) begin
            if (snoop_p2) p2_q[c][txsnp_flit.tgt_id] <= 1'b1;
            else p1_q[c][txsnp_flit.tgt_id] <= 1'b1;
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

  // Nodes that owe a Sync answer, from the answers taken, the Sync captures
  // and the connected vector
  logic [DVM_NODES-1:0] answer_node;
  logic [DVM_NODES-1:0] op_answer;
  logic [DVM_NODES-1:0] sync_answer;
  logic [DVM_NODES-1:0] sync_capture;
  logic [DVM_NODES-1:0] sync_owed_q;
  logic [DVM_NODES-1:0] settles_q;

  assign answer_node = answer && owed_q[answer_ctx][rxrsp_flit.src_id]
                     ? (DVM_NODES'(1) << rxrsp_flit.src_id) : '0;
  assign op_answer = answer_ctx != SYNC_CTX ? answer_node : '0;
  assign sync_answer = answer_ctx == SYNC_CTX ? answer_node : '0;
  assign sync_capture = capture_valid && capture_ctx == SYNC_CTX ? capture_targets : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_owed_q <= '0;
      settles_q   <= '0;
    end else begin
      sync_owed_q <= (sync_owed_q | op_answer) & ~(sync_answer & settles_q) & connected;
      settles_q   <= (settles_q | sync_capture) & ~op_answer;
    end
  end

  // The requester is left out only when every Sync of the group comes from it
  logic [DVM_NODES-1:0] group_nodes;
  logic [DVM_NODES-1:0] left_out;

  always_comb begin
    group_nodes = '0;
    for (int e = 0; e < E; e++) begin
      if (group_q[e]) group_nodes |= DVM_NODES'(1) << src_q[e];
    end
  end

  assign left_out = (group_nodes & (group_nodes - 1'b1)) == '0 ? group_nodes : '0;

  // Checks start one cycle after a reset has been applied
  logic live_q;

  always_ff @(posedge clk) live_q <= rst_n === 1'b1;

  // verilog_format: off
  // ===========================================================================
  // Barrier
  // ===========================================================================
  a_snoop_barrier :
  assert property (@(posedge clk) disable iff (!live_q)
      txsnp_valid && snoop_ctx == SYNC_CTX |-> snap_q == '0)
  else $error("Sync snoop while snapshot entries %h have not freed", snap_q);

  a_comp_barrier :
  assert property (@(posedge clk) disable iff (!live_q) sync_comp |-> snap_q == '0)
  else $error("Sync Comp while snapshot entries %h have not freed", snap_q);

  a_push_barrier :
  assert property (@(posedge clk) disable iff (!live_q) sync_push |-> snap_q == '0)
  else $error("Sync broadcast queued while snapshot entries %h have not freed", snap_q);

  a_snapshot_take :
  assert property (@(posedge clk) disable iff (!live_q)
      close |=> rtl_snap == $past(valid_q & ~sync_q & ~free))
  else $error("snapshot %h is not the allocated non-sync entries", rtl_snap);

  a_snapshot_clear :
  assert property (@(posedge clk) disable iff (!live_q)
      !close |=> rtl_snap == ($past(rtl_snap) & ~$past(free)))
  else $error("snapshot bit changed without its entry freeing");

  for (genvar e = 0; e < E; e++) begin : g_free
    a_free_answered :
    assert property (@(posedge clk) disable iff (!live_q) free[e] |-> owed_q[e] == '0)
    else $error("entry %0d freed while owed answers", e);
  end

  // ===========================================================================
  // One Sync broadcast in flight
  // ===========================================================================
  a_comp_group :
  assert property (@(posedge clk) disable iff (!live_q)
      sync_comp |-> group_q[comp_entry] && !queued_q && owed_q[E] == '0)
  else $error("Sync Comp of entry %0d outside a finished group", comp_entry);

  a_close_idle :
  assert property (@(posedge clk) disable iff (!live_q)
      close |-> group_q == '0 && !queued_q && owed_q[E] == '0)
  else $error("Sync group closed while a Sync broadcast is in flight");

  a_sync_capture :
  assert property (@(posedge clk) disable iff (!live_q)
      capture_valid && capture_ctx == SYNC_CTX |-> group_q != '0 && queued_q && owed_q[E] == '0)
  else $error("Sync context captured outside its group or while owed");

  a_status_in_flight :
  assert property (@(posedge clk) disable iff (!live_q) sync_bcast == (group_q != '0))
  else $error("STATUS.SYNC_BCAST does not follow the group in flight");

  a_snoop_parts :
  assert property (@(posedge clk) disable iff (!live_q)
      snoop_fire |-> snoop_ctx < CTX_W'(CONTEXTS)
                     && captured_q[snoop_ctx][txsnp_flit.tgt_id]
                     && (snoop_p2 ? p1_q[snoop_ctx][txsnp_flit.tgt_id]
                                    && !p2_q[snoop_ctx][txsnp_flit.tgt_id]
                                  : !p1_q[snoop_ctx][txsnp_flit.tgt_id]))
  else $error("SnpDVMOp out of order or to a node not captured");

  a_sync_targets :
  assert property (@(posedge clk) disable iff (!live_q)
      capture_valid && capture_ctx == SYNC_CTX
      |-> capture_targets == ((members | (sync_owed_q & connected)) & ~left_out))
  else $error("Sync broadcast captured %h", capture_targets);
  // verilog_format: on

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_dvm_core bh_sva_dvm_sync #(
    .DVM_ENTRIES(DVM_ENTRIES)
) u_sva_sync (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_onehot   (u_table.alloc_onehot),
    .alloc_part1    (alloc.alloc_part1),
    .alloc_src      (alloc.alloc_src),
    .free           (u_table.free),
    .rxdat_valid    (rxdat.valid),
    .rxdat_flit     (rxdat.flit),
    .rxrsp_valid    (rxrsp.valid),
    .rxrsp_flit     (rxrsp.flit),
    .txrsp_valid    (txrsp.valid),
    .txrsp_ready    (txrsp.ready),
    .txrsp_flit     (txrsp.flit),
    .txsnp_valid    (txsnp.valid),
    .txsnp_ready    (txsnp.ready),
    .txsnp_flit     (txsnp.flit),
    .capture_valid  (capture_valid),
    .capture_ctx    (capture_ctx),
    .capture_targets(capture_targets),
    .close          (u_sync.close),
    .sync_push      (sync_push),
    .rtl_snap       (u_sync.snap_q),
    .sync_bcast     (sync_in_flight),
    .members        (dom.members),
    .connected      (dom.connected)
);
