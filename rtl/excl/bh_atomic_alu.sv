// =============================================================================
// bh_atomic_alu.sv : near-memory atomic ALU
// =============================================================================

module bh_atomic_alu
  import bh_pkg::*;
#(
    parameter int TAG_W = $clog2(FULL_TRACKERS + FULL_BI_ENTRIES)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start_valid,
    input  logic [        TAG_W-1:0] start_tag,
    input  logic [ REQ_OPCODE_W-1:0] start_opcode,
    input  logic [       SIZE_W-1:0] start_size,
    input  logic [LINE_OFFSET_W-1:0] start_offset,
    input  logic                     start_endian,
    input  logic [    LINE_BITS-1:0] old_data,
    input  logic [     GRANULES-1:0] old_poison,
    input  logic [    LINE_BITS-1:0] operand_data,
    input  logic [     GRANULES-1:0] operand_poison,
    output logic                     result_valid,
    output logic [        TAG_W-1:0] result_tag,
    output logic [    LINE_BITS-1:0] result_data,
    output logic [     GRANULES-1:0] result_poison,
    output logic [   LINE_BYTES-1:0] result_mask,
    output logic [    LINE_BITS-1:0] return_data,
    output logic [     GRANULES-1:0] return_poison
);

  localparam int BYTE_BITS = 8;
  localparam int GRANULE_BYTES = LINE_BYTES / GRANULES;
  localparam int GRANULE_W = $clog2(GRANULES);
  localparam int GRANULE_BYTE_W = $clog2(GRANULE_BYTES);
  localparam int BLOCK_BYTES = 16;
  localparam int BLOCKS = LINE_BYTES / BLOCK_BYTES;
  localparam int BLOCK_W = $clog2(BLOCKS);
  localparam int BLOCK_BYTE_W = $clog2(BLOCK_BYTES);
  localparam int BLOCK_GRANULES = BLOCK_BYTES / GRANULE_BYTES;

  typedef logic [BYTE_BITS-1:0] byte_t;
  typedef byte_t [LINE_BYTES-1:0] line_t;
  typedef byte_t [BLOCKS-1:0][BLOCK_BYTES-1:0] line_blocks_t;
  typedef byte_t [GRANULES-1:0][GRANULE_BYTES-1:0] line_granules_t;
  typedef byte_t [BLOCK_BYTES-1:0] block_t;
  typedef byte_t [GRANULE_BYTES-1:0] granule_t;

  // Source of the written lanes
  typedef enum logic [2:0] {
    SELECT_ADD,
    SELECT_CLR,
    SELECT_EOR,
    SELECT_SET,
    SELECT_MAX,
    SELECT_MIN,
    SELECT_SWAP,
    SELECT_COMPARE
  } select_e;

  // ===========================================================================
  // Stage 1: lane extraction and compare match
  // ===========================================================================

  // Decode
  logic       is_compare;
  logic       is_swap;
  logic       is_signed;
  atomic_op_e operation;
  select_e    select;

  always_comb begin
    is_compare = start_opcode == REQ_ATOMIC_COMPARE;
    is_swap    = start_opcode == REQ_ATOMIC_SWAP;
    operation  = atomic_op_e'(start_opcode[ATOMIC_OP_W-1:0]);
    is_signed  = 1'b0;
    if (is_compare) begin
      select = SELECT_COMPARE;
    end else if (is_swap) begin
      select = SELECT_SWAP;
    end else begin
      unique case (operation)
        ATOMIC_ADD: select = SELECT_ADD;
        ATOMIC_CLR: select = SELECT_CLR;
        ATOMIC_EOR: select = SELECT_EOR;
        ATOMIC_SET: select = SELECT_SET;
        ATOMIC_SMAX, ATOMIC_UMAX: select = SELECT_MAX;
        default: select = SELECT_MIN;
      endcase
      is_signed = (operation == ATOMIC_SMAX) || (operation == ATOMIC_SMIN);
    end
  end

  // Window and lanes
  // Addr is aligned down to the window, so a misaligned request still writes
  // only inside its own window.
  logic [LINE_OFFSET_W-1:0] window_low;
  logic [LINE_OFFSET_W-1:0] lane_low;
  logic [LINE_OFFSET_W-1:0] half;
  logic [   LINE_BYTES-1:0] window_mask;
  logic [   LINE_BYTES-1:0] lane_mask;

  always_comb begin
    window_low = LINE_OFFSET_W'((7'd1 << start_size) - 7'd1);
    lane_low   = is_compare ? (window_low >> 1) : window_low;
    half       = window_low ^ lane_low;
    for (int i = 0; i < LINE_BYTES; i++) begin
      window_mask[i] = ((LINE_OFFSET_W'(i) ^ start_offset) & ~window_low) == '0;
      lane_mask[i]   = ((LINE_OFFSET_W'(i) ^ start_offset) & ~lane_low) == '0;
    end
  end

  // Operand granule
  // Big-endian values are byte-reversed inside the window, which for an
  // aligned window is an XOR of the byte index.
  line_granules_t                      old_granules;
  line_granules_t                      operand_granules;
  logic           [     GRANULE_W-1:0] granule_index;
  logic           [ GRANULE_BYTES-1:0] granule_lanes;
  logic           [GRANULE_BYTE_W-1:0] endian_swap;
  logic           [GRANULE_BYTE_W-1:0] sign_index;
  granule_t                            old_lanes;
  granule_t                            operand_lanes;
  logic           [ GRANULE_BYTES-1:0] sign_byte;

  always_comb begin
    old_granules     = old_data;
    operand_granules = operand_data;
    granule_index    = start_offset[LINE_OFFSET_W-1:GRANULE_BYTE_W];
    granule_lanes    = lane_mask[granule_index*GRANULE_BYTES+:GRANULE_BYTES];
    endian_swap      = start_endian ? window_low[GRANULE_BYTE_W-1:0] : '0;
    sign_index       = start_offset[GRANULE_BYTE_W-1:0] | window_low[GRANULE_BYTE_W-1:0];
    for (int j = 0; j < GRANULE_BYTES; j++) begin
      old_lanes[j] = granule_lanes[j] ? old_granules[granule_index][GRANULE_BYTE_W'(j)^endian_swap]
          : '0;
      operand_lanes[j] = granule_lanes[j]
          ? operand_granules[granule_index][GRANULE_BYTE_W'(j)^endian_swap] : '0;
      sign_byte[j] = is_signed && (sign_index == GRANULE_BYTE_W'(j));
    end
  end

  // Compare block
  // A compare value is at most 16 bytes, so its lanes sit in one aligned
  // block. The swap value comes from the other half of the window, which for
  // 16-byte halves is the neighbouring block.
  line_blocks_t                    old_blocks;
  line_blocks_t                    operand_blocks;
  logic         [     BLOCK_W-1:0] block_index;
  logic         [     BLOCK_W-1:0] swap_block_index;
  logic         [BLOCK_BYTE_W-1:0] swap_byte;
  logic         [ BLOCK_BYTES-1:0] block_lanes;
  logic         [ BLOCK_BYTES-1:0] byte_equal;
  logic                            compare_match;
  block_t                          swap_value;
  block_t                          compare_result;

  always_comb begin
    old_blocks       = old_data;
    operand_blocks   = operand_data;
    block_index      = start_offset[LINE_OFFSET_W-1:BLOCK_BYTE_W];
    swap_block_index = block_index ^ BLOCK_W'(half[LINE_OFFSET_W-1:BLOCK_BYTE_W]);
    swap_byte        = half[BLOCK_BYTE_W-1:0];
    block_lanes      = lane_mask[block_index*BLOCK_BYTES+:BLOCK_BYTES];
    for (int j = 0; j < BLOCK_BYTES; j++) begin
      byte_equal[j] = old_blocks[block_index][j] == operand_blocks[block_index][j];
      swap_value[j] = operand_blocks[swap_block_index][BLOCK_BYTE_W'(j)^swap_byte];
    end
    compare_match  = &(byte_equal | ~block_lanes);
    compare_result = compare_match ? swap_value : old_blocks[block_index];
  end

  // Poison
  // A result granule is poisoned when the data it was built on is. That is the
  // old value and the operand, the operand alone for AtomicSwap, and the old
  // compare value with the whole operand window for AtomicCompare. Old bytes
  // kept in a lane granule keep their poison, except under an 8-byte swap,
  // which replaces the whole granule.
  logic [GRANULES-1:0] window_granules;
  logic [GRANULES-1:0] lane_granules;
  logic                taint;
  logic                whole_granule_swap;
  logic [GRANULES-1:0] new_poison;
  logic [GRANULES-1:0] old_value_poison;

  always_comb begin
    for (int k = 0; k < GRANULES; k++) begin
      window_granules[k] = |window_mask[k*GRANULE_BYTES+:GRANULE_BYTES];
      lane_granules[k]   = |lane_mask[k*GRANULE_BYTES+:GRANULE_BYTES];
    end
    if (is_compare) begin
      taint = |(old_poison & lane_granules) || |(operand_poison & window_granules);
    end else if (is_swap) begin
      taint = |(operand_poison & lane_granules);
    end else begin
      taint = |((old_poison | operand_poison) & lane_granules);
    end
    whole_granule_swap = is_swap && (lane_low == LINE_OFFSET_W'(GRANULE_BYTES - 1));
    new_poison = (old_poison & ~(lane_granules & {GRANULES{whole_granule_swap}}))
        | (lane_granules & {GRANULES{taint}});
    old_value_poison = old_poison & lane_granules;
  end

  // Stage 1 registers
  logic                          s1_valid;
  logic     [         TAG_W-1:0] s1_tag;
  select_e                       s1_select;
  logic     [GRANULE_BYTE_W-1:0] s1_endian_swap;
  logic     [ GRANULE_BYTES-1:0] s1_sign_byte;
  granule_t                      s1_old_lanes;
  granule_t                      s1_operand_lanes;
  block_t                        s1_compare_result;
  line_t                         s1_old_line;
  logic     [    LINE_BYTES-1:0] s1_lane_mask;
  logic     [      GRANULES-1:0] s1_new_poison;
  logic     [      GRANULES-1:0] s1_old_value_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= start_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      s1_tag              <= start_tag;
      s1_select           <= select;
      s1_endian_swap      <= endian_swap;
      s1_sign_byte        <= sign_byte;
      s1_old_lanes        <= old_lanes;
      s1_operand_lanes    <= operand_lanes;
      s1_compare_result   <= compare_result;
      s1_old_line         <= old_data;
      s1_lane_mask        <= lane_mask;
      s1_new_poison       <= new_poison;
      s1_old_value_poison <= old_value_poison;
    end
  end

  // ===========================================================================
  // Stage 2: add and compare
  // ===========================================================================

  // Bytes outside the window are zero in both values, so a 64-bit add and
  // compare give the window result. Flipping the window's top bit turns the
  // unsigned compare into a signed one.
  logic [GRANULE_BYTES*BYTE_BITS-1:0] sign_flip;
  logic [GRANULE_BYTES*BYTE_BITS-1:0] old_key;
  logic [GRANULE_BYTES*BYTE_BITS-1:0] operand_key;

  always_comb begin
    for (int j = 0; j < GRANULE_BYTES; j++) begin
      sign_flip[j*BYTE_BITS+:BYTE_BITS] = {s1_sign_byte[j], {(BYTE_BITS - 1) {1'b0}}};
    end
    old_key     = s1_old_lanes ^ sign_flip;
    operand_key = s1_operand_lanes ^ sign_flip;
  end

  // Carry-select add
  // Synthesis builds a plain 64-bit add as one ripple chain, which misses
  // the clock at full size. Each 16-bit block is added with both carries in,
  // and the block carries then pick the sums.
  localparam int GRANULE_BITS = GRANULE_BYTES * BYTE_BITS;
  localparam int ADD_BLOCK = 16;
  localparam int ADD_BLOCKS = GRANULE_BITS / ADD_BLOCK;

  logic [GRANULE_BITS-1:0] add_old;
  logic [GRANULE_BITS-1:0] add_operand;
  // The carry out of the top block is dropped, as the add is modulo 2^64
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    ADD_BLOCKS:0] block_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GRANULE_BITS-1:0] sum;

  assign add_old        = s1_old_lanes;
  assign add_operand    = s1_operand_lanes;
  assign block_carry[0] = 1'b0;

  for (genvar k = 0; k < ADD_BLOCKS; k++) begin : g_add_block
    logic [ADD_BLOCK-1:0] block_old;
    logic [ADD_BLOCK-1:0] block_operand;
    logic [  ADD_BLOCK:0] sum_carry_0;
    logic [  ADD_BLOCK:0] sum_carry_1;

    assign block_old = add_old[k*ADD_BLOCK+:ADD_BLOCK];
    assign block_operand = add_operand[k*ADD_BLOCK+:ADD_BLOCK];
    assign sum_carry_0 = {1'b0, block_old} + {1'b0, block_operand};
    assign sum_carry_1 = {1'b0, block_old} + {1'b0, block_operand} + (ADD_BLOCK + 1)'(1);
    assign sum[k*ADD_BLOCK+:ADD_BLOCK] = block_carry[k] ? sum_carry_1[ADD_BLOCK-1:0]
        : sum_carry_0[ADD_BLOCK-1:0];
    assign block_carry[k+1] = block_carry[k] ? sum_carry_1[ADD_BLOCK] : sum_carry_0[ADD_BLOCK];
  end

  // Stage 2 registers
  // The operation select and the merge into the 512-bit line wait for stage
  // 3, because the 64-bit add and compare fill stage 2 at full size.
  logic                          s2_valid;
  logic     [         TAG_W-1:0] s2_tag;
  select_e                       s2_select;
  logic     [GRANULE_BYTE_W-1:0] s2_endian_swap;
  granule_t                      s2_old_lanes;
  granule_t                      s2_operand_lanes;
  granule_t                      s2_sum;
  logic                          s2_old_above;
  block_t                        s2_compare_result;
  line_t                         s2_old_line;
  logic     [    LINE_BYTES-1:0] s2_lane_mask;
  logic     [      GRANULES-1:0] s2_new_poison;
  logic     [      GRANULES-1:0] s2_old_value_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_tag              <= s1_tag;
      s2_select           <= s1_select;
      s2_endian_swap      <= s1_endian_swap;
      s2_old_lanes        <= s1_old_lanes;
      s2_operand_lanes    <= s1_operand_lanes;
      s2_sum              <= sum;
      s2_old_above        <= old_key > operand_key;
      s2_compare_result   <= s1_compare_result;
      s2_old_line         <= s1_old_line;
      s2_lane_mask        <= s1_lane_mask;
      s2_new_poison       <= s1_new_poison;
      s2_old_value_poison <= s1_old_value_poison;
    end
  end

  // ===========================================================================
  // Stage 3: operation select and line merge
  // ===========================================================================
  granule_t granule_result;
  granule_t granule_ordered;
  block_t   lane_source;
  line_t    new_line;
  line_t    old_value;

  always_comb begin
    unique case (s2_select)
      SELECT_ADD: granule_result = s2_sum;
      SELECT_CLR: granule_result = s2_old_lanes & ~s2_operand_lanes;
      SELECT_EOR: granule_result = s2_old_lanes ^ s2_operand_lanes;
      SELECT_SET: granule_result = s2_old_lanes | s2_operand_lanes;
      SELECT_MAX: granule_result = s2_old_above ? s2_old_lanes : s2_operand_lanes;
      SELECT_MIN: granule_result = s2_old_above ? s2_operand_lanes : s2_old_lanes;
      default: granule_result = s2_operand_lanes;
    endcase
    for (int j = 0; j < GRANULE_BYTES; j++) begin
      granule_ordered[j] = granule_result[GRANULE_BYTE_W'(j)^s2_endian_swap];
    end
    lane_source = (s2_select == SELECT_COMPARE) ? s2_compare_result
        : {BLOCK_GRANULES{granule_ordered}};
    for (int i = 0; i < LINE_BYTES; i++) begin
      new_line[i]  = s2_lane_mask[i] ? lane_source[i%BLOCK_BYTES] : s2_old_line[i];
      old_value[i] = s2_lane_mask[i] ? s2_old_line[i] : '0;
    end
  end

  // Result registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      result_tag    <= s2_tag;
      result_data   <= new_line;
      result_poison <= s2_new_poison;
      result_mask   <= s2_lane_mask;
      return_data   <= old_value;
      return_poison <= s2_old_value_poison;
    end
  end

endmodule
