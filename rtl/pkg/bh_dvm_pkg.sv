// =============================================================================
// bh_dvm_pkg.sv : DVM node sizes, registers and contexts
// =============================================================================

package bh_dvm_pkg;
  import bh_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int FULL_DVM_ENTRIES = 32;
  localparam int RED_DVM_ENTRIES  = 8;

  // Every NodeID can be a requester or a member of the domain
  localparam int DVM_NODES        = 2 ** NODEID_W;

  // Snoop contexts: one per entry, then the Sync context
  function automatic int dvm_contexts(input int entries);
    return entries + 1;
  endfunction

  // The node's one P-credit type
  localparam logic [PCRD_TYPE_W-1:0] DVM_PCRD_TYPE = 4'd0;

  // ---------------------------------------------------------------------------
  // Register map (APB byte offsets)
  // ---------------------------------------------------------------------------
  // The error log, interrupt, aging and link control follow the slice's
  // offsets and layouts.
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ID            = 12'h000;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_VERSION       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_CONFIG0       = 12'h008;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_NODE_ID       = 12'h010;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_CTRL          = 12'h020;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_AGING         = 12'h024;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_STATUS        = 12'h028;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ERR_INFO      = 12'h030;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ERR_ADDR_LO   = 12'h034;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ERR_ADDR_HI   = 12'h038;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ERR_CLEAR     = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_IRQ_ENABLE    = 12'h040;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_IRQ_STATUS    = 12'h044;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ERR_COUNT     = 12'h048;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ENABLE0       = 12'h050;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ENABLE1       = 12'h054;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ENABLE2       = 12'h058;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_ENABLE3       = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_MEMBER0       = 12'h060;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_MEMBER1       = 12'h064;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_MEMBER2       = 12'h068;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_MEMBER3       = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_OP_COUNT      = 12'h070;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_SYNC_COUNT    = 12'h074;
  localparam logic [APB_ADDR_W-1:0] DVM_REG_SYNC_BCAST    = 12'h078;

  // "BDVM"
  localparam logic [APB_DATA_W-1:0] DVM_ID_VALUE      = 32'h4244_564D;
  localparam logic [APB_DATA_W-1:0] DVM_VERSION_VALUE = 32'h0001_0101;

  // CTRL bits
  localparam int DVM_CTRL_EARLY_COMP = 0;
  localparam int DVM_CTRL_TX_DEACT   = 4;

  // STATUS fields
  localparam int DVM_STATUS_BUSY_LSB    = 0;
  localparam int DVM_STATUS_BUSY_W      = 8;
  localparam int DVM_STATUS_SYNC_OPEN   = 8;
  localparam int DVM_STATUS_SYNC_BCAST  = 9;
  localparam int DVM_STATUS_TX_RUN      = 12;
  localparam int DVM_STATUS_RX_RUN      = 13;

endpackage
