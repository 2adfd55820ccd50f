// =============================================================================
// bh_atomic_alu_chk.sv : atomic ALU assertions
// =============================================================================

module bh_atomic_alu_chk
  import bh_pkg::*;
#(
    parameter int LATENCY = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start_valid,
    input logic [REQ_OPCODE_W-1:0] start_opcode,
    input logic [      SIZE_W-1:0] start_size,
    input logic [   LINE_BITS-1:0] old_data,
    input logic [    GRANULES-1:0] old_poison,
    input logic                    result_valid,
    input logic [   LINE_BITS-1:0] result_data,
    input logic [    GRANULES-1:0] result_poison,
    input logic [  LINE_BYTES-1:0] result_mask,
    input logic [   LINE_BITS-1:0] return_data,
    input logic [    GRANULES-1:0] return_poison
);

  localparam int GRANULE_BYTES = LINE_BYTES / GRANULES;
  localparam int MAX_LANES = 16;

  logic                 start_compare;
  logic                 start_other;
  logic [LINE_BITS-1:0] lane_bits;
  logic [ GRANULES-1:0] lane_granules;
  int                   lane_count;

  always_comb begin
    start_compare = start_opcode == REQ_ATOMIC_COMPARE;
    start_other   = ((start_opcode & REQ_ATOMIC_CLASS_MASK) == REQ_ATOMIC_STORE)
        || ((start_opcode & REQ_ATOMIC_CLASS_MASK) == REQ_ATOMIC_LOAD)
        || (start_opcode == REQ_ATOMIC_SWAP);
    for (int i = 0; i < LINE_BYTES; i++) begin
      lane_bits[i*8+:8] = {8{result_mask[i]}};
    end
    for (int k = 0; k < GRANULES; k++) begin
      lane_granules[k] = |result_mask[k*GRANULE_BYTES+:GRANULE_BYTES];
    end
    lane_count = $countones(result_mask);
  end

  // The antecedents repeat rst_n because disable iff reads the current value,
  // which the testbench may already have released in the sampled cycle.
  // verilog_format: off
  // Start
  a_start_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && start_valid |-> start_compare || start_other);

  a_start_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && start_valid |-> (start_compare && start_size >= 3'd1 && start_size <= 3'd5)
                               || (start_other && start_size <= 3'd3));

  // Fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && start_valid |-> ##LATENCY result_valid);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && result_valid |-> $past(start_valid, LATENCY));

  // Result shape
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && result_valid |-> !$isunknown({result_mask, result_poison, return_poison}));

  a_lane_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && result_valid |-> $onehot(lane_count) && lane_count <= MAX_LANES);

  // Old line outside the lanes and old value inside them
  a_untouched_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && result_valid |-> ((result_data ^ $past(old_data, LATENCY)) & ~lane_bits) == '0);

  a_untouched_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && result_valid |-> ((result_poison ^ $past(old_poison, LATENCY)) & ~lane_granules) == '0);

  a_return_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && result_valid |-> return_data == ($past(old_data, LATENCY) & lane_bits)
                                && return_poison == ($past(old_poison, LATENCY) & lane_granules));
  // verilog_format: on

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_atomic_alu bh_atomic_alu_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_valid  (start_valid),
    .start_opcode (start_opcode),
    .start_size   (start_size),
    .old_data     (old_data),
    .old_poison   (old_poison),
    .result_valid (result_valid),
    .result_data  (result_data),
    .result_poison(result_poison),
    .result_mask  (result_mask),
    .return_data  (return_data),
    .return_poison(return_poison)
);
