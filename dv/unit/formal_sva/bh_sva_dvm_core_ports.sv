// =============================================================================
// bh_sva_dvm_core_ports.sv : DVM core DBID and answer SVA on live traffic
// =============================================================================

module bh_sva_dvm_core_ports
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = FULL_DVM_ENTRIES,
    parameter int ENTRY_W     = $clog2(DVM_ENTRIES),
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                      alloc_valid,
    input logic      [ NODEID_W-1:0] alloc_src,
    input logic      [   ADDR_W-1:0] alloc_part1,
    input logic                      early_comp,
    input logic      [DVM_NODES-1:0] members,
    input logic      [DVM_NODES-1:0] owed,
    input logic                      rxdat_valid,
    input dat_flit_t                 rxdat_flit,
    input logic                      rxrsp_valid,
    input rsp_flit_t                 rxrsp_flit,
    input logic                      txrsp_valid,
    input logic                      txrsp_ready,
    input rsp_flit_t                 txrsp_flit,
    input logic      [ERR_TYPES-1:0] err_type_mask,

    // Nets between the units
    input logic [DVM_ENTRIES-1:0] alloc_onehot,
    input logic                   capture_valid,
    input logic [      CTX_W-1:0] capture_ctx,
    input logic [  DVM_NODES-1:0] capture_targets,
    input logic                   answer_valid,
    input logic [      CTX_W-1:0] answer_ctx,
    input logic                   answer_last,
    input logic                   answer_error,
    input logic                   empty_valid,
    input logic [      CTX_W-1:0] empty_ctx,
    input logic                   sync_push
);

  localparam int E = DVM_ENTRIES;
  localparam int CONTEXTS = E + 1;

  // ===========================================================================
  // Events
  // ===========================================================================
  logic               dbid_fire;
  logic               comp_fire;
  logic               rsp_in_range;
  logic [ENTRY_W-1:0] rsp_entry;

  assign dbid_fire    = txrsp_valid && txrsp_ready && txrsp_flit.opcode == RSP_DBID_RESP;
  assign comp_fire    = txrsp_valid && txrsp_ready && txrsp_flit.opcode == RSP_COMP;
  assign rsp_in_range = txrsp_flit.dbid < TXNID_W'(E);
  assign rsp_entry    = txrsp_flit.dbid[ENTRY_W-1:0];

  // ===========================================================================
  // Model of entries and contexts
  // ===========================================================================
  logic [        E-1:0] allocated_q;
  logic [        E-1:0] named_q;
  logic [        E-1:0] sync_q;
  logic [        E-1:0] data_q;
  logic [        E-1:0] early_q;
  logic [        E-1:0] need_q;
  logic [        E-1:0] comp_q;
  logic [ NODEID_W-1:0] src_q         [       E];
  logic [ CONTEXTS-1:0] queued_q;
  logic [ CONTEXTS-1:0] empty_q;
  logic [DVM_NODES-1:0] owed_q        [CONTEXTS];
  logic                 stray_q;
  logic                 answer_err_q;

  // Payload, checked as the specification states it
  logic                 dat_in_range;
  logic [  ENTRY_W-1:0] dat_entry;
  logic                 dat_bad;
  logic                 dat_no_target;
  logic                 take;

  assign dat_in_range = rxdat_flit.txn_id < TXNID_W'(E);
  assign dat_entry    = rxdat_flit.txn_id[ENTRY_W-1:0];
  logic [DATA_CHECK_W-1:0] check_expected;

  assign check_expected = data_check_gen(rxdat_flit.data);
  assign dat_bad        = rxdat_flit.poison[0]
                       || rxdat_flit.data_check[DVM_PAYLOAD_BYTES-1:0]
                          != check_expected[DVM_PAYLOAD_BYTES-1:0];
  assign dat_no_target = (members & ~(DVM_NODES'(1) << src_q[dat_entry])) == '0;
  assign take          = rxdat_valid && rxdat_flit.opcode == DAT_NON_COPY_BACK_WR_DATA
                      && dat_in_range && allocated_q[dat_entry] && !data_q[dat_entry]
                      && rxdat_flit.src_id == src_q[dat_entry];

  // Answers
  logic                 answer_in_range;
  logic [    CTX_W-1:0] rsp_ctx;
  logic [DVM_NODES-1:0] answer_source;
  logic                 answer_owed;
  logic                 answer_emptied;
  logic                 stray;

  assign answer_in_range = rxrsp_flit.txn_id < TXNID_W'(CONTEXTS);
  assign rsp_ctx = rxrsp_flit.txn_id[CTX_W-1:0];
  assign answer_source = DVM_NODES'(1) << rxrsp_flit.src_id;
  assign answer_owed     = rxrsp_valid && rxrsp_flit.opcode == RSP_SNP_RESP && answer_in_range
                        && (owed_q[rsp_ctx] & answer_source) != '0;
  assign answer_emptied = answer_owed && (owed_q[rsp_ctx] & ~answer_source) == '0;
  assign stray = rxrsp_valid && rxrsp_flit.opcode == RSP_SNP_RESP && !answer_owed;

  logic [CONTEXTS-1:0] done_expected;
  logic [CONTEXTS-1:0] done_seen;

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      done_expected[ctx] = (answer_emptied && int'(rsp_ctx) == ctx) || empty_q[ctx];
      done_seen[ctx]     = (answer_valid && answer_last && int'(answer_ctx) == ctx)
                        || (empty_valid && int'(empty_ctx) == ctx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_q  <= '0;
      named_q      <= '0;
      sync_q       <= '0;
      data_q       <= '0;
      early_q      <= '0;
      need_q       <= '0;
      comp_q       <= '0;
      queued_q     <= '0;
      empty_q      <= '0;
      stray_q      <= 1'b0;
      answer_err_q <= 1'b0;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) owed_q[ctx] <= '0;
    end else begin
      stray_q      <= stray;
      answer_err_q <= answer_owed && rxrsp_flit.resp_err != RESP_ERR_OK;

      // Entries
      for (int entry = 0; entry < E; entry++) begin
        if (alloc_onehot[entry]) begin
          allocated_q[entry] <= 1'b1;
          named_q[entry]     <= 1'b0;
          sync_q[entry]      <= dvm_is_sync(alloc_part1);
          src_q[entry]       <= alloc_src;
          data_q[entry]      <= 1'b0;
          early_q[entry]     <= 1'b0;
          need_q[entry]      <= !dvm_is_sync(alloc_part1);
          comp_q[entry]      <= 1'b0;
        end else begin
          if (allocated_q[entry] && comp_q[entry] && !need_q[entry]) allocated_q[entry] <= 1'b0;
          if (dbid_fire && rsp_entry == ENTRY_W'(entry)) named_q[entry] <= 1'b1;
          if (comp_fire && rsp_entry == ENTRY_W'(entry)) comp_q[entry] <= 1'b1;
          if (take && dat_entry == ENTRY_W'(entry)) begin
            data_q[entry] <= 1'b1;
            if (!sync_q[entry]) begin
              early_q[entry] <= early_comp;
              if (dat_bad || dat_no_target) need_q[entry] <= 1'b0;
            end
          end
          if (done_expected[entry]) need_q[entry] <= 1'b0;
        end
      end

      // Contexts
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (capture_valid && int'(capture_ctx) == ctx) begin
          queued_q[ctx] <= 1'b0;
          owed_q[ctx]   <= capture_targets;
          empty_q[ctx]  <= capture_targets == '0;
        end else begin
          empty_q[ctx] <= 1'b0;
          if (answer_owed && int'(rsp_ctx) == ctx) owed_q[ctx] <= owed_q[ctx] & ~answer_source;
          if (ctx < E) begin
            if (take && int'(dat_entry) == ctx && !sync_q[dat_entry] && !dat_bad
                && !dat_no_target) begin
              queued_q[ctx] <= 1'b1;
            end
          end else if (sync_push) begin
            queued_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  logic [DVM_NODES-1:0] owed_all;

  always_comb begin
    owed_all = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) owed_all |= owed_q[ctx];
  end

  // verilog_format: off
  // ===========================================================================
  // Unique DBIDs
  // ===========================================================================
  a_alloc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> $onehot(alloc_onehot))
  else $error("allocation took entries %b", alloc_onehot);

  a_alloc_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_onehot & allocated_q) == '0)
  else $error("allocation takes live entries %b", alloc_onehot & allocated_q);

  a_dbid_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbid_fire |-> rsp_in_range && allocated_q[rsp_entry] && !named_q[rsp_entry])
  else $error("DBIDResp names entry %0d, which is not newly allocated", txrsp_flit.dbid);

  a_comp_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_fire |-> rsp_in_range && allocated_q[rsp_entry] && named_q[rsp_entry]
                    && data_q[rsp_entry] && !comp_q[rsp_entry]
                    && (sync_q[rsp_entry] || early_q[rsp_entry] || !need_q[rsp_entry]))
  else $error("Comp for entry %0d out of turn", txrsp_flit.dbid);

  // ===========================================================================
  // Answers conserved per context
  // ===========================================================================
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_context
    a_done_when_empty :
    assert property (@(posedge clk) disable iff (!rst_n) done_expected[ctx] |-> done_seen[ctx])
    else $error("context %0d emptied but did not complete", ctx);

    a_done_only_empty :
    assert property (@(posedge clk) disable iff (!rst_n) done_seen[ctx] |-> done_expected[ctx])
    else $error("context %0d completed early or twice", ctx);
  end

  a_owed_port :
  assert property (@(posedge clk) disable iff (!rst_n) owed == owed_all)
  else $error("owed %h, expected %h", owed, owed_all);

  a_capture_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid |-> int'(capture_ctx) < CONTEXTS && queued_q[capture_ctx]
                        && owed_q[capture_ctx] == '0 && !empty_q[capture_ctx])
  else $error("context %0d captured while not queued or still owed", capture_ctx);

  a_capture_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_valid && int'(capture_ctx) < E
      |-> capture_targets == (members & ~(DVM_NODES'(1) << src_q[capture_ctx[ENTRY_W-1:0]])))
  else $error("context %0d captured %h", capture_ctx, capture_targets);

  a_answer_taken :
  assert property (@(posedge clk) disable iff (!rst_n) answer_valid == answer_owed)
  else $error("answer from node %0d to context %0d taken %0d, owed %0d", rxrsp_flit.src_id,
              rxrsp_flit.txn_id, answer_valid, answer_owed);

  a_answer_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_owed |-> answer_ctx == rsp_ctx && answer_last == answer_emptied
                      && answer_error == (rxrsp_flit.resp_err != RESP_ERR_OK))
  else $error("answer to context %0d taken wrongly", rsp_ctx);

  a_stray_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_type_mask[ERR_STRAY_SNP_RESP] == stray_q
      && err_type_mask[ERR_SNP_RESP_ERR] == answer_err_q)
  else $error("stray answer or RespErr not logged");
  // verilog_format: on

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_dvm_core bh_sva_dvm_core_ports #(
    .DVM_ENTRIES(DVM_ENTRIES)
) u_sva_core_ports (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_valid    (alloc.alloc_valid),
    .alloc_src      (alloc.alloc_src),
    .alloc_part1    (alloc.alloc_part1),
    .early_comp     (cfg.early_comp),
    .members        (dom.members),
    .owed           (dom.owed),
    .rxdat_valid    (rxdat.valid),
    .rxdat_flit     (rxdat.flit),
    .rxrsp_valid    (rxrsp.valid),
    .rxrsp_flit     (rxrsp.flit),
    .txrsp_valid    (txrsp.valid),
    .txrsp_ready    (txrsp.ready),
    .txrsp_flit     (txrsp.flit),
    .err_type_mask  (err.type_mask),
    .alloc_onehot   (u_table.alloc_onehot),
    .capture_valid  (capture_valid),
    .capture_ctx    (capture_ctx),
    .capture_targets(capture_targets),
    .answer_valid   (answer_valid),
    .answer_ctx     (answer_ctx),
    .answer_last    (answer_last),
    .answer_error   (answer_error),
    .empty_valid    (empty_valid),
    .empty_ctx      (empty_ctx),
    .sync_push      (sync_push)
);
