// =============================================================================
// bh_pkg.sv : shared encodings, flit layouts and sizes
// =============================================================================

package bh_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FULL_NUM_RNF    = 64;
  localparam int FULL_SF_SETS    = 4096;
  localparam int FULL_SF_WAYS    = 16;
  localparam int FULL_SF_BANKS   = 4;
  localparam int FULL_TRACKERS   = 96;
  localparam int FULL_BI_ENTRIES = 24;
  localparam int FULL_DATA_LINES = 32;

  localparam int RED_NUM_RNF     = 8;
  localparam int RED_SF_SETS     = 64;
  localparam int RED_SF_WAYS     = 16;
  localparam int RED_SF_BANKS    = 1;
  localparam int RED_TRACKERS    = 16;
  localparam int RED_BI_ENTRIES  = 4;
  localparam int RED_DATA_LINES  = 32;

  // Logical processors per RN-F
  localparam int LP_PER_RNF      = 2;

  // Link credits per channel
  localparam int MAX_LCRD        = 15;
  localparam int LCRD_W          = 4;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int NODEID_W        = 7;
  localparam int TXNID_W         = 12;
  localparam int ADDR_W          = 52;
  localparam int LINE_OFFSET_W   = 6;
  localparam int LINE_ADDR_W     = ADDR_W - LINE_OFFSET_W;
  localparam int QOS_W           = 4;
  localparam int PCRD_TYPE_W     = 4;
  localparam int NUM_PCRD_TYPES  = 16;
  localparam int LPID_W          = 1;
  localparam int SIZE_W          = 3;
  localparam int ORDER_W         = 2;
  localparam int RESP_W          = 3;
  localparam int RESP_ERR_W      = 2;
  localparam int DATA_ID_W       = 2;
  localparam int DATA_W          = 256;
  localparam int BE_W            = DATA_W / 8;
  localparam int DATA_CHECK_W    = DATA_W / 8;
  localparam int POISON_W        = DATA_W / 64;
  localparam int LINE_BYTES      = 64;
  localparam int LINE_BITS       = LINE_BYTES * 8;
  localparam int GRANULES        = LINE_BITS / 64;

  localparam int REQ_OPCODE_W    = 7;
  localparam int RSP_OPCODE_W    = 5;
  localparam int SNP_OPCODE_W    = 5;
  localparam int DAT_OPCODE_W    = 4;

  localparam int ATOMIC_OP_W     = 3;

  // ---------------------------------------------------------------------------
  // REQ opcodes
  // ---------------------------------------------------------------------------
  typedef enum logic [REQ_OPCODE_W-1:0] {
    REQ_LCRD_RETURN      = 7'h00,
    REQ_READ_SHARED      = 7'h01,
    REQ_READ_CLEAN       = 7'h02,
    REQ_READ_ONCE        = 7'h03,
    REQ_READ_NO_SNP      = 7'h04,
    REQ_PCRD_RETURN      = 7'h05,
    REQ_READ_UNIQUE      = 7'h07,
    REQ_CLEAN_SHARED     = 7'h08,
    REQ_CLEAN_INVALID    = 7'h09,
    REQ_MAKE_INVALID     = 7'h0A,
    REQ_CLEAN_UNIQUE     = 7'h0B,
    REQ_MAKE_UNIQUE      = 7'h0C,
    REQ_EVICT            = 7'h0D,
    REQ_DVM_OP           = 7'h14,
    REQ_WRITE_EVICT_FULL = 7'h15,
    REQ_WRITE_CLEAN_FULL = 7'h17,
    REQ_WRITE_UNIQUE_PTL = 7'h18,
    REQ_WRITE_UNIQUE_FULL = 7'h19,
    REQ_WRITE_BACK_FULL  = 7'h1B,
    REQ_WRITE_NO_SNP_PTL = 7'h1C,
    REQ_WRITE_NO_SNP_FULL = 7'h1D,
    REQ_ATOMIC_STORE     = 7'h28,
    REQ_ATOMIC_LOAD      = 7'h30,
    REQ_ATOMIC_SWAP      = 7'h38,
    REQ_ATOMIC_COMPARE   = 7'h39
  } req_opcode_e;

  // AtomicStore and AtomicLoad carry the operation in opcode bits [2:0]
  localparam logic [REQ_OPCODE_W-1:0] REQ_ATOMIC_CLASS_MASK = 7'h78;

  typedef enum logic [ATOMIC_OP_W-1:0] {
    ATOMIC_ADD  = 3'd0,
    ATOMIC_CLR  = 3'd1,
    ATOMIC_EOR  = 3'd2,
    ATOMIC_SET  = 3'd3,
    ATOMIC_SMAX = 3'd4,
    ATOMIC_SMIN = 3'd5,
    ATOMIC_UMAX = 3'd6,
    ATOMIC_UMIN = 3'd7
  } atomic_op_e;

  // ---------------------------------------------------------------------------
  // RSP opcodes
  // ---------------------------------------------------------------------------
  typedef enum logic [RSP_OPCODE_W-1:0] {
    RSP_LCRD_RETURN    = 5'h00,
    RSP_SNP_RESP       = 5'h01,
    RSP_COMP_ACK       = 5'h02,
    RSP_RETRY_ACK      = 5'h03,
    RSP_COMP           = 5'h04,
    RSP_COMP_DBID_RESP = 5'h05,
    RSP_DBID_RESP      = 5'h06,
    RSP_PCRD_GRANT     = 5'h07,
    RSP_READ_RECEIPT   = 5'h08,
    RSP_SNP_RESP_FWDED = 5'h09
  } rsp_opcode_e;

  // ---------------------------------------------------------------------------
  // SNP opcodes
  // ---------------------------------------------------------------------------
  typedef enum logic [SNP_OPCODE_W-1:0] {
    SNP_LCRD_RETURN     = 5'h00,
    SNP_SHARED          = 5'h01,
    SNP_CLEAN           = 5'h02,
    SNP_ONCE            = 5'h03,
    SNP_NOT_SHARED_DIRTY = 5'h04,
    SNP_UNIQUE          = 5'h07,
    SNP_CLEAN_SHARED    = 5'h08,
    SNP_CLEAN_INVALID   = 5'h09,
    SNP_MAKE_INVALID    = 5'h0A,
    SNP_DVM_OP_P1       = 5'h0D,
    SNP_DVM_OP_P2       = 5'h0E,
    SNP_SHARED_FWD      = 5'h11,
    SNP_UNIQUE_FWD      = 5'h13
  } snp_opcode_e;

  // ---------------------------------------------------------------------------
  // DAT opcodes
  // ---------------------------------------------------------------------------
  typedef enum logic [DAT_OPCODE_W-1:0] {
    DAT_LCRD_RETURN           = 4'h0,
    DAT_SNP_RESP_DATA         = 4'h1,
    DAT_COPY_BACK_WR_DATA     = 4'h2,
    DAT_NON_COPY_BACK_WR_DATA = 4'h3,
    DAT_COMP_DATA             = 4'h4,
    DAT_SNP_RESP_DATA_PTL     = 4'h5,
    DAT_SNP_RESP_DATA_FWDED   = 4'h6,
    DAT_NCB_WR_DATA_COMP_ACK  = 4'hC
  } dat_opcode_e;

  // ---------------------------------------------------------------------------
  // Resp field
  // ---------------------------------------------------------------------------
  // Bit 2 is PassDirty, bits [1:0] the cache state.
  localparam logic [RESP_W-1:0] RESP_I       = 3'b000;
  localparam logic [RESP_W-1:0] RESP_SC      = 3'b001;
  localparam logic [RESP_W-1:0] RESP_UC      = 3'b010;
  localparam logic [RESP_W-1:0] RESP_UD      = 3'b010;
  localparam logic [RESP_W-1:0] RESP_SD      = 3'b011;
  localparam logic [RESP_W-1:0] RESP_I_PD    = 3'b100;
  localparam logic [RESP_W-1:0] RESP_SC_PD   = 3'b101;
  localparam logic [RESP_W-1:0] RESP_UC_PD   = 3'b110;
  localparam logic [RESP_W-1:0] RESP_UD_PD   = 3'b110;
  localparam logic [RESP_W-1:0] RESP_SD_PD   = 3'b111;

  localparam int RESP_PD_BIT = 2;

  // ---------------------------------------------------------------------------
  // RespErr
  // ---------------------------------------------------------------------------
  typedef enum logic [RESP_ERR_W-1:0] {
    RESP_ERR_OK    = 2'b00,
    RESP_ERR_EXOK  = 2'b01,
    RESP_ERR_DERR  = 2'b10,
    RESP_ERR_NDERR = 2'b11
  } resp_err_e;

  // ---------------------------------------------------------------------------
  // DataID
  // ---------------------------------------------------------------------------
  localparam logic [DATA_ID_W-1:0] DATA_ID_LOW  = 2'b00;
  localparam logic [DATA_ID_W-1:0] DATA_ID_HIGH = 2'b10;

  // ---------------------------------------------------------------------------
  // Order field
  // ---------------------------------------------------------------------------
  // Only ReadNoSnp from the home uses it: ORDER_RECEIPT asks the SN-F for
  // a ReadReceipt.
  localparam logic [ORDER_W-1:0] ORDER_NONE    = 2'b00;
  localparam logic [ORDER_W-1:0] ORDER_RECEIPT = 2'b01;

  // ---------------------------------------------------------------------------
  // P-credit types and pools
  // ---------------------------------------------------------------------------
  localparam logic [PCRD_TYPE_W-1:0] PCRD_SHARED    = 4'd0;
  localparam logic [PCRD_TYPE_W-1:0] PCRD_COPY_BACK = 4'd1;
  localparam logic [PCRD_TYPE_W-1:0] PCRD_WRITE_ATOMIC = 4'd2;

  typedef enum logic [1:0] {
    POOL_SHARED       = 2'd0,
    POOL_COPY_BACK    = 2'd1,
    POOL_WRITE_ATOMIC = 2'd2
  } pool_e;

  localparam int NUM_POOLS = 3;

  // Reserved request entries per pool, at full size
  localparam int FULL_RSV_COPY_BACK    = 8;
  localparam int FULL_RSV_WRITE_ATOMIC = 4;

  // ---------------------------------------------------------------------------
  // Cache states (requester side, testbench and documents)
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CS_I   = 3'd0,
    CS_UC  = 3'd1,
    CS_UCE = 3'd2,
    CS_UD  = 3'd3,
    CS_UDP = 3'd4,
    CS_SC  = 3'd5,
    CS_SD  = 3'd6
  } cache_state_e;

  // ---------------------------------------------------------------------------
  // Link activation states
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    LINK_STOP       = 2'd0,
    LINK_ACTIVATE   = 2'd1,
    LINK_RUN        = 2'd2,
    LINK_DEACTIVATE = 2'd3
  } link_state_e;

  // ---------------------------------------------------------------------------
  // Flit layouts (first member is the most significant field)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [QOS_W-1:0]        qos;
    logic [NODEID_W-1:0]     tgt_id;
    logic [NODEID_W-1:0]     src_id;
    logic [TXNID_W-1:0]      txn_id;
    logic [NODEID_W-1:0]     return_nid;
    logic [TXNID_W-1:0]      return_txn_id;
    logic [REQ_OPCODE_W-1:0] opcode;
    logic [SIZE_W-1:0]       size;
    logic [ADDR_W-1:0]       addr;
    logic                    allow_retry;
    logic [PCRD_TYPE_W-1:0]  pcrd_type;
    logic [ORDER_W-1:0]      order;
    logic [LPID_W-1:0]       lpid;
    logic                    excl;
    logic                    exp_comp_ack;
    logic                    snp_me;
    logic                    endian;
    logic [RESP_W-1:0]       dmt_resp;
    logic [RESP_ERR_W-1:0]   dmt_resp_err;
  } req_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0]        qos;
    logic [NODEID_W-1:0]     tgt_id;
    logic [NODEID_W-1:0]     src_id;
    logic [TXNID_W-1:0]      txn_id;
    logic [RSP_OPCODE_W-1:0] opcode;
    logic [RESP_ERR_W-1:0]   resp_err;
    logic [RESP_W-1:0]       resp;
    logic [RESP_W-1:0]       fwd_state;
    logic [TXNID_W-1:0]      dbid;
    logic [PCRD_TYPE_W-1:0]  pcrd_type;
  } rsp_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0]        qos;
    logic [NODEID_W-1:0]     tgt_id;
    logic [NODEID_W-1:0]     src_id;
    logic [TXNID_W-1:0]      txn_id;
    logic [NODEID_W-1:0]     fwd_nid;
    logic [TXNID_W-1:0]      fwd_txn_id;
    logic [SNP_OPCODE_W-1:0] opcode;
    logic [ADDR_W-1:0]       addr;
    logic                    ret_to_src;
    logic                    do_not_go_to_sd;
  } snp_flit_t;

  typedef struct packed {
    logic [QOS_W-1:0]        qos;
    logic [NODEID_W-1:0]     tgt_id;
    logic [NODEID_W-1:0]     src_id;
    logic [TXNID_W-1:0]      txn_id;
    logic [NODEID_W-1:0]     home_nid;
    logic [DAT_OPCODE_W-1:0] opcode;
    logic [RESP_ERR_W-1:0]   resp_err;
    logic [RESP_W-1:0]       resp;
    logic [RESP_W-1:0]       fwd_state;
    logic [TXNID_W-1:0]      dbid;
    logic [DATA_ID_W-1:0]    data_id;
    logic [BE_W-1:0]         be;
    logic [DATA_W-1:0]       data;
    logic [DATA_CHECK_W-1:0] data_check;
    logic [POISON_W-1:0]     poison;
  } dat_flit_t;

  localparam int REQ_FLIT_W = $bits(req_flit_t);
  localparam int RSP_FLIT_W = $bits(rsp_flit_t);
  localparam int SNP_FLIT_W = $bits(snp_flit_t);
  localparam int DAT_FLIT_W = $bits(dat_flit_t);

  // ---------------------------------------------------------------------------
  // DVM messages
  // ---------------------------------------------------------------------------
  // A message is two 52-bit parts. Part 1 travels in the DVMOp Addr field and
  // in the Addr field of SnpDVMOp P1, part 2 in payload bits [51:0] (bytes 0
  // to 7 of the first DAT flit) and in the Addr field of SnpDVMOp P2.
  localparam int DVM_PART_W      = ADDR_W;
  localparam int DVM_PAYLOAD_W   = 64;
  localparam int DVM_PAYLOAD_BYTES = DVM_PAYLOAD_W / 8;

  // DVMOp Size field: 8 bytes
  localparam logic [SIZE_W-1:0] DVM_SIZE = 3'd3;

  localparam int DVM_TYPE_W      = 3;

  typedef enum logic [DVM_TYPE_W-1:0] {
    DVM_TLBI = 3'd0,
    DVM_BPI  = 3'd1,
    DVM_PICI = 3'd2,
    DVM_VICI = 3'd3,
    DVM_SYNC = 3'd4
  } dvm_type_e;

  // Part 1 fields
  localparam int DVM_P1_TYPE_LSB        = 0;
  localparam int DVM_P1_EL_LSB          = 3;
  localparam int DVM_P1_EL_W            = 2;
  localparam int DVM_P1_SECURITY_LSB    = 5;
  localparam int DVM_P1_SECURITY_W      = 2;
  localparam int DVM_P1_VMID_VALID      = 7;
  localparam int DVM_P1_VMID_LSB        = 8;
  localparam int DVM_P1_VMID_W          = 16;
  localparam int DVM_P1_ASID_VALID      = 24;
  localparam int DVM_P1_ASID_LSB        = 25;
  localparam int DVM_P1_ASID_W          = 16;
  localparam int DVM_P1_STAGE_LSB       = 41;
  localparam int DVM_P1_STAGE_W         = 2;
  localparam int DVM_P1_LEAF            = 43;
  localparam int DVM_P1_RANGE           = 44;
  localparam int DVM_P1_ADDR_VALID      = 45;
  localparam int DVM_P1_SCALE_LSB       = 46;
  localparam int DVM_P1_SCALE_W         = 2;
  localparam int DVM_P1_NUM_LSB         = 48;
  localparam int DVM_P1_NUM_W           = 4;

  // Part 2 holds address bits [63:12] of the virtual or intermediate address
  localparam int DVM_P2_ADDR_LSB        = 12;

  function automatic logic [DVM_TYPE_W-1:0] dvm_type(input logic [DVM_PART_W-1:0] part1);
    return part1[DVM_P1_TYPE_LSB+:DVM_TYPE_W];
  endfunction

  function automatic logic dvm_type_legal(input logic [DVM_PART_W-1:0] part1);
    return dvm_type(part1) <= DVM_SYNC;
  endfunction

  function automatic logic dvm_is_sync(input logic [DVM_PART_W-1:0] part1);
    return dvm_type(part1) == DVM_SYNC;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory request kinds
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MEM_READ_DMT  = 2'd0,
    MEM_READ_HOME = 2'd1,
    MEM_WRITE_FULL = 2'd2,
    MEM_WRITE_PTL = 2'd3
  } mem_kind_e;

  // ---------------------------------------------------------------------------
  // Error log types
  // ---------------------------------------------------------------------------
  localparam int ERR_TYPE_W = 4;

  typedef enum logic [ERR_TYPE_W-1:0] {
    ERR_NONE            = 4'd0,
    ERR_BAD_REQUEST     = 4'd1,
    ERR_NON_RNF_CACHING = 4'd2,
    ERR_NO_GRANT        = 4'd3,
    ERR_STRAY_PCRD      = 4'd4,
    ERR_UNKNOWN_DBID    = 4'd5,
    ERR_REQ_DATA_CHECK  = 4'd6,
    ERR_MEM_DATA_CHECK  = 4'd7,
    ERR_MEM_WRITE       = 4'd8,
    ERR_LINK_PROTOCOL   = 4'd9,
    ERR_SNP_RESP_ERR    = 4'd10,
    ERR_STRAY_SNP_RESP  = 4'd11
  } err_type_e;

  // Events of one unit in one cycle, and their types as a bit set
  localparam int ERR_TYPES    = 1 << ERR_TYPE_W;
  localparam int ERR_EVENTS_W = 3;

  // ---------------------------------------------------------------------------
  // Register map (APB byte offsets)
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] REG_ID         = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION    = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG0    = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG1    = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_NODE_ID    = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL       = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_AGING      = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS     = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO   = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CLEAR  = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT  = 12'h048;

  localparam logic [APB_DATA_W-1:0] ID_VALUE       = 32'h4248_4E46;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE  = 32'h0001_0101;

  // CTRL bits
  localparam int CTRL_DMT_EN       = 0;
  localparam int CTRL_DCT_EN       = 1;
  localparam int CTRL_RXRSP1_EN    = 2;
  localparam int CTRL_REQ_TX_DEACT = 4;
  localparam int CTRL_MEM_TX_DEACT = 5;

  localparam int AGING_W           = 16;
  localparam int AGING_RESET       = 256;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Byte parity, odd: each check bit makes its byte plus itself odd
  function automatic logic [DATA_CHECK_W-1:0] data_check_gen(input logic [DATA_W-1:0] data);
    logic [DATA_CHECK_W-1:0] check;
    for (int i = 0; i < DATA_CHECK_W; i++) begin
      check[i] = ~(^data[i*8+:8]);
    end
    return check;
  endfunction

  function automatic logic is_atomic(input logic [REQ_OPCODE_W-1:0] opcode);
    return (opcode[6:3] == 4'b0101) || (opcode[6:3] == 4'b0110)
        || (opcode == REQ_ATOMIC_SWAP) || (opcode == REQ_ATOMIC_COMPARE);
  endfunction

  // Type bit of a single error event, zero when there is none
  function automatic logic [ERR_TYPES-1:0] err_type_bit(input logic valid, input err_type_e kind);
    return valid ? ERR_TYPES'(1) << kind : '0;
  endfunction

  function automatic logic resp_pass_dirty(input logic [RESP_W-1:0] resp);
    return resp[RESP_PD_BIT];
  endfunction

endpackage
