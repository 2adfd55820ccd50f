// =============================================================================
// bh_trk_decide.sv : stage 4 decision on the filter lookup result
// =============================================================================

module bh_trk_decide
  import bh_pkg::*;
  import bh_trk_pkg::*;
#(
    parameter int NUM_RNF = 64,
    parameter int SF_WAYS = 16,
    parameter int WAY_W   = $clog2(SF_WAYS),
    parameter int RNF_W   = $clog2(NUM_RNF)
) (
    // Only some request fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input req_info_t               info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    hit,
    input logic      [  WAY_W-1:0] hit_way,
    input logic      [NUM_RNF-1:0] presence,
    input logic                    owner_valid,
    input logic      [  RNF_W-1:0] owner,
    input logic                    dirty,
    input logic                    alloc_ok,
    input logic      [  WAY_W-1:0] alloc_way,
    input logic                    victim_valid,
    input logic                    has_pin,
    input logic      [SF_WAYS-1:0] busy,
    input logic                    way_dropped,
    input logic                    set_released,
    input logic                    bi_open,
    input logic                    bi_reserved,
    input logic                    dmt_en,
    input logic                    lines_spare,
    input logic                    dct_en,
    input logic                    excl_pass,

    output logic   [  WAY_W-1:0] way,
    output phase_e               phase,
    output logic                 pin,
    output logic                 unpin,
    output logic                 wait_pin,
    output logic                 wait_set,
    output logic                 bi_start,
    output logic                 bi_select,
    output logic                 bi_wait,
    output logic                 early,
    output flags_t               flags,
    output plan_t                plan,
    output logic                 e_write,
    output logic                 e_valid,
    output logic   [NUM_RNF-1:0] e_presence,
    output logic                 e_owner_valid,
    output logic   [  RNF_W-1:0] e_owner,
    output logic                 e_dirty,
    output logic                 listed,
    output logic                 excl_set,
    output logic                 excl_clear,
    output logic                 unsupported
);

  req_class_e               cls;
  logic                     requester_rnf;
  logic       [  RNF_W-1:0] requester;
  logic       [NUM_RNF-1:0] requester_bit;
  logic                     view_hit;
  logic       [NUM_RNF-1:0] view_presence;
  logic                     view_owner_valid;
  logic       [NUM_RNF-1:0] others;
  logic                     own_owner;
  logic                     other_owner;
  logic                     proceed;
  logic                     proceed_early;
  logic                     go;
  logic                     excl_fail;
  logic                     atomic_store;
  logic       [NUM_RNF-1:0] atomic_snooped;

  assign cls              = req_class(info.opcode);
  assign requester_rnf    = (int'(info.src_id) < NUM_RNF);
  assign requester        = RNF_W'(info.src_id);
  assign requester_bit    = requester_rnf ? (NUM_RNF'(1) << requester) : '0;
  assign way              = hit ? hit_way : alloc_way;

  assign view_hit         = hit;
  assign view_presence    = hit ? presence : '0;
  assign view_owner_valid = hit && owner_valid;
  assign others           = view_presence & ~requester_bit;
  assign own_owner        = view_owner_valid && requester_rnf && (owner == requester);
  assign other_owner      = view_owner_valid && !own_owner;
  assign listed           = |(view_presence & requester_bit);

  assign atomic_store     = ((info.opcode & REQ_ATOMIC_CLASS_MASK) == REQ_ATOMIC_STORE);
  assign atomic_snooped   = info.snp_me ? view_presence : others;
  assign excl_fail        = (cls == CLS_CLEAN_UNIQUE) && info.excl && !excl_pass;

  // ===========================================================================
  // Resources: way, pin and back-invalidation
  // ===========================================================================
  always_comb begin
    phase    = PH_ACTIVE;
    pin      = 1'b0;
    unpin    = 1'b0;
    wait_pin = 1'b0;
    wait_set = 1'b0;
    bi_start = 1'b0;
    bi_wait  = 1'b0;
    proceed  = 1'b0;

    if (cls == CLS_UNSUPPORTED) begin
      proceed = 1'b0;
    end else if (hit) begin
      if (busy[hit_way]) begin
        if (way_dropped) begin
          phase = PH_READY;
        end else begin
          phase    = PH_WAIT_PIN;
          wait_pin = 1'b1;
        end
      end else begin
        pin     = 1'b1;
        proceed = 1'b1;
      end
    end else if (class_allocates(cls)) begin
      if (!alloc_ok) begin
        // Only tracker pins are sure to wake the set list. Ways the filter
        // holds for its own writes free up by themselves, so replay instead.
        if (has_pin || set_released || !(&busy)) begin
          phase = PH_READY;
        end else begin
          phase    = PH_WAIT_SET;
          wait_set = 1'b1;
        end
      end else if (victim_valid) begin
        // The decision goes ahead on the victim way. Its actions, other than
        // an early read, stay blocked until the back-invalidation hands the
        // way over.
        if (bi_reserved || bi_open) begin
          bi_start = 1'b1;
          unpin    = has_pin;
          proceed  = 1'b1;
        end else begin
          phase   = PH_WAIT_BI_FREE;
          bi_wait = 1'b1;
        end
      end else begin
        pin     = 1'b1;
        proceed = 1'b1;
      end
    end else begin
      proceed = 1'b1;
    end

    // A failing exclusive CleanUnique leaves the filter as it is, so on a miss
    // it takes no way and goes ahead like a request that never allocates. The
    // monitor check arrives late, so it overrides the miss outcome last, and
    // bi_select, which steers the wide stage 4 bypass, is taken before it.
    bi_select     = bi_start;
    proceed_early = proceed;
    if (excl_fail && !hit) begin
      phase    = PH_ACTIVE;
      pin      = 1'b0;
      unpin    = 1'b0;
      wait_set = 1'b0;
      bi_start = 1'b0;
      bi_wait  = 1'b0;
      proceed  = 1'b1;
    end
  end

  // Only a CleanUnique waits for the monitor check, so the table of every
  // other class is kept off that late path
  assign go = (cls == CLS_CLEAN_UNIQUE) ? proceed : proceed_early;

  // ===========================================================================
  // Decision table
  // ===========================================================================
  always_comb begin
    flags          = FLAGS_NONE;
    plan           = PLAN_NONE;
    e_write        = 1'b0;
    e_valid        = view_hit;
    e_presence     = view_presence;
    e_owner_valid  = view_owner_valid;
    e_owner        = owner;
    e_dirty        = view_owner_valid && dirty;
    excl_set       = 1'b0;
    excl_clear     = 1'b0;
    unsupported    = 1'b0;
    early          = 1'b0;

    plan.rd_dmt    = dmt_en;
    plan.grant_err = RESP_ERR_OK;

    if (cls == CLS_UNSUPPORTED) begin
      unsupported    = 1'b1;
      flags.comp     = 1'b1;
      plan.grant_err = RESP_ERR_NDERR;
    end else if (go) begin
      e_write = 1'b1;
      case (cls)
        // ---------------------------------------------------------------------
        CLS_READ_SHARED: begin
          if (info.excl) begin
            excl_set       = 1'b1;
            plan.grant_err = RESP_ERR_EXOK;
          end
          e_valid = 1'b1;
          if (others == '0) begin
            flags.mem_rd    = 1'b1;
            plan.grant_resp = RESP_UC;
            e_presence      = requester_bit;
            e_owner_valid   = 1'b1;
            e_owner         = requester;
            e_dirty         = 1'b0;
            flags.up        = 1'b1;
          end else if (!other_owner) begin
            flags.mem_rd    = 1'b1;
            plan.grant_resp = RESP_SC;
            e_presence      = view_presence | requester_bit;
            e_owner_valid   = 1'b0;
            e_dirty         = 1'b0;
            flags.up        = 1'b1;
          end else begin
            flags.la        = 1'b1;
            flags.snp       = 1'b1;
            plan.snp_target = TGT_OWNER;
            if (dct_en && !info.excl) begin
              plan.snp_opcode = SNP_SHARED_FWD;
            end else if (info.opcode == REQ_READ_CLEAN) begin
              plan.snp_opcode = SNP_CLEAN;
            end else begin
              plan.snp_opcode = SNP_SHARED;
            end
            e_presence = view_presence | requester_bit;
            flags.up   = 1'b1;
          end
        end

        // ---------------------------------------------------------------------
        CLS_READ_UNIQUE: begin
          excl_clear = 1'b1;
          e_valid    = 1'b1;
          if (others == '0) begin
            flags.mem_rd    = 1'b1;
            plan.grant_resp = RESP_UC;
            e_presence      = requester_bit;
            e_owner_valid   = 1'b1;
            e_owner         = requester;
            e_dirty         = 1'b0;
          end else begin
            flags.la        = 1'b1;
            flags.snp       = 1'b1;
            plan.snp_target = TGT_OTHERS;
            if (dct_en && other_owner && (others == (NUM_RNF'(1) << owner))) begin
              plan.snp_opcode = SNP_UNIQUE_FWD;
            end else begin
              plan.snp_opcode = SNP_UNIQUE;
            end
            e_presence = view_presence | requester_bit;
          end
          flags.up = 1'b1;
        end

        // ---------------------------------------------------------------------
        CLS_READ_ONCE: begin
          if (other_owner) begin
            flags.la        = 1'b1;
            flags.snp       = 1'b1;
            plan.snp_target = TGT_OWNER;
            plan.snp_opcode = SNP_ONCE;
          end else begin
            flags.mem_rd    = 1'b1;
            plan.grant_resp = RESP_I;
          end
        end

        CLS_READ_NO_SNP: begin
          flags.mem_rd    = 1'b1;
          plan.grant_resp = RESP_I;
        end

        // ---------------------------------------------------------------------
        CLS_CLEAN_UNIQUE: begin
          flags.comp = 1'b1;
          if (excl_fail) begin
            excl_set        = 1'b1;
            plan.grant_resp = RESP_SC;
          end else begin
            excl_clear         = 1'b1;
            plan.grant_resp    = RESP_UC;
            plan.grant_err     = info.excl ? RESP_ERR_EXOK : RESP_ERR_OK;
            plan.comp_after_wr = 1'b1;
            e_valid            = 1'b1;
            flags.up           = 1'b1;
            if (others != '0) begin
              flags.la        = 1'b1;
              flags.snp       = 1'b1;
              plan.snp_target = TGT_OTHERS;
              plan.snp_opcode = SNP_CLEAN_INVALID;
              e_presence      = view_presence | requester_bit;
            end else begin
              e_presence    = requester_bit;
              e_owner_valid = 1'b1;
              e_owner       = requester;
              e_dirty       = own_owner && dirty;
            end
          end
        end

        CLS_MAKE_UNIQUE: begin
          flags.comp      = 1'b1;
          excl_clear      = 1'b1;
          plan.grant_resp = RESP_UC;
          e_valid         = 1'b1;
          flags.up        = 1'b1;
          if (others != '0) begin
            flags.snp       = 1'b1;
            plan.snp_target = TGT_OTHERS;
            plan.snp_opcode = SNP_MAKE_INVALID;
            e_presence      = view_presence | requester_bit;
          end else begin
            e_presence    = requester_bit;
            e_owner_valid = 1'b1;
            e_owner       = requester;
            e_dirty       = 1'b1;
          end
        end

        // ---------------------------------------------------------------------
        CLS_EVICT: begin
          flags.comp      = 1'b1;
          plan.grant_resp = RESP_I;
          if (listed) begin
            e_presence    = others;
            e_valid       = (others != '0);
            e_owner_valid = other_owner;
            e_dirty       = other_owner && dirty;
            flags.up      = 1'b1;
          end
        end

        CLS_COPY_BACK: begin
          flags.la   = 1'b1;
          flags.dbid = 1'b1;
          flags.wd   = 1'b1;
        end

        // ---------------------------------------------------------------------
        CLS_CLEAN_SHARED: begin
          flags.comp         = 1'b1;
          plan.grant_resp    = RESP_I;
          plan.comp_after_wr = 1'b1;
          if (other_owner) begin
            flags.la        = 1'b1;
            flags.snp       = 1'b1;
            plan.snp_target = TGT_OWNER;
            plan.snp_opcode = SNP_CLEAN_SHARED;
          end
        end

        CLS_CLEAN_INV, CLS_MAKE_INV: begin
          flags.comp         = 1'b1;
          plan.grant_resp    = RESP_I;
          plan.comp_after_wr = 1'b1;
          if (others != '0) begin
            flags.la        = (cls == CLS_CLEAN_INV);
            flags.snp       = 1'b1;
            plan.snp_target = TGT_OTHERS;
            plan.snp_opcode = (cls == CLS_CLEAN_INV) ? SNP_CLEAN_INVALID : SNP_MAKE_INVALID;
          end else if (view_hit) begin
            e_valid  = 1'b0;
            flags.up = 1'b1;
          end
        end

        CLS_WRITE_UNIQUE: begin
          excl_clear  = 1'b1;
          flags.la    = 1'b1;
          flags.dbid  = 1'b1;
          flags.wd    = 1'b1;
          flags.comp  = 1'b1;
          plan.wr_ptl = (info.opcode == REQ_WRITE_UNIQUE_PTL);
          if (others != '0) begin
            flags.snp = 1'b1;
            plan.snp_target = TGT_OTHERS;
            plan.snp_opcode = (info.opcode == REQ_WRITE_UNIQUE_FULL) ? SNP_MAKE_INVALID
                                                                     : SNP_CLEAN_INVALID;
          end else begin
            flags.mem_wr = 1'b1;
            if (view_hit) begin
              e_valid  = 1'b0;
              flags.up = 1'b1;
            end
          end
        end

        // ---------------------------------------------------------------------
        // The line and the operand take a data line each. The result is
        // written back in full whatever the snoops return.
        CLS_ATOMIC: begin
          excl_clear      = 1'b1;
          flags.la        = 1'b1;
          flags.dbid      = 1'b1;
          flags.wd        = 1'b1;
          flags.alu       = 1'b1;
          flags.mem_wr    = 1'b1;
          flags.comp      = atomic_store;
          flags.cd        = !atomic_store;
          plan.grant_resp = RESP_I;
          if (atomic_snooped != '0) begin
            flags.snp       = 1'b1;
            plan.snp_target = info.snp_me ? TGT_ALL : TGT_OTHERS;
            plan.snp_opcode = SNP_CLEAN_INVALID;
          end else begin
            flags.mem_rd = 1'b1;
            plan.rd_dmt  = 1'b0;
            if (view_hit) begin
              e_valid  = 1'b0;
              flags.up = 1'b1;
            end
          end
        end

        default: begin
          flags.comp     = 1'b1;
          plan.grant_err = RESP_ERR_NDERR;
        end
      endcase

      // Home-bound reads need a data line and CompData from the buffer. A
      // read whose way is still being back-invalidated reads through the
      // home while lines are spare, because DMT data could reach the
      // requester before the filter lists it. The early choice is taken from
      // bi_select, which leaves it off the late exclusive check that only a
      // CleanUnique needs.
      if (flags.mem_rd && (cls != CLS_ATOMIC)) begin
        early = bi_select && (!dmt_en || lines_spare);
        if (dmt_en && !early) begin
          flags.receipt = !info.exp_comp_ack;
        end else begin
          flags.la    = 1'b1;
          flags.cd    = 1'b1;
          plan.rd_dmt = 1'b0;
        end
      end
    end
  end

endmodule
