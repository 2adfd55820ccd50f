// =============================================================================
// bh_dvm_resp.sv : DVM snoop contexts and answer collection
// =============================================================================

module bh_dvm_resp
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = FULL_DVM_ENTRIES,
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [DVM_NODES-1:0] connected,

    bh_rsp_chan_if.dst rxrsp,

    // Broadcast start
    input logic                 capture_valid,
    input logic [    CTX_W-1:0] capture_ctx,
    input logic [DVM_NODES-1:0] capture_targets,

    // Answer taken
    output logic             answer_valid,
    output logic [CTX_W-1:0] answer_ctx,
    output logic             answer_error,
    output logic             answer_last,

    // Answer error event
    output logic                     event_valid,
    output err_type_e                event_type,
    output logic      [NODEID_W-1:0] event_src,
    output logic      [   CTX_W-1:0] event_ctx,

    output logic [DVM_NODES-1:0] owed,

    // Connected nodes that owe a Sync answer
    output logic [DVM_NODES-1:0] sync_owed
);

  localparam int CONTEXTS = dvm_contexts(DVM_ENTRIES);
  localparam logic [CTX_W-1:0] SYNC_CTX = CTX_W'(DVM_ENTRIES);

  // Targets each context still waits on. Every row is ORed into owed and
  // cleared bit by bit, so the rows are flops.
  logic      [DVM_NODES-1:0] owed_q      [CONTEXTS];

  // Resp and the fields a SnpResp does not carry are ignored
  // verilator lint_off UNUSEDSIGNAL
  rsp_flit_t                 answer;
  // verilator lint_on UNUSEDSIGNAL
  logic                      is_snp_resp;
  logic                      in_range;
  logic      [DVM_NODES-1:0] row;
  logic      [DVM_NODES-1:0] source;
  logic                      owes;

  assign answer      = rxrsp.flit;
  assign rxrsp.ready = 1'b1;
  assign is_snp_resp = answer.opcode == RSP_SNP_RESP;
  assign in_range    = answer.txn_id < TXNID_W'(CONTEXTS);
  assign source      = DVM_NODES'(1) << answer.src_id;

  // ===========================================================================
  // Context lookup
  // ===========================================================================
  always_comb begin
    row = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (answer.txn_id == TXNID_W'(ctx)) row |= owed_q[ctx];
    end
  end

  assign owes         = (row & source) != '0;

  assign answer_valid = rxrsp.valid && is_snp_resp && in_range && owes;
  assign answer_ctx   = CTX_W'(answer.txn_id);
  assign answer_error = answer.resp_err != RESP_ERR_OK;
  assign answer_last  = (row & ~source) == '0;

  // ===========================================================================
  // Context rows
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) owed_q[ctx] <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (capture_valid && capture_ctx == CTX_W'(ctx)) begin
          owed_q[ctx] <= capture_targets;
        end else if (answer_valid && answer_ctx == CTX_W'(ctx)) begin
          owed_q[ctx] <= owed_q[ctx] & ~source;
        end
      end
    end
  end

  always_comb begin
    owed = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) owed |= owed_q[ctx];
  end

  // ===========================================================================
  // Sync answers owed
  // ===========================================================================
  // A node owes a Sync answer from a non-sync answer until it answers a Sync
  // broadcast captured after that answer, or leaves the connected vector. A
  // non-sync answer in the cycle of the capture, or later, clears the pending
  // bit, so that Sync answer does not settle it.
  //
  // The answer and the capture are applied a cycle after they are taken, to
  // keep the 128-bit update off the answer lookup. The broadcast unit sees
  // the updated vector, which follows the rule from the cycle after the
  // answer, and the Sync row still holds the captured targets in that cycle.
  logic                 answer_valid_q;
  logic                 answer_sync_q;
  logic                 answer_connected_q;
  logic [ NODEID_W-1:0] answer_src_q;
  logic                 sync_capture_q;
  logic [DVM_NODES-1:0] sync_owed_q;
  logic [DVM_NODES-1:0] sync_owed_d;
  logic [DVM_NODES-1:0] sync_pending_q;
  logic [DVM_NODES-1:0] sync_pending_d;
  logic [DVM_NODES-1:0] answer_node;
  logic [DVM_NODES-1:0] op_answer;
  logic [DVM_NODES-1:0] op_owing;
  logic [DVM_NODES-1:0] sync_answer;
  logic [DVM_NODES-1:0] sync_capture;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_valid_q     <= 1'b0;
      answer_sync_q      <= 1'b0;
      answer_connected_q <= 1'b0;
      answer_src_q       <= '0;
      sync_capture_q     <= 1'b0;
    end else begin
      answer_valid_q     <= answer_valid;
      answer_sync_q      <= answer_ctx == SYNC_CTX;
      answer_connected_q <= (source & connected) != '0;
      answer_src_q       <= answer.src_id;
      sync_capture_q     <= capture_valid && capture_ctx == SYNC_CTX;
    end
  end

  assign answer_node    = DVM_NODES'(1) << answer_src_q;
  assign op_answer      = (answer_valid_q && !answer_sync_q) ? answer_node : '0;
  assign op_owing       = answer_connected_q ? op_answer : '0;
  assign sync_answer    = (answer_valid_q && answer_sync_q) ? answer_node : '0;
  assign sync_capture   = sync_capture_q ? owed_q[DVM_ENTRIES] : '0;

  assign sync_owed_d    = (sync_owed_q | op_owing) & ~(sync_answer & sync_pending_q) & connected;
  assign sync_pending_d = (sync_pending_q | sync_capture) & ~op_answer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_owed_q    <= '0;
      sync_pending_q <= '0;
    end else begin
      sync_owed_q    <= sync_owed_d;
      sync_pending_q <= sync_pending_d;
    end
  end

  assign sync_owed = sync_owed_d;

  // ===========================================================================
  // Events
  // ===========================================================================
  // Any other opcode names nothing the node waits for. A SnpResp that owes
  // nothing is stray, and one taken with RespErr is logged as well.
  always_comb begin
    event_valid = 1'b0;
    event_type  = ERR_NONE;
    if (rxrsp.valid) begin
      if (!is_snp_resp) begin
        event_valid = 1'b1;
        event_type  = ERR_UNKNOWN_DBID;
      end else if (!answer_valid) begin
        event_valid = 1'b1;
        event_type  = ERR_STRAY_SNP_RESP;
      end else if (answer_error) begin
        event_valid = 1'b1;
        event_type  = ERR_SNP_RESP_ERR;
      end
    end
  end

  assign event_src = answer.src_id;
  assign event_ctx = answer_ctx;

endmodule
