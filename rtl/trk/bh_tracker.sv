// =============================================================================
// bh_tracker.sv : transaction tracker
// =============================================================================

module bh_tracker
  import bh_pkg::*;
  import bh_trk_pkg::*;
#(
    parameter int NUM_RNF    = FULL_NUM_RNF,
    parameter int SF_SETS    = FULL_SF_SETS,
    parameter int SF_WAYS    = FULL_SF_WAYS,
    parameter int TRACKERS   = FULL_TRACKERS,
    parameter int BI_ENTRIES = FULL_BI_ENTRIES,
    parameter int IDX_W      = $clog2(TRACKERS + BI_ENTRIES)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic               [NODEID_W-1:0] node_id,
    input logic               [NODEID_W-1:0] snf_node_id,
          bh_admit_if.tracker                admit,
          bh_sf_if.tracker                   sf,
          bh_snp_if.tracker                  snp,
          bh_mem_if.tracker                  mem,
          bh_dat_if.tracker                  dat,
          bh_excl_if.tracker                 excl,
          bh_rsp_chan_if.mon                 rxrsp0,
          bh_rsp_chan_if.mon                 rxrsp1,
          bh_rsp_chan_if.src                 txrsp,
          bh_cfg_if.user                     cfg,
          bh_err_if.src                      err
);

  localparam int ENTRIES = TRACKERS + BI_ENTRIES;
  localparam int SET_W = $clog2(SF_SETS);
  localparam int WAY_W = $clog2(SF_WAYS);
  localparam int RNF_W = $clog2(NUM_RNF);
  localparam int LP_W = $clog2(NUM_RNF * LP_PER_RNF);

  // ===========================================================================
  // Entry state
  // ===========================================================================
  logic       [    ENTRIES-1:0] live;
  logic       [    ENTRIES-1:0] ready_vec;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  phase_e                       phase         [ENTRIES];
  /* verilator lint_on UNUSEDSIGNAL */
  flags_t                       flags         [ENTRIES];
  req_info_t                    info          [ENTRIES];
  pool_e                        pool          [ENTRIES];
  req_class_e                   cls           [ENTRIES];
  plan_t                        plan          [ENTRIES];
  logic       [    ENTRIES-1:0] e_valid;
  logic       [    NUM_RNF-1:0] e_presence    [ENTRIES];
  logic       [    ENTRIES-1:0] e_owner_valid;
  logic       [      RNF_W-1:0] e_owner       [ENTRIES];
  logic       [    ENTRIES-1:0] e_dirty;
  logic       [    ENTRIES-1:0] listed;
  logic       [    ENTRIES-1:0] has_line;
  resp_err_e                    data_err      [ENTRIES];
  logic       [      IDX_W-1:0] bi_owner      [ENTRIES];
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [    ENTRIES-1:0] blocked;
  logic       [    ENTRIES-1:0] early;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [LINE_ADDR_W-1:0] line          [ENTRIES];
  logic       [      SET_W-1:0] set           [ENTRIES];
  logic       [    ENTRIES-1:0] pin_valid;
  logic       [      WAY_W-1:0] pin_way       [ENTRIES];

  logic       [    ENTRIES-1:0] want_snp;
  logic       [    ENTRIES-1:0] want_mem_rd;
  logic       [    ENTRIES-1:0] want_mem_wr;
  logic       [    ENTRIES-1:0] want_la;
  logic       [    ENTRIES-1:0] want_cd;
  logic       [    ENTRIES-1:0] want_rsp;
  logic       [    ENTRIES-1:0] want_up;
  logic       [    ENTRIES-1:0] want_at;
  logic       [    ENTRIES-1:0] done;

  logic       [    ENTRIES-1:0] wake;
  logic       [    ENTRIES-1:0] wake_chain;
  logic       [    ENTRIES-1:0] wake_pin;
  logic       [    ENTRIES-1:0] wake_set;
  logic       [    ENTRIES-1:0] wake_bi_free;
  logic       [    ENTRIES-1:0] wake_bi_owner;

  // ===========================================================================
  // Index-addressed copies
  // ===========================================================================
  // Padded to a power of two so that reads by an index stay in range
  localparam int SLOTS = 2 ** IDX_W;

  logic       [      SLOTS-1:0] e_owner_valid_slot;
  logic       [      SLOTS-1:0] e_dirty_slot;
  logic       [      SLOTS-1:0] listed_slot;
  logic       [LINE_ADDR_W-1:0] line_slot          [SLOTS];
  req_info_t                    info_slot          [SLOTS];
  req_class_e                   cls_slot           [SLOTS];
  plan_t                        plan_slot          [SLOTS];
  pool_e                        pool_slot          [SLOTS];
  logic       [      IDX_W-1:0] bi_owner_slot      [SLOTS];
  logic       [    NUM_RNF-1:0] e_presence_slot    [SLOTS];
  logic       [      RNF_W-1:0] e_owner_slot       [SLOTS];

  assign e_owner_valid_slot = SLOTS'(e_owner_valid);
  assign e_dirty_slot = SLOTS'(e_dirty);
  assign listed_slot = SLOTS'(listed);

  for (genvar e = 0; e < SLOTS; e++) begin : g_slot
    if (e < ENTRIES) begin : g_used
      assign line_slot[e] = line[e];
      assign info_slot[e] = info[e];
      assign cls_slot[e] = cls[e];
      assign plan_slot[e] = plan[e];
      assign pool_slot[e] = pool[e];
      assign bi_owner_slot[e] = bi_owner[e];
      assign e_presence_slot[e] = e_presence[e];
      assign e_owner_slot[e] = e_owner[e];
    end else begin : g_spare
      assign line_slot[e] = '0;
      assign info_slot[e] = '0;
      assign cls_slot[e] = CLS_UNSUPPORTED;
      assign plan_slot[e] = '0;
      assign pool_slot[e] = POOL_SHARED;
      assign bi_owner_slot[e] = '0;
      assign e_presence_slot[e] = '0;
      assign e_owner_slot[e] = '0;
    end
  end

  // ===========================================================================
  // Stage 1 to 4 pipeline
  // ===========================================================================
  logic                        s1_fire;
  logic      [LINE_ADDR_W-1:0] s1_line;
  logic      [      SET_W-1:0] s1_set;
  req_info_t                   s1_info;
  logic                        s1_to_slot;
  logic                        s1_blocked;
  logic      [      IDX_W-1:0] alloc_idx;

  logic                        replay_take;
  logic      [      IDX_W-1:0] replay_idx;
  logic                        demote_valid;
  logic      [      IDX_W-1:0] demote_idx;
  logic      [      SET_W-1:0] query_set             [3];
  logic      [      IDX_W-1:0] query_self            [3];
  logic      [    SF_WAYS-1:0] query_busy            [3];

  logic                        s4_valid;
  logic      [      IDX_W-1:0] s4_idx;
  logic      [LINE_ADDR_W-1:0] s4_line;
  logic      [      SET_W-1:0] s4_set;
  req_info_t                   s4_info;
  logic                        s4_has_pin;
  logic                        s4_hit;
  logic      [      WAY_W-1:0] s4_hit_way;
  logic      [    NUM_RNF-1:0] s4_presence;
  logic                        s4_owner_valid;
  logic      [      RNF_W-1:0] s4_owner;
  logic                        s4_dirty;
  logic                        s4_alloc_ok;
  logic      [      WAY_W-1:0] s4_alloc_way;
  logic                        s4_victim_valid;
  logic      [LINE_ADDR_W-1:0] s4_victim_line;
  logic      [    NUM_RNF-1:0] s4_victim_presence;
  logic                        s4_victim_owner_valid;
  logic      [      RNF_W-1:0] s4_victim_owner;
  logic                        s4_victim_dirty;

  assign admit.alloc_idx = alloc_idx;

  bh_trk_pipe #(
      .NUM_RNF(NUM_RNF),
      .SF_SETS(SF_SETS),
      .SF_WAYS(SF_WAYS),
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_pipe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_valid          (admit.alloc_valid),
      .alloc_ready          (admit.alloc_ready),
      .alloc_idx            (alloc_idx),
      .alloc_req            (admit.alloc_req),
      .alloc_blocked        (s1_blocked),
      .s1_fire              (s1_fire),
      .s1_line              (s1_line),
      .s1_set               (s1_set),
      .s1_info              (s1_info),
      .s1_to_slot           (s1_to_slot),
      .ready_vec            (ready_vec),
      .line                 (line),
      .set                  (set),
      .info                 (info),
      .pin_valid            (pin_valid),
      .pin_way              (pin_way),
      .replay_take          (replay_take),
      .replay_idx           (replay_idx),
      .demote_valid         (demote_valid),
      .demote_idx           (demote_idx),
      .query_set            (query_set),
      .query_self           (query_self),
      .query_busy           (query_busy),
      .lk_valid             (sf.lk_valid),
      .lk_ready             (sf.lk_ready),
      .lk_idx               (sf.lk_idx),
      .lk_line              (sf.lk_line),
      .lk_alloc             (sf.lk_alloc),
      .lk_busy_ways         (sf.lk_busy_ways),
      .rs_valid             (sf.rs_valid),
      .rs_idx               (sf.rs_idx),
      .rs_set               (sf.rs_set),
      .rs_hit               (sf.rs_hit),
      .rs_hit_way           (sf.rs_hit_way),
      .rs_presence          (sf.rs_presence),
      .rs_owner_valid       (sf.rs_owner_valid),
      .rs_owner             (sf.rs_owner),
      .rs_dirty             (sf.rs_dirty),
      .rs_alloc_ok          (sf.rs_alloc_ok),
      .rs_alloc_way         (sf.rs_alloc_way),
      .rs_victim_valid      (sf.rs_victim_valid),
      .rs_victim_line       (sf.rs_victim_line),
      .rs_victim_presence   (sf.rs_victim_presence),
      .rs_victim_owner_valid(sf.rs_victim_owner_valid),
      .rs_victim_owner      (sf.rs_victim_owner),
      .rs_victim_dirty      (sf.rs_victim_dirty),
      .s4_valid             (s4_valid),
      .s4_idx               (s4_idx),
      .s4_line              (s4_line),
      .s4_set               (s4_set),
      .s4_info              (s4_info),
      .s4_has_pin           (s4_has_pin),
      .s4_hit               (s4_hit),
      .s4_hit_way           (s4_hit_way),
      .s4_presence          (s4_presence),
      .s4_owner_valid       (s4_owner_valid),
      .s4_owner             (s4_owner),
      .s4_dirty             (s4_dirty),
      .s4_alloc_ok          (s4_alloc_ok),
      .s4_alloc_way         (s4_alloc_way),
      .s4_victim_valid      (s4_victim_valid),
      .s4_victim_line       (s4_victim_line),
      .s4_victim_presence   (s4_victim_presence),
      .s4_victim_owner_valid(s4_victim_owner_valid),
      .s4_victim_owner      (s4_victim_owner),
      .s4_victim_dirty      (s4_victim_dirty)
  );

  // ===========================================================================
  // Stage 4 decision
  // ===========================================================================
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 bi_free_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [  IDX_W-1:0] bi_free_idx;
  logic                 bi_open;
  logic                 bi_reserved;
  logic                 req_retire_valid;
  logic                 req_pick_valid;
  logic   [  IDX_W-1:0] req_pick_idx;
  logic                 bi_pick_valid;
  logic   [  IDX_W-1:0] bi_pick_idx;
  logic   [  IDX_W-1:0] bi_pick_owner;
  logic   [  IDX_W-1:0] req_retire_idx;
  logic                 bi_retire_valid;
  logic   [  IDX_W-1:0] bi_retire_idx;

  logic   [  WAY_W-1:0] d_way;
  phase_e               d_phase;
  logic                 d_pin;
  logic                 d_unpin;
  logic                 d_wait_pin;
  logic                 d_wait_set;
  logic                 d_bi_start;
  logic                 d_bi_select;
  logic                 d_bi_wait;
  logic                 d_early;
  flags_t               d_flags;
  plan_t                d_plan;
  logic                 d_e_write;
  logic                 d_e_valid;
  logic   [NUM_RNF-1:0] d_e_presence;
  logic                 d_e_owner_valid;
  logic   [  RNF_W-1:0] d_e_owner;
  logic                 d_e_dirty;
  logic                 d_listed;
  logic                 d_excl_set;
  logic                 d_excl_clear;
  logic                 d_unsupported;
  logic                 way_dropped;
  logic                 set_released;
  logic   [   LP_W-1:0] s4_lp;

  assign s4_lp = LP_W'({s4_info.src_id, s4_info.lpid});

  bh_trk_decide #(
      .NUM_RNF(NUM_RNF),
      .SF_WAYS(SF_WAYS)
  ) u_decide (
      .info         (s4_info),
      .hit          (s4_hit),
      .hit_way      (s4_hit_way),
      .presence     (s4_presence),
      .owner_valid  (s4_owner_valid),
      .owner        (s4_owner),
      .dirty        (s4_dirty),
      .alloc_ok     (s4_alloc_ok),
      .alloc_way    (s4_alloc_way),
      .victim_valid (s4_victim_valid),
      .has_pin      (s4_has_pin),
      .busy         (query_busy[2]),
      .way_dropped  (way_dropped),
      .set_released (set_released),
      .bi_open      (bi_open),
      .bi_reserved  (bi_reserved),
      .dmt_en       (cfg.dmt_en),
      .lines_spare  (dat.lines_spare),
      .dct_en       (cfg.dct_en),
      .excl_pass    (excl.check_pass),
      .way          (d_way),
      .phase        (d_phase),
      .pin          (d_pin),
      .unpin        (d_unpin),
      .wait_pin     (d_wait_pin),
      .wait_set     (d_wait_set),
      .bi_start     (d_bi_start),
      .bi_select    (d_bi_select),
      .bi_wait      (d_bi_wait),
      .early        (d_early),
      .flags        (d_flags),
      .plan         (d_plan),
      .e_write      (d_e_write),
      .e_valid      (d_e_valid),
      .e_presence   (d_e_presence),
      .e_owner_valid(d_e_owner_valid),
      .e_owner      (d_e_owner),
      .e_dirty      (d_e_dirty),
      .listed       (d_listed),
      .excl_set     (d_excl_set),
      .excl_clear   (d_excl_clear),
      .unsupported  (d_unsupported)
  );

  // Exclusive monitor
  assign excl.check_lp      = s4_lp;
  assign excl.check_line    = s4_line;
  assign excl.set_valid     = s4_valid && d_excl_set;
  assign excl.set_lp        = s4_lp;
  assign excl.set_line      = s4_line;
  assign excl.clear_valid   = s4_valid && d_excl_clear;
  assign excl.clear_lp      = s4_lp;
  assign excl.clear_keep_lp = (int'(s4_info.src_id) < NUM_RNF);
  assign excl.clear_line    = s4_line;

  // Back-invalidation entry
  logic   bi_valid;
  flags_t bi_start_flags;
  plan_t  bi_plan;

  assign bi_valid = s4_valid && d_bi_start;

  always_comb begin
    bi_start_flags     = FLAGS_NONE;
    bi_start_flags.snp = (s4_victim_presence != '0);
    bi_start_flags.la  = s4_victim_owner_valid;
  end

  always_comb begin
    bi_plan            = PLAN_NONE;
    bi_plan.snp_opcode = SNP_CLEAN_INVALID;
    bi_plan.snp_target = TGT_ALL;
  end

  // ===========================================================================
  // Stage 4 bypass
  // ===========================================================================
  // The decision is registered and offered to the channels in the next cycle
  // ahead of the arbiters. A request that starts a back-invalidation is
  // blocked, so the bypass carries the new back-invalidation's data line and
  // snoop in its place. The payload is steered before the exclusive check,
  // which comes late, and a decision that then starts none is not bypassed.
  // The memory request always comes from the request itself. Beside a
  // back-invalidation it is an early read, whose line takes the second
  // allocation port.
  logic                        byp_valid;
  logic      [      IDX_W-1:0] byp_idx;
  logic      [LINE_ADDR_W-1:0] byp_line;
  req_info_t                   byp_info;
  flags_t                      byp_flags;
  plan_t                       byp_plan;
  logic      [    NUM_RNF-1:0] byp_presence;
  logic      [      RNF_W-1:0] byp_owner;

  assign byp_valid    = s4_valid && (d_phase == PH_ACTIVE) && (d_bi_start || !d_bi_select);
  assign byp_idx      = d_bi_select ? bi_free_idx : s4_idx;
  assign byp_line     = d_bi_select ? s4_victim_line : s4_line;
  assign byp_info     = d_bi_select ? '{qos: s4_info.qos, default: '0} : s4_info;
  assign byp_flags    = d_bi_select ? bi_start_flags : d_flags;
  assign byp_plan     = d_bi_select ? bi_plan : d_plan;
  assign byp_presence = d_bi_select ? s4_victim_presence : d_e_presence;
  assign byp_owner    = d_bi_select ? s4_victim_owner : d_e_owner;

  logic byp_read_mem;
  logic byp_read_second;

  assign byp_read_mem    = d_flags.mem_rd && (!d_bi_select || d_early);
  assign byp_read_second = d_bi_select && d_early && d_flags.la;

  flags_t s4_flags;
  flags_t bi_flags;

  assign s4_flags = d_flags;
  assign bi_flags = bi_start_flags;

  // ===========================================================================
  // Hazard chains, pins and free entries
  // ===========================================================================
  bh_trk_hazard #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_hazard (
      .clk             (clk),
      .rst_n           (rst_n),
      .live            (live),
      .alloc_valid     (s1_fire),
      .alloc_idx       (alloc_idx),
      .alloc_line      (s1_line),
      .alloc_blocked   (s1_blocked),
      .bi_valid        (bi_valid),
      .bi_idx          (bi_free_idx),
      .bi_line         (s4_victim_line),
      .req_retire_valid(req_retire_valid),
      .req_retire_idx  (req_retire_idx),
      .bi_retire_valid (bi_retire_valid),
      .bi_retire_idx   (bi_retire_idx),
      .wake            (wake_chain),
      .line            (line)
  );

  bh_trk_pins #(
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W),
      .SF_SETS(SF_SETS),
      .SF_WAYS(SF_WAYS)
  ) u_pins (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (s1_fire),
      .alloc_idx       (alloc_idx),
      .alloc_set       (s1_set),
      .s4_valid        (s4_valid),
      .s4_idx          (s4_idx),
      .s4_set          (s4_set),
      .s4_way          (d_way),
      .s4_pin          (d_pin),
      .s4_unpin        (d_unpin),
      .s4_wait_pin     (d_wait_pin),
      .s4_wait_set     (d_wait_set),
      .s4_way_dropped  (way_dropped),
      .s4_set_released (set_released),
      .bi_valid        (bi_valid),
      .bi_idx          (bi_free_idx),
      .req_retire_valid(req_retire_valid),
      .req_retire_idx  (req_retire_idx),
      .bi_pick_owner   (bi_pick_owner),
      .req_pick_valid  (req_pick_valid),
      .req_pick_idx    (req_pick_idx),
      .bi_pick_valid   (bi_pick_valid),
      .bi_pick_idx     (bi_pick_idx),
      .query_set       (query_set),
      .query_self      (query_self),
      .query_busy      (query_busy),
      .wake_pin        (wake_pin),
      .wake_set        (wake_set),
      .pin_valid       (pin_valid),
      .pin_way         (pin_way),
      .set             (set)
  );

  bh_trk_alloc #(
      .TRACKERS  (TRACKERS),
      .BI_ENTRIES(BI_ENTRIES),
      .IDX_W     (IDX_W)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .live            (live),
      .alloc_idx       (alloc_idx),
      .req_retire_valid(req_retire_valid),
      .req_retire_idx  (req_retire_idx),
      .req_retire_pool (pool_slot[req_retire_idx]),
      .release_valid   (admit.release_valid),
      .release_pool    (admit.release_pool),
      .bi_valid        (bi_valid),
      .bi_free_valid   (bi_free_valid),
      .bi_free_idx     (bi_free_idx),
      .bi_retire_valid (bi_retire_valid),
      .bi_retire_idx   (bi_retire_idx),
      .s4_valid        (s4_valid),
      .s4_idx          (s4_idx),
      .s4_replay       (d_phase == PH_READY),
      .bi_wait_push    (s4_valid && d_bi_wait),
      .bi_open         (bi_open),
      .bi_reserved     (bi_reserved),
      .wake_bi_free    (wake_bi_free)
  );

  assign bi_pick_owner = bi_owner_slot[bi_pick_idx];

  // The owner is released and takes the pin in the pick cycle, a cycle
  // before the retirement. Its pin way was set when the back-invalidation
  // started.
  always_comb begin
    wake_bi_owner = '0;
    if (bi_pick_valid) begin
      wake_bi_owner[bi_pick_owner] = 1'b1;
    end
  end

  assign wake = wake_chain | wake_pin | wake_set | wake_bi_free;

  // ===========================================================================
  // Snoop summary and write data
  // ===========================================================================
  logic                    res_valid;
  logic      [  IDX_W-1:0] res_idx;
  logic      [NUM_RNF-1:0] res_holders;
  logic                    res_kept_owner_valid;
  logic      [  RNF_W-1:0] res_kept_owner;
  logic                    res_data;
  logic                    res_data_dirty;
  logic                    res_data_ptl;
  logic                    res_fwded;
  logic      [ RESP_W-1:0] res_fwd_state;
  resp_err_e               res_err;
  flags_t                  r_flags;
  plan_t                   r_plan;
  logic                    r_e_write;
  logic                    r_e_valid;
  logic      [NUM_RNF-1:0] r_e_presence;
  logic                    r_e_owner_valid;
  logic      [  RNF_W-1:0] r_e_owner;
  logic                    r_e_dirty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= snp.done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (snp.done_valid) begin
      res_idx              <= snp.done_idx;
      res_holders          <= snp.done_holders;
      res_kept_owner_valid <= snp.done_owner_valid;
      res_kept_owner       <= snp.done_owner;
      res_data             <= snp.done_data;
      res_data_dirty       <= snp.done_dirty;
      res_data_ptl         <= snp.done_ptl;
      res_fwded            <= snp.done_fwded;
      res_fwd_state        <= snp.done_fwd_state;
      res_err              <= snp.done_resp_err;
    end
  end

  bh_trk_resolve #(
      .NUM_RNF(NUM_RNF)
  ) u_resolve (
      .cls             (cls_slot[res_idx]),
      .info            (info_slot[res_idx]),
      .target          (plan_slot[res_idx].snp_target),
      .presence        (e_presence_slot[res_idx]),
      .owner_valid     (e_owner_valid_slot[res_idx]),
      .owner           (e_owner_slot[res_idx]),
      .dirty           (e_dirty_slot[res_idx]),
      .dmt_en          (cfg.dmt_en),
      .holders         (res_holders),
      .kept_owner_valid(res_kept_owner_valid),
      .kept_owner      (res_kept_owner),
      .data            (res_data),
      .data_dirty      (res_data_dirty),
      .data_ptl        (res_data_ptl),
      .fwded           (res_fwded),
      .fwd_state       (res_fwd_state),
      .flags           (r_flags),
      .plan            (r_plan),
      .e_write         (r_e_write),
      .e_valid         (r_e_valid),
      .e_presence      (r_e_presence),
      .e_owner_valid   (r_e_owner_valid),
      .e_owner         (r_e_owner),
      .e_dirty         (r_e_dirty)
  );

  logic                      wdq_valid;
  logic        [  IDX_W-1:0] wdq_idx;
  logic        [ RESP_W-1:0] wdq_resp;
  dat_opcode_e               wdq_opcode;
  flags_t                    w_flags;
  logic                      w_e_write;
  logic                      w_e_valid;
  logic        [NUM_RNF-1:0] w_e_presence;
  logic                      w_e_owner_valid;
  logic        [  RNF_W-1:0] w_e_owner;
  logic                      w_e_dirty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdq_valid <= 1'b0;
    end else begin
      wdq_valid <= dat.wd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dat.wd_valid) begin
      wdq_idx <= dat.wd_idx;
      wdq_resp <= dat.wd_resp;
      wdq_opcode <= dat.wd_opcode;
    end
  end

  // Line full reports from the data path
  logic             fullq_valid;
  logic [IDX_W-1:0] fullq_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fullq_valid <= 1'b0;
    end else begin
      fullq_valid <= dat.full_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dat.full_valid) begin
      fullq_idx <= dat.full_idx;
    end
  end

  bh_trk_wdata #(
      .NUM_RNF(NUM_RNF)
  ) u_wdata (
      .cls          (cls_slot[wdq_idx]),
      .info         (info_slot[wdq_idx]),
      .resp         (wdq_resp),
      .opcode       (wdq_opcode),
      .listed       (listed_slot[wdq_idx]),
      .presence     (e_presence_slot[wdq_idx]),
      .owner_valid  (e_owner_valid_slot[wdq_idx]),
      .owner        (e_owner_slot[wdq_idx]),
      .dirty        (e_dirty_slot[wdq_idx]),
      .flags        (w_flags),
      .e_write      (w_e_write),
      .e_valid      (w_e_valid),
      .e_presence   (w_e_presence),
      .e_owner_valid(w_e_owner_valid),
      .e_owner      (w_e_owner),
      .e_dirty      (w_e_dirty)
  );

  // ===========================================================================
  // CompAck, one per RSP channel
  // ===========================================================================
  logic      [ ENTRIES-1:0] ack_wait;
  logic      [   SLOTS-1:0] ack_wait_slot;
  logic                     ack_seen      [2];
  logic      [ TXNID_W-1:0] ack_txn_id    [2];
  logic      [NODEID_W-1:0] ack_src_id    [2];
  logic                     ack_known     [2];
  logic                     ack_valid     [2];
  logic      [   IDX_W-1:0] ack_idx       [2];
  logic                     ack_channel   [2];
  rsp_flit_t                ack_flit      [2];

  for (genvar e = 0; e < ENTRIES; e++) begin : g_ack_wait
    assign ack_wait[e] = flags[e].ack;
  end

  assign ack_wait_slot  = SLOTS'(ack_wait);
  assign ack_channel[0] = rxrsp0.valid && rxrsp0.ready;
  assign ack_channel[1] = rxrsp1.valid && rxrsp1.ready;
  assign ack_flit[0]    = rxrsp0.flit;
  assign ack_flit[1]    = rxrsp1.flit;

  for (genvar c = 0; c < 2; c++) begin : g_ack
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ack_seen[c] <= 1'b0;
      end else begin
        ack_seen[c] <= ack_channel[c] && (ack_flit[c].opcode == RSP_COMP_ACK);
      end
    end

    always_ff @(posedge clk) begin
      ack_txn_id[c] <= ack_flit[c].txn_id;
      ack_src_id[c] <= ack_flit[c].src_id;
    end

    assign ack_idx[c] = IDX_W'(ack_txn_id[c]);
  end

  // A second CompAck for one DBID in the same cycle is a duplicate
  assign ack_known[0] = (int'(ack_txn_id[0]) < TRACKERS) && ack_wait_slot[ack_idx[0]];
  assign ack_known[1] = (int'(ack_txn_id[1]) < TRACKERS) && ack_wait_slot[ack_idx[1]]
                     && !(ack_seen[0] && (ack_txn_id[0] == ack_txn_id[1]));
  assign ack_valid[0] = ack_seen[0] && ack_known[0];
  assign ack_valid[1] = ack_seen[1] && ack_known[1];

  // ===========================================================================
  // Table
  // ===========================================================================
  logic             snp_take;
  logic [IDX_W-1:0] snp_idx;
  logic             mem_take;
  logic [IDX_W-1:0] mem_idx;
  logic             mem_is_rd;
  logic             la_take;
  logic [IDX_W-1:0] la_idx;
  logic             la_second_take;
  logic             offer_valid;
  logic [IDX_W-1:0] offer_idx;
  logic             cd_take;
  logic [IDX_W-1:0] cd_idx;
  logic             rsp_take;
  logic [IDX_W-1:0] rsp_idx;
  logic             rsp_is_dbid;
  logic             up_take;
  logic [IDX_W-1:0] up_idx;
  logic             at_take;
  logic [IDX_W-1:0] at_idx;

  bh_trk_table #(
      .NUM_RNF(NUM_RNF),
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .s1_fire          (s1_fire),
      .s1_idx           (alloc_idx),
      .s1_info          (s1_info),
      .s1_pool          (admit.alloc_pool),
      .s1_blocked       (s1_blocked),
      .s1_to_slot       (s1_to_slot),
      .replay_take      (replay_take),
      .replay_idx       (replay_idx),
      .demote_valid     (demote_valid),
      .demote_idx       (demote_idx),
      .wake             (wake),
      .bi_unblock       (wake_bi_owner),
      .byp_valid        (byp_valid),
      .byp_idx          (byp_idx),
      .byp_read_idx     (s4_idx),
      .s4_valid         (s4_valid),
      .s4_idx           (s4_idx),
      .s4_phase         (d_phase),
      .s4_flags         (s4_flags),
      .s4_plan          (d_plan),
      .s4_e_write       (d_e_write),
      .s4_e_valid       (d_e_valid),
      .s4_e_presence    (d_e_presence),
      .s4_e_owner_valid (d_e_owner_valid),
      .s4_e_owner       (d_e_owner),
      .s4_e_dirty       (d_e_dirty),
      .s4_listed        (d_listed),
      .s4_bi_block      (d_bi_start),
      .s4_early         (d_early),
      .bi_valid         (bi_valid),
      .bi_idx           (bi_free_idx),
      .bi_qos           (s4_info.qos),
      .bi_flags         (bi_flags),
      .bi_plan          (bi_plan),
      .bi_e_presence    (s4_victim_presence),
      .bi_e_owner_valid (s4_victim_owner_valid),
      .bi_e_owner       (s4_victim_owner),
      .bi_e_dirty       (s4_victim_dirty),
      .res_valid        (res_valid),
      .res_idx          (res_idx),
      .res_flags        (r_flags),
      .res_plan         (r_plan),
      .res_e_write      (r_e_write),
      .res_e_valid      (r_e_valid),
      .res_e_presence   (r_e_presence),
      .res_e_owner_valid(r_e_owner_valid),
      .res_e_owner      (r_e_owner),
      .res_e_dirty      (r_e_dirty),
      .res_err          (res_err),
      .wd_valid         (wdq_valid),
      .wd_idx           (wdq_idx),
      .wd_flags         (w_flags),
      .wd_e_write       (w_e_write),
      .wd_e_valid       (w_e_valid),
      .wd_e_presence    (w_e_presence),
      .wd_e_owner_valid (w_e_owner_valid),
      .wd_e_owner       (w_e_owner),
      .wd_e_dirty       (w_e_dirty),
      .full_valid       (fullq_valid),
      .full_idx         (fullq_idx),
      .rd_done_valid    (mem.rd_done_valid),
      .rd_done_idx      (mem.rd_done_idx),
      .rd_done_err      (mem.rd_done_resp_err),
      .receipt_valid    (mem.receipt_valid),
      .receipt_idx      (mem.receipt_idx),
      .wr_comp_valid    (mem.wr_comp_valid),
      .wr_comp_idx      (mem.wr_comp_idx),
      .cd_done_valid    (dat.cd_done_valid),
      .cd_done_idx      (dat.cd_done_idx),
      .ack0_valid       (ack_valid[0]),
      .ack0_idx         (ack_idx[0]),
      .ack1_valid       (ack_valid[1]),
      .ack1_idx         (ack_idx[1]),
      .snp_take         (snp_take),
      .snp_idx          (snp_idx),
      .mem_take         (mem_take),
      .mem_idx          (mem_idx),
      .mem_is_rd        (mem_is_rd),
      .la_take          (la_take),
      .la_idx           (la_idx),
      .la_second_take   (la_second_take),
      .la_second_idx    (dat.la_second_idx),
      .offer_valid      (offer_valid),
      .offer_idx        (offer_idx),
      .cd_take          (cd_take),
      .cd_idx           (cd_idx),
      .rsp_take         (rsp_take),
      .rsp_idx          (rsp_idx),
      .rsp_is_dbid      (rsp_is_dbid),
      .up_take          (up_take),
      .up_idx           (up_idx),
      .at_take          (at_take),
      .at_idx           (at_idx),
      .at_done_valid    (dat.at_done_valid),
      .at_done_idx      (dat.at_done_idx),
      .req_retire_valid (req_retire_valid),
      .req_retire_idx   (req_retire_idx),
      .bi_retire_valid  (bi_retire_valid),
      .bi_retire_idx    (bi_retire_idx),
      .live             (live),
      .ready_vec        (ready_vec),
      .phase            (phase),
      .flags            (flags),
      .info             (info),
      .pool             (pool),
      .cls              (cls),
      .plan             (plan),
      .e_valid          (e_valid),
      .e_presence       (e_presence),
      .e_owner_valid    (e_owner_valid),
      .e_owner          (e_owner),
      .e_dirty          (e_dirty),
      .listed           (listed),
      .has_line         (has_line),
      .data_err         (data_err),
      .bi_owner         (bi_owner),
      .blocked          (blocked),
      .early            (early),
      .want_snp         (want_snp),
      .want_mem_rd      (want_mem_rd),
      .want_mem_wr      (want_mem_wr),
      .want_la          (want_la),
      .want_cd          (want_cd),
      .want_rsp         (want_rsp),
      .want_up          (want_up),
      .want_at          (want_at),
      .done             (done)
  );

  // ===========================================================================
  // Channels
  // ===========================================================================
  bh_trk_issue #(
      .NUM_RNF (NUM_RNF),
      .SF_SETS (SF_SETS),
      .SF_WAYS (SF_WAYS),
      .TRACKERS(TRACKERS),
      .ENTRIES (ENTRIES),
      .IDX_W   (IDX_W)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .node_id          (node_id),
      .line             (line),
      .set              (set),
      .pin_way          (pin_way),
      .info             (info),
      .cls              (cls),
      .plan             (plan),
      .flags            (flags),
      .e_valid          (e_valid),
      .e_presence       (e_presence),
      .e_owner_valid    (e_owner_valid),
      .e_owner          (e_owner),
      .e_dirty          (e_dirty),
      .has_line         (has_line),
      .data_err         (data_err),
      .want_snp         (want_snp),
      .want_mem_rd      (want_mem_rd),
      .want_mem_wr      (want_mem_wr),
      .want_la          (want_la),
      .want_cd          (want_cd),
      .want_rsp         (want_rsp),
      .want_up          (want_up),
      .want_at          (want_at),
      .done             (done),
      .s4_valid         (byp_valid),
      .s4_idx           (byp_idx),
      .s4_line          (byp_line),
      .s4_info          (byp_info),
      .s4_flags         (byp_flags),
      .s4_plan          (byp_plan),
      .s4_e_presence    (byp_presence),
      .s4_e_owner       (byp_owner),
      .s4_read_idx      (s4_idx),
      .s4_read_line     (s4_line),
      .s4_read_info     (s4_info),
      .s4_read_plan     (d_plan),
      .s4_read_mem      (byp_read_mem),
      .s4_read_second   (byp_read_second),
      .s4_read_up       (d_flags.up && !d_bi_select),
      .snp_take         (snp_take),
      .snp_idx          (snp_idx),
      .mem_take         (mem_take),
      .mem_idx          (mem_idx),
      .mem_is_rd        (mem_is_rd),
      .la_take          (la_take),
      .la_idx           (la_idx),
      .la_second_take   (la_second_take),
      .offer_valid      (offer_valid),
      .offer_idx        (offer_idx),
      .cd_take          (cd_take),
      .cd_idx           (cd_idx),
      .rsp_take         (rsp_take),
      .rsp_idx          (rsp_idx),
      .rsp_is_dbid      (rsp_is_dbid),
      .up_take          (up_take),
      .up_idx           (up_idx),
      .at_take          (at_take),
      .at_idx           (at_idx),
      .req_retire_valid (req_retire_valid),
      .req_retire_idx   (req_retire_idx),
      .bi_retire_valid  (bi_retire_valid),
      .bi_retire_idx    (bi_retire_idx),
      .req_pick_valid   (req_pick_valid),
      .req_pick_idx     (req_pick_idx),
      .bi_pick_valid    (bi_pick_valid),
      .bi_pick_idx      (bi_pick_idx),
      .job_valid        (snp.job_valid),
      .job_ready        (snp.job_ready),
      .job_idx          (snp.job_idx),
      .job_opcode       (snp.job_opcode),
      .job_targets      (snp.job_targets),
      .job_line         (snp.job_line),
      .job_fwd_nid      (snp.job_fwd_nid),
      .job_fwd_txn_id   (snp.job_fwd_txn_id),
      .job_ret_to_src   (snp.job_ret_to_src),
      .job_dngtsd       (snp.job_dngtsd),
      .job_qos          (snp.job_qos),
      .req_valid        (mem.req_valid),
      .req_ready        (mem.req_ready),
      .req_kind         (mem.req_kind),
      .req_idx          (mem.req_idx),
      .req_line         (mem.req_line),
      .req_qos          (mem.req_qos),
      .req_return_nid   (mem.req_return_nid),
      .req_return_txn_id(mem.req_return_txn_id),
      .req_resp         (mem.req_resp),
      .req_resp_err     (mem.req_resp_err),
      .req_receipt      (mem.req_receipt),
      .la_valid         (dat.la_valid),
      .la_ready         (dat.la_ready),
      .la_idx_out       (dat.la_idx),
      .la_reserved      (dat.la_reserved),
      .la_pair          (dat.la_pair),
      .la_second_valid  (dat.la_second_valid),
      .la_second_ready  (dat.la_second_ready),
      .la_second_idx    (dat.la_second_idx),
      .lf_valid         (dat.lf_valid),
      .lf_idx           (dat.lf_idx),
      .lf_second_valid  (dat.lf_second_valid),
      .lf_second_idx    (dat.lf_second_idx),
      .cd_valid         (dat.cd_valid),
      .cd_ready         (dat.cd_ready),
      .cd_idx_out       (dat.cd_idx),
      .cd_tgt_id        (dat.cd_tgt_id),
      .cd_txn_id        (dat.cd_txn_id),
      .cd_resp          (dat.cd_resp),
      .cd_resp_err      (dat.cd_resp_err),
      .cd_qos           (dat.cd_qos),
      .at_valid         (dat.at_valid),
      .at_ready         (dat.at_ready),
      .at_opcode        (dat.at_opcode),
      .at_size          (dat.at_size),
      .at_offset        (dat.at_offset),
      .at_endian        (dat.at_endian),
      .rsp_valid        (txrsp.valid),
      .rsp_ready        (txrsp.ready),
      .rsp_flit         (txrsp.flit),
      .up_valid         (sf.up_valid),
      .up_ready         (sf.up_ready),
      .up_set           (sf.up_set),
      .up_way           (sf.up_way),
      .up_entry_valid   (sf.up_entry_valid),
      .up_line          (sf.up_line),
      .up_presence      (sf.up_presence),
      .up_owner_valid   (sf.up_owner_valid),
      .up_owner         (sf.up_owner),
      .up_dirty         (sf.up_dirty),
      .up_touch         (sf.up_touch)
  );

  assign dat.at_idx = at_idx;

  // Line of the entry named by a data path error event
  always_comb begin
    dat.ea_line = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (dat.ea_idx == IDX_W'(e)) begin
        dat.ea_line = line[e];
      end
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================
  // Every event of a cycle is counted. The lowest type gives the address and
  // source, and bad requests rank below unknown DBIDs and memory writes.
  logic                    ev_bad_request;
  logic                    ev_ack0;
  logic                    ev_ack1;
  logic                    ev_mem_write;
  logic [ERR_EVENTS_W-1:0] ev_count;
  logic [   ERR_TYPES-1:0] ev_types;

  assign ev_bad_request = s4_valid && d_unsupported;
  assign ev_ack0 = ack_seen[0] && !ack_known[0];
  assign ev_ack1 = ack_seen[1] && !ack_known[1];
  assign ev_mem_write = mem.wr_comp_valid && ((mem.wr_comp_resp_err == RESP_ERR_DERR)
                                           || (mem.wr_comp_resp_err == RESP_ERR_NDERR));
  assign ev_count = ERR_EVENTS_W'(ev_bad_request) + ERR_EVENTS_W'(ev_ack0)
                  + ERR_EVENTS_W'(ev_ack1) + ERR_EVENTS_W'(ev_mem_write);
  always_comb begin
    ev_types = '0;
    ev_types[ERR_BAD_REQUEST] = ev_bad_request;
    ev_types[ERR_UNKNOWN_DBID] = ev_ack0 || ev_ack1;
    ev_types[ERR_MEM_WRITE] = ev_mem_write;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid     <= 1'b0;
      err.count     <= '0;
      err.type_mask <= '0;
      err.err_type  <= ERR_NONE;
      err.addr      <= '0;
      err.src_id    <= '0;
    end else begin
      err.valid     <= (ev_count != '0);
      err.count     <= ev_count;
      err.type_mask <= ev_types;
      if (ev_bad_request) begin
        err.err_type <= ERR_BAD_REQUEST;
        err.addr     <= {s4_line, LINE_OFFSET_W'(0)};
        err.src_id   <= s4_info.src_id;
      end else if (ev_ack0) begin
        err.err_type <= ERR_UNKNOWN_DBID;
        err.addr     <= '0;
        err.src_id   <= ack_src_id[0];
      end else if (ev_ack1) begin
        err.err_type <= ERR_UNKNOWN_DBID;
        err.addr     <= '0;
        err.src_id   <= ack_src_id[1];
      end else if (ev_mem_write) begin
        err.err_type <= ERR_MEM_WRITE;
        err.addr     <= {line_slot[mem.wr_comp_idx], LINE_OFFSET_W'(0)};
        err.src_id   <= snf_node_id;
      end
    end
  end

endmodule
