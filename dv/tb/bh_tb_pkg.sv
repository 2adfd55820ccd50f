// =============================================================================
// bh_tb_pkg.sv : top-level testbench classes
// =============================================================================

package bh_tb_pkg;
  import bh_pkg::*;

  // ---------------------------------------------------------------------------
  // Common types
  // ---------------------------------------------------------------------------
  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_BITS-1:0]   line_data_t;
  typedef logic [LINE_BYTES-1:0]  line_mask_t;
  typedef logic [GRANULES-1:0]    line_poison_t;

  localparam logic [SIZE_W-1:0] SIZE_64B      = 3'd6;
  localparam int                NC_REGION_BIT = 40;
  localparam int                SATURATION_BASE  = 'h80_0000;
  localparam int                SATURATION_LINES = 65536;

  // Request options of the requester models
  localparam int OPT_EXCL     = 1;
  localparam int OPT_LPID1    = 2;
  localparam int OPT_NO_GRANT = 4;

  // Atomic shape in the options: Size, Addr[5:0], Endian and SnpMe. Without
  // OPT_ATOMIC_SET the model draws a legal shape itself.
  localparam int OPT_ATOMIC_SIZE   = 8;
  localparam int OPT_ATOMIC_OFFSET = 12;
  localparam int OPT_ENDIAN        = 1 << 20;
  localparam int OPT_SNP_ME        = 1 << 21;
  localparam int OPT_ATOMIC_SET    = 1 << 22;

  // ---------------------------------------------------------------------------
  // Run state shared by every class
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned     error_count;
  int unsigned     max_errors = 20;

  // Test-driven reset and retry statistics
  bit              reset_request;
  int unsigned     retry_worst[16];
  int unsigned     retry_samples[16];
  int unsigned     grant_count;

  // Filter fill check, answered by the testbench top through the filter peek
  bit              fill_check_ask;
  bit              fill_check_done;
  line_t           fill_check_base;
  int              fill_check_lines;
  int unsigned     fill_check_present;

  // Filter entries of chosen lines, read by the testbench top through the
  // filter peek. The owner is -1 when the entry has none.
  bit              peek_ask;
  bit              peek_done;
  line_t           peek_line[$];
  logic [127:0]    peek_presence[$];
  int              peek_owner[$];

  // Cycle in which each request ({SrcID, TxnID}) last crossed RXREQ
  longint unsigned req_arrival[int];

  // Flits that met in one cycle at the slice inputs, counted by the
  // testbench top: two CompAcks, a CompAck beside a snoop response of its
  // own entry, and two snoop responses beside snoop data of one entry
  int unsigned     meet_two_acks;
  int unsigned     meet_ack_snoop;
  int unsigned     meet_triple;
  int unsigned     meet_resp_data;

  function automatic void tb_error(string msg);
    error_count++;
    $error("[%0d] %s", cycle, msg);
    if (error_count >= max_errors) $fatal(1, "too many errors, stopping");
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Line helpers
  // ---------------------------------------------------------------------------
  // Memory starts with a pattern that names the line and the word, so a
  // stale or misrouted line never matches by accident.
  function automatic line_data_t mem_init(line_t line);
    line_data_t data;
    for (int word = 0; word < GRANULES; word++) begin
      data[word*64+:64] = {5'h15, word[2:0], line, 10'h2B7} ^ {line[31:0], 32'h0};
    end
    return data;
  endfunction

  function automatic line_data_t mask_bits(line_mask_t mask);
    line_data_t bits;
    for (int b = 0; b < LINE_BYTES; b++) bits[b*8+:8] = {8{mask[b]}};
    return bits;
  endfunction

  function automatic line_data_t poison_bits(line_poison_t poison);
    line_data_t bits;
    for (int g = 0; g < GRANULES; g++) bits[g*64+:64] = {64{poison[g]}};
    return bits;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int w = 0; w < LINE_BITS / 32; w++) data[w*32+:32] = $urandom();
    return data;
  endfunction

  function automatic bit is_noncoherent(line_t line);
    return line[NC_REGION_BIT];
  endfunction

  function automatic string state_name(cache_state_e state);
    case (state)
      CS_I:    return "I";
      CS_UC:   return "UC";
      CS_UCE:  return "UCE";
      CS_UD:   return "UD";
      CS_UDP:  return "UDP";
      CS_SC:   return "SC";
      CS_SD:   return "SD";
      default: return "??";
    endcase
  endfunction

  function automatic bit is_unique(cache_state_e state);
    return state inside {CS_UC, CS_UCE, CS_UD, CS_UDP};
  endfunction

  function automatic bit is_dirty(cache_state_e state);
    return state inside {CS_UD, CS_UDP, CS_SD};
  endfunction

  // P-credit type a request is retried with
  function automatic logic [PCRD_TYPE_W-1:0] pcrd_type_of(logic [REQ_OPCODE_W-1:0] opcode);
    case (opcode)
      REQ_EVICT, REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL:
        return PCRD_COPY_BACK;
      REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL:
        return PCRD_WRITE_ATOMIC;
      default:
        return is_atomic(opcode) ? PCRD_WRITE_ATOMIC : PCRD_SHARED;
    endcase
  endfunction

  function automatic bit is_copy_back(logic [REQ_OPCODE_W-1:0] opcode);
    return opcode inside {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL};
  endfunction

  function automatic bit is_write_unique(logic [REQ_OPCODE_W-1:0] opcode);
    return opcode inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL};
  endfunction

  function automatic bit is_cmo(logic [REQ_OPCODE_W-1:0] opcode);
    return opcode inside {REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
  endfunction

  function automatic bit is_read(logic [REQ_OPCODE_W-1:0] opcode);
    return opcode inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE, REQ_READ_ONCE,
                          REQ_READ_NO_SNP};
  endfunction

  function automatic bit is_atomic_store(logic [REQ_OPCODE_W-1:0] opcode);
    return (opcode & REQ_ATOMIC_CLASS_MASK) == REQ_ATOMIC_STORE;
  endfunction

  function automatic int atomic_option(int size, int offset, bit endian, bit snp_me);
    return OPT_ATOMIC_SET | (size << OPT_ATOMIC_SIZE) | (offset << OPT_ATOMIC_OFFSET)
        | (endian ? OPT_ENDIAN : 0) | (snp_me ? OPT_SNP_ME : 0);
  endfunction

  // Bytes that an atomic reads and returns: the operand, or the compare value
  function automatic line_mask_t atomic_lanes(logic [REQ_OPCODE_W-1:0] opcode, int size,
                                              int offset);
    line_mask_t lanes;
    int         bytes;
    bytes = 1 << size;
    if (opcode == REQ_ATOMIC_COMPARE) bytes = bytes / 2;
    lanes = '0;
    for (int b = 0; b < bytes; b++) lanes[(offset & ~(bytes - 1)) + b] = 1'b1;
    return lanes;
  endfunction

  // Bytes that the requester sends: the operand, or the whole compare window
  function automatic line_mask_t atomic_operand_mask(logic [REQ_OPCODE_W-1:0] opcode, int size,
                                                     int offset);
    line_mask_t mask;
    int         bytes;
    bytes = 1 << size;
    mask  = '0;
    for (int b = 0; b < bytes; b++) mask[(offset & ~(bytes - 1)) + b] = 1'b1;
    return mask;
  endfunction

  // Byte-level model of one atomic on a line. Values are assembled byte by
  // byte in the order that Endian gives, and MAX and MIN compare them at
  // their own width.
  function automatic line_data_t atomic_result(logic [REQ_OPCODE_W-1:0] opcode, int size,
                                               int offset, bit endian, line_data_t old_line,
                                               line_data_t operand);
    line_data_t  result;
    int          bytes;
    int          base;
    logic [63:0] old_value;
    logic [63:0] new_value;
    logic [63:0] operand_value;
    logic [63:0] width_mask;
    logic [63:0] sign_bit;
    result = old_line;
    bytes  = 1 << size;

    if (opcode == REQ_ATOMIC_COMPARE) begin
      int  half;
      int  compare_base;
      int  swap_base;
      bit  equal;
      half         = bytes / 2;
      base         = offset & ~(bytes - 1);
      compare_base = offset & ~(half - 1);
      swap_base    = (compare_base == base) ? base + half : base;
      equal        = 1;
      for (int b = 0; b < half; b++)
        if (old_line[(compare_base+b)*8+:8] != operand[(compare_base+b)*8+:8]) equal = 0;
      if (equal)
        for (int b = 0; b < half; b++)
          result[(compare_base+b)*8+:8] = operand[(swap_base+b)*8+:8];
      return result;
    end

    base          = offset & ~(bytes - 1);
    old_value     = '0;
    operand_value = '0;
    for (int b = 0; b < bytes; b++) begin
      int lane;
      lane = endian ? base + bytes - 1 - b : base + b;
      old_value[b*8+:8]     = old_line[lane*8+:8];
      operand_value[b*8+:8] = operand[lane*8+:8];
    end
    width_mask = (bytes == 8) ? '1 : ((64'd1 << (bytes * 8)) - 1);
    sign_bit   = 64'd1 << (bytes * 8 - 1);

    if (opcode == REQ_ATOMIC_SWAP) begin
      new_value = operand_value;
    end else begin
      case (atomic_op_e'(opcode[ATOMIC_OP_W-1:0]))
        ATOMIC_ADD: new_value = (old_value + operand_value) & width_mask;
        ATOMIC_CLR: new_value = old_value & ~operand_value;
        ATOMIC_EOR: new_value = old_value ^ operand_value;
        ATOMIC_SET: new_value = old_value | operand_value;
        ATOMIC_SMAX:
        new_value = ((old_value ^ sign_bit) > (operand_value ^ sign_bit)) ? old_value
                                                                           : operand_value;
        ATOMIC_SMIN:
        new_value = ((old_value ^ sign_bit) < (operand_value ^ sign_bit)) ? old_value
                                                                           : operand_value;
        ATOMIC_UMAX: new_value = (old_value > operand_value) ? old_value : operand_value;
        default:     new_value = (old_value < operand_value) ? old_value : operand_value;
      endcase
    end

    for (int b = 0; b < bytes; b++) begin
      int lane;
      lane = endian ? base + bytes - 1 - b : base + b;
      result[lane*8+:8] = new_value[b*8+:8];
    end
    return result;
  endfunction

  function automatic string opcode_name(logic [REQ_OPCODE_W-1:0] opcode);
    req_opcode_e op;
    op = req_opcode_e'(opcode);
    return op.name();
  endfunction

  // ---------------------------------------------------------------------------
  // Classes
  // ---------------------------------------------------------------------------
  typedef class bh_tb_rnf_agent;
  typedef class bh_tb_env;
  typedef class bh_tb_snf;

  `include "bh_tb_cfg.svh"
  `include "bh_tb_chan.svh"
  `include "bh_tb_link_ctl.svh"
  `include "bh_tb_txn.svh"
  `include "bh_tb_scoreboard.svh"
  `include "bh_tb_mesh.svh"
  `include "bh_tb_req_link.svh"
  `include "bh_tb_snoop_answer.svh"
  `include "bh_tb_rnf_agent.svh"
  `include "bh_tb_io_agent.svh"
  `include "bh_tb_snf.svh"
  `include "bh_tb_apb.svh"
  `include "bh_tb_env.svh"
  `include "bh_tb_test.svh"

endpackage
