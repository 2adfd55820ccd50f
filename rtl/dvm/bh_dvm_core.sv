// =============================================================================
// bh_dvm_core.sv : DVM operation table, broadcast and Sync
// =============================================================================

module bh_dvm_core
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = FULL_DVM_ENTRIES
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NODEID_W-1:0] node_id,

    bh_dvm_alloc_if.op_table alloc,
    bh_dvm_dom_if.core    dom,
    bh_dvm_cfg_if.core    cfg,

    // Payload and answers, always taken
    bh_dat_chan_if.dst rxdat,
    bh_rsp_chan_if.dst rxrsp,

    // DBIDResp and Comp towards the TXRSP arbiter, SnpDVMOp out
    bh_rsp_chan_if.src txrsp,
    bh_snp_chan_if.src txsnp,

    bh_err_if.src err
);

  localparam int ENTRY_W = $clog2(DVM_ENTRIES);
  localparam int CTX_W = $clog2(DVM_ENTRIES + 1);
  localparam int COUNT_W = $clog2(DVM_ENTRIES + 1);
  localparam logic [CTX_W-1:0] SYNC_CTX = CTX_W'(DVM_ENTRIES);
  localparam logic [DVM_PART_W-1:0] SYNC_PART1 = DVM_PART_W'(DVM_SYNC);

  // Table to queue and group
  logic                        push_valid;
  logic      [    ENTRY_W-1:0] push_entry;
  logic      [   NODEID_W-1:0] push_src;
  logic                        join_valid;
  logic      [    ENTRY_W-1:0] join_entry;
  logic      [   NODEID_W-1:0] join_src;
  logic      [      QOS_W-1:0] join_qos;
  logic      [DVM_ENTRIES-1:0] live_ops;
  logic      [DVM_ENTRIES-1:0] free_entries;
  logic      [DVM_ENTRIES-1:0] comp_done;
  logic                        sticky_valid;
  logic      [   NODEID_W-1:0] sticky_src;

  // Contexts
  logic                        capture_valid;
  logic      [      CTX_W-1:0] capture_ctx;
  logic      [  DVM_NODES-1:0] capture_targets;
  logic                        empty_valid;
  logic      [      CTX_W-1:0] empty_ctx;
  logic                        answer_valid;
  logic      [      CTX_W-1:0] answer_ctx;
  logic                        answer_error;
  logic                        answer_last;
  logic      [  DVM_NODES-1:0] sync_owed;
  logic      [  DVM_NODES-1:0] sync_members;

  // Sync group
  logic                        sync_push;
  logic                        sync_exclude;
  logic      [   NODEID_W-1:0] sync_src;
  logic      [      QOS_W-1:0] sync_qos;
  logic                        group_done;
  logic      [DVM_ENTRIES-1:0] group_entries;
  logic                        group_error;
  logic      [  DVM_NODES-1:0] group_sampled;
  logic                        sync_open;
  logic                        sync_in_flight;

  // Walker reads
  logic      [    ENTRY_W-1:0] snoop_entry;
  logic      [ DVM_PART_W-1:0] snoop_part1;
  logic      [ DVM_PART_W-1:0] snoop_part2;
  logic      [      QOS_W-1:0] snoop_qos;
  logic                        sync_started;

  // Events
  logic                        data_event_valid;
  err_type_e                   data_event_type;
  logic      [   NODEID_W-1:0] data_event_src;
  logic      [     ADDR_W-1:0] data_event_addr;
  logic                        rsp_event_valid;
  err_type_e                   rsp_event_type;
  logic      [   NODEID_W-1:0] rsp_event_src;
  logic      [      CTX_W-1:0] rsp_event_ctx;
  logic      [ DVM_PART_W-1:0] rsp_event_part1;
  logic                        op_freed;
  logic                        sync_comp_sent;
  logic      [    COUNT_W-1:0] busy_count;

  // ===========================================================================
  // Units
  // ===========================================================================
  bh_dvm_table #(
      .DVM_ENTRIES(DVM_ENTRIES)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (node_id),
      .alloc           (alloc),
      .early_comp      (cfg.early_comp),
      .members         (dom.members),
      .rxdat           (rxdat),
      .txrsp           (txrsp),
      .push_valid      (push_valid),
      .push_entry      (push_entry),
      .push_src        (push_src),
      .join_valid      (join_valid),
      .join_entry      (join_entry),
      .join_src        (join_src),
      .join_qos        (join_qos),
      .answer_valid    (answer_valid),
      .answer_ctx      (answer_ctx),
      .answer_error    (answer_error),
      .answer_last     (answer_last),
      .empty_valid     (empty_valid),
      .empty_ctx       (empty_ctx),
      .group_done      (group_done),
      .group_entries   (group_entries),
      .group_error     (group_error),
      .group_sampled   (group_sampled),
      .snoop_entry     (snoop_entry),
      .snoop_part1     (snoop_part1),
      .snoop_part2     (snoop_part2),
      .snoop_qos       (snoop_qos),
      .error_entry     (rsp_event_ctx[ENTRY_W-1:0]),
      .error_part1     (rsp_event_part1),
      .live_ops        (live_ops),
      .free_entries    (free_entries),
      .comp_done       (comp_done),
      .sticky_valid    (sticky_valid),
      .sticky_src      (sticky_src),
      .data_event_valid(data_event_valid),
      .data_event_type (data_event_type),
      .data_event_src  (data_event_src),
      .data_event_addr (data_event_addr),
      .op_freed        (op_freed),
      .sync_comp_sent  (sync_comp_sent),
      .busy_count      (busy_count)
  );

  bh_dvm_resp #(
      .DVM_ENTRIES(DVM_ENTRIES)
  ) u_resp (
      .clk            (clk),
      .rst_n          (rst_n),
      .connected      (dom.connected),
      .rxrsp          (rxrsp),
      .capture_valid  (capture_valid),
      .capture_ctx    (capture_ctx),
      .capture_targets(capture_targets),
      .answer_valid   (answer_valid),
      .answer_ctx     (answer_ctx),
      .answer_error   (answer_error),
      .answer_last    (answer_last),
      .event_valid    (rsp_event_valid),
      .event_type     (rsp_event_type),
      .event_src      (rsp_event_src),
      .event_ctx      (rsp_event_ctx),
      .owed           (dom.owed),
      .sync_owed      (sync_owed)
  );

  // A Sync broadcast also reaches every connected node that may still hold an
  // answered, unfinished operation, whatever its ENABLE bit
  assign sync_members = dom.members | sync_owed;

  bh_dvm_bcast #(
      .DVM_ENTRIES(DVM_ENTRIES)
  ) u_bcast (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_id        (node_id),
      .members        (dom.members),
      .sync_members   (sync_members),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .push_src       (push_src),
      .sync_push      (sync_push),
      .sync_exclude   (sync_exclude),
      .sync_src       (sync_src),
      .sync_qos       (sync_qos),
      .snoop_entry    (snoop_entry),
      .snoop_part1    (snoop_part1),
      .snoop_part2    (snoop_part2),
      .snoop_qos      (snoop_qos),
      .capture_valid  (capture_valid),
      .capture_ctx    (capture_ctx),
      .capture_targets(capture_targets),
      .empty_valid    (empty_valid),
      .empty_ctx      (empty_ctx),
      .sync_started   (sync_started),
      .txsnp          (txsnp)
  );

  bh_dvm_sync #(
      .DVM_ENTRIES(DVM_ENTRIES)
  ) u_sync (
      .clk          (clk),
      .rst_n        (rst_n),
      .sync_members (sync_members),
      .join_valid   (join_valid),
      .join_entry   (join_entry),
      .join_src     (join_src),
      .join_qos     (join_qos),
      .live_ops     (live_ops),
      .free_entries (free_entries),
      .comp_done    (comp_done),
      .sticky_valid (sticky_valid),
      .sticky_src   (sticky_src),
      .answer_valid (answer_valid),
      .answer_ctx   (answer_ctx),
      .answer_error (answer_error),
      .answer_last  (answer_last),
      .empty_valid  (empty_valid),
      .empty_ctx    (empty_ctx),
      .sync_push    (sync_push),
      .sync_exclude (sync_exclude),
      .sync_src     (sync_src),
      .sync_qos     (sync_qos),
      .group_done   (group_done),
      .group_entries(group_entries),
      .group_error  (group_error),
      .group_sampled(group_sampled),
      .sync_open    (sync_open),
      .in_flight    (sync_in_flight)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================
  // RXRSP and RXDAT raise at most one event each per cycle. The lower type
  // is logged, RXRSP first on a tie.
  logic                     rsp_first;
  err_type_e                pick_type;
  logic      [NODEID_W-1:0] pick_src;
  logic      [  ADDR_W-1:0] pick_addr;
  logic      [  ADDR_W-1:0] rsp_event_addr;

  always_comb begin
    rsp_event_addr = '0;
    if (rsp_event_type == ERR_SNP_RESP_ERR) begin
      rsp_event_addr = (rsp_event_ctx == SYNC_CTX) ? SYNC_PART1 : rsp_event_part1;
    end
  end

  assign rsp_first = rsp_event_valid && (!data_event_valid || rsp_event_type <= data_event_type);
  assign pick_type = rsp_first ? rsp_event_type : data_event_type;
  assign pick_src  = rsp_first ? rsp_event_src : data_event_src;
  assign pick_addr = rsp_first ? rsp_event_addr : data_event_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid     <= 1'b0;
      err.count     <= '0;
      err.type_mask <= '0;
      err.err_type  <= ERR_NONE;
      err.addr      <= '0;
      err.src_id    <= '0;
    end else begin
      err.valid <= rsp_event_valid || data_event_valid;
      err.count <= ERR_EVENTS_W'(rsp_event_valid) + ERR_EVENTS_W'(data_event_valid);
      err.type_mask <= err_type_bit(
          rsp_event_valid, rsp_event_type
      ) | err_type_bit(
          data_event_valid, data_event_type
      );
      err.err_type <= pick_type;
      err.addr <= pick_addr;
      err.src_id <= pick_src;
    end
  end

  // ===========================================================================
  // Status and counters
  // ===========================================================================
  logic op_done_q;
  logic sync_done_q;
  logic sync_start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_done_q    <= 1'b0;
      sync_done_q  <= 1'b0;
      sync_start_q <= 1'b0;
    end else begin
      op_done_q    <= op_freed;
      sync_done_q  <= sync_comp_sent;
      sync_start_q <= sync_started;
    end
  end

  assign cfg.busy_count       = busy_count;
  assign cfg.sync_open        = sync_open;
  assign cfg.sync_bcast       = sync_in_flight;
  assign cfg.op_done          = op_done_q;
  assign cfg.sync_done_count  = COUNT_W'(sync_done_q);
  assign cfg.sync_bcast_start = sync_start_q;

endmodule
