// =============================================================================
// bh_ref_alu.svh : far atomic operations on a line
// =============================================================================

function automatic logic [63:0] alu_load(input line_data_t line, input int offset, input int bytes,
                                         input bit big_endian);
  logic [63:0] value = '0;
  for (int i = 0; i < bytes; i++) begin
    int shift = big_endian ? (bytes - 1 - i) : i;
    value[shift*8+:8] = line[(offset+i)*8+:8];
  end
  return value;
endfunction

function automatic void alu_store(inout line_data_t line, input int offset, input int bytes,
                                  input bit big_endian, input logic [63:0] value);
  for (int i = 0; i < bytes; i++) begin
    int shift = big_endian ? (bytes - 1 - i) : i;
    line[(offset+i)*8+:8] = value[shift*8+:8];
  end
endfunction

function automatic logic [63:0] alu_sign(input logic [63:0] value, input int bytes);
  logic [63:0] result = value;
  if (bytes < 8 && value[bytes*8-1]) result = value | ({64{1'b1}} << (bytes * 8));
  return result;
endfunction

// New line value and the byte lanes that carry the old value back
function automatic void alu_apply(input req_flit_t rq, input line_data_t old_line,
                                  input line_data_t operand, output line_data_t new_line,
                                  output line_mask_t return_lanes);
  int          offset = int'(rq.addr[LINE_OFFSET_W-1:0]);
  int          bytes = 1 << rq.size;
  logic [63:0] old_value;
  logic [63:0] opnd;
  logic [63:0] result;
  logic [63:0] mask;

  new_line     = old_line;
  return_lanes = '0;

  // Compare and swap
  if (rq.opcode == REQ_ATOMIC_COMPARE) begin
    int half = bytes / 2;
    int base = offset & ~(bytes - 1);
    int swap = (offset == base) ? base + half : base;
    bit equal = 1;
    for (int i = 0; i < half; i++) begin
      return_lanes[offset+i] = 1'b1;
      if (old_line[(offset+i)*8+:8] != operand[(offset+i)*8+:8]) equal = 0;
    end
    if (equal) begin
      for (int i = 0; i < half; i++) new_line[(offset+i)*8+:8] = operand[(swap+i)*8+:8];
    end
    return;
  end

  // Swap and the arithmetic operations
  for (int i = 0; i < bytes; i++) return_lanes[offset+i] = 1'b1;
  old_value = alu_load(old_line, offset, bytes, rq.endian);
  opnd      = alu_load(operand, offset, bytes, rq.endian);
  mask      = (bytes == 8) ? {64{1'b1}} : ((64'd1 << (bytes * 8)) - 1);

  if (rq.opcode == REQ_ATOMIC_SWAP) begin
    result = opnd;
  end else begin
    case (rq.opcode[2:0])
      ATOMIC_ADD: result = old_value + opnd;
      ATOMIC_CLR: result = old_value & ~opnd;
      ATOMIC_EOR: result = old_value ^ opnd;
      ATOMIC_SET: result = old_value | opnd;
      ATOMIC_SMAX:
      result = ($signed(alu_sign(old_value, bytes)) > $signed(alu_sign(opnd, bytes))) ? old_value :
          opnd;
      ATOMIC_SMIN:
      result = ($signed(alu_sign(old_value, bytes)) < $signed(alu_sign(opnd, bytes))) ? old_value :
          opnd;
      ATOMIC_UMAX: result = (old_value > opnd) ? old_value : opnd;
      default: result = (old_value < opnd) ? old_value : opnd;
    endcase
  end
  alu_store(new_line, offset, bytes, rq.endian, result & mask);
endfunction

// Poison of the new line, from the poison of the old line and of the operand.
// Every result is built on the old granule except that of an 8-byte
// AtomicSwap, which takes the operand poison alone.
function automatic granule_t alu_poison(input req_flit_t rq, input granule_t old_poison,
                                        input granule_t operand_poison);
  int       offset = int'(rq.addr[LINE_OFFSET_W-1:0]);
  int       bytes = 1 << rq.size;
  granule_t poison = old_poison;

  // A compare result depends on the whole comparison and on the swap value,
  // so poison on the old compare window or anywhere in the operand reaches
  // every result granule
  if (rq.opcode == REQ_ATOMIC_COMPARE) begin
    int half = bytes / 2;
    int base = offset & ~(bytes - 1);
    bit tainted = 0;
    for (int i = 0; i < bytes; i++) if (operand_poison[(base+i)/8]) tainted = 1;
    for (int i = 0; i < half; i++) if (old_poison[(offset+i)/8]) tainted = 1;
    for (int i = 0; i < half; i++) if (tainted) poison[(offset+i)/8] = 1'b1;
    return poison;
  end

  if (rq.opcode == REQ_ATOMIC_SWAP && bytes == 8) begin
    poison[offset/8] = operand_poison[offset/8];
    return poison;
  end

  for (int i = 0; i < bytes; i++) begin
    if (operand_poison[(offset+i)/8]) poison[(offset+i)/8] = 1'b1;
  end
  return poison;
endfunction
