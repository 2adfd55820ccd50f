// =============================================================================
// bh_dbuf_read.sv : data buffer read port and outbound DAT flits
// =============================================================================

module bh_dbuf_read
  import bh_pkg::*;
#(
    parameter  int IDX_W      = 7,
    parameter  int DATA_LINES = 32,
    localparam int LINE_W     = $clog2(DATA_LINES),
    localparam int RAM_ADDR_W = LINE_W + 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NODEID_W-1:0] node_id,
    input logic [NODEID_W-1:0] snf_node_id,

    // CompData jobs from the tracker
    input  logic                     cd_valid,
    output logic                     cd_ready,
    input  logic      [   IDX_W-1:0] cd_idx,
    input  logic      [  LINE_W-1:0] cd_line,
    input  logic      [NODEID_W-1:0] cd_tgt_id,
    input  logic      [ TXNID_W-1:0] cd_txn_id,
    input  logic      [  RESP_W-1:0] cd_resp,
    input  resp_err_e                cd_resp_err,
    input  logic      [   QOS_W-1:0] cd_qos,
    output logic                     cd_done_valid,
    output logic      [   IDX_W-1:0] cd_done_idx,

    // Memory write data jobs
    input  logic               wdata_valid,
    output logic               wdata_ready,
    input  logic [ LINE_W-1:0] wdata_line,
    input  logic [TXNID_W-1:0] wdata_dbid,
    input  logic               wdata_partial,
    input  logic [  QOS_W-1:0] wdata_qos,
    output logic               wdata_sent_valid,
    output logic [ LINE_W-1:0] wdata_sent_line,

    // Atomic operand and line reads
    input  logic                alu_rd_valid,
    output logic                alu_rd_grant,
    input  logic [  LINE_W-1:0] alu_rd_line,
    input  logic                alu_rd_half,
    output logic                alu_rd_return,
    output logic [  DATA_W-1:0] alu_rd_data,
    output logic [POISON_W-1:0] alu_rd_poison,

    // Line status from the write side
    output logic [  LINE_W-1:0] status_line,
    output logic                status_half,
    input  logic [    BE_W-1:0] status_valid,
    input  logic [POISON_W-1:0] status_poison,

    // RAM read
    output logic                  ram_rd_en,
    output logic [RAM_ADDR_W-1:0] ram_rd_addr,
    input  logic [    DATA_W-1:0] ram_rd_data,

    // RAM write of this cycle
    input logic                  ram_wr_en,
    input logic [RAM_ADDR_W-1:0] ram_wr_addr,

    // Outbound flits
    bh_dat_chan_if.src txdat,
    bh_dat_chan_if.src mem_txdat
);

  localparam int OUT_DEPTH = 2;
  localparam int CD_DEPTH = 2;
  // One write data job per data line, so a DBIDResp is always taken. With
  // the memory TX link down the write data waits, and the memory RSP channel
  // must still drain.
  localparam int WDATA_DEPTH = DATA_LINES;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  localparam int CLIENT_CD = 0;
  localparam int CLIENT_WDATA = 1;
  localparam int CLIENT_ALU = 2;
  localparam int CLIENT_W = 2;

  // ===========================================================================
  // Job queues
  // ===========================================================================
  typedef struct packed {
    logic [LINE_W-1:0]   line;
    logic [IDX_W-1:0]    idx;
    logic [NODEID_W-1:0] tgt_id;
    logic [TXNID_W-1:0]  txn_id;
    logic [RESP_W-1:0]   resp;
    resp_err_e           resp_err;
    logic [QOS_W-1:0]    qos;
  } cd_job_t;

  typedef struct packed {
    logic [LINE_W-1:0]  line;
    logic [TXNID_W-1:0] dbid;
    logic               partial;
    logic [QOS_W-1:0]   qos;
  } wdata_job_t;

  cd_job_t cd_push_job;
  cd_job_t cd_head;
  wdata_job_t wdata_push_job;
  wdata_job_t wdata_head;
  logic    cd_empty;
  logic    wdata_empty;
  logic [$clog2(CD_DEPTH+1)-1:0] cd_count;
  logic [$clog2(WDATA_DEPTH+1)-1:0] wdata_count;
  logic    cd_pop;
  logic    wdata_pop;

  assign cd_push_job = '{
          line: cd_line,
          idx: cd_idx,
          tgt_id: cd_tgt_id,
          txn_id: cd_txn_id,
          resp: cd_resp,
          resp_err: cd_resp_err,
          qos: cd_qos
      };

  assign wdata_push_job = '{
          line: wdata_line,
          dbid: wdata_dbid,
          partial: wdata_partial,
          qos: wdata_qos
      };

  assign cd_ready = (32'(cd_count) < CD_DEPTH);
  assign wdata_ready = (32'(wdata_count) < WDATA_DEPTH);

  bh_mem_fifo #(
      .WIDTH($bits(cd_job_t)),
      .DEPTH(CD_DEPTH)
  ) u_cd_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cd_valid && cd_ready),
      .push_data(cd_push_job),
      .pop      (cd_pop),
      .head     (cd_head),
      .empty    (cd_empty),
      .count    (cd_count)
  );

  bh_mem_fifo #(
      .WIDTH($bits(wdata_job_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_wdata_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wdata_valid && wdata_ready),
      .push_data(wdata_push_job),
      .pop      (wdata_pop),
      .head     (wdata_head),
      .empty    (wdata_empty),
      .count    (wdata_count)
  );

  // ===========================================================================
  // Output space
  // ===========================================================================
  // A read issued now lands in its output queue two edges later, so the
  // space check counts the read in flight and the pop of this cycle.
  logic [OUT_CNT_W-1:0] cd_out_count;
  logic [OUT_CNT_W-1:0] wdata_out_count;
  logic                 read_valid;
  logic [ CLIENT_W-1:0] read_client;
  logic                 cd_space;
  logic                 wdata_space;
  logic                 cd_out_pop;
  logic                 wdata_out_pop;

  assign cd_out_pop = txdat.valid && txdat.ready;
  assign wdata_out_pop = mem_txdat.valid && mem_txdat.ready;

  assign cd_space = (32'(cd_out_count) + 32'(read_valid && (read_client == CLIENT_W'(CLIENT_CD)))
      - 32'(cd_out_pop)) < OUT_DEPTH;
  assign wdata_space = (32'(wdata_out_count) + 32'(read_valid && (read_client == CLIENT_W'(CLIENT_WDATA)))
      - 32'(wdata_out_pop)) < OUT_DEPTH;

  // ===========================================================================
  // Read arbiter
  // ===========================================================================
  // Atomic reads come first. They are four reads per atomic and need no
  // output space. CompData and memory write data take turns.
  logic cd_request;
  logic wdata_request;
  logic alu_collides;
  logic cd_grant;
  logic wdata_grant;
  logic favour_wdata;
  logic cd_half;
  logic wdata_half;

  // A read of the half being written this cycle would return the old data,
  // so it waits one cycle. The tracker may then ask for data in the cycle
  // that reports its arrival.
  logic cd_collides;
  logic wdata_collides;

  assign cd_collides    = ram_wr_en && (ram_wr_addr == {cd_head.line, cd_half});
  assign wdata_collides = ram_wr_en && (ram_wr_addr == {wdata_head.line, wdata_half});
  assign alu_collides   = ram_wr_en && (ram_wr_addr == {alu_rd_line, alu_rd_half});
  assign alu_rd_grant   = alu_rd_valid && !alu_collides;
  assign cd_request     = !cd_empty && cd_space && !cd_collides && !alu_rd_grant;
  assign wdata_request  = !wdata_empty && wdata_space && !wdata_collides && !alu_rd_grant;
  assign cd_grant       = cd_request && (!wdata_request || !favour_wdata);
  assign wdata_grant    = wdata_request && (!cd_request || favour_wdata);

  assign cd_pop         = cd_grant && cd_half;
  assign wdata_pop      = wdata_grant && wdata_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      favour_wdata <= 1'b0;
      cd_half <= 1'b0;
      wdata_half <= 1'b0;
    end else begin
      if (cd_grant) begin
        favour_wdata <= 1'b1;
        cd_half <= !cd_half;
      end else if (wdata_grant) begin
        favour_wdata <= 1'b0;
      end
      if (wdata_grant) begin
        wdata_half <= !wdata_half;
      end
    end
  end

  // ===========================================================================
  // Read issue
  // ===========================================================================
  logic [LINE_W-1:0] issue_line;
  logic              issue_half;

  always_comb begin
    if (alu_rd_grant) begin
      issue_line = alu_rd_line;
      issue_half = alu_rd_half;
    end else if (cd_grant) begin
      issue_line = cd_head.line;
      issue_half = cd_half;
    end else begin
      issue_line = wdata_head.line;
      issue_half = wdata_half;
    end
  end

  assign status_line = issue_line;
  assign status_half = issue_half;
  assign ram_rd_en   = alu_rd_grant || cd_grant || wdata_grant;
  assign ram_rd_addr = {issue_line, issue_half};

  // Sideband held for the read data cycle. The job's line is not needed
  // once the read is issued.
  /* verilator lint_off UNUSEDSIGNAL */
  cd_job_t                   read_cd;
  /* verilator lint_on UNUSEDSIGNAL */
  wdata_job_t                read_wdata;
  logic                      read_half;
  logic       [    BE_W-1:0] read_byte_valid;
  logic       [POISON_W-1:0] read_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= ram_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_rd_en) begin
      if (alu_rd_grant) begin
        read_client <= CLIENT_W'(CLIENT_ALU);
      end else if (wdata_grant) begin
        read_client <= CLIENT_W'(CLIENT_WDATA);
      end else begin
        read_client <= CLIENT_W'(CLIENT_CD);
      end
      read_cd         <= cd_head;
      read_wdata      <= wdata_head;
      read_half       <= issue_half;
      read_byte_valid <= status_valid;
      read_poison     <= status_poison;
    end
  end

  // ===========================================================================
  // Flit build
  // ===========================================================================
  // Bytes never written read back as zero, so no stale data of an earlier
  // owner leaves the slice and the flit is free of unknowns.
  logic      [DATA_W-1:0] read_data;
  dat_flit_t              cd_flit;
  dat_flit_t              wdata_flit;

  always_comb begin
    for (int byte_idx = 0; byte_idx < BE_W; byte_idx++) begin
      read_data[byte_idx*8+:8] = read_byte_valid[byte_idx] ? ram_rd_data[byte_idx*8+:8] : 8'h00;
    end
  end

  assign alu_rd_return = read_valid && (read_client == CLIENT_W'(CLIENT_ALU));
  assign alu_rd_data   = read_data;
  assign alu_rd_poison = read_poison;

  always_comb begin
    cd_flit            = '0;
    cd_flit.qos        = read_cd.qos;
    cd_flit.tgt_id     = read_cd.tgt_id;
    cd_flit.src_id     = node_id;
    cd_flit.txn_id     = read_cd.txn_id;
    cd_flit.home_nid   = node_id;
    cd_flit.opcode     = DAT_COMP_DATA;
    cd_flit.resp_err   = read_cd.resp_err;
    cd_flit.resp       = read_cd.resp;
    cd_flit.dbid       = TXNID_W'(read_cd.idx);
    cd_flit.data_id    = read_half ? DATA_ID_HIGH : DATA_ID_LOW;
    cd_flit.be         = '1;
    cd_flit.data       = read_data;
    cd_flit.data_check = data_check_gen(read_data);
    cd_flit.poison     = read_poison;
  end

  always_comb begin
    wdata_flit            = '0;
    wdata_flit.qos        = read_wdata.qos;
    wdata_flit.tgt_id     = snf_node_id;
    wdata_flit.src_id     = node_id;
    wdata_flit.txn_id     = read_wdata.dbid;
    wdata_flit.opcode     = DAT_NON_COPY_BACK_WR_DATA;
    wdata_flit.resp_err   = RESP_ERR_OK;
    wdata_flit.resp       = RESP_I;
    wdata_flit.data_id    = read_half ? DATA_ID_HIGH : DATA_ID_LOW;
    wdata_flit.be         = read_wdata.partial ? read_byte_valid : '1;
    wdata_flit.data       = read_data;
    wdata_flit.data_check = data_check_gen(read_data);
    wdata_flit.poison     = read_poison;
  end

  // ===========================================================================
  // Output queues
  // ===========================================================================
  typedef struct packed {
    logic [LINE_W-1:0] line;
    dat_flit_t         flit;
  } wdata_out_t;

  wdata_out_t wdata_out_push;
  wdata_out_t wdata_out_head;
  logic    cd_out_empty;
  logic    wdata_out_empty;

  assign wdata_out_push = '{line: read_wdata.line, flit: wdata_flit};

  bh_mem_fifo #(
      .WIDTH($bits(dat_flit_t)),
      .DEPTH(OUT_DEPTH)
  ) u_cd_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_valid && (read_client == CLIENT_W'(CLIENT_CD))),
      .push_data(cd_flit),
      .pop      (cd_out_pop),
      .head     (txdat.flit),
      .empty    (cd_out_empty),
      .count    (cd_out_count)
  );

  bh_mem_fifo #(
      .WIDTH($bits(wdata_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_wdata_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_valid && (read_client == CLIENT_W'(CLIENT_WDATA))),
      .push_data(wdata_out_push),
      .pop      (wdata_out_pop),
      .head     (wdata_out_head),
      .empty    (wdata_out_empty),
      .count    (wdata_out_count)
  );

  assign txdat.valid     = !cd_out_empty;
  assign mem_txdat.valid = !wdata_out_empty;
  assign mem_txdat.flit  = wdata_out_head.flit;

  // ===========================================================================
  // Completions
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cd_done_valid <= 1'b0;
      wdata_sent_valid <= 1'b0;
    end else begin
      cd_done_valid <= cd_out_pop && (txdat.flit.data_id == DATA_ID_HIGH);
      wdata_sent_valid <= wdata_out_pop && (mem_txdat.flit.data_id == DATA_ID_HIGH);
    end
  end

  always_ff @(posedge clk) begin
    cd_done_idx <= txdat.flit.dbid[IDX_W-1:0];
    wdata_sent_line <= wdata_out_head.line;
  end

endmodule
