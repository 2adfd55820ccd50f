// =============================================================================
// bh_sva_dvm_sysco_tb.sv : random traffic for the DVM domain proof harness
// =============================================================================

module bh_sva_dvm_sysco_tb;
  import bh_pkg::*;
  import bh_dvm_pkg::*;

  parameter int DVM_ENTRIES = 4;
  parameter int NODES = 7;

  localparam int E = DVM_ENTRIES;
  localparam int ENTRY_W = $clog2(E);
  localparam int CTX_W = $clog2(E + 1);
  localparam int NODE_W = $clog2(NODES + 1);
  localparam int CONTEXTS = E + 1;
  localparam int IDS = 2 ** NODE_W;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG = CYCLES + 100;

  logic clk = 1'b0;

  // The first edge comes late so that every harness register is initialized
  initial begin
    #20;
    forever #5 clk = ~clk;
  end

  logic        [  NODES-1:0] syscoreq = '0;
  logic        [  NODES-1:0] rn_strap = '0;
  logic        [  NODES-1:0] enable = '1;
  logic                      alloc_valid = 1'b0;
  logic        [ NODE_W-1:0] alloc_src = '0;
  logic                      alloc_sync = 1'b0;
  logic                      early_comp = 1'b0;
  logic                      dat_valid = 1'b0;
  logic        [ENTRY_W-1:0] dat_entry = '0;
  logic        [ NODE_W-1:0] dat_src = '0;
  logic                      dat_poison = 1'b0;
  logic                      rsp_valid = 1'b0;
  logic        [  CTX_W-1:0] rsp_ctx = '0;
  logic        [ NODE_W-1:0] rsp_src = '0;
  logic                      rsp_error = 1'b0;
  logic                      txrsp_ready = 1'b0;
  logic                      txsnp_ready = 1'b0;

  int unsigned               cycle = 0;
  int unsigned               leaves_owed = 0;
  int unsigned               rises = 0;
  int unsigned               falls = 0;

  bh_fv_dvm_domain #(
      .DVM_ENTRIES(E),
      .NODES      (NODES)
  ) u_harness (
      .clk        (clk),
      .syscoreq   (syscoreq),
      .rn_strap   (rn_strap),
      .enable     (enable),
      .alloc_valid(alloc_valid),
      .alloc_src  (alloc_src),
      .alloc_sync (alloc_sync),
      .early_comp (early_comp),
      .dat_valid  (dat_valid),
      .dat_entry  (dat_entry),
      .dat_src    (dat_src),
      .dat_poison (dat_poison),
      .rsp_valid  (rsp_valid),
      .rsp_ctx    (rsp_ctx),
      .rsp_src    (rsp_src),
      .rsp_error  (rsp_error),
      .txrsp_ready(txrsp_ready),
      .txsnp_ready(txsnp_ready)
  );

  // The last NodeID of the strap range stays outside it
  initial begin
    rn_strap = NODES'($urandom) | NODES'(1);
    rn_strap[NODES-1] = 1'b0;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Requests mostly follow the four-phase rule, and now and then change
  // before their acknowledge. Answers come slowly, so that nodes often leave
  // while they still owe one.
  always @(negedge clk) begin
    int unsigned entry;
    int unsigned ctx;
    int unsigned node;
    bit live;

    live = u_harness.rst_n;
    for (int n = 0; n < NODES; n++) begin
      if (syscoreq[n] == u_harness.ack[n] ? $urandom_range(
              59
          ) == 0 : $urandom_range(
              399
          ) == 0) begin
        syscoreq[n] = !syscoreq[n];
      end
    end
    if ($urandom_range(299) == 0) enable[$urandom_range(NODES-1)] ^= 1'b1;

    alloc_valid = live && u_harness.alloc.free_count != '0 && $urandom_range(2) == 0;
    alloc_src   = NODE_W'($urandom);
    alloc_sync  = $urandom_range(4) == 0;
    if ($urandom_range(1999) == 0) early_comp = !early_comp;

    entry = $urandom_range(E - 1);
    dat_entry = ENTRY_W'(entry);
    dat_poison = $urandom_range(99) == 0;
    dat_valid  = live && u_harness.u_core.u_table.valid_q[entry]
              && !u_harness.u_core.u_table.data_in_q[entry] && $urandom_range(1) == 0;
    dat_src = NODE_W'(u_harness.u_core.u_table.src_q[entry]);

    rsp_valid = 1'b0;
    for (int attempt = 0; attempt < 4 && !rsp_valid; attempt++) begin
      ctx  = $urandom_range(CONTEXTS - 1);
      node = $urandom_range(IDS - 1);
      if (u_harness.owed_q[ctx][node] ? u_harness.p2_q[ctx][node] : $urandom_range(29) == 0) begin
        rsp_valid = live && $urandom_range(3) == 0;
        rsp_ctx   = CTX_W'(ctx);
        rsp_src   = NODE_W'(node);
        rsp_error = $urandom_range(29) == 0;
      end
    end

    txrsp_ready = $urandom_range(3) != 0;
    txsnp_ready = $urandom_range(3) != 0;
  end

  // ===========================================================================
  // Progress
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
    if (u_harness.rst_n) begin
      rises += $countones(u_harness.rose);
      falls += $countones(u_harness.fell);
      for (int n = 0; n < NODES; n++) begin
        if (u_harness.ack[n] && !u_harness.request[n] && u_harness.owed_any[n]) leaves_owed++;
      end
    end
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("SYSCOACK rises %0d, falls %0d, cycles a leaving node owed an answer %0d", rises,
             falls, leaves_owed);
    if (rises < 100 || falls < 100 || leaves_owed < 500) begin
      $error("stimulus did not reach enough handshakes");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule

// =============================================================================
// Attachment
// =============================================================================
bind bh_fv_dvm_domain bh_sva_dvm_sysco #(
    .DVM_ENTRIES(DVM_ENTRIES)
) u_sva_sysco (
    .clk            (clk),
    .rst_n          (rst_n),
    .rn_strap       (DVM_NODES'(rn_strap)),
    .syscoreq       (DVM_NODES'(syscoreq)),
    .syscoack       (syscoack),
    .members        (dom.members),
    .connected      (dom.connected),
    .capture_valid  (capture_valid),
    .capture_ctx    (capture_ctx),
    .capture_targets(capture_targets),
    .txsnp_valid    (txsnp.valid),
    .txsnp_ready    (txsnp.ready),
    .txsnp_flit     (txsnp.flit),
    .rxrsp_valid    (rxrsp.valid),
    .rxrsp_flit     (rxrsp.flit)
);
