// =============================================================================
// bh_atomic_alu_tb.sv : atomic ALU unit testbench
// =============================================================================

module bh_atomic_alu_tb;
  import bh_pkg::*;

  localparam int TAG_W = 7;
  localparam int LATENCY = 3;
  localparam int RANDOM_OPERATIONS = 20000;
  localparam int WATCHDOG = 200000;

  typedef logic [7:0] byte_t;
  typedef logic [63:0] value_t;

  typedef enum int {
    KIND_STORE,
    KIND_LOAD,
    KIND_SWAP,
    KIND_COMPARE
  } kind_e;

  typedef struct {
    logic [TAG_W-1:0]        tag;
    logic [REQ_OPCODE_W-1:0] opcode;
    int                      size;
    int                      offset;
    logic                    endian;
    logic [LINE_BITS-1:0]    old_data;
    logic [GRANULES-1:0]     old_poison;
    logic [LINE_BITS-1:0]    operand_data;
    logic [GRANULES-1:0]     operand_poison;
  } operation_t;

  typedef struct {
    int                    due;
    string                 name;
    logic [TAG_W-1:0]      tag;
    logic [LINE_BITS-1:0]  data;
    logic [GRANULES-1:0]   poison;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_BITS-1:0]  old_value;
    logic [GRANULES-1:0]   old_value_poison;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   errors = 0;
  int   checked = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
    end
  end

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                     start_valid;
  logic [        TAG_W-1:0] start_tag;
  logic [ REQ_OPCODE_W-1:0] start_opcode;
  logic [       SIZE_W-1:0] start_size;
  logic [LINE_OFFSET_W-1:0] start_offset;
  logic                     start_endian;
  logic [    LINE_BITS-1:0] old_data;
  logic [     GRANULES-1:0] old_poison;
  logic [    LINE_BITS-1:0] operand_data;
  logic [     GRANULES-1:0] operand_poison;
  logic                     result_valid;
  logic [        TAG_W-1:0] result_tag;
  logic [    LINE_BITS-1:0] result_data;
  logic [     GRANULES-1:0] result_poison;
  logic [   LINE_BYTES-1:0] result_mask;
  logic [    LINE_BITS-1:0] return_data;
  logic [     GRANULES-1:0] return_poison;

  bh_atomic_alu #(
      .TAG_W(TAG_W)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_tag     (start_tag),
      .start_opcode  (start_opcode),
      .start_size    (start_size),
      .start_offset  (start_offset),
      .start_endian  (start_endian),
      .old_data      (old_data),
      .old_poison    (old_poison),
      .operand_data  (operand_data),
      .operand_poison(operand_poison),
      .result_valid  (result_valid),
      .result_tag    (result_tag),
      .result_data   (result_data),
      .result_poison (result_poison),
      .result_mask   (result_mask),
      .return_data   (return_data),
      .return_poison (return_poison)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  function automatic kind_e kind_of(input logic [REQ_OPCODE_W-1:0] opcode);
    if (opcode == REQ_ATOMIC_COMPARE) return KIND_COMPARE;
    if (opcode == REQ_ATOMIC_SWAP) return KIND_SWAP;
    if ((opcode & REQ_ATOMIC_CLASS_MASK) == REQ_ATOMIC_LOAD) return KIND_LOAD;
    return KIND_STORE;
  endfunction

  function automatic string describe(input operation_t op);
    return $sformatf(
        "tag %0d opcode %h size %0d offset %0d endian %0d",
        op.tag,
        op.opcode,
        op.size,
        op.offset,
        op.endian
    );
  endfunction

  // Value of the bytes at base, in the byte order that Endian selects
  function automatic value_t read_value(input logic [LINE_BITS-1:0] line, input int base,
                                        input int width, input logic endian);
    value_t value = '0;
    for (int k = 0; k < width; k++) begin
      int place = endian ? width - 1 - k : k;
      value[place*8+:8] = line[(base+k)*8+:8];
    end
    return value;
  endfunction

  function automatic void write_value(inout logic [LINE_BITS-1:0] line, input int base,
                                      input int width, input logic endian, input value_t value);
    for (int k = 0; k < width; k++) begin
      int place = endian ? width - 1 - k : k;
      line[(base+k)*8+:8] = value[place*8+:8];
    end
  endfunction

  function automatic value_t operate(input atomic_op_e operation, input value_t old_value,
                                     input value_t operand, input int width);
    int     bits = width * 8;
    value_t keep = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    longint old_signed = longint'(old_value << (64 - bits)) >>> (64 - bits);
    longint operand_signed = longint'(operand << (64 - bits)) >>> (64 - bits);
    case (operation)
      ATOMIC_ADD:  return (old_value + operand) & keep;
      ATOMIC_CLR:  return old_value & ~operand & keep;
      ATOMIC_EOR:  return (old_value ^ operand) & keep;
      ATOMIC_SET:  return (old_value | operand) & keep;
      ATOMIC_SMAX: return (old_signed >= operand_signed) ? old_value : operand;
      ATOMIC_SMIN: return (old_signed <= operand_signed) ? old_value : operand;
      ATOMIC_UMAX: return (old_value >= operand) ? old_value : operand;
      default:     return (old_value <= operand) ? old_value : operand;
    endcase
  endfunction

  function automatic expected_t model(input operation_t op);
    expected_t                  result;
    kind_e                      kind = kind_of(op.opcode);
    int                         width = 1 << op.size;
    logic      [LINE_BYTES-1:0] lane = '0;
    logic                       tainted = 1'b0;
    logic      [ LINE_BITS-1:0] line = op.old_data;

    if (kind == KIND_COMPARE) begin
      int   half = width / 2;
      int   compare_base = op.offset - op.offset % half;
      int   window_base = op.offset - op.offset % width;
      int   swap_base = (compare_base == window_base) ? window_base + half : window_base;
      logic match = 1'b1;
      for (int k = 0; k < half; k++) begin
        if (op.old_data[(compare_base+k)*8+:8] != op.operand_data[(compare_base+k)*8+:8]) begin
          match = 1'b0;
        end
      end
      for (int k = 0; k < half; k++) begin
        lane[compare_base+k] = 1'b1;
        if (match) begin
          line[(compare_base+k)*8+:8] = op.operand_data[(swap_base+k)*8+:8];
        end
        tainted |= op.old_poison[(compare_base+k)/8] || op.operand_poison[(compare_base+k)/8]
            || op.operand_poison[(swap_base+k)/8];
      end
    end else begin
      int     base = op.offset - op.offset % width;
      value_t old_value = read_value(op.old_data, base, width, op.endian);
      value_t operand = read_value(op.operand_data, base, width, op.endian);
      value_t value;
      if (kind == KIND_SWAP) begin
        value = operand;
      end else begin
        value = operate(atomic_op_e'(op.opcode[2:0]), old_value, operand, width);
      end
      write_value(line, base, width, op.endian, value);
      for (int k = 0; k < width; k++) begin
        lane[base+k] = 1'b1;
        tainted |= op.operand_poison[(base+k)/8]
            || (kind != KIND_SWAP && op.old_poison[(base+k)/8]);
      end
    end

    // A granule is bad when one of its bytes is: a written byte when the
    // result was built on bad data, a kept byte when it was bad before.
    result.tag              = op.tag;
    result.name             = describe(op);
    result.data             = line;
    result.mask             = lane;
    result.poison           = '0;
    result.old_value        = '0;
    result.old_value_poison = '0;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (lane[b]) begin
        result.poison[b/8] |= tainted;
        result.old_value[b*8+:8] = op.old_data[b*8+:8];
        result.old_value_poison[b/8] |= op.old_poison[b/8];
      end else begin
        result.poison[b/8] |= op.old_poison[b/8];
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  expected_t pending[$];
  // Outputs of the last result, for the directed cases
  expected_t last_result;

  always @(posedge clk) begin
    expected_t expected;
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (result_valid) begin
        if (pending.size() == 0 || pending[0].due != cycle) begin
          fail($sformatf("cycle %0d: result with no operation due", cycle));
        end else begin
          expected = pending.pop_front();
          checked++;
          last_result.data             = result_data;
          last_result.poison           = result_poison;
          last_result.old_value_poison = return_poison;
          if (result_tag !== expected.tag) begin
            fail($sformatf("%s: tag %0d, expected %0d", expected.name, result_tag, expected.tag));
          end
          if (result_mask !== expected.mask) begin
            fail($sformatf("%s: mask %h, expected %h", expected.name, result_mask, expected.mask));
          end
          if (result_data !== expected.data) begin
            fail($sformatf("%s: data %h, expected %h", expected.name, result_data, expected.data));
          end
          if (result_poison !== expected.poison) begin
            fail($sformatf(
                 "%s: poison %b, expected %b", expected.name, result_poison, expected.poison));
          end
          if (return_data !== expected.old_value) begin
            fail($sformatf(
                 "%s: old value %h, expected %h", expected.name, return_data, expected.old_value));
          end
          if (return_poison !== expected.old_value_poison) begin
            fail($sformatf(
                 "%s: old value poison %b, expected %b",
                 expected.name,
                 return_poison,
                 expected.old_value_poison
                 ));
          end
        end
      end else if (pending.size() != 0 && pending[0].due == cycle) begin
        fail($sformatf("%s: no result at cycle %0d", pending[0].name, cycle));
        void'(pending.pop_front());
      end
      if (start_valid) begin
        expected = model(
          '{
              start_tag,
              start_opcode,
              int'(start_size),
              int'(start_offset),
              start_endian,
              old_data,
              old_poison,
              operand_data,
              operand_poison
          }
        );
        expected.due = cycle + LATENCY;
        pending.push_back(expected);
        sample_coverage();
      end
    end
  end

  // ===========================================================================
  // Coverage
  // ===========================================================================
  int hits[string];

  function automatic void sample_coverage();
    kind_e kind = kind_of(start_opcode);
    int width = 1 << start_size;
    int lanes = (kind == KIND_COMPARE) ? width / 2 : width;
    int offset = int'(start_offset);
    string key = $sformatf(
        "kind %0d op %0d size %0d endian %0d",
        kind,
        (kind == KIND_STORE || kind == KIND_LOAD) ? start_opcode[2:0] : 0,
        start_size,
        start_endian
    );
    hits[key]++;
    key = $sformatf("offset %0d size %0d compare %0d", offset, start_size, kind == KIND_COMPARE);
    hits[key]++;
    if (kind == KIND_COMPARE) begin
      logic match = 1'b1;
      for (int k = 0; k < lanes; k++) begin
        if (old_data[(offset+k)*8+:8] != operand_data[(offset+k)*8+:8]) begin
          match = 1'b0;
        end
      end
      key =
          $sformatf("compare size %0d upper %0d match %0d", start_size, offset / lanes % 2, match);
      hits[key]++;
    end
    key = $sformatf("poison old %0d operand %0d", |old_poison, |operand_poison);
    hits[key]++;
  endfunction

  function automatic void check_coverage();
    string wanted[$];
    for (int kind = KIND_STORE; kind <= KIND_COMPARE; kind++) begin
      int low = (kind == KIND_COMPARE) ? 1 : 0;
      int high = (kind == KIND_COMPARE) ? 5 : 3;
      int operations = (kind == KIND_STORE || kind == KIND_LOAD) ? 8 : 1;
      for (int size = low; size <= high; size++) begin
        int lanes = (kind == KIND_COMPARE) ? (1 << size) / 2 : 1 << size;
        for (int operation = 0; operation < operations; operation++) begin
          for (int endian = 0; endian < 2; endian++) begin
            wanted.push_back($sformatf(
                             "kind %0d op %0d size %0d endian %0d", kind, operation, size, endian));
          end
        end
        for (int offset = 0; offset < LINE_BYTES; offset += lanes) begin
          string key = $sformatf(
              "offset %0d size %0d compare %0d", offset, size, kind == KIND_COMPARE
          );
          wanted.push_back(key);
        end
        if (kind == KIND_COMPARE) begin
          for (int upper = 0; upper < 2; upper++) begin
            for (int match = 0; match < 2; match++) begin
              string key = $sformatf("compare size %0d upper %0d match %0d", size, upper, match);
              wanted.push_back(key);
            end
          end
        end
      end
    end
    for (int old_bad = 0; old_bad < 2; old_bad++) begin
      for (int operand_bad = 0; operand_bad < 2; operand_bad++) begin
        wanted.push_back($sformatf("poison old %0d operand %0d", old_bad, operand_bad));
      end
    end
    foreach (wanted[index]) begin
      if (!hits.exists(wanted[index])) begin
        fail($sformatf("not covered: %s", wanted[index]));
      end
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic idle();
    start_valid <= 1'b0;
  endtask

  task automatic apply(input operation_t op);
    start_valid    <= 1'b1;
    start_tag      <= op.tag;
    start_opcode   <= op.opcode;
    start_size     <= SIZE_W'(op.size);
    start_offset   <= LINE_OFFSET_W'(op.offset);
    start_endian   <= op.endian;
    old_data       <= op.old_data;
    old_poison     <= op.old_poison;
    operand_data   <= op.operand_data;
    operand_poison <= op.operand_poison;
  endtask

  function automatic logic [LINE_BITS-1:0] random_line();
    logic [LINE_BITS-1:0] line;
    for (int word = 0; word < LINE_BITS / 32; word++) begin
      line[word*32+:32] = $urandom();
    end
    return line;
  endfunction

  // Values at the edges of the signed and unsigned ranges
  function automatic value_t special_value(input int width);
    int bits = width * 8;
    value_t keep = (bits == 64) ? '1 : ((64'd1 << bits) - 1);
    value_t top = 64'd1 << (bits - 1);
    int pick = $urandom_range(6);
    case (pick)
      0: return '0;
      1: return 64'd1;
      2: return keep;
      3: return top;
      4: return top - 1;
      5: return top + 1;
      default: return keep - 1;
    endcase
  endfunction

  function automatic logic [GRANULES-1:0] random_poison();
    logic [GRANULES-1:0] poison = '0;
    if ($urandom_range(1) == 0) begin
      for (int g = 0; g < GRANULES; g++) begin
        poison[g] = $urandom_range(3) == 0;
      end
    end
    return poison;
  endfunction

  function automatic kind_e random_kind();
    return kind_e'($urandom_range(KIND_COMPARE));
  endfunction

  function automatic operation_t random_operation(input kind_e kind);
    operation_t op;
    int         width;
    int         lanes;

    op.tag            = TAG_W'($urandom());
    op.endian         = 1'($urandom_range(1));
    op.old_data       = random_line();
    op.operand_data   = random_line();
    op.old_poison     = random_poison();
    op.operand_poison = random_poison();
    case (kind)
      KIND_STORE:   op.opcode = REQ_ATOMIC_STORE | REQ_OPCODE_W'($urandom_range(7));
      KIND_LOAD:    op.opcode = REQ_ATOMIC_LOAD | REQ_OPCODE_W'($urandom_range(7));
      KIND_SWAP:    op.opcode = REQ_ATOMIC_SWAP;
      KIND_COMPARE: op.opcode = REQ_ATOMIC_COMPARE;
      default:      op.opcode = REQ_ATOMIC_SWAP;
    endcase
    op.size   = (kind == KIND_COMPARE) ? $urandom_range(5, 1) : $urandom_range(3);
    width     = 1 << op.size;
    lanes     = (kind == KIND_COMPARE) ? width / 2 : width;
    op.offset = $urandom_range(LINE_BYTES - 1) / lanes * lanes;

    if (kind == KIND_COMPARE) begin
      // Match, near miss in one byte, or random
      int shape = $urandom_range(2);
      int miss = op.offset + $urandom_range(lanes - 1);
      if (shape != 2) begin
        for (int k = 0; k < lanes; k++) begin
          op.operand_data[(op.offset+k)*8+:8] = op.old_data[(op.offset+k)*8+:8];
        end
      end
      if (shape == 1) begin
        op.operand_data[miss*8+:8] ^= 8'(1 << $urandom_range(7));
      end
    end else begin
      if ($urandom_range(2) == 0) begin
        write_value(op.old_data, op.offset, width, op.endian, special_value(width));
      end
      if ($urandom_range(2) == 0) begin
        write_value(op.operand_data, op.offset, width, op.endian, special_value(width));
      end
      if ($urandom_range(7) == 0) begin
        write_value(op.operand_data, op.offset, width, op.endian, read_value(
                    op.old_data, op.offset, width, op.endian));
      end
    end
    return op;
  endfunction

  task automatic drain();
    idle();
    while (pending.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic run_random(input int count, input int busy_percent);
    int started = 0;
    while (started < count) begin
      @(posedge clk);
      if ($urandom_range(99) < busy_percent) begin
        apply(random_operation(random_kind()));
        started++;
      end else begin
        idle();
      end
    end
    @(posedge clk);
    idle();
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  function automatic operation_t make_operation(
      input logic [REQ_OPCODE_W-1:0] opcode, input int size, input int offset, input logic endian);
    operation_t op;
    op.tag            = TAG_W'($urandom());
    op.opcode         = opcode;
    op.size           = size;
    op.offset         = offset;
    op.endian         = endian;
    op.old_data       = random_line();
    op.operand_data   = random_line();
    op.old_poison     = '0;
    op.operand_poison = '0;
    return op;
  endfunction

  // Runs one operation alone, leaving its result in last_result
  task automatic run_one(input operation_t op);
    @(posedge clk);
    apply(op);
    @(posedge clk);
    idle();
    repeat (LATENCY) @(posedge clk);
    @(negedge clk);
  endtask

  function automatic logic [REQ_OPCODE_W-1:0] load_opcode(input atomic_op_e operation);
    return REQ_ATOMIC_LOAD | REQ_OPCODE_W'(operation);
  endfunction

  function automatic logic [REQ_OPCODE_W-1:0] store_opcode(input atomic_op_e operation);
    return REQ_ATOMIC_STORE | REQ_OPCODE_W'(operation);
  endfunction

  task automatic expect_value(input logic [REQ_OPCODE_W-1:0] opcode, input int size,
                              input int offset, input logic endian, input value_t old_value,
                              input value_t operand, input value_t expected);
    operation_t op = make_operation(opcode, size, offset, endian);
    value_t     value;
    write_value(op.old_data, offset, 1 << size, endian, old_value);
    write_value(op.operand_data, offset, 1 << size, endian, operand);
    run_one(op);
    value = read_value(last_result.data, offset, 1 << size, endian);
    if (value !== expected) begin
      fail($sformatf("%s: value %h, expected %h", describe(op), value, expected));
    end
  endtask

  task automatic test_arithmetic();
    for (int endian = 0; endian < 2; endian++) begin
      // Signed overflow and unsigned wrap, with the next byte left alone
      expect_value(load_opcode(ATOMIC_ADD), 0, 5, 1'(endian), 64'h7f, 64'h01, 64'h80);
      expect_value(load_opcode(ATOMIC_ADD), 1, 2, 1'(endian), 64'h7fff, 64'h0001, 64'h8000);
      expect_value(store_opcode(ATOMIC_ADD), 2, 60, 1'(endian), 64'hffff_ffff, 64'h2, 64'h1);
      expect_value(store_opcode(ATOMIC_ADD), 3, 56, 1'(endian), 64'h7fff_ffff_ffff_ffff, 64'h1,
                   64'h8000_0000_0000_0000);
      expect_value(load_opcode(ATOMIC_ADD), 3, 8, 1'(endian), 64'h0000_0000_ffff_ffff, 64'h1,
                   64'h0000_0001_0000_0000);

      // Bitwise operations
      expect_value(load_opcode(ATOMIC_CLR), 2, 12, 1'(endian), 64'hf0f0_ff00, 64'h30c0_0f0f,
                   64'hc030_f000);
      expect_value(load_opcode(ATOMIC_EOR), 1, 30, 1'(endian), 64'h1234, 64'hffff, 64'hedcb);
      expect_value(store_opcode(ATOMIC_SET), 0, 63, 1'(endian), 64'h81, 64'h18, 64'h99);

      // Maximum and minimum across the sign boundary
      expect_value(load_opcode(ATOMIC_SMAX), 0, 0, 1'(endian), 64'h80, 64'h7f, 64'h7f);
      expect_value(load_opcode(ATOMIC_UMAX), 0, 0, 1'(endian), 64'h80, 64'h7f, 64'h80);
      expect_value(load_opcode(ATOMIC_SMIN), 1, 4, 1'(endian), 64'h7fff, 64'h8000, 64'h8000);
      expect_value(load_opcode(ATOMIC_UMIN), 1, 4, 1'(endian), 64'h7fff, 64'h8000, 64'h7fff);
      expect_value(store_opcode(ATOMIC_SMAX), 2, 16, 1'(endian), 64'hffff_ffff, 64'h0, 64'h0);
      expect_value(store_opcode(ATOMIC_UMAX), 2, 16, 1'(endian), 64'hffff_ffff, 64'h0,
                   64'hffff_ffff);
      expect_value(store_opcode(ATOMIC_SMIN), 3, 24, 1'(endian), 64'h8000_0000_0000_0000,
                   64'h7fff_ffff_ffff_ffff, 64'h8000_0000_0000_0000);
      expect_value(store_opcode(ATOMIC_UMIN), 3, 24, 1'(endian), 64'h8000_0000_0000_0000,
                   64'h7fff_ffff_ffff_ffff, 64'h7fff_ffff_ffff_ffff);
      expect_value(load_opcode(ATOMIC_SMAX), 3, 40, 1'(endian), 64'hffff_ffff_ffff_fffe,
                   64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_ffff);
      expect_value(REQ_ATOMIC_SWAP, 3, 48, 1'(endian), 64'h0123_4567_89ab_cdef, 64'h5a5a, 64'h5a5a);
    end
  endtask

  // Byte order of a big-endian add, written out
  task automatic test_byte_order();
    operation_t op = make_operation(load_opcode(ATOMIC_ADD), 1, 10, 1'b1);
    op.old_data[10*8+:16]     = 16'hff00;
    op.operand_data[10*8+:16] = 16'h0100;
    run_one(op);
    if (last_result.data[10*8+:16] !== 16'h0001) begin
      fail($sformatf("big-endian add: bytes %h, expected 0001", last_result.data[10*8+:16]));
    end
  endtask

  // Compare value in either half, every size, match and mismatch
  task automatic test_compare();
    for (int size = 1; size <= 5; size++) begin
      int half = (1 << size) / 2;
      for (int base = 0; base < LINE_BYTES; base += 2 * half) begin
        for (int upper = 0; upper < 2; upper++) begin
          for (int outcome = 0; outcome < 3; outcome++) begin
            int         offset = base + upper * half;
            int         swap = base + (1 - upper) * half;
            operation_t op = make_operation(REQ_ATOMIC_COMPARE, size, offset, 1'($urandom()));
            for (int k = 0; k < half; k++) begin
              op.operand_data[(offset+k)*8+:8] = op.old_data[(offset+k)*8+:8];
            end
            // Mismatch in the first or in the last byte of the compare value
            if (outcome == 1) op.operand_data[offset*8+:8] ^= 8'h01;
            if (outcome == 2) op.operand_data[(offset+half-1)*8+:8] ^= 8'h80;
            run_one(op);
            for (int k = 0; k < half; k++) begin
              logic [7:0] expected = (outcome == 0) ? op.operand_data[(swap+k)*8+:8]
                  : op.old_data[(offset+k)*8+:8];
              if (last_result.data[(offset+k)*8+:8] !== expected) begin
                fail($sformatf("%s outcome %0d: byte %0d", describe(op), outcome, k));
              end
            end
          end
        end
      end
    end
  endtask

  // Poison rules, each case written out
  task automatic expect_poison(input operation_t op, input logic [GRANULES-1:0] expected,
                               input logic [GRANULES-1:0] expected_old_value);
    string name = describe(op);
    run_one(op);
    if (last_result.poison !== expected) begin
      fail($sformatf("%s: poison %b, expected %b", name, last_result.poison, expected));
    end
    if (last_result.old_value_poison !== expected_old_value) begin
      fail($sformatf(
           "%s: old value poison %b, expected %b",
           name,
           last_result.old_value_poison,
           expected_old_value
           ));
    end
  endtask

  task automatic test_poison();
    operation_t op;

    // Old granule under an add, another granule left as it was
    op = make_operation(load_opcode(ATOMIC_ADD), 2, 20, 1'b0);
    op.old_poison = 8'b1000_0100;
    expect_poison(op, 8'b1000_0100, 8'b0000_0100);

    // Operand granule under a store
    op = make_operation(store_opcode(ATOMIC_SET), 0, 9, 1'b1);
    op.operand_poison = 8'b0000_0011;
    expect_poison(op, 8'b0000_0010, 8'b0000_0000);

    // An 8-byte swap replaces a bad granule, a shorter one keeps it bad
    op = make_operation(REQ_ATOMIC_SWAP, 3, 32, 1'b0);
    op.old_poison = 8'b0001_0000;
    expect_poison(op, 8'b0000_0000, 8'b0001_0000);
    op = make_operation(REQ_ATOMIC_SWAP, 2, 36, 1'b0);
    op.old_poison = 8'b0001_0000;
    expect_poison(op, 8'b0001_0000, 8'b0001_0000);

    // A bad swap value poisons both granules of a 16-byte compare value
    op = make_operation(REQ_ATOMIC_COMPARE, 5, 0, 1'b0);
    op.operand_poison = 8'b0000_1000;
    expect_poison(op, 8'b0000_0011, 8'b0000_0000);

    // A bad old compare value poisons the result, match or not
    op = make_operation(REQ_ATOMIC_COMPARE, 4, 56, 1'b0);
    op.operand_data[56*8+:64] = op.old_data[56*8+:64];
    op.old_poison = 8'b1000_0000;
    expect_poison(op, 8'b1000_0000, 8'b1000_0000);

    // Bad old data in the swap half is not used
    op = make_operation(REQ_ATOMIC_COMPARE, 4, 48, 1'b0);
    op.old_poison = 8'b1000_0000;
    expect_poison(op, 8'b1000_0000, 8'b0000_0000);
  endtask

  // One operation in every cycle, every kind in turn
  task automatic test_back_to_back();
    for (int count = 0; count < 256; count++) begin
      @(posedge clk);
      apply(random_operation(kind_e'(count % 4)));
    end
    @(posedge clk);
    idle();
    drain();
  endtask

  task automatic test_directed();
    test_arithmetic();
    test_byte_order();
    test_compare();
    test_poison();
    test_back_to_back();
  endtask

  task automatic test_random();
    run_random(RANDOM_OPERATIONS / 2, 100);
    run_random(RANDOM_OPERATIONS / 2, 60);
    drain();
    check_coverage();
  endtask

  // Reset in mid-traffic, with starts held high through it, then an operation
  // in the first cycle after it
  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      run_random(200 + $urandom_range(200), 80);
      @(posedge clk);
      apply(random_operation(random_kind()));
      rst_n <= 1'b0;
      repeat (1 + $urandom_range(
          3
      )) begin
        @(posedge clk);
        apply(random_operation(random_kind()));
      end
      rst_n <= 1'b1;
      @(posedge clk);
      apply(random_operation(random_kind()));
      @(posedge clk);
      idle();
      drain();
    end
    if (checked == 0) begin
      fail("no result checked");
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "directed";
    end

    rst_n = 1'b0;
    idle();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "directed": test_directed();
      "random":   test_random();
      "reset":    test_reset();
      default:    $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    if (pending.size() != 0) begin
      fail("operations left without a result");
    end
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("%0d results checked", checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
