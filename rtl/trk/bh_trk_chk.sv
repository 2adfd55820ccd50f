// =============================================================================
// bh_trk_chk.sv : tracker assertions
// =============================================================================

module bh_trk_chk
  import bh_pkg::*;
  import bh_trk_pkg::*;
#(
    parameter int ENTRIES  = 120,
    parameter int TRACKERS = 96,
    parameter int IDX_W    = 7,
    parameter int SET_W    = 12,
    parameter int WAY_W    = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic      [    ENTRIES-1:0] live,
    input phase_e                      phase           [ENTRIES],
    input flags_t                      flags           [ENTRIES],
    input logic      [LINE_ADDR_W-1:0] line            [ENTRIES],
    input logic      [      SET_W-1:0] set             [ENTRIES],
    input logic      [    ENTRIES-1:0] pin_valid,
    input logic      [      WAY_W-1:0] pin_way         [ENTRIES],
    input logic      [    ENTRIES-1:0] done,
    input logic      [    ENTRIES-1:0] blocked,
    input logic      [    ENTRIES-1:0] early,
    input logic                        alloc_fire,
    input logic      [      IDX_W-1:0] alloc_idx,
    input logic                        bi_valid,
    input logic      [      IDX_W-1:0] bi_idx,
    input logic                        bi_free_valid,
    input logic                        bi_open,
    input logic                        bi_reserved,
    input logic                        bi_queue_empty,
    input logic                        req_retire_valid,
    input logic      [      IDX_W-1:0] req_retire_idx,
    input logic                        bi_retire_valid,
    input logic      [      IDX_W-1:0] bi_retire_idx,
    input logic                        lk_fire,
    input logic      [      IDX_W-1:0] lk_idx,
    input logic                        rs_valid,
    input logic      [      IDX_W-1:0] rs_idx,
    input logic                        up_valid,
    input logic                        up_ready,
    input logic      [      IDX_W-1:0] up_idx,
    input logic                        job_valid,
    input logic                        job_ready,
    input logic      [      IDX_W-1:0] job_idx,
    input logic                        mem_valid,
    input logic                        mem_ready,
    input logic      [      IDX_W-1:0] mem_idx,
    input mem_kind_e                   mem_kind,
    input logic                        la_valid,
    input logic                        la_ready,
    input logic      [      IDX_W-1:0] la_idx,
    input logic                        la_second_valid,
    input logic      [      IDX_W-1:0] la_second_idx,
    input logic                        cd_valid,
    input logic                        cd_ready,
    input logic      [      IDX_W-1:0] cd_idx,
    input logic                        rsp_valid,
    input logic                        rsp_ready,
    input rsp_flit_t                   rsp_flit
);

  localparam flags_t ACK_ONLY = '{ack: 1'b1, default: 1'b0};

  // ===========================================================================
  // Serialization and pins
  // ===========================================================================
  for (genvar a = 0; a < ENTRIES; a++) begin : g_a
    for (genvar b = a + 1; b < ENTRIES; b++) begin : g_b
      a_one_active_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          !((phase[a] == PH_ACTIVE) && (phase[b] == PH_ACTIVE) && (line[a] == line[b])))
      else $error("entries %0d and %0d both active on line %h", a, b, line[a]);

      a_one_pin_per_way :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(pin_valid[a] && pin_valid[b] && (set[a] == set[b]) && (pin_way[a] == pin_way[b])))
      else $error("entries %0d and %0d both pin set %0d way %0d", a, b, set[a], pin_way[a]);
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    a_pin_live :
    assert property (@(posedge clk) disable iff (!rst_n) pin_valid[e] |-> live[e])
    else $error("free entry %0d holds a pin", e);

    a_flags_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        (phase[e] != PH_ACTIVE) |-> ((flags[e] & ~ACK_ONLY) == '0))
    else $error("entry %0d has progress flags outside the active phase", e);
  end

  // ===========================================================================
  // Allocation and release
  // ===========================================================================
  a_dbid_unique :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !live[alloc_idx])
  else $error("entry %0d allocated while live", alloc_idx);

  a_request_range :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> (int'(alloc_idx) < TRACKERS))
  else $error("request allocated to entry %0d", alloc_idx);

  a_bi_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      bi_valid |-> (!live[bi_idx] && (int'(bi_idx) >= TRACKERS)))
  else $error("back-invalidation entry %0d not free", bi_idx);

  a_bi_held_free :
  assert property (@(posedge clk) disable iff (!rst_n) (bi_open || bi_reserved) |-> bi_free_valid)
  else $error("back-invalidation entry offered while none is free");

  a_bi_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n) (bi_valid && !bi_reserved) |-> bi_queue_empty)
  else $error("back-invalidation started ahead of a waiting miss");

  a_release_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_retire_valid |-> (live[req_retire_idx] && done[req_retire_idx]))
  else $error("entry %0d released while not live or not done", req_retire_idx);

  a_bi_release_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      bi_retire_valid |-> (live[bi_retire_idx] && done[bi_retire_idx]))
  else $error("back-invalidation %0d released while not done", bi_retire_idx);

  a_retire_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_retire_valid |-> (flags[req_retire_idx] == '0))
  else $error("entry %0d completed with a flag pending", req_retire_idx);

  // ===========================================================================
  // Requests behind a back-invalidation
  // ===========================================================================
  // Only an early read's line and home-bound read leave before the way is
  // handed over, and its CompData follows its filter write
  a_blocked_no_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !blocked[job_idx])
  else $error("snoop of entry %0d before its way was handed over", job_idx);

  a_blocked_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) up_valid |-> !blocked[up_idx])
  else $error("filter write of entry %0d before its way was handed over", up_idx);

  a_blocked_no_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_valid |-> !blocked[cd_idx] && !flags[cd_idx].up)
  else $error("CompData of entry %0d before its filter write", cd_idx);

  a_blocked_read_home :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid |-> !blocked[mem_idx] || (early[mem_idx] && (mem_kind == MEM_READ_HOME)))
  else $error("memory request of entry %0d before its way was handed over", mem_idx);

  a_blocked_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      la_valid |-> !blocked[la_idx] || early[la_idx])
  else $error("data line for entry %0d before its way was handed over", la_idx);

  a_second_line_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      la_second_valid |-> (int'(la_second_idx) < TRACKERS) && early[la_second_idx])
  else $error("second data line for entry %0d, which reads no memory early", la_second_idx);

  // ===========================================================================
  // Neighbour handshakes
  // ===========================================================================
  a_rs_follows_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lk_fire |=> (rs_valid && (rs_idx == $past(
      lk_idx
  ))))
  else $error("filter result missing or for another entry");

  a_up_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) up_valid |-> pin_valid[up_idx])
  else $error("filter write from entry %0d without a pin", up_idx);

  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (job_valid && !job_ready) |=> (job_valid && $stable(
      job_idx
  )))
  else $error("snoop job changed while stalled");

  a_mem_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (mem_valid && !mem_ready) |=> (mem_valid && $stable(
      mem_idx
  ) && $stable(
      mem_kind
  )))
  else $error("memory request changed while stalled");

  a_la_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (la_valid && !la_ready) |=> (la_valid && $stable(
      la_idx
  )))
  else $error("line allocation changed while stalled");

  a_cd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (cd_valid && !cd_ready) |=> (cd_valid && $stable(
      cd_idx
  )))
  else $error("CompData changed while stalled");

  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (rsp_valid && !rsp_ready) |=> (rsp_valid && $stable(
      rsp_flit
  )))
  else $error("response changed while stalled");

  a_up_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (up_valid && !up_ready) |=> (up_valid && $stable(
      up_idx
  )))
  else $error("filter write changed while stalled");

endmodule

bind bh_tracker bh_trk_chk #(
    .ENTRIES (TRACKERS + BI_ENTRIES),
    .TRACKERS(TRACKERS),
    .IDX_W   (IDX_W),
    .SET_W   ($clog2(SF_SETS)),
    .WAY_W   ($clog2(SF_WAYS))
) u_trk_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .live            (live),
    .phase           (phase),
    .flags           (flags),
    .line            (line),
    .set             (set),
    .pin_valid       (pin_valid),
    .pin_way         (pin_way),
    .done            (done),
    .blocked         (blocked),
    .early           (early),
    .alloc_fire      (s1_fire),
    .alloc_idx       (alloc_idx),
    .bi_valid        (bi_valid),
    .bi_idx          (bi_free_idx),
    .bi_free_valid   (bi_free_valid),
    .bi_open         (bi_open),
    .bi_reserved     (bi_reserved),
    .bi_queue_empty  (u_alloc.queue_count == '0),
    .req_retire_valid(req_retire_valid),
    .req_retire_idx  (req_retire_idx),
    .bi_retire_valid (bi_retire_valid),
    .bi_retire_idx   (bi_retire_idx),
    .lk_fire         (sf.lk_valid && sf.lk_ready),
    .lk_idx          (sf.lk_idx),
    .rs_valid        (sf.rs_valid),
    .rs_idx          (sf.rs_idx),
    .up_valid        (sf.up_valid),
    .up_ready        (sf.up_ready),
    .up_idx          (u_issue.up_idx),
    .job_valid       (snp.job_valid),
    .job_ready       (snp.job_ready),
    .job_idx         (snp.job_idx),
    .mem_valid       (mem.req_valid),
    .mem_ready       (mem.req_ready),
    .mem_idx         (mem.req_idx),
    .mem_kind        (mem.req_kind),
    .la_valid        (dat.la_valid),
    .la_ready        (dat.la_ready),
    .la_idx          (dat.la_idx),
    .la_second_valid (dat.la_second_valid),
    .la_second_idx   (dat.la_second_idx),
    .cd_valid        (dat.cd_valid),
    .cd_ready        (dat.cd_ready),
    .cd_idx          (dat.cd_idx),
    .rsp_valid       (txrsp.valid),
    .rsp_ready       (txrsp.ready),
    .rsp_flit        (txrsp.flit)
);
