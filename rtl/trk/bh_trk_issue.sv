// =============================================================================
// bh_trk_issue.sv : per-channel arbiters, stage 4 bypass and retirement
// =============================================================================

module bh_trk_issue
  import bh_pkg::*;
  import bh_trk_pkg::*;
#(
    parameter int NUM_RNF  = 64,
    parameter int SF_SETS  = 4096,
    parameter int SF_WAYS  = 16,
    parameter int TRACKERS = 96,
    parameter int ENTRIES  = 120,
    parameter int IDX_W    = 7,
    parameter int SET_W    = $clog2(SF_SETS),
    parameter int WAY_W    = $clog2(SF_WAYS),
    parameter int RNF_W    = $clog2(NUM_RNF)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [NODEID_W-1:0] node_id,

    // Entry state
    input logic       [LINE_ADDR_W-1:0] line         [ENTRIES],
    input logic       [      SET_W-1:0] set          [ENTRIES],
    input logic       [      WAY_W-1:0] pin_way      [ENTRIES],
    input req_info_t                    info         [ENTRIES],
    input req_class_e                   cls          [ENTRIES],
    input plan_t                        plan         [ENTRIES],
    input flags_t                       flags        [ENTRIES],
    input logic       [    ENTRIES-1:0] e_valid,
    input logic       [    NUM_RNF-1:0] e_presence   [ENTRIES],
    input logic       [    ENTRIES-1:0] e_owner_valid,
    input logic       [      RNF_W-1:0] e_owner      [ENTRIES],
    input logic       [    ENTRIES-1:0] e_dirty,
    input logic       [    ENTRIES-1:0] has_line,
    input resp_err_e                    data_err     [ENTRIES],
    input logic       [    ENTRIES-1:0] want_snp,
    input logic       [    ENTRIES-1:0] want_mem_rd,
    input logic       [    ENTRIES-1:0] want_mem_wr,
    input logic       [    ENTRIES-1:0] want_la,
    input logic       [    ENTRIES-1:0] want_cd,
    input logic       [    ENTRIES-1:0] want_rsp,
    input logic       [    ENTRIES-1:0] want_up,
    input logic       [    ENTRIES-1:0] want_at,
    input logic       [    ENTRIES-1:0] done,

    // Stage 4 bypass
    input logic                        s4_valid,
    input logic      [      IDX_W-1:0] s4_idx,
    input logic      [LINE_ADDR_W-1:0] s4_line,
    input req_info_t                   s4_info,
    // Only the flags that can bypass are read
    /* verilator lint_off UNUSEDSIGNAL */
    input flags_t                      s4_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input plan_t                       s4_plan,
    input logic      [    NUM_RNF-1:0] s4_e_presence,
    input logic      [      RNF_W-1:0] s4_e_owner,
    input logic      [      IDX_W-1:0] s4_read_idx,
    input logic      [LINE_ADDR_W-1:0] s4_read_line,
    input req_info_t                   s4_read_info,
    input plan_t                       s4_read_plan,
    input logic                        s4_read_mem,
    input logic                        s4_read_second,
    input logic                        s4_read_up,

    // Transfers
    output logic             snp_take,
    output logic [IDX_W-1:0] snp_idx,
    output logic             mem_take,
    output logic [IDX_W-1:0] mem_idx,
    output logic             mem_is_rd,
    output logic             la_take,
    output logic [IDX_W-1:0] la_idx,
    output logic             la_second_take,
    output logic             offer_valid,
    output logic [IDX_W-1:0] offer_idx,
    output logic             cd_take,
    output logic [IDX_W-1:0] cd_idx,
    output logic             rsp_take,
    output logic [IDX_W-1:0] rsp_idx,
    output logic             rsp_is_dbid,
    output logic             up_take,
    output logic [IDX_W-1:0] up_idx,
    output logic             at_take,
    output logic [IDX_W-1:0] at_idx,

    // Retirement
    output logic             req_retire_valid,
    output logic [IDX_W-1:0] req_retire_idx,
    output logic             bi_retire_valid,
    output logic [IDX_W-1:0] bi_retire_idx,
    output logic             req_pick_valid,
    output logic [IDX_W-1:0] req_pick_idx,
    output logic             bi_pick_valid,
    output logic [IDX_W-1:0] bi_pick_idx,

    // Snoop jobs
    output logic                          job_valid,
    input  logic                          job_ready,
    output logic        [      IDX_W-1:0] job_idx,
    output snp_opcode_e                   job_opcode,
    output logic        [    NUM_RNF-1:0] job_targets,
    output logic        [LINE_ADDR_W-1:0] job_line,
    output logic        [   NODEID_W-1:0] job_fwd_nid,
    output logic        [    TXNID_W-1:0] job_fwd_txn_id,
    output logic                          job_ret_to_src,
    output logic                          job_dngtsd,
    output logic        [      QOS_W-1:0] job_qos,

    // Memory requests
    output logic                        req_valid,
    input  logic                        req_ready,
    output mem_kind_e                   req_kind,
    output logic      [      IDX_W-1:0] req_idx,
    output logic      [LINE_ADDR_W-1:0] req_line,
    output logic      [      QOS_W-1:0] req_qos,
    output logic      [   NODEID_W-1:0] req_return_nid,
    output logic      [    TXNID_W-1:0] req_return_txn_id,
    output logic      [     RESP_W-1:0] req_resp,
    output resp_err_e                   req_resp_err,
    output logic                        req_receipt,

    // Data lines and CompData
    output logic                     la_valid,
    input  logic                     la_ready,
    output logic      [   IDX_W-1:0] la_idx_out,
    output logic                     la_reserved,
    output logic                     la_pair,
    output logic                     la_second_valid,
    input  logic                     la_second_ready,
    output logic      [   IDX_W-1:0] la_second_idx,
    output logic                     lf_valid,
    output logic      [   IDX_W-1:0] lf_idx,
    output logic                     lf_second_valid,
    output logic      [   IDX_W-1:0] lf_second_idx,
    output logic                     cd_valid,
    input  logic                     cd_ready,
    output logic      [   IDX_W-1:0] cd_idx_out,
    output logic      [NODEID_W-1:0] cd_tgt_id,
    output logic      [ TXNID_W-1:0] cd_txn_id,
    output logic      [  RESP_W-1:0] cd_resp,
    output resp_err_e                cd_resp_err,
    output logic      [   QOS_W-1:0] cd_qos,

    // Atomic operations
    output logic                     at_valid,
    input  logic                     at_ready,
    output logic [ REQ_OPCODE_W-1:0] at_opcode,
    output logic [       SIZE_W-1:0] at_size,
    output logic [LINE_OFFSET_W-1:0] at_offset,
    output logic                     at_endian,

    // Responses
    output logic      rsp_valid,
    input  logic      rsp_ready,
    output rsp_flit_t rsp_flit,

    // Filter writes
    output logic                   up_valid,
    input  logic                   up_ready,
    output logic [      SET_W-1:0] up_set,
    output logic [      WAY_W-1:0] up_way,
    output logic                   up_entry_valid,
    output logic [LINE_ADDR_W-1:0] up_line,
    output logic [    NUM_RNF-1:0] up_presence,
    output logic                   up_owner_valid,
    output logic [      RNF_W-1:0] up_owner,
    output logic                   up_dirty,
    output logic                   up_touch
);

  localparam int BI_ENTRIES = ENTRIES - TRACKERS;
  localparam int BI_W = (BI_ENTRIES > 1) ? $clog2(BI_ENTRIES) : 1;
  localparam int BI_SLOTS = 2 ** BI_W;
  localparam int TRK_W = $clog2(TRACKERS);

  logic [ENTRIES-1:0] want_mem;
  logic               snp_arb_valid;
  logic [  IDX_W-1:0] snp_arb_idx;
  logic               mem_arb_valid;
  logic [  IDX_W-1:0] mem_arb_idx;
  logic               la_arb_valid;
  logic [  IDX_W-1:0] la_arb_idx;
  logic [  IDX_W-1:0] la_arb_next;
  logic               la_arb_pair;
  logic               cd_arb_valid;
  logic [  IDX_W-1:0] cd_arb_idx;
  logic               rsp_arb_valid;
  logic [  IDX_W-1:0] rsp_arb_idx;
  logic               up_arb_valid;
  logic [  IDX_W-1:0] up_arb_idx;
  logic               at_arb_valid;
  logic [  IDX_W-1:0] at_arb_idx;

  logic               la_arb_take;
  logic               up_go;
  logic               s5_fwd_up;
  logic               snp_arb_take;
  logic               mem_arb_take;
  logic               la_bypass;
  logic               snp_bypass;
  logic               mem_bypass;
  logic               la_busy_next;
  logic               snp_busy_next;
  logic               mem_busy_next;
  // Next-cycle state that only some channels read
  /* verilator lint_off UNUSEDSIGNAL */
  logic               cd_busy_next;
  logic               rsp_busy_next;
  logic               up_busy_next;
  logic               at_busy_next;
  logic [  IDX_W-1:0] snp_arb_next;
  logic [  IDX_W-1:0] mem_arb_next;
  logic [  IDX_W-1:0] cd_arb_next;
  logic [  IDX_W-1:0] rsp_arb_next;
  logic [  IDX_W-1:0] up_arb_next;
  logic [  IDX_W-1:0] at_arb_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign want_mem = want_mem_rd | want_mem_wr;

  // ===========================================================================
  // Index-addressed copies
  // ===========================================================================
  // Padded to a power of two so that reads by an index stay in range
  localparam int SLOTS = 2 ** IDX_W;

  logic       [      SLOTS-1:0] e_valid_slot;
  logic       [      SLOTS-1:0] e_owner_valid_slot;
  logic       [      SLOTS-1:0] e_dirty_slot;
  logic       [      SLOTS-1:0] has_line_slot;
  logic       [      SLOTS-1:0] want_mem_rd_slot;
  logic       [LINE_ADDR_W-1:0] line_slot          [SLOTS];
  logic       [      SET_W-1:0] set_slot           [SLOTS];
  logic       [      WAY_W-1:0] pin_way_slot       [SLOTS];
  req_info_t                    info_slot          [SLOTS];
  req_class_e                   cls_slot           [SLOTS];
  plan_t                        plan_slot          [SLOTS];
  flags_t                       flags_slot         [SLOTS];
  logic       [    NUM_RNF-1:0] e_presence_slot    [SLOTS];
  logic       [      RNF_W-1:0] e_owner_slot       [SLOTS];
  resp_err_e                    data_err_slot      [SLOTS];

  assign e_valid_slot = SLOTS'(e_valid);
  assign e_owner_valid_slot = SLOTS'(e_owner_valid);
  assign e_dirty_slot = SLOTS'(e_dirty);
  assign has_line_slot = SLOTS'(has_line);
  assign want_mem_rd_slot = SLOTS'(want_mem_rd);

  for (genvar e = 0; e < SLOTS; e++) begin : g_slot
    if (e < ENTRIES) begin : g_used
      assign line_slot[e] = line[e];
      assign set_slot[e] = set[e];
      assign pin_way_slot[e] = pin_way[e];
      assign info_slot[e] = info[e];
      assign cls_slot[e] = cls[e];
      assign plan_slot[e] = plan[e];
      assign flags_slot[e] = flags[e];
      assign e_presence_slot[e] = e_presence[e];
      assign e_owner_slot[e] = e_owner[e];
      assign data_err_slot[e] = data_err[e];
    end else begin : g_spare
      assign line_slot[e] = '0;
      assign set_slot[e] = '0;
      assign pin_way_slot[e] = '0;
      assign info_slot[e] = '0;
      assign cls_slot[e] = CLS_UNSUPPORTED;
      assign plan_slot[e] = '0;
      assign flags_slot[e] = '0;
      assign e_presence_slot[e] = '0;
      assign e_owner_slot[e] = '0;
      assign data_err_slot[e] = RESP_ERR_OK;
    end
  end

  logic                        s5_valid;
  logic      [      IDX_W-1:0] s5_idx;
  logic      [LINE_ADDR_W-1:0] s5_line;
  // The memory fields of these travel in the read copies below
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t                   s5_info;
  plan_t                       s5_plan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    NUM_RNF-1:0] s5_presence;
  logic      [      RNF_W-1:0] s5_owner;
  logic                        s5_la;
  logic                        s5_snp;
  logic                        s5_mem;
  logic                        s5_second;
  logic                        s5_up;
  logic      [      IDX_W-1:0] s5_read_idx;
  logic      [LINE_ADDR_W-1:0] s5_read_line;
  req_info_t                   s5_read_info;
  plan_t                       s5_read_plan;
  logic                        second_bypass;
  logic                        second_taken;
  logic                        mem_line_ok;
  logic                        la_go;
  logic                        snp_go;
  logic                        mem_go;
  logic                        la_byp_taken;
  logic                        snp_byp_taken;
  logic                        mem_byp_taken;

  // ===========================================================================
  // Arbiters
  // ===========================================================================
  // Each channel offers a pick made in the previous cycle. A bypass offer that
  // stalls is loaded into the pick so that it stays presented.
  bh_trk_rr_pick #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_snp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_snp),
      .take       (snp_arb_take),
      .force_valid(snp_bypass && !job_ready),
      .force_idx  (s5_idx),
      .valid      (snp_arb_valid),
      .idx        (snp_arb_idx),
      .next_idx   (snp_arb_next),
      .next_busy  (snp_busy_next)
  );

  bh_trk_rr_pick #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_mem_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_mem),
      .take       (mem_arb_take),
      .force_valid(mem_bypass && !req_ready),
      .force_idx  (s5_read_idx),
      .valid      (mem_arb_valid),
      .idx        (mem_arb_idx),
      .next_idx   (mem_arb_next),
      .next_busy  (mem_busy_next)
  );

  bh_trk_rr_pick #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_la_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_la),
      .take       (la_arb_take),
      .force_valid(la_bypass && !la_ready),
      .force_idx  (s5_idx),
      .valid      (la_arb_valid),
      .idx        (la_arb_idx),
      .next_idx   (la_arb_next),
      .next_busy  (la_busy_next)
  );

  bh_trk_rr_pick #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_cd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_cd),
      .take       (cd_take),
      .force_valid(1'b0),
      .force_idx  ('0),
      .valid      (cd_arb_valid),
      .idx        (cd_arb_idx),
      .next_idx   (cd_arb_next),
      .next_busy  (cd_busy_next)
  );

  bh_trk_rr_pick #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_rsp),
      .take       (rsp_take),
      .force_valid(1'b0),
      .force_idx  ('0),
      .valid      (rsp_arb_valid),
      .idx        (rsp_arb_idx),
      .next_idx   (rsp_arb_next),
      .next_busy  (rsp_busy_next)
  );

  bh_trk_rr_pick #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_up_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_up),
      .take       (up_take),
      .force_valid(1'b0),
      .force_idx  ('0),
      .valid      (up_arb_valid),
      .idx        (up_arb_idx),
      .next_idx   (up_arb_next),
      .next_busy  (up_busy_next)
  );

  bh_trk_rr_pick #(
      .N    (ENTRIES),
      .IDX_W(IDX_W)
  ) u_at_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_at),
      .take       (at_take),
      .force_valid(1'b0),
      .force_idx  ('0),
      .valid      (at_arb_valid),
      .idx        (at_arb_idx),
      .next_idx   (at_arb_next),
      .next_busy  (at_busy_next)
  );

  // ===========================================================================
  // Stage 4 bypass
  // ===========================================================================
  // The stage 4 actions are registered and offered in the next cycle, but only
  // on a channel whose arbiter holds no pick for that cycle. The entry's flags
  // are already in the table, so an offer that is not taken falls back to the
  // arbiter, which keeps a stalled offer presented. The memory request is
  // registered apart, because beside a back-invalidation it belongs to the
  // request, not to the entry that the other channels carry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      up_go    <= 1'b0;
      la_go    <= 1'b0;
      snp_go   <= 1'b0;
      mem_go   <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      up_go    <= !up_busy_next;
      la_go    <= !la_busy_next;
      snp_go   <= !snp_busy_next;
      mem_go   <= !mem_busy_next;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_idx      <= s4_idx;
      s5_line     <= s4_line;
      s5_info     <= s4_info;
      s5_plan     <= s4_plan;
      s5_presence <= s4_e_presence;
      s5_owner    <= s4_e_owner;
      s5_la       <= s4_flags.la;
      s5_snp      <= s4_flags.snp;
      s5_mem      <= s4_read_mem;
      s5_second   <= s4_read_second;
      s5_up       <= s4_read_up;
      s5_fwd_up   <= s4_read_up && ((s4_plan.snp_opcode == SNP_SHARED_FWD)
                                 || (s4_plan.snp_opcode == SNP_UNIQUE_FWD));
      s5_read_idx  <= s4_read_idx;
      s5_read_line <= s4_read_line;
      s5_read_info <= s4_read_info;
      s5_read_plan <= s4_read_plan;
    end
  end

  // A DMT read or forwarding snoop goes ahead of its decision's filter write
  // only while the filter write port was idle, so that the write is queued
  // within a few cycles. Otherwise it waits in the arbiters for the write.

  // The second allocation is offered only while the arbiter holds no pick,
  // so it never meets an atomic's pair
  assign second_bypass = s5_valid && s5_second && la_go;
  assign second_taken  = second_bypass && la_second_ready;
  assign mem_line_ok   = s5_second ? second_taken : (!s5_la || la_byp_taken);

  assign la_bypass     = s5_valid && s5_la && la_go;
  assign la_byp_taken  = la_bypass && la_ready;
  assign snp_bypass    = s5_valid && s5_snp && snp_go && (!s5_la || la_byp_taken)
                      && (!s5_fwd_up || up_go);
  assign snp_byp_taken = snp_bypass && job_ready;
  assign mem_bypass    = s5_valid && s5_mem && mem_go && mem_line_ok
                      && (!(s5_up && s5_read_plan.rd_dmt) || up_go);
  assign mem_byp_taken = mem_bypass && req_ready;

  // A flit offered ahead of its filter write stays offered if it stalls
  assign offer_valid   = s5_valid && s5_up && (mem_bypass || snp_bypass);
  assign offer_idx     = s5_read_idx;

  // ===========================================================================
  // Data line allocation
  // ===========================================================================
  logic [IDX_W-1:0] la_sel;

  assign la_sel      = la_arb_idx;
  assign la_arb_take = la_arb_valid && !la_bypass && la_ready;
  assign la_take     = la_arb_take || la_byp_taken;
  assign la_idx      = la_bypass ? s5_idx : la_sel;
  assign la_valid    = la_arb_valid || la_bypass;
  assign la_idx_out  = la_idx;
  assign la_reserved = (int'(la_idx_out) >= TRACKERS);
  assign la_pair     = la_bypass ? is_atomic(s5_info.opcode) : la_arb_pair;

  assign la_second_valid = second_bypass;
  assign la_second_idx   = s5_read_idx;
  assign la_second_take  = second_taken;

  // The pair test of the arbiter's pick is read from the table a cycle ahead,
  // with the pick, to keep the class mux off the allocation and bypass paths.
  // An entry's class is written only when it is allocated, long before it asks.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      la_arb_pair <= 1'b0;
    end else begin
      la_arb_pair <= (cls_slot[la_arb_next] == CLS_ATOMIC);
    end
  end

  // ===========================================================================
  // Snoop jobs
  // ===========================================================================
  logic        [   IDX_W-1:0] snp_sel;
  logic        [NODEID_W-1:0] snp_src;
  logic        [ NUM_RNF-1:0] snp_requester_bit;
  logic        [ NUM_RNF-1:0] snp_presence;
  logic        [   RNF_W-1:0] snp_owner;
  snp_target_e                snp_target;
  logic                       job_fwd;

  assign snp_sel = snp_arb_idx;
  assign snp_arb_take = snp_arb_valid && !snp_bypass && job_ready;
  assign snp_take = snp_arb_take || snp_byp_taken;
  assign snp_idx = job_idx;

  assign job_valid = snp_arb_valid || snp_bypass;
  assign job_idx = snp_bypass ? s5_idx : snp_sel;
  assign job_opcode = snp_bypass ? s5_plan.snp_opcode : plan_slot[snp_sel].snp_opcode;
  assign job_line = snp_bypass ? s5_line : line_slot[snp_sel];
  assign snp_src = snp_bypass ? s5_info.src_id : info_slot[snp_sel].src_id;
  assign job_fwd = (job_opcode == SNP_SHARED_FWD) || (job_opcode == SNP_UNIQUE_FWD);
  assign job_fwd_nid = job_fwd ? snp_src : '0;
  assign job_fwd_txn_id = !job_fwd ? '0 : snp_bypass ? s5_info.txn_id : info_slot[snp_sel].txn_id;
  assign job_qos = snp_bypass ? s5_info.qos : info_slot[snp_sel].qos;
  assign job_ret_to_src = 1'b0;
  assign job_dngtsd = 1'b0;
  assign snp_presence = snp_bypass ? s5_presence : e_presence_slot[snp_sel];
  assign snp_owner = snp_bypass ? s5_owner : e_owner_slot[snp_sel];
  assign snp_target = snp_bypass ? s5_plan.snp_target : plan_slot[snp_sel].snp_target;

  assign snp_requester_bit = (int'(snp_src) < NUM_RNF) ? (NUM_RNF'(1) << RNF_W'(snp_src)) : '0;

  always_comb begin
    case (snp_target)
      TGT_OWNER:  job_targets = NUM_RNF'(1) << snp_owner;
      TGT_OTHERS: job_targets = snp_presence & ~snp_requester_bit;
      default:    job_targets = snp_presence;
    endcase
  end

  // ===========================================================================
  // Memory requests
  // ===========================================================================
  logic      [IDX_W-1:0] mem_sel;
  logic                  sel_rd;
  logic                  sel_dmt;
  /* verilator lint_off UNUSEDSIGNAL */
  req_info_t             mem_info;
  plan_t                 mem_plan;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mem_sel           = mem_arb_idx;
  assign mem_arb_take      = mem_arb_valid && !mem_bypass && req_ready;
  assign mem_take          = mem_arb_take || mem_byp_taken;
  assign mem_idx           = req_idx;
  assign mem_is_rd         = sel_rd;

  assign mem_info          = mem_bypass ? s5_read_info : info_slot[mem_sel];
  assign mem_plan          = mem_bypass ? s5_read_plan : plan_slot[mem_sel];
  assign sel_rd            = mem_bypass || want_mem_rd_slot[mem_sel];
  assign sel_dmt           = sel_rd && mem_plan.rd_dmt;

  assign req_valid         = mem_arb_valid || mem_bypass;
  assign req_idx           = mem_bypass ? s5_read_idx : mem_sel;
  assign req_line          = mem_bypass ? s5_read_line : line_slot[mem_sel];
  assign req_qos           = mem_info.qos;
  assign req_return_nid    = sel_dmt ? mem_info.src_id : node_id;
  assign req_return_txn_id = sel_dmt ? mem_info.txn_id : TXNID_W'(req_idx);
  assign req_resp          = sel_dmt ? mem_plan.grant_resp : RESP_I;
  assign req_resp_err      = sel_dmt ? mem_plan.grant_err : RESP_ERR_OK;
  assign req_receipt       = sel_dmt && !mem_info.exp_comp_ack;

  always_comb begin
    if (sel_rd) begin
      req_kind = mem_plan.rd_dmt ? MEM_READ_DMT : MEM_READ_HOME;
    end else begin
      req_kind = mem_plan.wr_ptl ? MEM_WRITE_PTL : MEM_WRITE_FULL;
    end
  end

  // ===========================================================================
  // CompData
  // ===========================================================================
  assign cd_idx = cd_arb_idx;
  assign cd_take = cd_arb_valid && cd_ready;
  assign cd_valid = cd_arb_valid;
  assign cd_idx_out = cd_arb_idx;
  assign cd_tgt_id = info_slot[cd_arb_idx].src_id;
  assign cd_txn_id = info_slot[cd_arb_idx].txn_id;
  assign cd_qos = info_slot[cd_arb_idx].qos;
  assign cd_resp = plan_slot[cd_arb_idx].grant_resp;
  assign cd_resp_err = (data_err_slot[cd_arb_idx] != RESP_ERR_OK) ? data_err_slot[cd_arb_idx]
                                                             : plan_slot[cd_arb_idx].grant_err;

  // ===========================================================================
  // Atomic operations
  // ===========================================================================
  assign at_idx = at_arb_idx;
  assign at_take = at_arb_valid && at_ready;
  assign at_valid = at_arb_valid;
  assign at_opcode = info_slot[at_arb_idx].opcode;
  assign at_size = info_slot[at_arb_idx].size;
  assign at_offset = info_slot[at_arb_idx].offset;
  assign at_endian = info_slot[at_arb_idx].endian;

  // ===========================================================================
  // Responses
  // ===========================================================================
  // The flit is built from the pick and registered before it leaves, because
  // the wide read by the pick index leaves too little of the cycle for the
  // channel merge at the top. A flit that is not taken stays registered.
  logic                  rsp_out_valid;
  logic      [IDX_W-1:0] rsp_out_idx;
  logic                  rsp_load;
  rsp_flit_t             rsp_pick_flit;

  assign rsp_load = !rsp_out_valid || rsp_ready;
  assign rsp_idx = rsp_arb_idx;
  assign rsp_take = rsp_arb_valid && rsp_load;
  assign rsp_valid = rsp_out_valid;
  assign rsp_is_dbid = flags_slot[rsp_arb_idx].dbid;

  always_comb begin
    rsp_pick_flit        = '0;
    rsp_pick_flit.qos    = info_slot[rsp_arb_idx].qos;
    rsp_pick_flit.tgt_id = info_slot[rsp_arb_idx].src_id;
    rsp_pick_flit.src_id = node_id;
    rsp_pick_flit.txn_id = info_slot[rsp_arb_idx].txn_id;
    rsp_pick_flit.dbid   = TXNID_W'(rsp_arb_idx);
    if (rsp_is_dbid) begin
      rsp_pick_flit.opcode = (cls_slot[rsp_arb_idx] == CLS_COPY_BACK) ? RSP_COMP_DBID_RESP
                                                                      : RSP_DBID_RESP;
    end else begin
      rsp_pick_flit.opcode   = RSP_COMP;
      rsp_pick_flit.resp     = plan_slot[rsp_arb_idx].grant_resp;
      rsp_pick_flit.resp_err = plan_slot[rsp_arb_idx].grant_err;
      if ((cls_slot[rsp_arb_idx] == CLS_ATOMIC) && (data_err_slot[rsp_arb_idx] != RESP_ERR_OK)) begin
        rsp_pick_flit.resp_err = data_err_slot[rsp_arb_idx];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_out_valid <= 1'b0;
    end else if (rsp_load) begin
      rsp_out_valid <= rsp_arb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      rsp_flit    <= rsp_pick_flit;
      rsp_out_idx <= rsp_arb_idx;
    end
  end

  // ===========================================================================
  // Filter writes
  // ===========================================================================
  assign up_idx         = up_arb_idx;
  assign up_take        = up_arb_valid && up_ready;
  assign up_valid       = up_arb_valid;
  assign up_set         = set_slot[up_arb_idx];
  assign up_way         = pin_way_slot[up_arb_idx];
  assign up_entry_valid = e_valid_slot[up_arb_idx];
  assign up_line        = line_slot[up_arb_idx];
  assign up_presence    = e_presence_slot[up_arb_idx];
  assign up_owner_valid = e_owner_valid_slot[up_arb_idx];
  assign up_owner       = e_owner_slot[up_arb_idx];
  assign up_dirty       = e_dirty_slot[up_arb_idx];
  assign up_touch       = e_valid_slot[up_arb_idx];

  // ===========================================================================
  // Retirement
  // ===========================================================================
  // The pick is registered to keep the arbiter off the pin and chain update
  // paths. An entry picked last cycle is still done, so it is masked here.
  logic [  TRACKERS-1:0] req_ready_mask;
  logic [BI_ENTRIES-1:0] bi_ready_mask;
  logic [      BI_W-1:0] bi_pick_offset;
  logic                  req_pick_line;
  logic                  bi_pick_line;
  logic [  BI_SLOTS-1:0] bi_has_line;
  logic [  TRACKERS-1:0] req_retire_mask;

  // The last pick is kept decoded, so the retire index stays off this mask
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_retire_mask <= '0;
    end else begin
      for (int entry = 0; entry < TRACKERS; entry++) begin
        req_retire_mask[entry] <= req_pick_valid && (int'(req_pick_idx) == entry);
      end
    end
  end

  always_comb begin
    req_ready_mask = done[TRACKERS-1:0] & ~req_retire_mask;
    bi_ready_mask  = done[ENTRIES-1:TRACKERS];
    // An entry whose response is still registered has not finished with its
    // DBID, so it is not retired until the flit has left.
    if (rsp_out_valid && (int'(rsp_out_idx) < TRACKERS)) begin
      req_ready_mask[TRK_W'(rsp_out_idx)] = 1'b0;
    end
    if (bi_retire_valid) begin
      bi_ready_mask[BI_W'(bi_retire_idx-IDX_W'(TRACKERS))] = 1'b0;
    end
  end

  bh_trk_rr_arb #(
      .N    (TRACKERS),
      .IDX_W(IDX_W)
  ) u_req_retire_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req_ready_mask),
      .take (req_pick_valid),
      .hold (1'b0),
      .valid(req_pick_valid),
      .idx  (req_pick_idx)
  );

  bh_trk_rr_arb #(
      .N    (BI_ENTRIES),
      .IDX_W(BI_W)
  ) u_bi_retire_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (bi_ready_mask),
      .take (bi_pick_valid),
      .hold (1'b0),
      .valid(bi_pick_valid),
      .idx  (bi_pick_offset)
  );

  // The back-invalidation entries are read by their own offset, padded to a
  // power of two, so no pick reads past the last entry.
  assign bi_has_line   = BI_SLOTS'(has_line[ENTRIES-1:TRACKERS]);

  // A request entry and a back-invalidation free their lines on two ports,
  // so neither retirement waits for the other
  assign bi_pick_idx   = IDX_W'(TRACKERS) + IDX_W'(bi_pick_offset);
  assign req_pick_line = req_pick_valid && has_line_slot[req_pick_idx];
  assign bi_pick_line  = bi_pick_valid && bi_has_line[bi_pick_offset];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_retire_valid <= 1'b0;
      bi_retire_valid  <= 1'b0;
      lf_valid         <= 1'b0;
      lf_second_valid  <= 1'b0;
    end else begin
      req_retire_valid <= req_pick_valid;
      bi_retire_valid  <= bi_pick_valid;
      lf_valid         <= req_pick_line;
      lf_second_valid  <= bi_pick_line;
    end
  end

  always_ff @(posedge clk) begin
    req_retire_idx <= req_pick_idx;
    bi_retire_idx  <= bi_pick_idx;
    lf_idx         <= req_pick_idx;
    lf_second_idx  <= bi_pick_idx;
  end

endmodule
