// =============================================================================
// bh_fv_trk_sva.sv : tracker proof properties as concurrent SVA
// =============================================================================

module bh_fv_trk_sva
  import bh_pkg::*;
#(
    parameter int TRACKERS = 4,
    parameter int ENTRIES  = 6,
    parameter int IDX_W    = 3,
    parameter int SLOTS    = 8,
    parameter int COUNT_W  = 4,
    parameter int WAIT_W   = 5,
    parameter int DONE_MAX = 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic        [  SLOTS-1:0]             live,
    input logic        [  SLOTS-1:0]             live_now,
    input logic                                  alloc_fire,
    input logic        [  IDX_W-1:0]             alloc_idx,
    input logic                                  bi_start,
    input logic        [  IDX_W-1:0]             bi_idx,
    input logic                                  req_retire,
    input logic        [  IDX_W-1:0]             req_retire_idx,
    input logic                                  bi_retire,
    input logic        [  IDX_W-1:0]             bi_retire_idx,
    input pool_e                                 retire_pool,
    input logic                                  job_valid,
    input logic        [  IDX_W-1:0]             job_idx,
    input logic        [  SLOTS-1:0]             job_out,
    input logic                                  mem_valid,
    input logic        [  IDX_W-1:0]             mem_idx,
    input logic                                  mem_repeat,
    input logic                                  la_valid,
    input logic        [  IDX_W-1:0]             la_idx,
    input logic                                  la_pair,
    input logic                                  la_second_valid,
    input logic        [  IDX_W-1:0]             la_second_idx,
    input logic                                  cd_valid,
    input logic        [  IDX_W-1:0]             cd_idx,
    input logic        [  SLOTS-1:0]             cd_out,
    input logic                                  at_valid,
    input logic        [  IDX_W-1:0]             at_idx,
    input logic        [  SLOTS-1:0]             at_out,
    input logic                                  rsp_valid,
    input logic        [TXNID_W-1:0]             rsp_dbid,
    input logic                                  rsp_repeat,
    input logic                                  lf_valid,
    input logic        [  IDX_W-1:0]             lf_idx,
    input logic                                  lf_second_valid,
    input logic        [  IDX_W-1:0]             lf_second_idx,
    input logic        [ENTRIES-1:0][WAIT_W-1:0] wait_count,
    input logic                                  release_valid,
    input pool_e                                 release_pool,
    input logic [NUM_POOLS-1:0][COUNT_W-1:0]     used,
    input logic [NUM_POOLS-1:0][COUNT_W-1:0]     live_by_pool
);

  // Checks start one cycle after the harness reset has been applied
  logic live_q = 1'b0;

  always_ff @(posedge clk) live_q <= rst_n === 1'b1;

  // verilog_format: off
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!live_q)
      alloc_fire |-> int'(alloc_idx) < TRACKERS && !live[alloc_idx]);

  a_bi_free :
  assert property (@(posedge clk) disable iff (!live_q)
      bi_start |-> int'(bi_idx) >= TRACKERS && int'(bi_idx) < ENTRIES && !live[bi_idx]
                   && !(alloc_fire && alloc_idx == bi_idx));

  a_req_retire :
  assert property (@(posedge clk) disable iff (!live_q)
      req_retire |-> int'(req_retire_idx) < TRACKERS && live[req_retire_idx]);

  a_bi_retire :
  assert property (@(posedge clk) disable iff (!live_q)
      bi_retire |-> int'(bi_retire_idx) >= TRACKERS && int'(bi_retire_idx) < ENTRIES
                    && live[bi_retire_idx]);

  a_job_live :
  assert property (@(posedge clk) disable iff (!live_q)
      job_valid |-> int'(job_idx) < ENTRIES && live_now[job_idx]);

  a_mem_live :
  assert property (@(posedge clk) disable iff (!live_q)
      mem_valid |-> int'(mem_idx) < ENTRIES && live_now[mem_idx]);

  a_la_live :
  assert property (@(posedge clk) disable iff (!live_q)
      la_valid |-> int'(la_idx) < ENTRIES && live_now[la_idx]);

  a_la_second_live :
  assert property (@(posedge clk) disable iff (!live_q)
      la_second_valid |-> int'(la_second_idx) < TRACKERS && live_now[la_second_idx]);

  a_la_second_not_pair :
  assert property (@(posedge clk) disable iff (!live_q)
      la_second_valid && la_valid |-> !la_pair);

  a_cd_live :
  assert property (@(posedge clk) disable iff (!live_q)
      cd_valid |-> int'(cd_idx) < TRACKERS && live[cd_idx]);

  a_at_live :
  assert property (@(posedge clk) disable iff (!live_q)
      at_valid |-> int'(at_idx) < TRACKERS && live[at_idx]);

  a_rsp_live :
  assert property (@(posedge clk) disable iff (!live_q)
      rsp_valid |-> int'(rsp_dbid) < TRACKERS && live[IDX_W'(rsp_dbid)]);

  a_lf_live :
  assert property (@(posedge clk) disable iff (!live_q)
      lf_valid |-> int'(lf_idx) < ENTRIES && live[lf_idx]);

  a_lf_second_live :
  assert property (@(posedge clk) disable iff (!live_q)
      lf_second_valid |-> int'(lf_second_idx) >= TRACKERS && int'(lf_second_idx) < ENTRIES
                          && live[lf_second_idx]);

  // One request of each kind outstanding per entry, which the neighbour
  // models rely on. These run in simulation only, because they made the
  // bounded proof several times slower.
  a_job_once :
  assert property (@(posedge clk) disable iff (!live_q) job_valid |-> !job_out[job_idx]);

  a_mem_once :
  assert property (@(posedge clk) disable iff (!live_q) mem_valid |-> !mem_repeat);

  a_cd_once :
  assert property (@(posedge clk) disable iff (!live_q) cd_valid |-> !cd_out[cd_idx]);

  a_at_once :
  assert property (@(posedge clk) disable iff (!live_q) at_valid |-> !at_out[at_idx]);

  a_dbid_once :
  assert property (@(posedge clk) disable iff (!live_q) rsp_valid |-> !rsp_repeat);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_done_bound :
    assert property (@(posedge clk) disable iff (!live_q) int'(wait_count[e]) <= DONE_MAX);
  end

  a_release :
  assert property (@(posedge clk) disable iff (!live_q)
      req_retire |=> release_valid && release_pool == $past(retire_pool));

  a_release_retired :
  assert property (@(posedge clk) disable iff (!live_q)
      release_valid |-> $past(req_retire));

  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    a_pool_used :
    assert property (@(posedge clk) disable iff (!live_q) used[p] == live_by_pool[p]);
  end
  // verilog_format: on

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_fv_trk bh_fv_trk_sva #(
    .TRACKERS(TRACKERS),
    .ENTRIES (ENTRIES),
    .IDX_W   (IDX_W),
    .SLOTS   (SLOTS),
    .COUNT_W (COUNT_W),
    .WAIT_W  (WAIT_W),
    .DONE_MAX(DONE_MAX)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .live           (live_q),
    .live_now       (live_now),
    .alloc_fire     (alloc_fire),
    .alloc_idx      (alloc_idx),
    .bi_start       (bi_start),
    .bi_idx         (bi_idx),
    .req_retire     (req_retire),
    .req_retire_idx (req_retire_idx),
    .bi_retire      (bi_retire),
    .bi_retire_idx  (bi_retire_idx),
    .retire_pool    (pool_q[req_retire_idx]),
    .job_valid      (snp.job_valid),
    .job_idx        (snp.job_idx),
    .job_out        (job_out_q),
    .mem_valid      (mem.req_valid),
    .mem_idx        (mem.req_idx),
    .mem_repeat     ((mem_home_rd && rd_out_q[mem.req_idx]) || (mem_wr && wr_out_q[mem.req_idx])),
    .la_valid       (dat.la_valid),
    .la_idx         (dat.la_idx),
    .la_pair        (dat.la_pair),
    .la_second_valid(dat.la_second_valid),
    .la_second_idx  (dat.la_second_idx),
    .cd_valid       (dat.cd_valid),
    .cd_idx         (dat.cd_idx),
    .cd_out         (cd_out_q),
    .at_valid       (dat.at_valid),
    .at_idx         (dat.at_idx),
    .at_out         (at_out_q),
    .rsp_valid      (txrsp.valid),
    .rsp_dbid       (txrsp.flit.dbid),
    .rsp_repeat     (rsp_dbid && wd_out_q[rsp_idx]),
    .lf_valid       (dat.lf_valid),
    .lf_idx         (dat.lf_idx),
    .lf_second_valid(dat.lf_second_valid),
    .lf_second_idx  (dat.lf_second_idx),
    .wait_count     (wait_q),
    .release_valid  (admit.release_valid),
    .release_pool   (admit.release_pool),
    .used           (used_q),
    .live_by_pool   (live_by_pool)
);
