// =============================================================================
// bh_dvm_core_chk.sv : DVM operation core assertions
// =============================================================================

module bh_dvm_core_chk
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = FULL_DVM_ENTRIES,
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1),
    parameter int COUNT_W     = $clog2(DVM_ENTRIES + 1),
    parameter int QUEUE_PTR_W = $clog2(DVM_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                         alloc_valid,
    input logic      [     COUNT_W-1:0] free_count,
    input logic      [     COUNT_W-1:0] release_count,
    input logic                         rxdat_ready,
    input logic                         rxrsp_ready,
    input logic                         txrsp_valid,
    input logic                         txrsp_ready,
    input rsp_flit_t                    txrsp_flit,
    input logic                         txsnp_valid,
    input logic                         txsnp_ready,
    input snp_flit_t                    txsnp_flit,
    input logic      [   DVM_NODES-1:0] owed,
    input logic      [   DVM_NODES-1:0] members,
    input logic      [   DVM_NODES-1:0] connected,
    input logic      [   DVM_NODES-1:0] sync_owed,
    input logic                         err_valid,
    input logic      [ERR_EVENTS_W-1:0] err_count,

    // Table
    input logic [DVM_ENTRIES-1:0] valid,
    input logic [DVM_ENTRIES-1:0] sync,
    input logic [DVM_ENTRIES-1:0] data_in,
    input logic [DVM_ENTRIES-1:0] early,
    input logic [DVM_ENTRIES-1:0] need_resp,
    input logic [DVM_ENTRIES-1:0] dbid_pending,
    input logic [DVM_ENTRIES-1:0] comp_pending,
    input logic [DVM_ENTRIES-1:0] comp_sent,
    input logic [DVM_ENTRIES-1:0] alloc_onehot,
    input logic [DVM_ENTRIES-1:0] dbid_sent,
    input logic [DVM_ENTRIES-1:0] comp_send,
    input logic [DVM_ENTRIES-1:0] free,

    // Queue and walker
    input logic                 push_valid,
    input logic [    CTX_W-1:0] push_ctx,
    input logic                 sync_push,
    input logic                 pop,
    input logic [    CTX_W-1:0] pop_ctx,
    input logic [QUEUE_PTR_W:0] queue_count,
    input logic                 capture_valid,
    input logic [    CTX_W-1:0] capture_ctx,
    input logic                 capture_row_empty,
    input logic [DVM_NODES-1:0] capture_targets,
    input logic                 capture_exclude,
    input logic [ NODEID_W-1:0] capture_src,
    input logic                 walk_p2,
    input logic                 walk_more,
    input logic                 walk_next_valid,

    // Sync unit
    input logic                   close,
    input logic [DVM_ENTRIES-1:0] snapshot,
    input logic                   barrier,
    input logic                   group_done,
    input logic                   in_flight,
    input logic [  DVM_NODES-1:0] late_errors
);

  localparam int E = DVM_ENTRIES;
  localparam int QUEUE_DEPTH = 2 ** QUEUE_PTR_W;
  localparam logic [CTX_W-1:0] SYNC_CTX = CTX_W'(DVM_ENTRIES);

  // verilog_format: off
  property held_while_stalled(valid_in, ready_in, payload);
    @(posedge clk) disable iff (!rst_n)
        rst_n && valid_in && !ready_in |=> valid_in && $stable(payload);
  endproperty
  // verilog_format: on

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_txrsp_stable :
  assert property (held_while_stalled(txrsp_valid, txrsp_ready, txrsp_flit))
  else $error("TXRSP flit changed while stalled");

  a_txsnp_stable :
  assert property (held_while_stalled(txsnp_valid, txsnp_ready, txsnp_flit))
  else $error("TXSNP flit changed while stalled");

  a_rxdat_sinks :
  assert property (@(posedge clk) disable iff (!rst_n) rxdat_ready)
  else $error("RXDAT not taken");

  a_rxrsp_sinks :
  assert property (@(posedge clk) disable iff (!rst_n) rxrsp_ready)
  else $error("RXRSP not taken");

  a_err_count :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid == (err_count != '0))
  else $error("error valid %0d with count %0d", err_valid, err_count);

  // ===========================================================================
  // Entries
  // ===========================================================================
  logic [COUNT_W-1:0] idle_entries;

  always_comb begin
    idle_entries = '0;
    for (int entry = 0; entry < E; entry++) idle_entries += COUNT_W'(!valid[entry]);
  end

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> idle_entries != '0)
  else $error("allocation with every entry in use");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == idle_entries)
  else $error("free_count %0d but %0d entries idle", free_count, idle_entries);

  a_release_live :
  assert property (@(posedge clk) disable iff (!rst_n) (free & ~valid) == '0)
  else $error("entry freed while not allocated: %b", free & ~valid);

  a_release_count :
  assert property (@(posedge clk) disable iff (!rst_n) release_count == COUNT_W'($countones(free)))
  else $error("release_count %0d for %0d frees", release_count, $countones(free));

  a_sync_free_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(free & sync) <= 1)
  else $error("%0d Sync entries freed in one cycle", $countones(free & sync));

  a_dbid_once :
  assert property (@(posedge clk) disable iff (!rst_n) (dbid_sent & ~dbid_pending) == '0)
  else $error("DBIDResp sent twice");

  a_comp_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (comp_send & (comp_sent | ~comp_pending)) == '0)
  else $error("Comp sent twice or without a cause");

  a_comp_after_dbid :
  assert property (@(posedge clk) disable iff (!rst_n) (comp_send & dbid_pending) == '0)
  else $error("Comp ahead of its DBIDResp");

  // A Comp that is not early waits for every answer
  a_comp_after_answers :
  assert property (@(posedge clk) disable iff (!rst_n) (comp_send & ~early & need_resp) == '0)
  else $error("Comp sent while answers are owed");

  a_free_after_answers :
  assert property (@(posedge clk) disable iff (!rst_n) (free & (need_resp | ~comp_sent)) == '0)
  else $error("entry freed before its answers and Comp");

  for (genvar entry = 0; entry < E; entry++) begin : g_entry
    a_early_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && data_in[entry] && !alloc_onehot[entry] |=> $stable(
        early[entry]
    ))
    else $error("entry %0d changed its early Comp mode after its payload", entry);

    a_sync_no_early :
    assert property (@(posedge clk) disable iff (!rst_n) valid[entry] && sync[entry] |-> !early[entry])
    else $error("Sync entry %0d in early Comp mode", entry);

    // A snapshot bit is set only by a close and cleared only by a free
    a_snapshot_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && snapshot[entry] && !free[entry] && !close |=> snapshot[entry])
    else $error("snapshot bit %0d cleared while its entry lives", entry);

    a_snapshot_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && !snapshot[entry] && !close |=> !snapshot[entry])
    else $error("snapshot bit %0d set outside a close", entry);

    a_snapshot_live :
    assert property (@(posedge clk) disable iff (!rst_n) snapshot[entry] |-> valid[entry] && !sync[entry])
    else $error("snapshot bit %0d on an entry that is not a live operation", entry);
  end

  // ===========================================================================
  // Broadcast queue
  // ===========================================================================
  logic [E:0] queued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      if (pop) queued_q[pop_ctx] <= 1'b0;
      if (push_valid) queued_q[push_ctx] <= 1'b1;
      if (sync_push) queued_q[E] <= 1'b1;
    end
  end

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) + int'(push_valid) + int'(sync_push) <= QUEUE_DEPTH)
  else $error("broadcast queue overflow");

  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> queue_count != '0)
  else $error("broadcast queue popped while empty");

  a_queue_once :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !queued_q[push_ctx])
  else $error("context %0d queued twice", push_ctx);

  a_queue_sync_once :
  assert property (@(posedge clk) disable iff (!rst_n) sync_push |-> !queued_q[E])
  else $error("Sync broadcast queued twice");

  a_capture_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && capture_valid |=> (owed & $past(
      capture_targets
  )) == $past(
      capture_targets
  ))
  else $error("captured targets missing from owed");

  // Operations capture members only. A Sync broadcast captures every member
  // and every connected node that owes a Sync answer, less an excluded
  // requester.
  logic [DVM_NODES-1:0] sync_reach;
  logic [DVM_NODES-1:0] capture_left_out;

  assign sync_reach       = members | (sync_owed & connected);
  assign capture_left_out = capture_exclude ? (DVM_NODES'(1) << capture_src) : '0;

  a_capture_members :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid && capture_ctx != SYNC_CTX |-> (capture_targets & ~members) == '0)
  else $error("operation captured nodes outside the members: %h", capture_targets & ~members);

  a_capture_sync_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid && capture_ctx == SYNC_CTX
      |-> capture_targets == (sync_reach & ~capture_left_out))
  else
    $error(
        "Sync broadcast captured %h, expected %h", capture_targets, sync_reach & ~capture_left_out
    );

  a_sync_owed_connected :
  assert property (@(posedge clk) disable iff (!rst_n) (sync_owed & ~connected) == '0)
  else $error("node owes a Sync answer while not connected: %h", sync_owed & ~connected);

  a_capture_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> capture_row_empty)
  else $error("context %0d captured while it still owes answers", capture_ctx);

  // ===========================================================================
  // Walker
  // ===========================================================================
  a_p2_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && txsnp_valid && txsnp_ready && txsnp_flit.opcode == SNP_DVM_OP_P1
      |=> txsnp_valid && txsnp_flit.opcode == SNP_DVM_OP_P2
          && txsnp_flit.tgt_id == $past(
      txsnp_flit.tgt_id
  ) && txsnp_flit.txn_id == $past(
      txsnp_flit.txn_id
  ))
  else $error("P2 does not follow its P1");

  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && txsnp_valid && txsnp_ready && walk_p2 && !walk_more && walk_next_valid
      |=> txsnp_valid)
  else $error("gap between two broadcasts");

  a_target_owed :
  assert property (@(posedge clk) disable iff (!rst_n) txsnp_valid |-> owed[txsnp_flit.tgt_id])
  else $error("snoop to node %0d, which no context waits on", txsnp_flit.tgt_id);

  // ===========================================================================
  // Sync barrier
  // ===========================================================================
  a_barrier_push :
  assert property (@(posedge clk) disable iff (!rst_n) sync_push |-> barrier && snapshot == '0)
  else $error("Sync broadcast queued with snapshot %b", snapshot);

  a_barrier_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid && capture_ctx == SYNC_CTX |-> snapshot == '0 && !barrier)
  else $error("Sync broadcast started with snapshot %b", snapshot);

  a_barrier_snoop :
  assert property (@(posedge clk) disable iff (!rst_n)
      txsnp_valid && txsnp_flit.txn_id == TXNID_W'(SYNC_CTX) |-> snapshot == '0)
  else $error("Sync snoop sent with snapshot %b", snapshot);

  a_group_done_flight :
  assert property (@(posedge clk) disable iff (!rst_n) group_done |-> in_flight && snapshot == '0)
  else $error("Sync group completed outside its flight");

  a_late_in_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) late_errors != '0 |-> barrier)
  else $error("late error bits held with no barrier pending");

  a_close_idle :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> !in_flight && !queued_q[E])
  else $error("Sync group closed while a Sync broadcast is in flight");

endmodule

bind bh_dvm_core bh_dvm_core_chk #(
    .DVM_ENTRIES(DVM_ENTRIES)
) u_core_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .alloc_valid      (alloc.alloc_valid),
    .free_count       (alloc.free_count),
    .release_count    (alloc.release_count),
    .rxdat_ready      (rxdat.ready),
    .rxrsp_ready      (rxrsp.ready),
    .txrsp_valid      (txrsp.valid),
    .txrsp_ready      (txrsp.ready),
    .txrsp_flit       (txrsp.flit),
    .txsnp_valid      (txsnp.valid),
    .txsnp_ready      (txsnp.ready),
    .txsnp_flit       (txsnp.flit),
    .owed             (dom.owed),
    .members          (dom.members),
    .connected        (dom.connected),
    .sync_owed        (u_resp.sync_owed),
    .err_valid        (err.valid),
    .err_count        (err.count),
    .valid            (u_table.valid_q),
    .sync             (u_table.sync_q),
    .data_in          (u_table.data_in_q),
    .early            (u_table.early_q),
    .need_resp        (u_table.need_resp_q),
    .dbid_pending     (u_table.dbid_pending_q),
    .comp_pending     (u_table.comp_pending_q),
    .comp_sent        (u_table.comp_sent_q),
    .alloc_onehot     (u_table.alloc_onehot),
    .dbid_sent        (u_table.dbid_sent),
    .comp_send        (u_table.comp_send),
    .free             (u_table.free),
    .push_valid       (push_valid),
    .push_ctx         (CTX_W'(push_entry)),
    .sync_push        (sync_push),
    .pop              (u_bcast.pop),
    .pop_ctx          (u_bcast.head.ctx),
    .queue_count      (u_bcast.count_q),
    .capture_valid    (capture_valid),
    .capture_ctx      (capture_ctx),
    .capture_row_empty(u_resp.owed_q[capture_ctx] == '0),
    .capture_targets  (capture_targets),
    .capture_exclude  (u_bcast.head.exclude),
    .capture_src      (u_bcast.head.src),
    .walk_p2          (u_bcast.cur_p2_q),
    .walk_more        (u_bcast.cur_more_q),
    .walk_next_valid  (u_bcast.next_valid_q),
    .close            (u_sync.close),
    .snapshot         (u_sync.snap_q),
    .barrier          (u_sync.barrier_q),
    .group_done       (group_done),
    .in_flight        (sync_in_flight),
    .late_errors      (u_sync.late_q)
);
