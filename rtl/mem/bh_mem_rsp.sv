// =============================================================================
// bh_mem_rsp.sv : memory response dispatch and write progress
// =============================================================================

module bh_mem_rsp
  import bh_pkg::*;
#(
    parameter  int IDX_W      = 7,
    parameter  int DATA_LINES = 32,
    localparam int LINE_W     = $clog2(DATA_LINES)
) (
    input logic clk,
    input logic rst_n,

    // Memory responses
    bh_rsp_chan_if.dst mem_rxrsp,

    // Requests accepted by the request queue
    input logic             write_valid,
    input logic [IDX_W-1:0] write_idx,
    input logic             write_partial,
    input logic [QOS_W-1:0] write_qos,
    input logic             receipt_expect_valid,
    input logic [IDX_W-1:0] receipt_expect_idx,

    // Line lookups (response TxnID, accepted write)
    output logic [TXNID_W-1:0] rsp_lookup_txn_id,
    input  logic               rsp_lookup_hit,
    input  logic [ LINE_W-1:0] rsp_lookup_line,
    output logic [TXNID_W-1:0] write_lookup_txn_id,
    input  logic [ LINE_W-1:0] write_lookup_line,

    // Allocation clears the line state
    input logic              clear_valid,
    input logic [LINE_W-1:0] clear_line,

    // Write data jobs and their completion
    output logic               wdata_valid,
    input  logic               wdata_ready,
    output logic [ LINE_W-1:0] wdata_line,
    output logic [TXNID_W-1:0] wdata_dbid,
    output logic               wdata_partial,
    output logic [  QOS_W-1:0] wdata_qos,
    input  logic               wdata_sent_valid,
    input  logic [ LINE_W-1:0] wdata_sent_line,

    // Tracker events
    output logic                  receipt_valid,
    output logic      [IDX_W-1:0] receipt_idx,
    output logic                  wr_comp_valid,
    output logic      [IDX_W-1:0] wr_comp_idx,
    output resp_err_e             wr_comp_resp_err,

    // Error event
    output logic                err_valid,
    output logic [NODEID_W-1:0] err_src_id,
    output logic [   IDX_W-1:0] err_idx,
    output logic                err_line_known
);

  // ===========================================================================
  // Write progress per data line
  // ===========================================================================
  typedef struct packed {
    logic             pending;
    logic             partial;
    logic [QOS_W-1:0] qos;
    logic [IDX_W-1:0] idx;
    logic             dbid_seen;
    logic             comp_seen;
    logic             data_sent;
    resp_err_e        comp_err;
  } write_state_t;

  localparam int SLOTS = 1 << IDX_W;

  write_state_t write_state    [DATA_LINES];
  logic         receipt_pending[     SLOTS];

  assign write_lookup_txn_id = TXNID_W'(write_idx);

  // ===========================================================================
  // Response decode
  // ===========================================================================
  // Responses are steered by TxnID and opcode, and each write state view
  // is read for a few fields.
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_flit_t                rsp;
  write_state_t             rsp_write;
  write_state_t             sent_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     rsp_fire;
  logic                     in_range;
  logic         [IDX_W-1:0] rsp_idx;
  logic                     write_known;
  logic                     take_receipt;
  logic                     take_dbid;
  logic                     take_comp;
  logic                     rsp_unknown;

  // A response is taken only when nothing it may cause can be blocked: the
  // write data queue has room and no data-sent event is being retired this
  // cycle.
  assign mem_rxrsp.ready   = wdata_ready && !wdata_sent_valid;
  assign rsp               = mem_rxrsp.flit;
  assign rsp_fire          = mem_rxrsp.valid && mem_rxrsp.ready;
  assign in_range          = (rsp.txn_id[TXNID_W-1:IDX_W] == '0);
  assign rsp_idx           = rsp.txn_id[IDX_W-1:0];
  assign rsp_lookup_txn_id = rsp.txn_id;
  assign rsp_write         = write_state[rsp_lookup_line];
  assign write_known       = rsp_lookup_hit && rsp_write.pending;

  always_comb begin
    take_receipt = 1'b0;
    take_dbid    = 1'b0;
    take_comp    = 1'b0;
    unique case (rsp.opcode)
      RSP_READ_RECEIPT: take_receipt = in_range && receipt_pending[rsp_idx];
      RSP_DBID_RESP: take_dbid = write_known && !rsp_write.dbid_seen;
      RSP_COMP: take_comp = write_known && !rsp_write.comp_seen;
      RSP_COMP_DBID_RESP: begin
        take_dbid = write_known && !rsp_write.dbid_seen && !rsp_write.comp_seen;
        take_comp = take_dbid;
      end
      default: ;
    endcase
  end

  assign rsp_unknown   = rsp_fire && !(take_receipt || take_dbid || take_comp);

  assign wdata_valid   = rsp_fire && take_dbid;
  assign wdata_line    = rsp_lookup_line;
  assign wdata_dbid    = rsp.dbid;
  assign wdata_partial = rsp_write.partial;
  assign wdata_qos     = rsp_write.qos;

  // ===========================================================================
  // Completion
  // ===========================================================================
  // The write completes at the later of its Comp and its last data flit
  // leaving, so the tracker never frees a line that is still being read.
  logic comp_now;
  logic comp_after_data;

  assign sent_write      = write_state[wdata_sent_line];
  assign comp_now        = rsp_fire && take_comp && rsp_write.data_sent;
  assign comp_after_data = wdata_sent_valid && sent_write.pending && sent_write.comp_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      receipt_valid <= 1'b0;
      wr_comp_valid <= 1'b0;
      err_valid     <= 1'b0;
    end else begin
      receipt_valid <= rsp_fire && take_receipt;
      wr_comp_valid <= comp_now || comp_after_data;
      err_valid     <= rsp_unknown;
    end
  end

  always_ff @(posedge clk) begin
    receipt_idx    <= rsp_idx;
    err_src_id     <= rsp.src_id;
    err_idx        <= rsp_idx;
    err_line_known <= rsp_lookup_hit;
    if (comp_after_data) begin
      wr_comp_idx      <= sent_write.idx;
      wr_comp_resp_err <= sent_write.comp_err;
    end else begin
      wr_comp_idx      <= rsp_write.idx;
      wr_comp_resp_err <= resp_err_e'(rsp.resp_err);
    end
  end

  // ===========================================================================
  // Receipt tracking
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < SLOTS; entry++) begin
        receipt_pending[entry] <= 1'b0;
      end
    end else begin
      if (rsp_fire && take_receipt) begin
        receipt_pending[rsp_idx] <= 1'b0;
      end
      if (receipt_expect_valid) begin
        receipt_pending[receipt_expect_idx] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Write progress update
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int line = 0; line < DATA_LINES; line++) begin
        write_state[line] <= '0;
      end
    end else begin
      if (rsp_fire && take_dbid) begin
        write_state[rsp_lookup_line].dbid_seen <= 1'b1;
      end
      if (rsp_fire && take_comp) begin
        write_state[rsp_lookup_line].comp_seen <= 1'b1;
        write_state[rsp_lookup_line].comp_err  <= resp_err_e'(rsp.resp_err);
        if (rsp_write.data_sent) begin
          write_state[rsp_lookup_line].pending <= 1'b0;
        end
      end

      if (wdata_sent_valid) begin
        write_state[wdata_sent_line].data_sent <= 1'b1;
        if (sent_write.comp_seen) begin
          write_state[wdata_sent_line].pending <= 1'b0;
        end
      end

      if (clear_valid) begin
        write_state[clear_line].pending <= 1'b0;
      end

      if (write_valid) begin
        write_state[write_lookup_line] <= '{
            pending: 1'b1,
            partial: write_partial,
            qos: write_qos,
            idx: write_idx,
            dbid_seen: 1'b0,
            comp_seen: 1'b0,
            data_sent: 1'b0,
            comp_err: RESP_ERR_OK
        };
      end
    end
  end

endmodule
