// =============================================================================
// bh_datapath.sv : memory path and data buffer
// =============================================================================

module bh_datapath
  import bh_pkg::*;
#(
    parameter int ENTRIES    = 120,
    parameter int IDX_W      = 7,
    parameter int DATA_LINES = 32
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic              [NODEID_W-1:0] node_id,
    input logic              [NODEID_W-1:0] snf_node_id,
          bh_mem_if.memory                  mem,
          bh_dat_if.datapath                dat,
          bh_dat_chan_if.mon                rxdat,
          bh_dat_chan_if.src                txdat,
          bh_req_chan_if.src                mem_txreq,
          bh_dat_chan_if.src                mem_txdat,
          bh_rsp_chan_if.dst                mem_rxrsp,
          bh_dat_chan_if.dst                mem_rxdat,
          bh_err_if.src                     err
);

  localparam int LINE_W = $clog2(DATA_LINES);
  localparam int RAM_DEPTH = DATA_LINES * 2;
  localparam int RAM_ADDR_W = LINE_W + 1;
  localparam int RAM_WIDTH = 64;
  localparam int RAM_BANKS = DATA_W / RAM_WIDTH;
  localparam int RESERVED = 2;
  localparam int LOOKUPS = 6;
  localparam int REQ_DEPTH = 4;

  localparam int LK_WRITE = 0;
  localparam int LK_RSP = 1;
  localparam int LK_MEM_REQ = 2;
  localparam int LK_CD = 3;
  localparam int LK_ATOMIC = 4;
  localparam int LK_MEM_DATA = 5;

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  if ((1 << IDX_W) < ENTRIES) begin : g_idx_too_narrow
    $error("IDX_W of %0d cannot name %0d entries", IDX_W, ENTRIES);
  end

  if (DATA_LINES <= RESERVED) begin : g_too_few_lines
    $error("DATA_LINES of %0d leaves no line outside the reserve", DATA_LINES);
  end

  // ===========================================================================
  // Line allocation
  // ===========================================================================
  logic [TXNID_W-1:0] lookup_txn_id       [LOOKUPS];
  logic               lookup_hit          [LOOKUPS];
  logic [ LINE_W-1:0] lookup_line         [LOOKUPS];
  logic               lookup_operand_valid[LOOKUPS];
  logic [ LINE_W-1:0] lookup_operand_line [LOOKUPS];
  logic               clear_valid;
  logic [ LINE_W-1:0] clear_line;
  logic               clear_operand_valid;
  logic [ LINE_W-1:0] clear_operand_line;

  bh_dbuf_alloc #(
      .IDX_W     (IDX_W),
      .DATA_LINES(DATA_LINES),
      .RESERVED  (RESERVED),
      .LOOKUPS   (LOOKUPS)
  ) u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .la_valid            (dat.la_valid),
      .la_ready            (dat.la_ready),
      .la_idx              (dat.la_idx),
      .la_reserved         (dat.la_reserved),
      .la_pair             (dat.la_pair),
      .la_second_valid     (dat.la_second_valid),
      .la_second_ready     (dat.la_second_ready),
      .la_second_idx       (dat.la_second_idx),
      .lines_spare         (dat.lines_spare),
      .lf_valid            (dat.lf_valid),
      .lf_idx              (dat.lf_idx),
      .lf_second_valid     (dat.lf_second_valid),
      .lf_second_idx       (dat.lf_second_idx),
      .clear_valid         (clear_valid),
      .clear_line          (clear_line),
      .clear_operand_valid (clear_operand_valid),
      .clear_operand_line  (clear_operand_line),
      .lookup_txn_id       (lookup_txn_id),
      .lookup_hit          (lookup_hit),
      .lookup_line         (lookup_line),
      .lookup_operand_valid(lookup_operand_valid),
      .lookup_operand_line (lookup_operand_line)
  );

  // ===========================================================================
  // Atomic operations
  // ===========================================================================
  logic                alu_rd_valid;
  logic                alu_rd_grant;
  logic [  LINE_W-1:0] alu_rd_line;
  logic                alu_rd_half;
  logic                alu_rd_return;
  logic [  DATA_W-1:0] alu_rd_data;
  logic [POISON_W-1:0] alu_rd_poison;
  logic                alu_wr_valid;
  logic                alu_wr_ready;
  logic [  LINE_W-1:0] alu_wr_line;
  logic                alu_wr_half;
  logic [  DATA_W-1:0] alu_wr_data;
  logic [POISON_W-1:0] alu_wr_poison;

  bh_dbuf_atomic #(
      .IDX_W     (IDX_W),
      .DATA_LINES(DATA_LINES)
  ) u_atomic (
      .clk                (clk),
      .rst_n              (rst_n),
      .at_valid           (dat.at_valid),
      .at_ready           (dat.at_ready),
      .at_idx             (dat.at_idx),
      .at_opcode          (dat.at_opcode),
      .at_size            (dat.at_size),
      .at_offset          (dat.at_offset),
      .at_endian          (dat.at_endian),
      .at_done_valid      (dat.at_done_valid),
      .at_done_idx        (dat.at_done_idx),
      .lookup_txn_id      (lookup_txn_id[LK_ATOMIC]),
      .lookup_line        (lookup_line[LK_ATOMIC]),
      .lookup_operand_line(lookup_operand_line[LK_ATOMIC]),
      .alu_rd_valid       (alu_rd_valid),
      .alu_rd_grant       (alu_rd_grant),
      .alu_rd_line        (alu_rd_line),
      .alu_rd_half        (alu_rd_half),
      .alu_rd_return      (alu_rd_return),
      .alu_rd_data        (alu_rd_data),
      .alu_rd_poison      (alu_rd_poison),
      .alu_wr_valid       (alu_wr_valid),
      .alu_wr_ready       (alu_wr_ready),
      .alu_wr_line        (alu_wr_line),
      .alu_wr_half        (alu_wr_half),
      .alu_wr_data        (alu_wr_data),
      .alu_wr_poison      (alu_wr_poison)
  );

  // ===========================================================================
  // Buffer write side
  // ===========================================================================
  logic        [    LINE_W-1:0] status_line;
  logic                         status_half;
  logic        [      BE_W-1:0] status_valid;
  logic        [  POISON_W-1:0] status_poison;
  logic                         ram_wr_en;
  logic        [RAM_ADDR_W-1:0] ram_wr_addr;
  logic        [    DATA_W-1:0] ram_wr_data;
  logic        [      BE_W-1:0] ram_wr_byte_mask;
  logic                         write_err_valid;
  err_type_e                    write_err_type;
  logic        [  NODEID_W-1:0] write_err_src_id;
  logic        [     IDX_W-1:0] write_err_idx;
  logic                         write_err_line_known;

  // Write data events of the write port, held a cycle below
  logic                         write_wd_valid;
  logic        [     IDX_W-1:0] write_wd_idx;
  dat_opcode_e                  write_wd_opcode;
  logic        [    RESP_W-1:0] write_wd_resp;
  resp_err_e                    write_wd_resp_err;

  bh_dbuf_write #(
      .IDX_W     (IDX_W),
      .DATA_LINES(DATA_LINES)
  ) u_write (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rxdat               (rxdat),
      .mem_rxdat           (mem_rxdat),
      .lookup_txn_id       (lookup_txn_id[LK_WRITE]),
      .lookup_hit          (lookup_hit[LK_WRITE]),
      .lookup_line         (lookup_line[LK_WRITE]),
      .lookup_operand_valid(lookup_operand_valid[LK_WRITE]),
      .lookup_operand_line (lookup_operand_line[LK_WRITE]),
      .mem_lookup_txn_id   (lookup_txn_id[LK_MEM_DATA]),
      .mem_lookup_hit      (lookup_hit[LK_MEM_DATA]),
      .mem_lookup_line     (lookup_line[LK_MEM_DATA]),
      .clear_valid         (clear_valid),
      .clear_line          (clear_line),
      .clear_operand_valid (clear_operand_valid),
      .clear_operand_line  (clear_operand_line),
      .alu_wr_valid        (alu_wr_valid),
      .alu_wr_ready        (alu_wr_ready),
      .alu_wr_line         (alu_wr_line),
      .alu_wr_half         (alu_wr_half),
      .alu_wr_data         (alu_wr_data),
      .alu_wr_poison       (alu_wr_poison),
      .status_line         (status_line),
      .status_half         (status_half),
      .status_valid        (status_valid),
      .status_poison       (status_poison),
      .ram_wr_en           (ram_wr_en),
      .ram_wr_addr         (ram_wr_addr),
      .ram_wr_data         (ram_wr_data),
      .ram_wr_byte_mask    (ram_wr_byte_mask),
      .wd_valid            (write_wd_valid),
      .wd_idx              (write_wd_idx),
      .wd_opcode           (write_wd_opcode),
      .wd_resp             (write_wd_resp),
      .wd_resp_err         (write_wd_resp_err),
      .rd_done_valid       (mem.rd_done_valid),
      .rd_done_idx         (mem.rd_done_idx),
      .rd_done_resp_err    (mem.rd_done_resp_err),
      .full_valid          (dat.full_valid),
      .full_idx            (dat.full_idx),
      .err_valid           (write_err_valid),
      .err_type            (write_err_type),
      .err_src_id          (write_err_src_id),
      .err_idx             (write_err_idx),
      .err_line_known      (write_err_line_known)
  );

  // The write data event is held a cycle so that the line full report of
  // its last flit reaches the tracker with it. The tracker then chooses the
  // memory opcode of a WriteUniquePtl before the write can issue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat.wd_valid <= 1'b0;
    end else begin
      dat.wd_valid <= write_wd_valid;
    end
  end

  always_ff @(posedge clk) begin
    dat.wd_idx      <= write_wd_idx;
    dat.wd_opcode   <= write_wd_opcode;
    dat.wd_resp     <= write_wd_resp;
    dat.wd_resp_err <= write_wd_resp_err;
  end

  // ===========================================================================
  // Buffer RAM
  // ===========================================================================
  logic                  ram_rd_en;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [    DATA_W-1:0] ram_rd_data;
  logic [    DATA_W-1:0] ram_wr_mask;

  always_comb begin
    for (int byte_idx = 0; byte_idx < BE_W; byte_idx++) begin
      ram_wr_mask[byte_idx*8+:8] = {8{ram_wr_byte_mask[byte_idx]}};
    end
  end

  for (genvar bank = 0; bank < RAM_BANKS; bank++) begin : g_bank
    bh_ram_1r1w #(
        .DEPTH      (RAM_DEPTH),
        .WIDTH      (RAM_WIDTH),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data[bank*RAM_WIDTH+:RAM_WIDTH]),
        .wr_mask(ram_wr_mask[bank*RAM_WIDTH+:RAM_WIDTH]),
        .rd_en  (ram_rd_en),
        .rd_addr(ram_rd_addr),
        .rd_data(ram_rd_data[bank*RAM_WIDTH+:RAM_WIDTH])
    );
  end

  // ===========================================================================
  // Buffer read side
  // ===========================================================================
  logic               wdata_valid;
  logic               wdata_ready;
  logic [ LINE_W-1:0] wdata_line;
  logic [TXNID_W-1:0] wdata_dbid;
  logic               wdata_partial;
  logic [  QOS_W-1:0] wdata_qos;
  logic               wdata_sent_valid;
  logic [ LINE_W-1:0] wdata_sent_line;

  // CompData of an atomic returns the old value kept in its operand line
  logic [ LINE_W-1:0] cd_line;

  assign lookup_txn_id[LK_CD] = TXNID_W'(dat.cd_idx);
  assign cd_line = lookup_operand_valid[LK_CD] ? lookup_operand_line[LK_CD] : lookup_line[LK_CD];

  bh_dbuf_read #(
      .IDX_W     (IDX_W),
      .DATA_LINES(DATA_LINES)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (node_id),
      .snf_node_id     (snf_node_id),
      .cd_valid        (dat.cd_valid),
      .cd_ready        (dat.cd_ready),
      .cd_idx          (dat.cd_idx),
      .cd_line         (cd_line),
      .cd_tgt_id       (dat.cd_tgt_id),
      .cd_txn_id       (dat.cd_txn_id),
      .cd_resp         (dat.cd_resp),
      .cd_resp_err     (dat.cd_resp_err),
      .cd_qos          (dat.cd_qos),
      .cd_done_valid   (dat.cd_done_valid),
      .cd_done_idx     (dat.cd_done_idx),
      .wdata_valid     (wdata_valid),
      .wdata_ready     (wdata_ready),
      .wdata_line      (wdata_line),
      .wdata_dbid      (wdata_dbid),
      .wdata_partial   (wdata_partial),
      .wdata_qos       (wdata_qos),
      .wdata_sent_valid(wdata_sent_valid),
      .wdata_sent_line (wdata_sent_line),
      .alu_rd_valid    (alu_rd_valid),
      .alu_rd_grant    (alu_rd_grant),
      .alu_rd_line     (alu_rd_line),
      .alu_rd_half     (alu_rd_half),
      .alu_rd_return   (alu_rd_return),
      .alu_rd_data     (alu_rd_data),
      .alu_rd_poison   (alu_rd_poison),
      .status_line     (status_line),
      .status_half     (status_half),
      .status_valid    (status_valid),
      .status_poison   (status_poison),
      .ram_rd_en       (ram_rd_en),
      .ram_rd_addr     (ram_rd_addr),
      .ram_rd_data     (ram_rd_data),
      .ram_wr_en       (ram_wr_en),
      .ram_wr_addr     (ram_wr_addr),
      .txdat           (txdat),
      .mem_txdat       (mem_txdat)
  );

  // ===========================================================================
  // Memory requests
  // ===========================================================================
  logic             write_valid;
  logic [IDX_W-1:0] write_idx;
  logic             write_partial;
  logic [QOS_W-1:0] write_qos;
  logic             receipt_expect_valid;
  logic [IDX_W-1:0] receipt_expect_idx;

  bh_mem_req_queue #(
      .IDX_W(IDX_W),
      .DEPTH(REQ_DEPTH)
  ) u_req_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_id             (node_id),
      .snf_node_id         (snf_node_id),
      .req_valid           (mem.req_valid),
      .req_ready           (mem.req_ready),
      .req_kind            (mem.req_kind),
      .req_idx             (mem.req_idx),
      .req_line            (mem.req_line),
      .req_qos             (mem.req_qos),
      .req_return_nid      (mem.req_return_nid),
      .req_return_txn_id   (mem.req_return_txn_id),
      .req_resp            (mem.req_resp),
      .req_resp_err        (mem.req_resp_err),
      .req_receipt         (mem.req_receipt),
      .write_valid         (write_valid),
      .write_idx           (write_idx),
      .write_partial       (write_partial),
      .write_qos           (write_qos),
      .receipt_expect_valid(receipt_expect_valid),
      .receipt_expect_idx  (receipt_expect_idx),
      .mem_txreq           (mem_txreq)
  );

  // ===========================================================================
  // Memory responses
  // ===========================================================================
  logic                rsp_err_valid;
  logic [NODEID_W-1:0] rsp_err_src_id;
  logic [   IDX_W-1:0] rsp_err_idx;
  logic                rsp_err_line_known;

  bh_mem_rsp #(
      .IDX_W     (IDX_W),
      .DATA_LINES(DATA_LINES)
  ) u_rsp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .mem_rxrsp           (mem_rxrsp),
      .write_valid         (write_valid),
      .write_idx           (write_idx),
      .write_partial       (write_partial),
      .write_qos           (write_qos),
      .receipt_expect_valid(receipt_expect_valid),
      .receipt_expect_idx  (receipt_expect_idx),
      .rsp_lookup_txn_id   (lookup_txn_id[LK_RSP]),
      .rsp_lookup_hit      (lookup_hit[LK_RSP]),
      .rsp_lookup_line     (lookup_line[LK_RSP]),
      .write_lookup_txn_id (lookup_txn_id[LK_MEM_REQ]),
      .write_lookup_line   (lookup_line[LK_MEM_REQ]),
      .clear_valid         (clear_valid),
      .clear_line          (clear_line),
      .wdata_valid         (wdata_valid),
      .wdata_ready         (wdata_ready),
      .wdata_line          (wdata_line),
      .wdata_dbid          (wdata_dbid),
      .wdata_partial       (wdata_partial),
      .wdata_qos           (wdata_qos),
      .wdata_sent_valid    (wdata_sent_valid),
      .wdata_sent_line     (wdata_sent_line),
      .receipt_valid       (mem.receipt_valid),
      .receipt_idx         (mem.receipt_idx),
      .wr_comp_valid       (mem.wr_comp_valid),
      .wr_comp_idx         (mem.wr_comp_idx),
      .wr_comp_resp_err    (mem.wr_comp_resp_err),
      .err_valid           (rsp_err_valid),
      .err_src_id          (rsp_err_src_id),
      .err_idx             (rsp_err_idx),
      .err_line_known      (rsp_err_line_known)
  );

  // ===========================================================================
  // Error events
  // ===========================================================================
  // The write port and the response port each raise at most one event per
  // cycle, and both are counted. A response event is always an unknown DBID,
  // the lowest type here, so it is the one captured when both come together.
  // Its line address is read from the tracker by entry index, and it is known
  // only when the entry holds a data line.
  logic                      first_from_rsp;
  logic                      first_line_known;
  logic      [ NODEID_W-1:0] first_src_id;
  err_type_e                 first_type;
  logic      [ERR_TYPES-1:0] write_type_bit;
  logic      [ERR_TYPES-1:0] rsp_type_bit;

  assign first_from_rsp = rsp_err_valid;
  assign first_line_known = first_from_rsp ? rsp_err_line_known : write_err_line_known;
  assign first_src_id = first_from_rsp ? rsp_err_src_id : write_err_src_id;
  assign first_type = first_from_rsp ? ERR_UNKNOWN_DBID : write_err_type;
  assign dat.ea_idx = first_from_rsp ? rsp_err_idx : write_err_idx;
  assign write_type_bit = err_type_bit(write_err_valid, write_err_type);
  assign rsp_type_bit = err_type_bit(rsp_err_valid, ERR_UNKNOWN_DBID);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid     <= 1'b0;
      err.count     <= '0;
      err.type_mask <= '0;
      err.err_type  <= ERR_NONE;
      err.addr      <= '0;
      err.src_id    <= '0;
    end else begin
      err.valid     <= write_err_valid || rsp_err_valid;
      err.count     <= ERR_EVENTS_W'(write_err_valid) + ERR_EVENTS_W'(rsp_err_valid);
      err.type_mask <= write_type_bit | rsp_type_bit;
      err.err_type  <= first_type;
      err.addr      <= first_line_known ? {dat.ea_line, LINE_OFFSET_W'(0)} : '0;
      err.src_id    <= first_src_id;
    end
  end

endmodule
