// =============================================================================
// bh_dbuf_write.sv : data buffer write port, byte valid and poison
// =============================================================================

module bh_dbuf_write
  import bh_pkg::*;
#(
    parameter  int IDX_W      = 7,
    parameter  int DATA_LINES = 32,
    localparam int LINE_W     = $clog2(DATA_LINES),
    localparam int RAM_ADDR_W = LINE_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Received data
    bh_dat_chan_if.mon rxdat,
    bh_dat_chan_if.dst mem_rxdat,

    // Line lookup of the requester flit and of the memory flit
    output logic [TXNID_W-1:0] lookup_txn_id,
    input  logic               lookup_hit,
    input  logic [ LINE_W-1:0] lookup_line,
    input  logic               lookup_operand_valid,
    input  logic [ LINE_W-1:0] lookup_operand_line,
    output logic [TXNID_W-1:0] mem_lookup_txn_id,
    input  logic               mem_lookup_hit,
    input  logic [ LINE_W-1:0] mem_lookup_line,

    // Allocation clears the line state
    input logic              clear_valid,
    input logic [LINE_W-1:0] clear_line,
    input logic              clear_operand_valid,
    input logic [LINE_W-1:0] clear_operand_line,

    // Atomic result halves
    input  logic                alu_wr_valid,
    output logic                alu_wr_ready,
    input  logic [  LINE_W-1:0] alu_wr_line,
    input  logic                alu_wr_half,
    input  logic [  DATA_W-1:0] alu_wr_data,
    input  logic [POISON_W-1:0] alu_wr_poison,

    // Status read for the read side
    input  logic [  LINE_W-1:0] status_line,
    input  logic                status_half,
    output logic [    BE_W-1:0] status_valid,
    output logic [POISON_W-1:0] status_poison,

    // RAM write
    output logic                  ram_wr_en,
    output logic [RAM_ADDR_W-1:0] ram_wr_addr,
    output logic [    DATA_W-1:0] ram_wr_data,
    output logic [      BE_W-1:0] ram_wr_byte_mask,

    // Completions
    output logic                     wd_valid,
    output logic        [ IDX_W-1:0] wd_idx,
    output dat_opcode_e              wd_opcode,
    output logic        [RESP_W-1:0] wd_resp,
    output resp_err_e                wd_resp_err,
    output logic                     rd_done_valid,
    output logic        [ IDX_W-1:0] rd_done_idx,
    output resp_err_e                rd_done_resp_err,
    output logic                     full_valid,
    output logic        [ IDX_W-1:0] full_idx,

    // Error event
    output logic                     err_valid,
    output err_type_e                err_type,
    output logic      [NODEID_W-1:0] err_src_id,
    output logic      [   IDX_W-1:0] err_idx,
    output logic                     err_line_known
);

  localparam int HALF_BYTES = BE_W;
  localparam int GRANULE_BYTES = 8;

  // ===========================================================================
  // Per-line state
  // ===========================================================================
  logic      [LINE_BYTES-1:0] byte_valid[DATA_LINES];
  logic      [  GRANULES-1:0] poison    [DATA_LINES];
  logic      [           1:0] wr_halves [DATA_LINES];
  resp_err_e                  wr_err    [DATA_LINES];
  logic      [           1:0] rd_halves [DATA_LINES];
  resp_err_e                  rd_err    [DATA_LINES];

  assign status_valid  = byte_valid[status_line][status_half*HALF_BYTES+:HALF_BYTES];
  assign status_poison = poison[status_line][status_half*POISON_W+:POISON_W];

  // ===========================================================================
  // Port select
  // ===========================================================================
  // The buffer uses only the routing, payload and error fields of a flit.
  /* verilator lint_off UNUSEDSIGNAL */
  dat_flit_t flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      from_req;
  logic      in_valid;

  // The requester port always sinks, so it takes the write port. Atomic
  // results come next and the memory port waits for both.
  logic      alu_take;

  assign mem_rxdat.ready = !rxdat.valid && !alu_wr_valid;
  assign alu_wr_ready    = !rxdat.valid;
  assign alu_take        = alu_wr_valid && alu_wr_ready;
  assign from_req        = rxdat.valid;
  assign in_valid        = rxdat.valid || (mem_rxdat.valid && mem_rxdat.ready);
  assign flit            = from_req ? rxdat.flit : mem_rxdat.flit;

  // Both ports are looked up and the port select picks the result, because
  // the requester valid arrives late and would otherwise lead the lookup.
  logic              flit_hit;
  logic [LINE_W-1:0] flit_line;

  assign lookup_txn_id     = rxdat.flit.txn_id;
  assign mem_lookup_txn_id = mem_rxdat.flit.txn_id;
  assign flit_hit          = from_req ? lookup_hit : mem_lookup_hit;
  assign flit_line         = from_req ? lookup_line : mem_lookup_line;

  // ===========================================================================
  // Classify
  // ===========================================================================
  logic is_req_write;
  logic is_snoop_data;
  logic is_mem_data;
  logic takes_flit;
  logic overwrite;
  logic hit;
  logic half;
  logic [LINE_W-1:0] target_line;

  always_comb begin
    is_req_write  = 1'b0;
    is_snoop_data = 1'b0;
    is_mem_data   = 1'b0;
    if (from_req) begin
      unique case (flit.opcode)
        DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK:
        is_req_write = 1'b1;
        DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL, DAT_SNP_RESP_DATA_FWDED: is_snoop_data = 1'b1;
        default: ;
      endcase
    end else begin
      is_mem_data = (flit.opcode == DAT_COMP_DATA);
    end
  end

  assign takes_flit  = in_valid && (is_req_write || is_snoop_data || is_mem_data);
  assign overwrite   = is_req_write;
  assign hit         = takes_flit && flit_hit;
  assign half        = flit.data_id[1];

  // Requester data of an atomic is its operand and has a line of its own
  assign target_line = (is_req_write && lookup_operand_valid) ? lookup_operand_line : flit_line;

  // ===========================================================================
  // DataCheck and poison
  // ===========================================================================
  logic [    BE_W-1:0] offered;
  logic [    BE_W-1:0] check_bad;
  logic [    BE_W-1:0] old_valid;
  logic [    BE_W-1:0] write_mask;
  logic [POISON_W-1:0] granule_bad;
  logic [    BE_W-1:0] line_mask   [DATA_LINES];
  logic [POISON_W-1:0] new_poison  [DATA_LINES];
  logic                check_error;
  logic                data_error;
  logic                skip_fill;

  // Memory CompData carries no meaningful BE, so all of it is offered.
  assign offered     = is_mem_data ? '1 : flit.be;
  assign check_bad   = (data_check_gen(flit.data) ^ flit.data_check) & offered;
  assign check_error = |check_bad;
  assign data_error  = (flit.resp_err == RESP_ERR_DERR);

  assign old_valid   = byte_valid[target_line][half*HALF_BYTES+:HALF_BYTES];
  // NDERR memory data fills nothing. Only snooped bytes then stay valid, and
  // a merge or a failed atomic writes just those with WriteNoSnpPtl.
  assign skip_fill   = is_mem_data && (flit.resp_err == RESP_ERR_NDERR);

  function automatic logic [BE_W-1:0] fill_mask(input logic [BE_W-1:0] valid,
                                                input logic [BE_W-1:0] bytes, input logic replace,
                                                input logic skip);
    return replace ? bytes : (bytes & ~valid & {BE_W{!skip}});
  endfunction

  assign write_mask = fill_mask(old_valid, offered, overwrite, skip_fill);

  always_comb begin
    for (int granule = 0; granule < POISON_W; granule++) begin
      granule_bad[granule] = flit.poison[granule] || data_error
          || (|check_bad[granule*GRANULE_BYTES+:GRANULE_BYTES]);
    end
  end

  // Every line computes its new poison from its own registers, and the line
  // lookup only selects the line that takes it. This keeps the lookup out of
  // the mask and poison logic, a full-size timing path. A granule written
  // whole by the requester takes the new poison alone, any other write can
  // only add poison.
  always_comb begin
    for (int line = 0; line < DATA_LINES; line++) begin
      line_mask[line] =
          fill_mask(byte_valid[line][half*HALF_BYTES+:HALF_BYTES], offered, overwrite, skip_fill);
      for (int granule = 0; granule < POISON_W; granule++) begin
        if (overwrite && (&line_mask[line][granule*GRANULE_BYTES+:GRANULE_BYTES])) begin
          new_poison[line][granule] = granule_bad[granule];
        end else begin
          new_poison[line][granule] = poison[line][half*POISON_W+granule]
              || ((|line_mask[line][granule*GRANULE_BYTES+:GRANULE_BYTES]) && granule_bad[granule]);
        end
      end
    end
  end

  // ===========================================================================
  // Half tracking
  // ===========================================================================
  logic      wr_last;
  logic      rd_last;
  resp_err_e wr_err_merged;
  resp_err_e rd_err_merged;

  function automatic resp_err_e worse(input resp_err_e a, input resp_err_e b);
    return (a > b) ? a : b;
  endfunction

  assign wr_last       = hit && is_req_write && wr_halves[target_line][!half];
  assign rd_last       = hit && is_mem_data && rd_halves[target_line][!half];
  assign wr_err_merged = worse(wr_err[target_line], resp_err_e'(flit.resp_err));
  assign rd_err_merged = worse(rd_err[target_line], resp_err_e'(flit.resp_err));

  // ===========================================================================
  // Line state update
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int line = 0; line < DATA_LINES; line++) begin
        byte_valid[line] <= '0;
        poison[line]     <= '0;
        wr_halves[line]  <= '0;
        rd_halves[line]  <= '0;
        wr_err[line]     <= RESP_ERR_OK;
        rd_err[line]     <= RESP_ERR_OK;
      end
    end else begin
      if (hit) begin
        byte_valid[target_line][half*HALF_BYTES+:HALF_BYTES] <= old_valid | write_mask;
        for (int line = 0; line < DATA_LINES; line++) begin
          if (target_line == LINE_W'(line)) begin
            poison[line][half*POISON_W+:POISON_W] <= new_poison[line];
          end
        end

        if (is_req_write) begin
          if (wr_last) begin
            wr_halves[target_line] <= '0;
            wr_err[target_line]    <= RESP_ERR_OK;
          end else begin
            wr_halves[target_line][half] <= 1'b1;
            wr_err[target_line]          <= wr_err_merged;
          end
        end

        if (is_mem_data) begin
          if (rd_last) begin
            rd_halves[target_line] <= '0;
            rd_err[target_line]    <= RESP_ERR_OK;
          end else begin
            rd_halves[target_line][half] <= 1'b1;
            rd_err[target_line]          <= rd_err_merged;
          end
        end
      end else if (alu_take) begin
        byte_valid[alu_wr_line][alu_wr_half*HALF_BYTES+:HALF_BYTES] <= '1;
        poison[alu_wr_line][alu_wr_half*POISON_W+:POISON_W]         <= alu_wr_poison;
      end

      // Allocation cannot meet a write to the same line, because a free
      // line has no entry that a flit could name.
      if (clear_valid) begin
        byte_valid[clear_line] <= '0;
        poison[clear_line]     <= '0;
        wr_halves[clear_line]  <= '0;
        rd_halves[clear_line]  <= '0;
        wr_err[clear_line]     <= RESP_ERR_OK;
        rd_err[clear_line]     <= RESP_ERR_OK;
      end
      if (clear_operand_valid) begin
        byte_valid[clear_operand_line] <= '0;
        poison[clear_operand_line]     <= '0;
        wr_halves[clear_operand_line]  <= '0;
        rd_halves[clear_operand_line]  <= '0;
        wr_err[clear_operand_line]     <= RESP_ERR_OK;
        rd_err[clear_operand_line]     <= RESP_ERR_OK;
      end
    end
  end

  // ===========================================================================
  // RAM write and completion register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_wr_en     <= 1'b0;
      wd_valid      <= 1'b0;
      rd_done_valid <= 1'b0;
      err_valid     <= 1'b0;
    end else begin
      ram_wr_en     <= (hit && (write_mask != '0)) || alu_take;
      wd_valid      <= wr_last;
      rd_done_valid <= rd_last;
      // An unknown snoop data flit is logged by the snoop engine alone
      err_valid     <= (takes_flit && !flit_hit && !is_snoop_data) || (hit && check_error);
    end
  end

  always_ff @(posedge clk) begin
    ram_wr_addr      <= alu_take ? {alu_wr_line, alu_wr_half} : {target_line, half};
    ram_wr_data      <= alu_take ? alu_wr_data : flit.data;
    ram_wr_byte_mask <= alu_take ? '1 : write_mask;
    wd_idx           <= flit.txn_id[IDX_W-1:0];
    wd_opcode        <= dat_opcode_e'(flit.opcode);
    wd_resp          <= flit.resp;
    wd_resp_err      <= wr_err_merged;
    rd_done_idx      <= flit.txn_id[IDX_W-1:0];
    rd_done_resp_err <= rd_err_merged;
    err_src_id       <= flit.src_id;
    err_idx          <= flit.txn_id[IDX_W-1:0];
    err_line_known   <= flit_hit;
    if (!flit_hit) begin
      err_type <= ERR_UNKNOWN_DBID;
    end else if (from_req) begin
      err_type <= ERR_REQ_DATA_CHECK;
    end else begin
      err_type <= ERR_MEM_DATA_CHECK;
    end
  end

  // ===========================================================================
  // Line full report
  // ===========================================================================
  // The line is read back a cycle after the flit, from the updated valid
  // bits, to keep the reduction off the write port path.
  logic                  hit_q;
  logic [    LINE_W-1:0] hit_line_q;
  logic [     IDX_W-1:0] hit_idx_q;
  logic [DATA_LINES-1:0] line_full;

  always_comb begin
    for (int line = 0; line < DATA_LINES; line++) begin
      line_full[line] = &byte_valid[line];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_q      <= 1'b0;
      full_valid <= 1'b0;
    end else begin
      hit_q      <= hit;
      full_valid <= hit_q && line_full[hit_line_q];
    end
  end

  always_ff @(posedge clk) begin
    hit_line_q <= target_line;
    hit_idx_q  <= flit.txn_id[IDX_W-1:0];
    full_idx   <= hit_idx_q;
  end

endmodule
