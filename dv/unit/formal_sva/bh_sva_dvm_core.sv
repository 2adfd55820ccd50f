// =============================================================================
// bh_sva_dvm_core.sv : DVM core proof properties as concurrent SVA
// =============================================================================

module bh_sva_dvm_core
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = 2,
    parameter int NODES       = 3,
    parameter bit PROGRESS    = 1'b0,
    parameter int COMP_MAX    = 64,
    parameter int ENTRY_W     = 1,
    parameter int CTX_W       = 2,
    parameter int OPEN_W      = 3,
    parameter int AGE_W       = 7
) (
    input logic clk,
    input logic rst_n,

    // Ports and the nets between the core's units
    input logic                 dbid_fire,
    input logic                 comp_fire,
    input logic                 rsp_in_range,
    input logic [  ENTRY_W-1:0] rsp_entry,
    input logic [DVM_NODES-1:0] owed,
    input logic [ERR_TYPES-1:0] err_type_mask,
    input logic                 capture,
    input logic [    CTX_W-1:0] capture_ctx,
    input logic [DVM_NODES-1:0] capture_targets,
    input logic [DVM_NODES-1:0] capture_expected,
    input logic                 answer_valid,
    input logic [    CTX_W-1:0] answer_ctx,
    input logic                 answer_last,
    input logic                 answer_error,
    input logic [DVM_ENTRIES:0] done_seen,
    input logic [DVM_NODES-1:0] rows            [DVM_ENTRIES+1],

    // Model
    input logic [     OPEN_W-1:0]            live_count,
    input logic [     OPEN_W-1:0]            dbid_owed,
    input logic [DVM_ENTRIES-1:0]            live,
    input logic [DVM_ENTRIES-1:0]            sync,
    input logic [DVM_ENTRIES-1:0]            data,
    input logic [DVM_ENTRIES-1:0]            early,
    input logic [DVM_ENTRIES-1:0]            need,
    input logic [DVM_ENTRIES-1:0]            comp,
    input logic [  DVM_ENTRIES:0]            queued,
    input logic [  DVM_ENTRIES:0]            empty,
    input logic [  DVM_ENTRIES:0][NODES-1:0] owed_model,
    input logic [DVM_ENTRIES-1:0][AGE_W-1:0] comp_age,
    input logic [  DVM_ENTRIES:0]            done_expected,
    input logic [      CTX_W-1:0]            rsp_ctx,
    input logic                              rsp_err,
    input logic                              answer_owed,
    input logic                              answer_emptied,
    input logic                              stray
);

  localparam int E = DVM_ENTRIES;
  localparam int CONTEXTS = E + 1;

  // Checks start one cycle after the harness reset has been applied
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= rst_n === 1'b1;

  logic [DVM_NODES-1:0] owed_all;

  always_comb begin
    owed_all = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) owed_all |= DVM_NODES'(owed_model[ctx]);
  end

  // verilog_format: off
  // ===========================================================================
  // Unique DBIDs
  // ===========================================================================
  a_dbid_fresh :
  assert property (@(posedge clk) disable iff (!live_q)
      dbid_fire |-> rsp_in_range && !live[rsp_entry] && dbid_owed != '0)
  else $error("DBIDResp names entry %0d, which is live", rsp_entry);

  a_entries :
  assert property (@(posedge clk) disable iff (!live_q) int'(live_count) <= E)
  else $error("%0d entries given out", live_count);

  a_comp_live :
  assert property (@(posedge clk) disable iff (!live_q)
      comp_fire |-> rsp_in_range && live[rsp_entry] && data[rsp_entry] && !comp[rsp_entry]
                    && (sync[rsp_entry] || early[rsp_entry] || !need[rsp_entry]))
  else $error("Comp for entry %0d out of turn", rsp_entry);

  // ===========================================================================
  // Answers conserved per context
  // ===========================================================================
  for (genvar ctx = 0; ctx < CONTEXTS; ctx++) begin : g_context
    a_owed_row :
    assert property (@(posedge clk) disable iff (!live_q) rows[ctx] == DVM_NODES'(owed_model[ctx]))
    else $error("context %0d owes %h, captured less answered %h", ctx, rows[ctx],
                owed_model[ctx]);

    a_done_when_empty :
    assert property (@(posedge clk) disable iff (!live_q) done_expected[ctx] |-> done_seen[ctx])
    else $error("context %0d emptied but did not complete", ctx);

    a_done_only_empty :
    assert property (@(posedge clk) disable iff (!live_q) done_seen[ctx] |-> done_expected[ctx])
    else $error("context %0d completed early or twice", ctx);
  end

  a_owed_port :
  assert property (@(posedge clk) disable iff (!live_q) owed == owed_all)
  else $error("owed %h, expected %h", owed, owed_all);

  a_capture_fresh :
  assert property (@(posedge clk) disable iff (!live_q)
      capture |-> int'(capture_ctx) < CONTEXTS && queued[capture_ctx]
                  && owed_model[capture_ctx] == '0 && !empty[capture_ctx])
  else $error("context %0d captured while not queued or still owed", capture_ctx);

  a_capture_targets :
  assert property (@(posedge clk) disable iff (!live_q)
      capture && int'(capture_ctx) < E |-> capture_targets == capture_expected)
  else $error("context %0d captured %h", capture_ctx, capture_targets);

  a_answer_taken :
  assert property (@(posedge clk) disable iff (!live_q) answer_valid == answer_owed)
  else $error("answer taken %0d, owed %0d", answer_valid, answer_owed);

  a_answer_ctx :
  assert property (@(posedge clk) disable iff (!live_q)
      answer_owed |-> answer_ctx == rsp_ctx && answer_last == answer_emptied
                      && answer_error == rsp_err)
  else $error("answer to context %0d taken wrongly", rsp_ctx);

  a_stray_logged :
  assert property (@(posedge clk) disable iff (!live_q)
      err_type_mask[ERR_STRAY_SNP_RESP] == $past(stray)
      && err_type_mask[ERR_SNP_RESP_ERR] == $past(answer_owed && rsp_err))
  else $error("stray answer or RespErr not logged");

  // ===========================================================================
  // Completion bound
  // ===========================================================================
  if (PROGRESS) begin : g_progress
    for (genvar entry = 0; entry < E; entry++) begin : g_entry
      a_comp_bound :
      assert property (@(posedge clk) disable iff (!live_q) int'(comp_age[entry]) <= COMP_MAX)
      else $error("entry %0d waits %0d cycles for Comp", entry, comp_age[entry]);
    end
  end
  // verilog_format: on

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_fv_dvm_core bh_sva_dvm_core #(
    .DVM_ENTRIES(DVM_ENTRIES),
    .NODES      (NODES),
    .PROGRESS   (PROGRESS),
    .COMP_MAX   (COMP_MAX),
    .ENTRY_W    (ENTRY_W),
    .CTX_W      (CTX_W),
    .OPEN_W     (OPEN_W),
    .AGE_W      (AGE_W)
) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .dbid_fire       (dbid_fire),
    .comp_fire       (comp_fire),
    .rsp_in_range    (rsp_in_range),
    .rsp_entry       (rsp_entry),
    .owed            (dom.owed),
    .err_type_mask   (err.type_mask),
    .capture         (capture),
    .capture_ctx     (capture_ctx),
    .capture_targets (u_core.capture_targets),
    .capture_expected(DVM_NODES'(members) & ~(DVM_NODES'(1) << src_q[capture_ctx[ENTRY_W-1:0]])),
    .answer_valid    (u_core.answer_valid),
    .answer_ctx      (u_core.answer_ctx),
    .answer_last     (u_core.answer_last),
    .answer_error    (u_core.answer_error),
    .done_seen       (done_seen),
    .rows            (u_core.u_resp.owed_q),
    .live_count      (live_count),
    .dbid_owed       (dbid_owed_q),
    .live            (live_q),
    .sync            (sync_q),
    .data            (data_q),
    .early           (early_q),
    .need            (need_q),
    .comp            (comp_q),
    .queued          (queued_q),
    .empty           (empty_q),
    .owed_model      (owed_q),
    .comp_age        (comp_age_q),
    .done_expected   (done_expected),
    .rsp_ctx         (rsp_ctx),
    .rsp_err         (rsp_err),
    .answer_owed     (answer_owed),
    .answer_emptied  (answer_emptied),
    .stray           (stray)
);
