// =============================================================================
// bh_trk_table.sv : tracker entry fields, phases and progress flags
// =============================================================================

module bh_trk_table
  import bh_pkg::*;
  import bh_trk_pkg::*;
#(
    parameter int NUM_RNF = 64,
    parameter int ENTRIES = 120,
    parameter int IDX_W   = 7,
    parameter int RNF_W   = $clog2(NUM_RNF)
) (
    input logic clk,
    input logic rst_n,

    // Stage 1
    input logic                  s1_fire,
    input logic      [IDX_W-1:0] s1_idx,
    input req_info_t             s1_info,
    input pool_e                 s1_pool,
    input logic                  s1_blocked,
    input logic                  s1_to_slot,

    // Lookup phase moves
    input logic               replay_take,
    input logic [  IDX_W-1:0] replay_idx,
    input logic               demote_valid,
    input logic [  IDX_W-1:0] demote_idx,
    input logic [ENTRIES-1:0] wake,
    input logic [ENTRIES-1:0] bi_unblock,
    input logic               byp_valid,
    input logic [  IDX_W-1:0] byp_idx,
    input logic [  IDX_W-1:0] byp_read_idx,

    // Stage 4 decision
    input logic                 s4_valid,
    input logic   [  IDX_W-1:0] s4_idx,
    input phase_e               s4_phase,
    input flags_t               s4_flags,
    input plan_t                s4_plan,
    input logic                 s4_e_write,
    input logic                 s4_e_valid,
    input logic   [NUM_RNF-1:0] s4_e_presence,
    input logic                 s4_e_owner_valid,
    input logic   [  RNF_W-1:0] s4_e_owner,
    input logic                 s4_e_dirty,
    input logic                 s4_listed,
    input logic                 s4_bi_block,
    input logic                 s4_early,

    // Back-invalidation allocation
    input logic                 bi_valid,
    input logic   [  IDX_W-1:0] bi_idx,
    input logic   [  QOS_W-1:0] bi_qos,
    input flags_t               bi_flags,
    input plan_t                bi_plan,
    input logic   [NUM_RNF-1:0] bi_e_presence,
    input logic                 bi_e_owner_valid,
    input logic   [  RNF_W-1:0] bi_e_owner,
    input logic                 bi_e_dirty,

    // Snoop summary resolution
    input logic                    res_valid,
    input logic      [  IDX_W-1:0] res_idx,
    input flags_t                  res_flags,
    // Only the fields a summary may change are read
    /* verilator lint_off UNUSEDSIGNAL */
    input plan_t                   res_plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    res_e_write,
    input logic                    res_e_valid,
    input logic      [NUM_RNF-1:0] res_e_presence,
    input logic                    res_e_owner_valid,
    input logic      [  RNF_W-1:0] res_e_owner,
    input logic                    res_e_dirty,
    input resp_err_e               res_err,

    // Write data resolution
    input logic                 wd_valid,
    input logic   [  IDX_W-1:0] wd_idx,
    input flags_t               wd_flags,
    input logic                 wd_e_write,
    input logic                 wd_e_valid,
    input logic   [NUM_RNF-1:0] wd_e_presence,
    input logic                 wd_e_owner_valid,
    input logic   [  RNF_W-1:0] wd_e_owner,
    input logic                 wd_e_dirty,

    // Line full in the data buffer
    input logic             full_valid,
    input logic [IDX_W-1:0] full_idx,

    // Completion events
    input logic                  rd_done_valid,
    input logic      [IDX_W-1:0] rd_done_idx,
    input resp_err_e             rd_done_err,
    input logic                  receipt_valid,
    input logic      [IDX_W-1:0] receipt_idx,
    input logic                  wr_comp_valid,
    input logic      [IDX_W-1:0] wr_comp_idx,
    input logic                  cd_done_valid,
    input logic      [IDX_W-1:0] cd_done_idx,
    input logic                  ack0_valid,
    input logic      [IDX_W-1:0] ack0_idx,
    input logic                  ack1_valid,
    input logic      [IDX_W-1:0] ack1_idx,

    // Channel transfers
    input logic             snp_take,
    input logic [IDX_W-1:0] snp_idx,
    input logic             mem_take,
    input logic [IDX_W-1:0] mem_idx,
    input logic             mem_is_rd,
    input logic             la_take,
    input logic [IDX_W-1:0] la_idx,
    input logic             la_second_take,
    input logic [IDX_W-1:0] la_second_idx,
    input logic             offer_valid,
    input logic [IDX_W-1:0] offer_idx,
    input logic             cd_take,
    input logic [IDX_W-1:0] cd_idx,
    input logic             rsp_take,
    input logic [IDX_W-1:0] rsp_idx,
    input logic             rsp_is_dbid,
    input logic             up_take,
    input logic [IDX_W-1:0] up_idx,
    input logic             at_take,
    input logic [IDX_W-1:0] at_idx,
    input logic             at_done_valid,
    input logic [IDX_W-1:0] at_done_idx,

    // Retirement
    input logic             req_retire_valid,
    input logic [IDX_W-1:0] req_retire_idx,
    input logic             bi_retire_valid,
    input logic [IDX_W-1:0] bi_retire_idx,

    // Entry state
    output logic       [ENTRIES-1:0] live,
    output logic       [ENTRIES-1:0] ready_vec,
    output phase_e                   phase        [ENTRIES],
    output flags_t                   flags        [ENTRIES],
    output req_info_t                info         [ENTRIES],
    output pool_e                    pool         [ENTRIES],
    output req_class_e               cls          [ENTRIES],
    output plan_t                    plan         [ENTRIES],
    output logic       [ENTRIES-1:0] e_valid,
    output logic       [NUM_RNF-1:0] e_presence   [ENTRIES],
    output logic       [ENTRIES-1:0] e_owner_valid,
    output logic       [  RNF_W-1:0] e_owner      [ENTRIES],
    output logic       [ENTRIES-1:0] e_dirty,
    output logic       [ENTRIES-1:0] listed,
    output logic       [ENTRIES-1:0] has_line,
    output resp_err_e                data_err     [ENTRIES],
    output logic       [  IDX_W-1:0] bi_owner     [ENTRIES],
    output logic       [ENTRIES-1:0] blocked,
    output logic       [ENTRIES-1:0] early,

    // Channel requests
    output logic [ENTRIES-1:0] want_snp,
    output logic [ENTRIES-1:0] want_mem_rd,
    output logic [ENTRIES-1:0] want_mem_wr,
    output logic [ENTRIES-1:0] want_la,
    output logic [ENTRIES-1:0] want_cd,
    output logic [ENTRIES-1:0] want_rsp,
    output logic [ENTRIES-1:0] want_up,
    output logic [ENTRIES-1:0] want_at,
    output logic [ENTRIES-1:0] done
);

  // ===========================================================================
  // Per entry
  // ===========================================================================
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    localparam logic [IDX_W-1:0] ME = IDX_W'(e);
    logic   hit_s1;
    logic   hit_s4;
    logic   hit_bi;
    logic   hit_res;
    logic   hit_wd;
    logic   hit_full;
    flags_t set_mask;
    flags_t clear_mask;
    flags_t flags_next;
    logic   active;
    logic   read_active;
    logic   bi_block;
    logic   early_read;
    logic   offered;
    logic   byp_hold;
    logic   la_got;

    assign hit_s1   = s1_fire && (s1_idx == ME);
    assign hit_s4   = s4_valid && (s4_idx == ME);
    assign hit_bi   = bi_valid && (bi_idx == ME);
    assign hit_res  = res_valid && (res_idx == ME);
    assign hit_wd   = wd_valid && (wd_idx == ME);
    assign hit_full = full_valid && (full_idx == ME);
    assign la_got   = (la_take && (la_idx == ME)) || (la_second_take && (la_second_idx == ME));
    assign active   = (phase[e] == PH_ACTIVE) && !bi_block && !byp_hold;

    // A read behind a back-invalidation takes its line and reads through the
    // home at once. Everything else waits for the way.
    assign read_active = (phase[e] == PH_ACTIVE) && (!bi_block || early_read) && !byp_hold;

    // The arbiters leave an entry alone in the cycle that the bypass offers
    // it, and a read that the bypass carries beside its back-invalidation
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        byp_hold <= 1'b0;
      end else begin
        byp_hold <= byp_valid && ((byp_idx == ME) || (byp_read_idx == ME));
      end
    end

    // -------------------------------------------------------------------------
    // Flag updates
    // -------------------------------------------------------------------------
    always_comb begin
      set_mask   = FLAGS_NONE;
      clear_mask = FLAGS_NONE;

      if (hit_s4) begin
        set_mask = set_mask | s4_flags;
      end
      if (hit_bi) begin
        set_mask = set_mask | bi_flags;
      end
      if (hit_res) begin
        set_mask            = set_mask | res_flags;
        clear_mask.snp_wait = 1'b1;
      end
      if (hit_wd) begin
        set_mask      = set_mask | wd_flags;
        clear_mask.wd = 1'b1;
      end

      if (rd_done_valid && (rd_done_idx == ME)) begin
        clear_mask.rd_wait = 1'b1;
        // An atomic whose line read fails with NDERR does not run. Partial
        // snoop data is still written, as WriteNoSnpPtl, so no dirty byte is lost.
        if ((cls[e] == CLS_ATOMIC) && (rd_done_err == RESP_ERR_NDERR)) begin
          clear_mask.alu    = 1'b1;
          clear_mask.mem_wr = !plan[e].wr_ptl;
        end
        // The requester keeps no line answered NDERR, so a ReadUnique writes
        // back the partial snoop data that it would have passed on
        if ((cls[e] == CLS_READ_UNIQUE) && (rd_done_err == RESP_ERR_NDERR)) begin
          set_mask.mem_wr = plan[e].wr_ptl;
        end
      end
      if (receipt_valid && (receipt_idx == ME)) begin
        clear_mask.receipt = 1'b1;
      end
      if (wr_comp_valid && (wr_comp_idx == ME)) begin
        clear_mask.wr_comp = 1'b1;
      end
      if (cd_done_valid && (cd_done_idx == ME)) begin
        clear_mask.cd_wait = 1'b1;
      end
      if ((ack0_valid && (ack0_idx == ME)) || (ack1_valid && (ack1_idx == ME))) begin
        clear_mask.ack = 1'b1;
      end

      if (snp_take && (snp_idx == ME)) begin
        clear_mask.snp    = 1'b1;
        set_mask.snp_wait = 1'b1;
      end
      if (mem_take && (mem_idx == ME)) begin
        if (mem_is_rd) begin
          clear_mask.mem_rd = 1'b1;
          set_mask.rd_wait  = set_mask.rd_wait || !plan[e].rd_dmt;
        end else begin
          clear_mask.mem_wr = 1'b1;
          set_mask.wr_comp  = 1'b1;
        end
      end
      if (la_got) begin
        clear_mask.la = 1'b1;
      end
      if (cd_take && (cd_idx == ME)) begin
        clear_mask.cd    = 1'b1;
        set_mask.cd_wait = 1'b1;
      end
      if (rsp_take && (rsp_idx == ME)) begin
        if (rsp_is_dbid) begin
          clear_mask.dbid = 1'b1;
        end else begin
          clear_mask.comp = 1'b1;
        end
      end
      if (up_take && (up_idx == ME)) begin
        clear_mask.up = 1'b1;
      end
      if (at_take && (at_idx == ME)) begin
        clear_mask.alu    = 1'b1;
        set_mask.alu_wait = 1'b1;
      end
      if (at_done_valid && (at_done_idx == ME)) begin
        clear_mask.alu_wait = 1'b1;
      end

      flags_next = (flags[e] & ~clear_mask) | set_mask;
    end

    // -------------------------------------------------------------------------
    // Phase and flags
    // -------------------------------------------------------------------------
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase[e]    <= PH_IDLE;
        flags[e]    <= FLAGS_NONE;
        has_line[e] <= 1'b0;
        data_err[e] <= RESP_ERR_OK;
        bi_block    <= 1'b0;
        early_read  <= 1'b0;
        offered     <= 1'b0;
      end else begin
        flags[e] <= flags_next;
        if (bi_unblock[e]) begin
          bi_block <= 1'b0;
        end

        if ((phase[e] != PH_IDLE) && (phase[e] != PH_ACTIVE) && (phase[e] != PH_LOOKUP)
            && wake[e]) begin
          phase[e] <= PH_READY;
        end
        if (replay_take && (replay_idx == ME)) begin
          phase[e] <= PH_LOOKUP;
        end
        if (demote_valid && (demote_idx == ME)) begin
          phase[e] <= PH_READY;
        end
        if (hit_s4) begin
          phase[e]   <= s4_phase;
          bi_block   <= s4_bi_block;
          early_read <= s4_early;
          offered    <= 1'b0;
        end
        if (offer_valid && (offer_idx == ME)) begin
          offered <= 1'b1;
        end
        if (up_take && (up_idx == ME)) begin
          offered <= 1'b0;
        end
        if (la_got) begin
          has_line[e] <= 1'b1;
        end
        if (hit_res && (res_err != RESP_ERR_OK)) begin
          data_err[e] <= res_err;
        end
        if (rd_done_valid && (rd_done_idx == ME) && (rd_done_err != RESP_ERR_OK)) begin
          data_err[e] <= rd_done_err;
        end
        if ((req_retire_valid && (req_retire_idx == ME))
            || (bi_retire_valid && (bi_retire_idx == ME))) begin
          phase[e]    <= PH_IDLE;
          has_line[e] <= 1'b0;
        end
        if (hit_bi) begin
          phase[e]    <= PH_ACTIVE;
          has_line[e] <= 1'b0;
          data_err[e] <= RESP_ERR_OK;
          early_read  <= 1'b0;
          offered     <= 1'b0;
        end
        if (hit_s1) begin
          phase[e]    <= s1_blocked ? PH_CHAIN : (s1_to_slot ? PH_LOOKUP : PH_READY);
          flags[e]    <= '{ack: s1_info.exp_comp_ack, default: 1'b0};
          has_line[e] <= 1'b0;
          data_err[e] <= RESP_ERR_OK;
          bi_block    <= 1'b0;
          early_read  <= 1'b0;
          offered     <= 1'b0;
        end
      end
    end

    assign blocked[e] = bi_block;
    assign early[e]   = early_read;

    // -------------------------------------------------------------------------
    // Fields
    // -------------------------------------------------------------------------
    always_ff @(posedge clk) begin
      if (hit_s1) begin
        info[e] <= s1_info;
        pool[e] <= s1_pool;
        cls[e]  <= req_class(s1_info.opcode);
      end
      if (hit_bi) begin
        info[e]          <= '{qos: bi_qos, default: '0};
        pool[e]          <= POOL_SHARED;
        cls[e]           <= CLS_BACK_INV;
        bi_owner[e]      <= s4_idx;
        plan[e]          <= bi_plan;
        e_valid[e]       <= 1'b0;
        e_presence[e]    <= bi_e_presence;
        e_owner_valid[e] <= bi_e_owner_valid;
        e_owner[e]       <= bi_e_owner;
        e_dirty[e]       <= bi_e_dirty;
      end
      if (hit_s4) begin
        plan[e]   <= s4_plan;
        listed[e] <= s4_listed;
        if (s4_e_write) begin
          e_valid[e]       <= s4_e_valid;
          e_presence[e]    <= s4_e_presence;
          e_owner_valid[e] <= s4_e_owner_valid;
          e_owner[e]       <= s4_e_owner;
          e_dirty[e]       <= s4_e_dirty;
        end
      end
      if (hit_res) begin
        if (res_plan.rd_write) begin
          plan[e].rd_dmt <= res_plan.rd_dmt;
        end
        // An atomic keeps whether its snoop data was partial, and a
        // WriteUnique whose line was already reported full stays full
        if (cls[e] == CLS_WRITE_UNIQUE) begin
          plan[e].wr_ptl <= plan[e].wr_ptl && res_plan.wr_ptl;
        end else if (res_plan.wr_write || (cls[e] == CLS_ATOMIC)
                     || (cls[e] == CLS_READ_UNIQUE)) begin
          plan[e].wr_ptl <= res_plan.wr_ptl;
        end
        if (res_plan.grant_write) begin
          plan[e].grant_resp <= res_plan.grant_resp;
        end
        if (res_e_write) begin
          e_valid[e]       <= res_e_valid;
          e_presence[e]    <= res_e_presence;
          e_owner_valid[e] <= res_e_owner_valid;
          e_owner[e]       <= res_e_owner;
          e_dirty[e]       <= res_e_dirty;
        end
      end
      // A result line is always written in full
      if (at_take && (at_idx == ME)) begin
        plan[e].wr_ptl <= 1'b0;
      end
      // A merge whose memory read fails with NDERR writes only the snooped bytes
      if (rd_done_valid && (rd_done_idx == ME) && (rd_done_err == RESP_ERR_NDERR)) begin
        plan[e].wr_ptl <= 1'b1;
      end
      // Requester and snoop bytes that cover the line go in full. The report
      // of the last flit comes with the write data event at the latest, and
      // the memory write waits for both that and the snoop summary.
      if (hit_full && (cls[e] == CLS_WRITE_UNIQUE)) begin
        plan[e].wr_ptl <= 1'b0;
      end
      if (hit_wd && wd_e_write) begin
        e_valid[e]       <= wd_e_valid;
        e_presence[e]    <= wd_e_presence;
        e_owner_valid[e] <= wd_e_owner_valid;
        e_owner[e]       <= wd_e_owner;
        e_dirty[e]       <= wd_e_dirty;
      end
    end

    // -------------------------------------------------------------------------
    // Channel requests
    // -------------------------------------------------------------------------
    logic rd_busy;
    logic snp_busy;
    logic alu_busy;
    logic atomic_hold;
    logic forwards;
    logic write_held;
    logic issue_held;

    assign snp_busy = flags[e].snp || flags[e].snp_wait;
    assign rd_busy = flags[e].mem_rd || flags[e].rd_wait;
    assign alu_busy = flags[e].alu || flags[e].alu_wait;

    // A flit that can give the requester the line or a permission waits for
    // the filter write that lists it. Flits that the stage 4 bypass has
    // already offered stay offered.
    assign forwards   = (plan[e].snp_opcode == SNP_SHARED_FWD) || (plan[e].snp_opcode == SNP_UNIQUE_FWD);
    assign write_held = flags[e].up;
    assign issue_held = write_held && !offered;

    // An atomic answers only after its operand and line are in and the
    // operation has run
    assign atomic_hold = (cls[e] == CLS_ATOMIC) && (flags[e].wd || alu_busy || rd_busy || snp_busy);

    assign live[e] = (phase[e] != PH_IDLE);
    assign ready_vec[e] = (phase[e] == PH_READY);
    assign want_la[e] = read_active && flags[e].la;
    assign want_snp[e] = active && flags[e].snp && !flags[e].la && !(forwards && issue_held);
    assign want_mem_rd[e] = read_active && flags[e].mem_rd && !flags[e].la && !snp_busy
                         && !(plan[e].rd_dmt && issue_held);
    assign want_mem_wr[e] = active && flags[e].mem_wr && !flags[e].la && !snp_busy && !rd_busy
                         && !flags[e].wd && !alu_busy;
    assign want_cd[e] = active && flags[e].cd && !flags[e].la && !snp_busy && !rd_busy
                     && !atomic_hold && !write_held;
    assign want_rsp[e]    = active && ((flags[e].dbid && !flags[e].la)
        || (flags[e].comp && !flags[e].dbid && !snp_busy && !atomic_hold && !write_held
            && (!plan[e].comp_after_wr || (!flags[e].mem_wr && !flags[e].wr_comp && !rd_busy))));
    assign want_up[e] = active && flags[e].up;
    assign want_at[e] = active && flags[e].alu && !flags[e].la && !snp_busy && !rd_busy
                     && !flags[e].wd;
    assign done[e] = active && (flags[e] == FLAGS_NONE);
  end

endmodule
