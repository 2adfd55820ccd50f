// =============================================================================
// bh_trk_resolve.sv : next actions after a snoop summary
// =============================================================================

module bh_trk_resolve
  import bh_pkg::*;
  import bh_trk_pkg::*;
#(
    parameter int NUM_RNF = 64,
    parameter int RNF_W   = $clog2(NUM_RNF)
) (
    input req_class_e                cls,
    // Only some request fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input req_info_t                 info,
    /* verilator lint_on UNUSEDSIGNAL */
    input snp_target_e               target,
    input logic        [NUM_RNF-1:0] presence,
    input logic                      owner_valid,
    input logic        [  RNF_W-1:0] owner,
    input logic                      dirty,
    input logic                      dmt_en,

    // Summary
    input logic [NUM_RNF-1:0] holders,
    input logic               kept_owner_valid,
    input logic [  RNF_W-1:0] kept_owner,
    input logic               data,
    input logic               data_dirty,
    input logic               data_ptl,
    input logic               fwded,
    input logic [ RESP_W-1:0] fwd_state,

    output flags_t               flags,
    output plan_t                plan,
    output logic                 e_write,
    output logic                 e_valid,
    output logic   [NUM_RNF-1:0] e_presence,
    output logic                 e_owner_valid,
    output logic   [  RNF_W-1:0] e_owner,
    output logic                 e_dirty
);

  logic               requester_rnf;
  logic [  RNF_W-1:0] requester;
  logic [NUM_RNF-1:0] requester_bit;
  logic [NUM_RNF-1:0] owner_bit;
  logic [NUM_RNF-1:0] targets;
  logic [NUM_RNF-1:0] remaining;
  logic [NUM_RNF-1:0] others_left;
  logic               own_owner;
  logic               dirty_back;

  assign requester_rnf = (int'(info.src_id) < NUM_RNF);
  assign requester     = RNF_W'(info.src_id);
  assign requester_bit = requester_rnf ? (NUM_RNF'(1) << requester) : '0;
  assign owner_bit     = NUM_RNF'(1) << owner;
  assign own_owner     = owner_valid && requester_rnf && (owner == requester);

  always_comb begin
    case (target)
      TGT_OWNER:  targets = owner_bit;
      TGT_OTHERS: targets = presence & ~requester_bit;
      default:    targets = presence;
    endcase
  end

  assign remaining   = (presence & ~targets) | holders;
  assign others_left = remaining & ~requester_bit;

  // Dirty data that nobody keeps responsibility for goes to memory
  assign dirty_back  = data_ptl || (data && data_dirty && !kept_owner_valid);

  // ===========================================================================
  // Decision table
  // ===========================================================================
  always_comb begin
    flags         = FLAGS_NONE;
    plan          = PLAN_NONE;
    e_write       = 1'b1;
    e_valid       = 1'b1;
    e_presence    = remaining;
    e_owner_valid = kept_owner_valid;
    e_owner       = kept_owner;
    e_dirty       = kept_owner_valid && dirty;
    flags.up      = 1'b1;

    plan.rd_dmt   = dmt_en;
    plan.wr_ptl   = data_ptl;

    case (cls)
      // -----------------------------------------------------------------------
      CLS_READ_SHARED: begin
        plan.grant_write = 1'b1;
        e_presence       = remaining | requester_bit;
        if (fwded) begin
          e_dirty = kept_owner_valid;
        end else if (data_ptl) begin
          flags.mem_rd    = 1'b1;
          plan.rd_dmt     = 1'b0;
          flags.cd        = 1'b1;
          flags.mem_wr    = 1'b1;
          plan.wr_ptl     = 1'b0;
          plan.grant_resp = (others_left == '0) ? RESP_UC : RESP_SC;
          e_owner_valid   = (others_left == '0);
          e_owner         = requester;
          e_dirty         = 1'b0;
        end else if (data) begin
          flags.cd        = 1'b1;
          flags.mem_wr    = dirty_back;
          plan.grant_resp = RESP_SC;
          e_dirty         = kept_owner_valid;
        end else begin
          flags.mem_rd    = 1'b1;
          plan.grant_resp = (others_left == '0) ? RESP_UC : RESP_SC;
          e_owner_valid   = (others_left == '0);
          e_owner         = requester;
          e_dirty         = 1'b0;
        end
      end

      // -----------------------------------------------------------------------
      CLS_READ_UNIQUE: begin
        plan.grant_write = 1'b1;
        e_presence       = requester_bit;
        e_owner_valid    = 1'b1;
        e_owner          = requester;
        if (fwded) begin
          e_dirty = fwd_state[RESP_PD_BIT];
        end else if (data_ptl) begin
          flags.mem_rd    = 1'b1;
          plan.rd_dmt     = 1'b0;
          flags.cd        = 1'b1;
          plan.grant_resp = RESP_UD_PD;
          e_dirty         = 1'b1;
        end else if (data) begin
          flags.cd        = 1'b1;
          plan.grant_resp = data_dirty ? RESP_UD_PD : RESP_UC;
          e_dirty         = data_dirty;
        end else begin
          flags.mem_rd    = 1'b1;
          plan.grant_resp = RESP_UC;
          e_dirty         = 1'b0;
        end
      end

      // -----------------------------------------------------------------------
      CLS_READ_ONCE: begin
        plan.grant_write = 1'b1;
        plan.grant_resp  = RESP_I;
        e_valid          = (remaining != '0);
        if (data_ptl) begin
          flags.mem_rd  = 1'b1;
          plan.rd_dmt   = 1'b0;
          flags.cd      = 1'b1;
          flags.mem_wr  = 1'b1;
          plan.wr_ptl   = 1'b0;
          e_owner_valid = 1'b0;
          e_dirty       = 1'b0;
        end else if (data) begin
          flags.cd     = 1'b1;
          flags.mem_wr = dirty_back;
        end else begin
          flags.mem_rd = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      CLS_CLEAN_UNIQUE: begin
        flags.mem_wr  = dirty_back;
        e_presence    = requester_bit;
        e_owner_valid = 1'b1;
        e_owner       = requester;
        e_dirty       = own_owner && dirty;
      end

      CLS_MAKE_UNIQUE: begin
        e_presence    = requester_bit;
        e_owner_valid = 1'b1;
        e_owner       = requester;
        e_dirty       = 1'b1;
      end

      // -----------------------------------------------------------------------
      CLS_CLEAN_SHARED: begin
        flags.mem_wr = data_ptl || (data && data_dirty);
        e_dirty      = 1'b0;
      end

      CLS_CLEAN_INV, CLS_MAKE_INV: begin
        flags.mem_wr  = data_ptl || (data && data_dirty);
        e_valid       = 1'b0;
        e_owner_valid = 1'b0;
        e_dirty       = 1'b0;
      end

      // The request that takes the way over writes it next, so the victim
      // entry is not invalidated first. This keeps the filter write port at
      // one write per read when every read evicts.
      CLS_BACK_INV: begin
        flags.mem_wr = data_ptl || (data && data_dirty);
        e_write      = 1'b0;
        flags.up     = 1'b0;
      end

      CLS_WRITE_UNIQUE: begin
        flags.mem_wr  = 1'b1;
        plan.wr_ptl   = (info.opcode == REQ_WRITE_UNIQUE_PTL) && !(data && !data_ptl);
        e_valid       = 1'b0;
        e_owner_valid = 1'b0;
        e_dirty       = 1'b0;
      end

      // Full dirty data is the line. Anything less is merged with a read.
      CLS_ATOMIC: begin
        flags.mem_rd  = !(data && !data_ptl);
        plan.rd_dmt   = 1'b0;
        e_valid       = 1'b0;
        e_owner_valid = 1'b0;
        e_dirty       = 1'b0;
      end

      default: begin
        e_write  = 1'b0;
        flags.up = 1'b0;
      end
    endcase

    plan.rd_write = flags.mem_rd;
    plan.wr_write = flags.mem_wr;

    // Reads that go to memory after the snoop
    if (flags.mem_rd && plan.rd_dmt) begin
      flags.receipt = !info.exp_comp_ack;
    end else if (flags.mem_rd && (cls != CLS_ATOMIC)) begin
      flags.cd = 1'b1;
    end
  end

endmodule
