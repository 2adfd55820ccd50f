// =============================================================================
// bh_fv_trk.sv : proof harness of tracker DBIDs, completion and releases
// =============================================================================

module bh_fv_trk
  import bh_pkg::*;
#(
    parameter int NUM_RNF    = 2,
    parameter int SF_SETS    = 2,
    parameter int SF_WAYS    = 2,
    parameter int TRACKERS   = 4,
    parameter int BI_ENTRIES = 2,
    parameter int LINE_W     = 2,
    parameter int DONE_MAX   = 16,
    parameter bit DBID_CHECKS = 1'b1,
    parameter bit DONE_CHECKS = 1'b1,
    parameter int IDX_W      = $clog2(TRACKERS + BI_ENTRIES),
    parameter int WAY_W      = $clog2(SF_WAYS),
    parameter int RNF_W      = $clog2(NUM_RNF)
) (
    input logic clk,

    // Admission
    input logic      alloc_valid,
    input req_flit_t alloc_req,
    input pool_e     alloc_pool,

    // Snoop filter
    input logic                   lk_ready,
    input logic                   rs_hit,
    input logic [      WAY_W-1:0] rs_hit_way,
    input logic [    NUM_RNF-1:0] rs_presence,
    input logic                   rs_owner_valid,
    input logic [      RNF_W-1:0] rs_owner,
    input logic                   rs_dirty,
    input logic                   rs_alloc_ok,
    input logic [      WAY_W-1:0] rs_alloc_way,
    input logic                   rs_victim_valid,
    input logic [     LINE_W-1:0] rs_victim_line,
    input logic [    NUM_RNF-1:0] rs_victim_presence,
    input logic                   rs_victim_owner_valid,
    input logic [      RNF_W-1:0] rs_victim_owner,
    input logic                   rs_victim_dirty,
    input logic                   up_ready,

    // Snoop engine
    input logic                   job_ready,
    input logic                   done_valid,
    input logic [      IDX_W-1:0] done_idx,
    input logic [    NUM_RNF-1:0] done_holders,
    input logic                   done_owner_valid,
    input logic [      RNF_W-1:0] done_owner,
    input logic                   done_data,
    input logic                   done_dirty,
    input logic                   done_ptl,
    input logic                   done_fwded,
    input logic [     RESP_W-1:0] done_fwd_state,
    input resp_err_e              done_resp_err,

    // Memory
    input logic                   mem_ready,
    input logic                   rd_done_valid,
    input logic [      IDX_W-1:0] rd_done_idx,
    input resp_err_e              rd_done_resp_err,
    input logic                   receipt_valid,
    input logic [      IDX_W-1:0] receipt_idx,
    input logic                   wr_comp_valid,
    input logic [      IDX_W-1:0] wr_comp_idx,
    input resp_err_e              wr_comp_resp_err,

    // Data path
    input logic                   la_ready,
    input logic                   la_second_ready,
    input logic                   lines_spare,
    input logic                   cd_ready,
    input logic                   cd_done_valid,
    input logic [      IDX_W-1:0] cd_done_idx,
    input logic                   at_ready,
    input logic                   at_done_valid,
    input logic [      IDX_W-1:0] at_done_idx,
    input logic                   wd_valid,
    input logic [      IDX_W-1:0] wd_idx,
    input dat_opcode_e            wd_opcode,
    input logic [     RESP_W-1:0] wd_resp,
    input resp_err_e              wd_resp_err,
    input logic                   excl_pass,

    // Requester RSP channels and TXRSP
    input logic                   rsp0_valid,
    input logic                   rsp0_ready,
    input rsp_flit_t              rsp0_flit,
    input logic                   rsp1_valid,
    input logic                   rsp1_ready,
    input rsp_flit_t              rsp1_flit,
    input logic                   txrsp_ready,

    // Controls, constant after reset
    input logic                   dmt_en,
    input logic                   dct_en,
    input logic                   rxrsp1_en
);

  localparam int ENTRIES = TRACKERS + BI_ENTRIES;
  // Shadow vectors cover every index value, so that an index past the last
  // entry reads a low bit rather than an unknown one
  localparam int SLOTS = 2 ** IDX_W;
  localparam int SET_W = $clog2(SF_SETS);
  localparam int COUNT_W = $clog2(TRACKERS + 1) + 1;
  localparam int WAIT_W = $clog2(DONE_MAX + 2);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic [1:0] reset_count_q = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (reset_count_q != 2'd3) reset_count_q <= reset_count_q + 2'd1;
  end

  assign rst_n = reset_count_q != 2'd0;

  // ===========================================================================
  // Design
  // ===========================================================================
  // Filter result valid, one cycle after the lookup
  logic rs_valid;

  bh_admit_if #(.IDX_W(IDX_W)) admit ();
  bh_sf_if #(
      .NUM_RNF(NUM_RNF),
      .SF_SETS(SF_SETS),
      .SF_WAYS(SF_WAYS),
      .IDX_W  (IDX_W)
  ) sf ();
  bh_snp_if #(
      .NUM_RNF(NUM_RNF),
      .IDX_W  (IDX_W)
  ) snp ();
  bh_mem_if #(.IDX_W(IDX_W)) mem ();
  bh_dat_if #(.IDX_W(IDX_W)) dat ();
  bh_excl_if #(.NUM_RNF(NUM_RNF)) excl ();
  bh_rsp_chan_if rxrsp0 ();
  bh_rsp_chan_if rxrsp1 ();
  bh_rsp_chan_if txrsp ();
  bh_cfg_if cfg ();
  bh_err_if err ();

  assign admit.alloc_valid     = alloc_valid;
  assign admit.alloc_req       = alloc_req;
  assign admit.alloc_pool      = alloc_pool;

  assign sf.lk_ready           = lk_ready;
  assign sf.rs_hit             = rs_valid && rs_hit;
  assign sf.rs_hit_way         = rs_hit_way;
  assign sf.rs_presence        = rs_presence;
  assign sf.rs_owner_valid     = rs_owner_valid;
  assign sf.rs_owner           = rs_owner;
  assign sf.rs_dirty           = rs_dirty;
  assign sf.rs_alloc_ok        = rs_valid && rs_alloc_ok;
  assign sf.rs_alloc_way       = rs_alloc_way;
  assign sf.rs_victim_valid    = rs_valid && rs_victim_valid;
  assign sf.rs_victim_line     = LINE_ADDR_W'(rs_victim_line);
  assign sf.rs_victim_presence = rs_victim_presence;
  assign sf.rs_victim_owner_valid = rs_victim_owner_valid;
  assign sf.rs_victim_owner    = rs_victim_owner;
  assign sf.rs_victim_dirty    = rs_victim_dirty;
  assign sf.up_ready           = up_ready;
  assign sf.clear_done         = 1'b1;

  assign snp.job_ready         = job_ready;
  assign snp.done_valid        = done_valid;
  assign snp.done_idx          = done_idx;
  assign snp.done_holders      = done_holders;
  assign snp.done_owner_valid  = done_owner_valid;
  assign snp.done_owner        = done_owner;
  assign snp.done_data         = done_data;
  assign snp.done_dirty        = done_dirty;
  assign snp.done_ptl          = done_ptl;
  assign snp.done_fwded        = done_fwded;
  assign snp.done_fwd_state    = done_fwd_state;
  assign snp.done_resp_err     = done_resp_err;

  assign mem.req_ready         = mem_ready;
  assign mem.rd_done_valid     = rd_done_valid;
  assign mem.rd_done_idx       = rd_done_idx;
  assign mem.rd_done_resp_err  = rd_done_resp_err;
  assign mem.receipt_valid     = receipt_valid;
  assign mem.receipt_idx       = receipt_idx;
  assign mem.wr_comp_valid     = wr_comp_valid;
  assign mem.wr_comp_idx       = wr_comp_idx;
  assign mem.wr_comp_resp_err  = wr_comp_resp_err;

  assign dat.la_ready          = la_ready;
  assign dat.la_second_ready   = la_second_ready;
  assign dat.lines_spare       = lines_spare;
  assign dat.cd_ready          = cd_ready;
  assign dat.cd_done_valid     = cd_done_valid;
  assign dat.cd_done_idx       = cd_done_idx;
  assign dat.at_ready          = at_ready;
  assign dat.at_done_valid     = at_done_valid;
  assign dat.at_done_idx       = at_done_idx;
  assign dat.wd_valid          = wd_valid;
  assign dat.wd_idx            = wd_idx;
  assign dat.wd_opcode         = wd_opcode;
  assign dat.wd_resp           = wd_resp;
  assign dat.wd_resp_err       = wd_resp_err;
  assign dat.full_valid        = 1'b0;
  assign dat.full_idx          = '0;
  assign excl.check_pass       = excl_pass;

  assign rxrsp0.valid          = rsp0_valid;
  assign rxrsp0.ready          = rsp0_ready;
  assign rxrsp0.flit           = rsp0_flit;
  assign rxrsp1.valid          = rsp1_valid;
  assign rxrsp1.ready          = rsp1_ready;
  assign rxrsp1.flit           = rsp1_flit;
  assign txrsp.ready           = txrsp_ready;

  assign cfg.dmt_en            = dmt_en;
  assign cfg.dct_en            = dct_en;
  assign cfg.rxrsp1_en         = rxrsp1_en;
  assign cfg.aging_threshold   = '0;
  assign cfg.req_tx_deact      = 1'b0;
  assign cfg.mem_tx_deact      = 1'b0;
  assign cfg.sf_clear_done     = 1'b1;
  assign cfg.req_tx_state      = LINK_RUN;
  assign cfg.req_rx_state      = LINK_RUN;
  assign cfg.mem_tx_state      = LINK_RUN;
  assign cfg.mem_rx_state      = LINK_RUN;

  bh_tracker #(
      .NUM_RNF   (NUM_RNF),
      .SF_SETS   (SF_SETS),
      .SF_WAYS   (SF_WAYS),
      .TRACKERS  (TRACKERS),
      .BI_ENTRIES(BI_ENTRIES),
      .IDX_W     (IDX_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (NODEID_W'(100)),
      .snf_node_id(NODEID_W'(101)),
      .admit      (admit),
      .sf         (sf),
      .snp        (snp),
      .mem        (mem),
      .dat        (dat),
      .excl       (excl),
      .rxrsp0     (rxrsp0),
      .rxrsp1     (rxrsp1),
      .txrsp      (txrsp),
      .cfg        (cfg),
      .err        (err)
  );

  // ===========================================================================
  // Port events
  // ===========================================================================
  logic             alloc_fire;
  logic [IDX_W-1:0] alloc_idx;
  logic             job_fire;
  logic             job_fwd;
  logic             mem_fire;
  logic             mem_home_rd;
  logic             mem_dmt_rd;
  logic             mem_wr;
  logic             la_fire;
  logic             cd_fire;
  logic             at_fire;
  logic             rsp_fire;
  logic             rsp_dbid;
  logic             rsp_comp;
  logic [IDX_W-1:0] rsp_idx;
  logic             ack0;
  logic             ack1;
  logic [IDX_W-1:0] ack0_idx;
  logic [IDX_W-1:0] ack1_idx;
  logic             stall;

  assign alloc_fire  = admit.alloc_valid && admit.alloc_ready;
  assign alloc_idx   = admit.alloc_idx;
  assign job_fire    = snp.job_valid && snp.job_ready;
  assign job_fwd     = snp.job_opcode == SNP_SHARED_FWD || snp.job_opcode == SNP_UNIQUE_FWD;
  assign mem_fire    = mem.req_valid && mem.req_ready;
  assign mem_home_rd = mem.req_kind == MEM_READ_HOME;
  assign mem_dmt_rd  = mem.req_kind == MEM_READ_DMT;
  assign mem_wr      = mem.req_kind == MEM_WRITE_FULL || mem.req_kind == MEM_WRITE_PTL;
  assign la_fire     = dat.la_valid && dat.la_ready;
  assign cd_fire     = dat.cd_valid && dat.cd_ready;
  assign at_fire     = dat.at_valid && dat.at_ready;
  assign rsp_fire    = txrsp.valid && txrsp.ready;
  assign rsp_dbid    = txrsp.flit.opcode == RSP_DBID_RESP
                    || txrsp.flit.opcode == RSP_COMP_DBID_RESP;
  assign rsp_comp    = txrsp.flit.opcode == RSP_COMP;
  assign rsp_idx     = IDX_W'(txrsp.flit.dbid);
  assign ack0        = rxrsp0.valid && rxrsp0.ready && rxrsp0.flit.opcode == RSP_COMP_ACK;
  assign ack1        = rxrsp1.valid && rxrsp1.ready && rxrsp1.flit.opcode == RSP_COMP_ACK;
  assign ack0_idx    = IDX_W'(rxrsp0.flit.txn_id);
  assign ack1_idx    = IDX_W'(rxrsp1.flit.txn_id);

  // An output held back by its consumer
  assign stall = (snp.job_valid && !snp.job_ready) || (mem.req_valid && !mem.req_ready)
              || (dat.la_valid && !dat.la_ready) || (dat.cd_valid && !dat.cd_ready)
              || (dat.at_valid && !dat.at_ready) || (sf.up_valid && !sf.up_ready)
              || (txrsp.valid && !txrsp.ready);

  // Entry starts and retirements inside the tracker
  logic             bi_start;
  logic [IDX_W-1:0] bi_idx;
  logic             req_retire;
  logic [IDX_W-1:0] req_retire_idx;
  logic             bi_retire;
  logic [IDX_W-1:0] bi_retire_idx;

  assign bi_start       = u_dut.bi_valid;
  assign bi_idx         = u_dut.bi_free_idx;
  assign req_retire     = u_dut.req_retire_valid;
  assign req_retire_idx = u_dut.req_retire_idx;
  assign bi_retire      = u_dut.bi_retire_valid;
  assign bi_retire_idx  = u_dut.bi_retire_idx;

  // ===========================================================================
  // Shadow entry state
  // ===========================================================================
  logic [SLOTS-1:0] live_q;
  pool_e [SLOTS-1:0] pool_q;
  logic [SLOTS-1:0] job_out_q;
  logic [SLOTS-1:0] job_fwd_q;
  logic [SLOTS-1:0] rd_out_q;
  logic [SLOTS-1:0] receipt_out_q;
  logic [SLOTS-1:0] wr_out_q;
  logic [SLOTS-1:0] cd_out_q;
  logic [SLOTS-1:0] at_out_q;
  logic [SLOTS-1:0] wd_out_q;
  logic [SLOTS-1:0] ack_owed_q;
  logic [SLOTS-1:0] granted_q;
  logic [SLOTS-1:0] ack_early_q;
  logic               retired_q;
  pool_e              retired_pool_q;
  logic [NUM_POOLS-1:0][COUNT_W-1:0] used_q;

  function automatic logic hit(input logic valid, input logic [IDX_W-1:0] idx, input int e);
    return valid && idx == IDX_W'(e);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q        <= '0;
      job_out_q     <= '0;
      job_fwd_q     <= '0;
      rd_out_q      <= '0;
      receipt_out_q <= '0;
      wr_out_q      <= '0;
      cd_out_q      <= '0;
      at_out_q      <= '0;
      wd_out_q      <= '0;
      ack_owed_q    <= '0;
      granted_q     <= '0;
      ack_early_q   <= '0;
      retired_q     <= 1'b0;
      used_q        <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (hit(req_retire, req_retire_idx, e) || hit(bi_retire, bi_retire_idx, e)) begin
          live_q[e] <= 1'b0;
        end
        if (hit(alloc_fire, alloc_idx, e) || hit(bi_start, bi_idx, e)) begin
          live_q[e] <= 1'b1;
        end

        if (hit(job_fire, snp.job_idx, e)) begin
          job_out_q[e] <= 1'b1;
          job_fwd_q[e] <= job_fwd;
        end else if (hit(done_valid, done_idx, e)) begin
          job_out_q[e] <= 1'b0;
        end
        if (hit(mem_fire && mem_home_rd, mem.req_idx, e)) begin
          rd_out_q[e] <= 1'b1;
        end else if (hit(rd_done_valid, rd_done_idx, e)) begin
          rd_out_q[e] <= 1'b0;
        end
        if (hit(mem_fire && mem_dmt_rd && mem.req_receipt, mem.req_idx, e)) begin
          receipt_out_q[e] <= 1'b1;
        end else if (hit(receipt_valid, receipt_idx, e)) begin
          receipt_out_q[e] <= 1'b0;
        end
        if (hit(mem_fire && mem_wr, mem.req_idx, e)) begin
          wr_out_q[e] <= 1'b1;
        end else if (hit(wr_comp_valid, wr_comp_idx, e)) begin
          wr_out_q[e] <= 1'b0;
        end
        if (hit(cd_fire, dat.cd_idx, e)) begin
          cd_out_q[e] <= 1'b1;
        end else if (hit(cd_done_valid, cd_done_idx, e)) begin
          cd_out_q[e] <= 1'b0;
        end
        if (hit(at_fire, dat.at_idx, e)) begin
          at_out_q[e] <= 1'b1;
        end else if (hit(at_done_valid, at_done_idx, e)) begin
          at_out_q[e] <= 1'b0;
        end
        if (hit(rsp_fire && rsp_dbid, rsp_idx, e)) begin
          wd_out_q[e] <= 1'b1;
        end else if (hit(wd_valid, wd_idx, e)) begin
          wd_out_q[e] <= 1'b0;
        end

        // The requester may send CompAck once it has its Comp or data
        if (hit(alloc_fire, alloc_idx, e)) begin
          ack_owed_q[e]  <= alloc_req.exp_comp_ack;
          granted_q[e]   <= 1'b0;
          ack_early_q[e] <= 1'b0;
        end else begin
          if (hit(ack0, ack0_idx, e) || hit(ack1, ack1_idx, e)) begin
            ack_owed_q[e] <= 1'b0;
            if (job_out_q[e]) ack_early_q[e] <= 1'b1;
          end
          if (hit(rsp_fire && rsp_comp, rsp_idx, e) || hit(cd_fire, dat.cd_idx, e)
              || hit(mem_fire && mem_dmt_rd, mem.req_idx, e)
              || hit(job_fire && job_fwd, snp.job_idx, e)) begin
            granted_q[e] <= 1'b1;
          end
          if (hit(done_valid, done_idx, e)) begin
            ack_early_q[e] <= 1'b0;
            if (job_fwd_q[e] && !done_fwded && !ack_early_q[e]) granted_q[e] <= 1'b0;
          end
        end
      end

      retired_q <= req_retire;
      for (int p = 0; p < NUM_POOLS; p++) begin
        used_q[p] <= used_q[p] + COUNT_W'(alloc_fire && alloc_pool == pool_e'(p))
                   - COUNT_W'(admit.release_valid && admit.release_pool == pool_e'(p));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (hit(alloc_fire, alloc_idx, e)) pool_q[e] <= alloc_pool;
    end
    retired_pool_q <= pool_q[req_retire_idx];
  end

  // Entries live in this cycle, a back-invalidation that starts included
  logic [SLOTS-1:0] live_now;

  always_comb begin
    live_now = live_q;
    if (bi_start) live_now[bi_idx] = 1'b1;
  end

  logic [COUNT_W-1:0] used_total;
  logic [NUM_POOLS-1:0][COUNT_W-1:0] live_by_pool;

  always_comb begin
    used_total   = '0;
    live_by_pool = '0;
    for (int p = 0; p < NUM_POOLS; p++) begin
      used_total += used_q[p];
      for (int e = 0; e < TRACKERS; e++) begin
        live_by_pool[p] += COUNT_W'(live_q[e] && pool_q[e] == pool_e'(p));
      end
      live_by_pool[p] += COUNT_W'(retired_q && retired_pool_q == pool_e'(p));
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  m_reset_quiet :
  assume property (@(posedge clk) rst_n || !(alloc_valid || done_valid || rd_done_valid
      || receipt_valid || wr_comp_valid || cd_done_valid || at_done_valid || wd_valid
      || rsp0_valid || rsp1_valid));

  logic      cfg_dmt_q;
  logic      cfg_dct_q;
  logic      cfg_rsp1_q;
  logic      alloc_wait_q;
  req_flit_t alloc_req_q;
  pool_e     alloc_pool_q;

  always_ff @(posedge clk) begin
    cfg_dmt_q    <= dmt_en;
    cfg_dct_q    <= dct_en;
    cfg_rsp1_q   <= rxrsp1_en;
    alloc_req_q  <= alloc_req;
    alloc_pool_q <= alloc_pool;
    if (!rst_n) alloc_wait_q <= 1'b0;
    else alloc_wait_q <= admit.alloc_valid && !admit.alloc_ready;
  end

  m_cfg_fixed :
  assume property (@(posedge clk)
      !rst_n || (dmt_en == cfg_dmt_q && dct_en == cfg_dct_q && rxrsp1_en == cfg_rsp1_q));

  // Admission offers legal requests to the first lines, holds them while
  // stalled and never offers one with every request entry in use
  function automatic logic legal_request(input req_flit_t req);
    logic coherent_read;
    logic any_read;
    logic dataless;
    logic cmo;
    logic copy_back;
    logic write_unique;
    logic atomic_compare;
    logic atomic_other;
    logic size_ok;
    logic ack_ok;
    logic rnf_only;
    coherent_read = req.opcode == REQ_READ_SHARED || req.opcode == REQ_READ_CLEAN
                 || req.opcode == REQ_READ_UNIQUE;
    any_read = req.opcode == REQ_READ_ONCE || req.opcode == REQ_READ_NO_SNP;
    dataless = req.opcode == REQ_CLEAN_UNIQUE || req.opcode == REQ_MAKE_UNIQUE;
    cmo = req.opcode == REQ_CLEAN_SHARED || req.opcode == REQ_CLEAN_INVALID
       || req.opcode == REQ_MAKE_INVALID;
    copy_back = req.opcode == REQ_WRITE_BACK_FULL || req.opcode == REQ_WRITE_CLEAN_FULL
             || req.opcode == REQ_WRITE_EVICT_FULL;
    write_unique = req.opcode == REQ_WRITE_UNIQUE_FULL || req.opcode == REQ_WRITE_UNIQUE_PTL;
    atomic_compare = req.opcode == REQ_ATOMIC_COMPARE;
    atomic_other = is_atomic(req.opcode) && !atomic_compare;
    if (req.opcode == REQ_WRITE_UNIQUE_PTL) size_ok = req.size <= SIZE_W'(6);
    else if (atomic_compare) size_ok = req.size >= SIZE_W'(1) && req.size <= SIZE_W'(5);
    else if (atomic_other) size_ok = req.size <= SIZE_W'(3);
    else size_ok = req.size == SIZE_W'(6);
    if (coherent_read || dataless) ack_ok = req.exp_comp_ack;
    else if (any_read) ack_ok = 1'b1;
    else ack_ok = !req.exp_comp_ack;
    rnf_only = coherent_read || dataless || copy_back || req.opcode == REQ_EVICT;
    return (coherent_read || any_read || dataless || cmo || copy_back || write_unique
            || atomic_compare || atomic_other || req.opcode == REQ_EVICT)
        && size_ok && ack_ok && (!rnf_only || int'(req.src_id) < NUM_RNF)
        && req.addr[ADDR_W-1:LINE_OFFSET_W+LINE_W] == '0;
  endfunction

  m_alloc_legal :
  assume property (@(posedge clk) !alloc_valid || legal_request(alloc_req));

  m_alloc_pool :
  assume property (@(posedge clk) !alloc_valid || int'(alloc_pool) < NUM_POOLS);

  m_alloc_room :
  assume property (@(posedge clk) !alloc_valid || int'(used_total) < TRACKERS);

  m_alloc_hold :
  assume property (@(posedge clk) !rst_n || !alloc_wait_q
      || (alloc_valid && alloc_req == alloc_req_q && alloc_pool == alloc_pool_q));

  // Filter result for the entry and set of the lookup
  logic [  IDX_W-1:0]     lk_idx_q;
  logic [LINE_ADDR_W-1:0] lk_line_q;
  logic                   lk_alloc_q;
  logic [SF_WAYS-1:0]     lk_busy_q;
  logic [SET_W-1:0]       lk_set;
  logic [SET_W-1:0]       victim_set;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINE_ADDR_W-SET_W-1:0] lk_tag;
  logic [LINE_ADDR_W-SET_W-1:0] victim_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) rs_valid <= 1'b0;
    else rs_valid <= sf.lk_valid && sf.lk_ready;
    lk_idx_q   <= sf.lk_idx;
    lk_line_q  <= sf.lk_line;
    lk_alloc_q <= sf.lk_alloc;
    lk_busy_q  <= sf.lk_busy_ways;
  end

  bh_sf_index #(
      .SF_SETS(SF_SETS)
  ) u_lk_index (
      .line(lk_line_q),
      .set (lk_set),
      .tag (lk_tag)
  );

  bh_sf_index #(
      .SF_SETS(SF_SETS)
  ) u_victim_index (
      .line(LINE_ADDR_W'(rs_victim_line)),
      .set (victim_set),
      .tag (victim_tag)
  );

  assign sf.rs_valid = rs_valid;
  assign sf.rs_idx   = lk_idx_q;
  assign sf.rs_set   = lk_set;

  m_rs_miss :
  assume property (@(posedge clk)
      !rs_valid || rs_hit || (!rs_owner_valid && rs_presence == '0 && !rs_dirty));

  m_rs_owner :
  assume property (@(posedge clk) !rs_valid || !rs_owner_valid || rs_presence[rs_owner]);

  m_rs_alloc :
  assume property (@(posedge clk)
      !rs_valid || !rs_alloc_ok || (!rs_hit && !lk_busy_q[rs_alloc_way]));

  m_rs_victim :
  assume property (@(posedge clk) !rs_valid || !rs_victim_valid
      || (rs_alloc_ok && victim_set == lk_set && LINE_ADDR_W'(rs_victim_line) != lk_line_q
          && rs_victim_presence != '0
          && (!rs_victim_owner_valid || rs_victim_presence[rs_victim_owner])));

  // One summary per job. It reports forwarding only for a forwarding snoop,
  // and must do so once the requester has acknowledged.
  m_done_job :
  assume property (@(posedge clk) !done_valid || job_out_q[done_idx]);

  m_done_fwded :
  assume property (@(posedge clk) !done_valid
      || (done_fwded ? job_fwd_q[done_idx] : !ack_early_q[done_idx]));

  // Memory and data path answer only what is outstanding
  m_rd_done :
  assume property (@(posedge clk) !rd_done_valid || rd_out_q[rd_done_idx]);

  m_receipt :
  assume property (@(posedge clk) !receipt_valid || receipt_out_q[receipt_idx]);

  m_wr_comp :
  assume property (@(posedge clk) !wr_comp_valid || wr_out_q[wr_comp_idx]);

  m_cd_done :
  assume property (@(posedge clk) !cd_done_valid || cd_out_q[cd_done_idx]);

  m_at_done :
  assume property (@(posedge clk) !at_done_valid || at_out_q[at_done_idx]);

  m_wd :
  assume property (@(posedge clk) !wd_valid || wd_out_q[wd_idx]);

  // One CompAck per transaction, after its Comp or data
  m_ack0 :
  assume property (@(posedge clk) !(rsp0_valid && rsp0_flit.opcode == RSP_COMP_ACK)
      || (int'(rsp0_flit.txn_id) < ENTRIES && ack_owed_q[ack0_idx] && granted_q[ack0_idx]));

  m_ack1 :
  assume property (@(posedge clk) !(rsp1_valid && rsp1_flit.opcode == RSP_COMP_ACK)
      || (int'(rsp1_flit.txn_id) < ENTRIES && ack_owed_q[ack1_idx] && granted_q[ack1_idx]));

  m_ack_pair :
  assume property (@(posedge clk) !(ack0 && ack1) || ack0_idx != ack1_idx);

  m_rsp1_off :
  assume property (@(posedge clk) rxrsp1_en || !rsp1_valid);

  // ===========================================================================
  // Completion wait
  // ===========================================================================
  // Cycles in which an active entry waits on no answer from outside and no
  // output is stalled
  logic [ENTRIES-1:0] answer_out;
  logic [SLOTS-1:0] owns_bi;
  logic [ENTRIES-1:0] settled;
  logic [ENTRIES-1:0][WAIT_W-1:0] wait_q;

  always_comb begin
    owns_bi = '0;
    for (int b = TRACKERS; b < ENTRIES; b++) begin
      if (live_q[b]) owns_bi[u_dut.bi_owner[b]] = 1'b1;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      answer_out[e] = job_out_q[e] || rd_out_q[e] || receipt_out_q[e] || wr_out_q[e]
                   || cd_out_q[e] || at_out_q[e] || wd_out_q[e]
                   || (ack_owed_q[e] && granted_q[e]);
      settled[e] = live_q[e] && u_dut.phase[e] == bh_trk_pkg::PH_ACTIVE && !answer_out[e]
                && !(e < TRACKERS && owns_bi[e]);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!rst_n || !settled[e]) wait_q[e] <= '0;
      else if (!stall && wait_q[e] != '1) wait_q[e] <= wait_q[e] + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  if (DBID_CHECKS) begin : g_dbid
    // Unique DBIDs
    a_alloc_free :
    assert property (@(posedge clk)
        !rst_n || !alloc_fire || (int'(alloc_idx) < TRACKERS && !live_q[alloc_idx]));

    a_bi_free :
    assert property (@(posedge clk) !rst_n || !bi_start
        || (int'(bi_idx) >= TRACKERS && int'(bi_idx) < ENTRIES && !live_q[bi_idx]
            && !(alloc_fire && alloc_idx == bi_idx)));

    a_req_retire :
    assert property (@(posedge clk)
        !rst_n || !req_retire || (int'(req_retire_idx) < TRACKERS && live_q[req_retire_idx]));

    a_bi_retire :
    assert property (@(posedge clk) !rst_n || !bi_retire
        || (int'(bi_retire_idx) >= TRACKERS && int'(bi_retire_idx) < ENTRIES
            && live_q[bi_retire_idx]));

    a_job_live :
    assert property (@(posedge clk) !rst_n || !snp.job_valid
        || (int'(snp.job_idx) < ENTRIES && live_now[snp.job_idx]));

    a_mem_live :
    assert property (@(posedge clk) !rst_n || !mem.req_valid
        || (int'(mem.req_idx) < ENTRIES && live_now[mem.req_idx]));

    a_la_live :
    assert property (@(posedge clk)
        !rst_n || !dat.la_valid || (int'(dat.la_idx) < ENTRIES && live_now[dat.la_idx]));

    a_la_second_live :
    assert property (@(posedge clk) !rst_n || !dat.la_second_valid
        || (int'(dat.la_second_idx) < TRACKERS && live_now[dat.la_second_idx]));

    a_la_second_not_pair :
    assert property (@(posedge clk)
        !rst_n || !(dat.la_second_valid && dat.la_valid && dat.la_pair));

    a_cd_live :
    assert property (@(posedge clk) !rst_n || !dat.cd_valid
        || (int'(dat.cd_idx) < TRACKERS && live_q[dat.cd_idx]));

    a_at_live :
    assert property (@(posedge clk) !rst_n || !dat.at_valid
        || (int'(dat.at_idx) < TRACKERS && live_q[dat.at_idx]));

    a_rsp_live :
    assert property (@(posedge clk) !rst_n || !txrsp.valid
        || (int'(txrsp.flit.dbid) < TRACKERS && live_q[rsp_idx]));

    a_lf_live :
    assert property (@(posedge clk)
        !rst_n || !dat.lf_valid || (int'(dat.lf_idx) < ENTRIES && live_q[dat.lf_idx]));

    a_lf_second_live :
    assert property (@(posedge clk) !rst_n || !dat.lf_second_valid
        || (int'(dat.lf_second_idx) >= TRACKERS && int'(dat.lf_second_idx) < ENTRIES
            && live_q[dat.lf_second_idx]));

    // Entries given back to admission
    a_release :
    assert property (@(posedge clk) !rst_n || admit.release_valid == retired_q);

    a_release_pool :
    assert property (@(posedge clk)
        !rst_n || !admit.release_valid || admit.release_pool == retired_pool_q);

    for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
      a_pool_used :
      assert property (@(posedge clk) !rst_n || used_q[p] == live_by_pool[p]);
    end
  end

  if (DONE_CHECKS) begin : g_done
    // Completion
    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      a_done_bound :
      assert property (@(posedge clk) !rst_n || int'(wait_q[e]) <= DONE_MAX);
    end
  end

  // Reach
  c_bi_retire :
  cover property (@(posedge clk) rst_n && bi_retire);

  c_req_retire_twice :
  cover property (@(posedge clk) rst_n && req_retire && retired_q);

  c_second_beside_first :
  cover property (@(posedge clk)
      rst_n && dat.la_second_valid && la_second_ready && dat.la_valid && la_ready);

  c_settled_retire :
  cover property (@(posedge clk) rst_n && req_retire && wait_q[req_retire_idx] > WAIT_W'(2));

endmodule
