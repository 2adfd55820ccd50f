// =============================================================================
// bh_snp_chk.sv : snoop engine assertions
// =============================================================================

module bh_snp_chk
  import bh_pkg::*;
#(
    parameter int ENTRIES    = FULL_TRACKERS + FULL_BI_ENTRIES,
    parameter int IDX_W      = 7,
    parameter int JOB_PTR_W  = 3,
    parameter int JOB_DEPTH  = 8,
    parameter int DONE_DEPTH = 128,
    parameter int CHANNELS   = 3,
    parameter int PUSH_W     = 3
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    job_accept,
    input logic      [       IDX_W-1:0]            job_idx,
    input logic                                    job_push,
    input logic      [     JOB_PTR_W:0]            job_count,
    input logic                                    done_valid,
    input logic      [       IDX_W-1:0]            done_idx,
    input logic      [         IDX_W:0]            done_count,
    input logic      [      PUSH_W-1:0]            done_pushes,
    input logic      [    CHANNELS-1:0]            taken,
    input logic      [    CHANNELS-1:0]            closed,
    input logic      [    CHANNELS-1:0][IDX_W-1:0] update_idx,
    input logic                                    err_valid,
    input logic      [ERR_EVENTS_W-1:0]            err_count,
    input logic                                    txsnp_valid,
    input logic                                    txsnp_ready,
    input snp_flit_t                               txsnp_flit
);

  // Jobs the tracker has started and not yet seen finish
  logic [ENTRIES-1:0] job_live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_live_q <= '0;
    end else begin
      if (done_valid) job_live_q[done_idx] <= 1'b0;
      if (job_accept) job_live_q[job_idx] <= 1'b1;
    end
  end

  // ===========================================================================
  // Jobs and summaries
  // ===========================================================================
  a_job_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) job_accept |-> !job_live_q[job_idx])
  else $error("job for index %0d while its previous job is live", job_idx);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> job_live_q[done_idx])
  else $error("summary for index %0d without a live job", done_idx);

  a_job_queue :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> int'(job_count) < JOB_DEPTH)
  else $error("job queue overflow");

  a_done_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(done_count) + int'(done_pushes) <= DONE_DEPTH)
  else $error("done queue overflow");

  // ===========================================================================
  // Responses
  // ===========================================================================
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    a_taken_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken[channel] |-> job_live_q[update_idx[channel]])
    else $error("channel %0d update taken by index %0d with no job", channel, update_idx[channel]);

    a_closed_taken :
    assert property (@(posedge clk) disable iff (!rst_n) closed[channel] |-> taken[channel])
    else $error("channel %0d closed index %0d without an update", channel, update_idx[channel]);

    // One completion per context and cycle
    for (genvar other = channel + 1; other < CHANNELS; other++) begin : g_other
      a_close_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          closed[channel] && closed[other] |-> update_idx[channel] != update_idx[other])
      else $error("index %0d closed on channels %0d and %0d", update_idx[channel], channel, other);
    end
  end

  a_err_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid == (err_count != '0) && int'(err_count) <= CHANNELS)
  else $error("error report of %0d events with valid %0b", err_count, err_valid);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  // verilog_format: off
  property held_while_stalled(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) rst_n && valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_txsnp_stable :
  assert property (held_while_stalled(txsnp_valid, txsnp_ready, txsnp_flit))
  else $error("TXSNP flit changed while stalled");

endmodule

bind bh_snp_engine bh_snp_chk #(
    .ENTRIES   (ENTRIES),
    .IDX_W     (IDX_W),
    .JOB_PTR_W (JOB_PTR_W),
    .JOB_DEPTH (JOB_DEPTH),
    .DONE_DEPTH(DONE_DEPTH),
    .CHANNELS  (CHANNELS),
    .PUSH_W    (PUSH_W)
) u_snp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_accept (job_accept),
    .job_idx    (snp.job_idx),
    .job_push   (job_push),
    .job_count  (job_count_q),
    .done_valid (snp.done_valid),
    .done_idx   (snp.done_idx),
    .done_count (done_count_q),
    .done_pushes(done_pushes),
    .taken      (taken),
    .closed     (closed),
    .update_idx (update_idx),
    .err_valid  (err.valid),
    .err_count  (err.count),
    .txsnp_valid(txsnp.valid),
    .txsnp_ready(txsnp.ready),
    .txsnp_flit (txsnp.flit)
);
