// =============================================================================
// bh_mem_chk.sv : data path assertions, bound to bh_datapath
// =============================================================================

module bh_mem_chk
  import bh_pkg::*;
#(
    parameter  int ENTRIES    = 120,
    parameter  int IDX_W      = 7,
    parameter  int DATA_LINES = 32,
    parameter  int RESERVED   = 2,
    localparam int LINE_W     = $clog2(DATA_LINES)
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    input logic                  la_valid,
    input logic                  la_ready,
    input logic [     IDX_W-1:0] la_idx,
    input logic                  la_reserved,
    input logic                  la_pair,
    input logic                  la_second_valid,
    input logic                  la_second_ready,
    input logic [     IDX_W-1:0] la_second_idx,
    input logic                  lf_valid,
    input logic [     IDX_W-1:0] lf_idx,
    input logic                  lf_second_valid,
    input logic [     IDX_W-1:0] lf_second_idx,
    input logic                  clear_valid,
    input logic [    LINE_W-1:0] clear_line,
    input logic                  clear_operand_valid,
    input logic [    LINE_W-1:0] clear_operand_line,
    input logic [DATA_LINES-1:0] free_lines,

    // Buffer ports
    input logic            ram_wr_en,
    input logic [LINE_W:0] ram_wr_addr,
    input logic            ram_rd_en,
    input logic [LINE_W:0] ram_rd_addr,
    input logic [     2:0] read_grant,

    // Streams
    input logic                  txdat_valid,
    input logic                  txdat_ready,
    input dat_flit_t             txdat_flit,
    input logic                  mem_txdat_valid,
    input logic                  mem_txdat_ready,
    input dat_flit_t             mem_txdat_flit,
    input logic                  mem_txreq_valid,
    input logic                  mem_txreq_ready,
    input req_flit_t             mem_txreq_flit,
    input logic                  rxdat_valid,
    input logic                  mem_rxdat_ready,
    input logic                  wdata_ready,
    input logic                  req_valid,
    input logic                  req_ready,
    input mem_kind_e             req_kind,
    input logic      [IDX_W-1:0] req_idx,
    input logic                  cd_valid,
    input logic      [IDX_W-1:0] cd_idx,
    input logic                  cd_ready,

    // Event pulses
    input logic rd_done_valid,
    input logic receipt_valid,
    input logic wr_comp_valid,
    input logic cd_done_valid,
    input logic wd_valid,
    input logic full_valid,
    input logic err_valid,

    // Error events of the cycle
    input logic      [ERR_EVENTS_W-1:0] err_count,
    input logic      [   ERR_TYPES-1:0] err_type_mask,
    input err_type_e                    err_type
);

  // ===========================================================================
  // Ownership shadow
  // ===========================================================================
  logic                  owned           [ENTRIES];
  logic [DATA_LINES-1:0] free_lines_prev;

  always_ff @(posedge clk) begin
    free_lines_prev <= free_lines;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        owned[entry] <= 1'b0;
      end
    end else begin
      if (lf_valid) begin
        owned[lf_idx] <= 1'b0;
      end
      if (lf_second_valid) begin
        owned[lf_second_idx] <= 1'b0;
      end
      if (la_valid && la_ready) begin
        owned[la_idx] <= 1'b1;
      end
      if (la_second_valid && la_second_ready) begin
        owned[la_second_idx] <= 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Allocation
  // ===========================================================================
  a_alloc_free_line :
  assert property (clear_valid |-> free_lines[clear_line])
  else $error("line %0d allocated while in use", clear_line);

  a_alloc_in_range :
  assert property (la_valid |-> la_idx < IDX_W'(ENTRIES))
  else $error("allocation for entry %0d out of range", la_idx);

  a_alloc_new_owner :
  assert property (la_valid && la_ready |-> !owned[la_idx])
  else $error("entry %0d allocated a second line", la_idx);

  a_second_free_line :
  assert property (clear_operand_valid |-> free_lines[clear_operand_line]
                   && !(clear_valid && clear_line == clear_operand_line))
  else $error("second line %0d allocated while in use", clear_operand_line);

  a_second_in_range :
  assert property (la_second_valid |-> la_second_idx < IDX_W'(ENTRIES))
  else $error("second allocation for entry %0d out of range", la_second_idx);

  a_second_new_owner :
  assert property (la_second_valid && la_second_ready |-> !owned[la_second_idx]
                   && !(la_valid && la_ready && la_idx == la_second_idx))
  else $error("entry %0d allocated a second line", la_second_idx);

  a_second_not_beside_pair :
  assert property (la_second_valid |-> !(la_valid && la_pair))
  else $error("second allocation offered beside a pair");

  a_second_reserve_kept :
  assert property (la_second_valid && la_second_ready |-> $countones(free_lines) > RESERVED + 1)
  else $error("second allocation took a reserved line");

  a_free_owner :
  assert property (lf_valid |-> owned[lf_idx])
  else $error("entry %0d freed a line it does not own", lf_idx);

  a_second_free_owner :
  assert property (lf_second_valid |-> owned[lf_second_idx]
                   && !(lf_valid && lf_idx == lf_second_idx))
  else $error("entry %0d freed a line it does not own", lf_second_idx);

  a_reserve_kept :
  assert property (la_valid && la_ready && !la_reserved |-> $countones(free_lines) > RESERVED)
  else $error("ordinary allocation took a reserved line");

  // A home read may go out in the cycle that allocates its line, because its
  // data comes back later. A write must name a line that holds its data.
  a_line_for_home_read :
  assert property (req_valid && req_ready && req_kind == MEM_READ_HOME |-> owned[req_idx]
                   || (la_valid && la_ready && la_idx == req_idx)
                   || (la_second_valid && la_second_ready && la_second_idx == req_idx))
  else $error("home read of entry %0d with no data line", req_idx);

  a_line_for_write :
  assert property (req_valid && req_ready && req_kind inside {MEM_WRITE_FULL, MEM_WRITE_PTL}
                   |-> owned[req_idx])
  else $error("memory write of entry %0d with no data line", req_idx);

  a_line_for_comp_data :
  assert property (cd_valid |-> owned[cd_idx])
  else $error("CompData of entry %0d with no data line", cd_idx);

  // ===========================================================================
  // Buffer ports
  // ===========================================================================
  a_write_owned_line :
  assert property (ram_wr_en |-> !free_lines_prev[ram_wr_addr[LINE_W:1]])
  else $error("write into free line %0d", ram_wr_addr[LINE_W:1]);

  a_one_read :
  assert property ($onehot0(read_grant) && (ram_rd_en == (read_grant != '0)))
  else $error("more than one buffer read in a cycle");

  a_read_after_write :
  assert property (ram_rd_en && ram_wr_en |-> ram_rd_addr != ram_wr_addr)
  else $error("buffer read of a half still being written");

  // ===========================================================================
  // Streams
  // ===========================================================================
  a_txdat_stable :
  assert property (rst_n && txdat_valid && !txdat_ready |=> txdat_valid && $stable(txdat_flit))
  else $error("TXDAT flit changed under backpressure");

  a_mem_txdat_stable :
  assert property (rst_n && mem_txdat_valid && !mem_txdat_ready |=> mem_txdat_valid && $stable(
      mem_txdat_flit
  ))
  else $error("memory TXDAT flit changed under backpressure");

  a_mem_txreq_stable :
  assert property (rst_n && mem_txreq_valid && !mem_txreq_ready |=> mem_txreq_valid && $stable(
      mem_txreq_flit
  ))
  else $error("memory TXREQ flit changed under backpressure");

  a_mem_rxdat_yields :
  assert property (rxdat_valid |-> !mem_rxdat_ready)
  else $error("memory RXDAT taken beside requester data");

  a_wdata_room :
  assert property (wdata_ready)
  else $error("write data job queue full, memory RXRSP held");

  a_known_handshakes :
  assert property (!$isunknown(
      {
        txdat_valid,
        mem_txdat_valid,
        mem_txreq_valid,
        mem_rxdat_ready,
        req_ready,
        cd_ready,
        la_ready
      }
  ))
  else $error("unknown handshake signal");

  a_known_events :
  assert property (!$isunknown(
      {rd_done_valid, receipt_valid, wr_comp_valid, cd_done_valid, wd_valid, full_valid, err_valid}
  ))
  else $error("unknown event pulse");

  // The write port and the response port give one event each
  int                   err_kinds;
  logic [ERR_TYPES-1:0] err_lower;

  always_comb begin
    err_kinds = $countones(err_type_mask);
    err_lower = err_type_mask & ((ERR_TYPES'(1) << err_type) - ERR_TYPES'(1));
  end

  a_err_count :
  assert property (err_count == ERR_EVENTS_W'(err_valid) || (err_valid && err_count == 2))
  else $error("error count %0d with valid %b", $sampled(err_count), $sampled(err_valid));

  a_err_types :
  assert property (err_valid |-> err_type_mask[err_type] && err_lower == '0
                   && err_kinds <= int'(err_count))
  else $error("captured error type not the lowest of the type mask, or types past the count");

  a_err_quiet :
  assert property (!err_valid |-> err_type_mask == '0)
  else $error("error type mask without an event");

  a_known_txdat :
  assert property (txdat_valid |-> !$isunknown(txdat_flit))
  else $error("unknown bits in a TXDAT flit");

  a_known_mem_txdat :
  assert property (mem_txdat_valid |-> !$isunknown(mem_txdat_flit))
  else $error("unknown bits in a memory TXDAT flit");

  a_known_mem_txreq :
  assert property (mem_txreq_valid |-> !$isunknown(mem_txreq_flit))
  else $error("unknown bits in a memory TXREQ flit");

  // ===========================================================================
  // Cover
  // ===========================================================================
  c_both_reads :
  cover property (read_grant == 3'b001 ##1 read_grant == 3'b010);
  c_txdat_stall :
  cover property (txdat_valid && !txdat_ready);
  c_mem_txdat_stall :
  cover property (mem_txdat_valid && !mem_txdat_ready);
  c_mem_rxdat_held :
  cover property (rxdat_valid && !mem_rxdat_ready);
  c_two_errors :
  cover property (err_valid && err_count == 2);
  c_second_alloc :
  cover property (la_second_valid && la_second_ready && la_valid && la_ready);
  c_reserved_alloc :
  cover property (la_valid && la_ready && la_reserved && $countones(free_lines) <= RESERVED);

endmodule

bind bh_datapath bh_mem_chk #(
    .ENTRIES   (ENTRIES),
    .IDX_W     (IDX_W),
    .DATA_LINES(DATA_LINES),
    .RESERVED  (RESERVED)
) u_mem_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .la_valid       (dat.la_valid),
    .la_ready       (dat.la_ready),
    .la_idx         (dat.la_idx),
    .la_reserved    (dat.la_reserved),
    .la_pair        (dat.la_pair),
    .la_second_valid(dat.la_second_valid),
    .la_second_ready(dat.la_second_ready),
    .la_second_idx  (dat.la_second_idx),
    .lf_valid       (dat.lf_valid),
    .lf_idx         (dat.lf_idx),
    .lf_second_valid(dat.lf_second_valid),
    .lf_second_idx  (dat.lf_second_idx),
    .clear_valid    (clear_valid),
    .clear_line     (clear_line),
    .clear_operand_valid(clear_operand_valid),
    .clear_operand_line (clear_operand_line),
    .free_lines     (u_alloc.free_map),
    .ram_wr_en      (ram_wr_en),
    .ram_wr_addr    (ram_wr_addr),
    .ram_rd_en      (ram_rd_en),
    .ram_rd_addr    (ram_rd_addr),
    .read_grant     ({u_read.alu_rd_grant, u_read.wdata_grant, u_read.cd_grant}),
    .txdat_valid    (txdat.valid),
    .txdat_ready    (txdat.ready),
    .txdat_flit     (txdat.flit),
    .mem_txdat_valid(mem_txdat.valid),
    .mem_txdat_ready(mem_txdat.ready),
    .mem_txdat_flit (mem_txdat.flit),
    .mem_txreq_valid(mem_txreq.valid),
    .mem_txreq_ready(mem_txreq.ready),
    .mem_txreq_flit (mem_txreq.flit),
    .rxdat_valid    (rxdat.valid),
    .mem_rxdat_ready(mem_rxdat.ready),
    .wdata_ready    (wdata_ready),
    .req_valid      (mem.req_valid),
    .req_ready      (mem.req_ready),
    .req_kind       (mem.req_kind),
    .req_idx        (mem.req_idx),
    .cd_valid       (dat.cd_valid),
    .cd_idx         (dat.cd_idx),
    .cd_ready       (dat.cd_ready),
    .rd_done_valid  (mem.rd_done_valid),
    .receipt_valid  (mem.receipt_valid),
    .wr_comp_valid  (mem.wr_comp_valid),
    .cd_done_valid  (dat.cd_done_valid),
    .wd_valid       (dat.wd_valid),
    .full_valid     (dat.full_valid),
    .err_valid      (err.valid),
    .err_count      (err.count),
    .err_type_mask  (err.type_mask),
    .err_type       (err.err_type)
);
