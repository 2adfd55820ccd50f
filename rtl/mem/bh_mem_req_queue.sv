// =============================================================================
// bh_mem_req_queue.sv : ReadNoSnp and WriteNoSnp request queue
// =============================================================================

module bh_mem_req_queue
  import bh_pkg::*;
#(
    parameter int IDX_W = 7,
    parameter int DEPTH = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NODEID_W-1:0] node_id,
    input logic [NODEID_W-1:0] snf_node_id,

    // Requests from the tracker
    input  logic                        req_valid,
    output logic                        req_ready,
    input  mem_kind_e                   req_kind,
    input  logic      [      IDX_W-1:0] req_idx,
    input  logic      [LINE_ADDR_W-1:0] req_line,
    input  logic      [      QOS_W-1:0] req_qos,
    input  logic      [   NODEID_W-1:0] req_return_nid,
    input  logic      [    TXNID_W-1:0] req_return_txn_id,
    input  logic      [     RESP_W-1:0] req_resp,
    input  resp_err_e                   req_resp_err,
    input  logic                        req_receipt,

    // Accepted writes and receipts to expect
    output logic             write_valid,
    output logic [IDX_W-1:0] write_idx,
    output logic             write_partial,
    output logic [QOS_W-1:0] write_qos,
    output logic             receipt_expect_valid,
    output logic [IDX_W-1:0] receipt_expect_idx,

    // Memory TXREQ
    bh_req_chan_if.src mem_txreq
);

  localparam int LINE_SIZE = 6;

  // ===========================================================================
  // Flit build
  // ===========================================================================
  req_flit_t new_flit;
  logic      is_read;
  logic      is_dmt;

  assign is_read = (req_kind == MEM_READ_DMT) || (req_kind == MEM_READ_HOME);
  assign is_dmt  = (req_kind == MEM_READ_DMT);

  always_comb begin
    new_flit        = '0;
    new_flit.qos    = req_qos;
    new_flit.tgt_id = snf_node_id;
    new_flit.src_id = node_id;
    new_flit.txn_id = TXNID_W'(req_idx);
    new_flit.size   = SIZE_W'(LINE_SIZE);
    new_flit.addr   = {req_line, {LINE_OFFSET_W{1'b0}}};

    unique case (req_kind)
      MEM_READ_DMT: begin
        new_flit.opcode        = REQ_READ_NO_SNP;
        new_flit.return_nid    = req_return_nid;
        new_flit.return_txn_id = req_return_txn_id;
        new_flit.order         = req_receipt ? ORDER_RECEIPT : ORDER_NONE;
        new_flit.dmt_resp      = req_resp;
        new_flit.dmt_resp_err  = req_resp_err;
      end
      MEM_READ_HOME: begin
        new_flit.opcode        = REQ_READ_NO_SNP;
        new_flit.return_nid    = node_id;
        new_flit.return_txn_id = TXNID_W'(req_idx);
        new_flit.dmt_resp      = RESP_I;
        new_flit.dmt_resp_err  = RESP_ERR_OK;
      end
      MEM_WRITE_FULL: new_flit.opcode = REQ_WRITE_NO_SNP_FULL;
      default:        new_flit.opcode = REQ_WRITE_NO_SNP_PTL;
    endcase
  end

  // ===========================================================================
  // Queue with bypass
  // ===========================================================================
  // An empty queue passes the request straight to the link in the cycle it
  // is accepted, which the idle read latency depends on.
  req_flit_t                       queue_head;
  logic                            queue_empty;
  logic      [$clog2(DEPTH+1)-1:0] queue_count;
  logic                            accept;
  logic                            bypass;
  logic                            sent;

  assign req_ready       = (32'(queue_count) < DEPTH);
  assign accept          = req_valid && req_ready;
  assign mem_txreq.valid = !queue_empty || req_valid;
  assign mem_txreq.flit  = queue_empty ? new_flit : queue_head;
  assign sent            = mem_txreq.valid && mem_txreq.ready;
  assign bypass          = queue_empty && sent;

  bh_mem_fifo #(
      .WIDTH($bits(req_flit_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (accept && !bypass),
      .push_data(new_flit),
      .pop      (sent && !queue_empty),
      .head     (queue_head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // ===========================================================================
  // Accept events
  // ===========================================================================
  // Registered to keep the tracker's issue logic off the write progress
  // state. The memory cannot answer a request in the cycle after it is
  // accepted, so the state is set in time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid          <= 1'b0;
      receipt_expect_valid <= 1'b0;
    end else begin
      write_valid          <= accept && !is_read;
      receipt_expect_valid <= accept && is_dmt && req_receipt;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      write_idx          <= req_idx;
      write_partial      <= (req_kind == MEM_WRITE_PTL);
      write_qos          <= req_qos;
      receipt_expect_idx <= req_idx;
    end
  end

endmodule
