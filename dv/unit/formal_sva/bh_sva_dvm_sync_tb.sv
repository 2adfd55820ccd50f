// =============================================================================
// bh_sva_dvm_sync_tb.sv : random traffic for the DVM Sync proof harness
// =============================================================================

module bh_sva_dvm_sync_tb;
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
  logic        [  NODES-1:0] members = '0;
  logic        [  NODES-1:0] connected = '0;
  logic        [  NODES-1:0] enabled = '1;

  int unsigned               cycle = 0;
  int unsigned               sync_comps = 0;
  int unsigned               sync_snoops = 0;
  int unsigned               closes_waiting = 0;

  bh_fv_dvm_sync #(
      .DVM_ENTRIES(E),
      .NODES      (NODES),
      .SPLIT      (1'b1)
  ) u_harness (
      .clk        (clk),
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
      .txsnp_ready(txsnp_ready),
      .members    (members),
      .connected  (connected)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Payloads go to entries waiting for them, with a few strays. Answers are
  // drawn among the targets that hold both parts of a context, or among
  // those that owe nothing, which the node must drop.
  always @(negedge clk) begin
    int unsigned entry;
    int unsigned ctx;
    int unsigned node;
    bit live;

    live        = u_harness.rst_n;
    alloc_valid = live && u_harness.alloc.free_count != '0 && $urandom_range(3) == 0;
    alloc_src   = NODE_W'($urandom);
    alloc_sync  = $urandom_range(3) == 0;
    if ($urandom_range(1999) == 0) early_comp = !early_comp;

    entry      = $urandom_range(E - 1);
    dat_entry  = ENTRY_W'(entry);
    dat_poison = $urandom_range(49) == 0;
    if ($urandom_range(19) == 0) begin
      dat_valid = live;
      dat_src   = NODE_W'($urandom);
    end else begin
      dat_valid = live && u_harness.valid_q[entry] && !u_harness.data_q[entry] &&
          $urandom_range(2) == 0;
      dat_src = u_harness.src_q[entry];
    end

    rsp_valid = 1'b0;
    for (int attempt = 0; attempt < 4 && !rsp_valid; attempt++) begin
      ctx  = $urandom_range(CONTEXTS - 1);
      node = $urandom_range(IDS - 1);
      if (u_harness.owed_q[ctx][node] ? u_harness.p2_q[ctx][node] : $urandom_range(29) == 0) begin
        rsp_valid = live && $urandom_range(1) == 0;
        rsp_ctx   = CTX_W'(ctx);
        rsp_src   = NODE_W'(node);
        rsp_error = $urandom_range(29) == 0;
      end
    end

    txrsp_ready = $urandom_range(3) != 0;
    txsnp_ready = $urandom_range(3) != 0;
    if ($urandom_range(39) == 0) connected[$urandom_range(NODES-1)] ^= 1'b1;
    if ($urandom_range(59) == 0) enabled[$urandom_range(NODES-1)] ^= 1'b1;
    members = connected & enabled;
  end

  // ===========================================================================
  // Progress
  // ===========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
    if (u_harness.rst_n) begin
      if (u_harness.sync_comp) sync_comps++;
      if (u_harness.snoop_fire && u_harness.snoop_sync) sync_snoops++;
      if (u_harness.close && (u_harness.valid_q & ~u_harness.sync_q) != '0) closes_waiting++;
    end
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("Sync Comps %0d, Sync snoops %0d, groups that closed on a snapshot %0d", sync_comps,
             sync_snoops, closes_waiting);
    if (sync_comps < 200 || sync_snoops < 200 || closes_waiting < 100) begin
      $error("stimulus did not reach enough Sync groups");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
