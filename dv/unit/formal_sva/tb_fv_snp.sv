// =============================================================================
// tb_fv_snp.sv : random jobs and snoop answers for the snoop engine harness
// =============================================================================

module tb_fv_snp;
  import bh_pkg::*;

  localparam int NUM_RNF = 4;
  localparam int IDX_W = 3;
  localparam int ENTRIES = 2 ** IDX_W;
  localparam int RNF_W = $clog2(NUM_RNF);
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 100;

  logic clk = 1'b0;

  // The first edge comes late so that every harness register is initialized
  initial begin
    #20;
    forever #5 clk = ~clk;
  end

  logic                      job_valid = 1'b0;
  logic        [  IDX_W-1:0] job_idx = '0;
  logic        [NUM_RNF-1:0] job_targets = '0;
  logic                      snp_ready = 1'b0;
  logic                      rsp_valid         [2] = '{1'b0, 1'b0};
  logic                      rsp_ready         [2] = '{1'b0, 1'b0};
  logic        [        1:0] rsp_kind          [2] = '{2'd0, 2'd0};
  logic                      rsp_stray         [2] = '{1'b0, 1'b0};
  logic        [  IDX_W-1:0] rsp_idx           [2] = '{'0, '0};
  logic        [  RNF_W-1:0] rsp_src           [2] = '{'0, '0};
  logic        [ RESP_W-1:0] rsp_resp          [2] = '{'0, '0};
  logic                      dat_valid = 1'b0;
  logic                      dat_ready = 1'b0;
  logic        [        1:0] dat_kind = '0;
  logic                      dat_stray = 1'b0;
  logic        [  IDX_W-1:0] dat_idx = '0;
  logic                      dat_second = 1'b0;
  logic        [  RNF_W-1:0] dat_src = '0;
  logic        [ RESP_W-1:0] dat_resp = '0;

  int unsigned               cycle = 0;
  int unsigned               jobs = 0;
  int unsigned               dones = 0;

  bh_fv_snp #(
      .NUM_RNF(NUM_RNF),
      .IDX_W  (IDX_W)
  ) u_harness (
      .clk        (clk),
      .job_valid  (job_valid),
      .job_idx    (job_idx),
      .job_targets(job_targets),
      .snp_ready  (snp_ready),
      .rsp0_valid (rsp_valid[0]),
      .rsp0_ready (rsp_ready[0]),
      .rsp0_kind  (rsp_kind[0]),
      .rsp0_stray (rsp_stray[0]),
      .rsp0_idx   (rsp_idx[0]),
      .rsp0_src   (rsp_src[0]),
      .rsp0_resp  (rsp_resp[0]),
      .rsp1_valid (rsp_valid[1]),
      .rsp1_ready (rsp_ready[1]),
      .rsp1_kind  (rsp_kind[1]),
      .rsp1_stray (rsp_stray[1]),
      .rsp1_idx   (rsp_idx[1]),
      .rsp1_src   (rsp_src[1]),
      .rsp1_resp  (rsp_resp[1]),
      .dat_valid  (dat_valid),
      .dat_ready  (dat_ready),
      .dat_kind   (dat_kind),
      .dat_stray  (dat_stray),
      .dat_idx    (dat_idx),
      .dat_second (dat_second),
      .dat_src    (dat_src),
      .dat_resp   (dat_resp)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Answers are drawn among the snoops still open in the harness, so every
  // answer is legal. A flit is held until it is taken, and the answers held
  // or started in one cycle never outnumber the open snoops of their job,
  // so all three channels can answer one job in the same cycle.
  int unsigned claims[ENTRIES];

  function automatic bit can_start(input int unsigned idx);
    return u_harness.open_q[idx] > u_harness.half_q[idx] + claims[idx];
  endfunction

  always @(negedge clk) begin
    int unsigned pick;
    int unsigned focus;
    logic [IDX_W-1:0] idx;
    bit rsp_held[2];
    bit dat_held;

    // Jobs to free indices
    if (!(u_harness.job_wait_q && u_harness.rst_n)) begin
      idx         = IDX_W'($urandom);
      job_valid   = u_harness.rst_n && !u_harness.busy_q[idx] && $urandom_range(2) == 0;
      job_idx     = idx;
      job_targets = NUM_RNF'($urandom);
    end
    snp_ready = $urandom_range(3) != 0;

    // Held flits keep their claim
    foreach (claims[i]) claims[i] = 0;
    rsp_held[0] = u_harness.rsp0_wait_q && u_harness.rst_n;
    rsp_held[1] = u_harness.rsp1_wait_q && u_harness.rst_n;
    dat_held    = u_harness.dat_wait_q && u_harness.rst_n;
    for (int channel = 0; channel < 2; channel++) begin
      if (rsp_held[channel] && rsp_kind[channel] < 2'd2 && !rsp_stray[channel]) begin
        claims[rsp_idx[channel]]++;
      end
    end
    if (dat_held && dat_kind < 2'd3 && !dat_stray && !dat_second) claims[dat_idx]++;

    // RSP answers on both channels, often to one job in the same cycle
    focus = $urandom_range(ENTRIES - 1);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (u_harness.open_q[entry] + u_harness.half_q[entry]
          > u_harness.open_q[focus] + u_harness.half_q[focus]) begin
        focus = entry;
      end
    end
    for (int channel = 0; channel < 2; channel++) begin
      if (!rsp_held[channel]) begin
        rsp_valid[channel] = 1'b0;
        pick               = $urandom_range(3) != 0 ? focus : $urandom_range(ENTRIES - 1);
        rsp_kind[channel]  = 2'($urandom);
        rsp_stray[channel] = $urandom_range(15) == 0;
        rsp_src[channel]   = RNF_W'($urandom);
        rsp_resp[channel]  = RESP_W'($urandom);
        rsp_idx[channel]   = IDX_W'(pick);
        if (rsp_kind[channel] >= 2'd2 || rsp_stray[channel]) begin
          rsp_valid[channel] = u_harness.rst_n && $urandom_range(3) == 0;
        end else if (u_harness.rst_n && can_start(pick) && $urandom_range(2) != 0) begin
          rsp_valid[channel] = 1'b1;
          claims[pick]++;
        end
      end
      rsp_ready[channel] = $urandom_range(6) != 0;
    end

    // DAT answers, one flit at a time
    if (!dat_held) begin
      dat_valid  = 1'b0;
      pick       = $urandom_range(3) != 0 ? focus : $urandom_range(ENTRIES - 1);
      dat_kind   = 2'($urandom);
      dat_stray  = $urandom_range(15) == 0;
      dat_src    = RNF_W'($urandom);
      dat_resp   = RESP_W'($urandom);
      dat_idx    = IDX_W'(pick);
      dat_second = u_harness.half_q[pick] != '0 && $urandom_range(1) == 0;
      if (dat_kind == 2'd3 || dat_stray) begin
        dat_valid = u_harness.rst_n && $urandom_range(3) == 0;
      end else if (dat_second) begin
        dat_valid = u_harness.rst_n;
      end else if (u_harness.rst_n && can_start(pick) && $urandom_range(1) == 0) begin
        dat_valid = 1'b1;
        claims[pick]++;
      end
    end
    dat_ready = $urandom_range(6) != 0;
  end

  // Cycles with an answer on every channel for one job
  int unsigned aligned = 0;

  always @(posedge clk) begin
    if (u_harness.rsp0_fire && u_harness.rsp1_fire && u_harness.dat_fire
        && u_harness.rsp0_snoop && u_harness.rsp1_snoop && u_harness.dat_snoop
        && rsp_idx[0] == rsp_idx[1] && rsp_idx[0] == dat_idx) begin
      aligned++;
    end
  end

  // ===========================================================================
  // Run and result
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
    if (u_harness.job_fire) jobs++;
    if (u_harness.snp.done_valid) dones++;
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("jobs %0d, summaries %0d, three answers to one job in %0d cycles", jobs, dones,
             aligned);
    if (jobs < 500 || dones + ENTRIES < jobs) $error("jobs did not complete");
    else if (aligned == 0) $error("no job had three answers in one cycle");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
