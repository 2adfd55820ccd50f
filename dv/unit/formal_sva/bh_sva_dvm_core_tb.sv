// =============================================================================
// bh_sva_dvm_core_tb.sv : random traffic for the DVM core proof harness
// =============================================================================

module bh_sva_dvm_core_tb;
  import bh_pkg::*;
  import bh_dvm_pkg::*;

  parameter int DVM_ENTRIES = 2;
  parameter int NODES = 3;
  parameter bit [2:0] CHECKS = 3'b011;
  parameter int CYCLES = 20000;
  parameter bit LATE = 1'b0;

  localparam int E = DVM_ENTRIES;
  localparam bit PROGRESS = CHECKS[2];
  localparam int CONTEXTS = E + 1;
  localparam int CTX_W = $clog2(E + 1);
  localparam int NODE_W = $clog2(NODES);
  localparam int ANSWER_MAX = 4;
  localparam int PAYLOAD_MAX = 4;
  localparam int WATCHDOG = CYCLES + 100;

  // With LATE, payloads and answers wait for their deadline
  localparam int PAYLOAD_DUE = LATE ? PAYLOAD_MAX : PAYLOAD_MAX - 1;
  localparam int ANSWER_DUE = LATE ? ANSWER_MAX : ANSWER_MAX - 1;
  localparam int EARLY_ODDS = LATE ? 15 : 1;

  logic clk = 1'b0;

  // The first edge comes late so that every harness register is initialized
  initial begin
    #20;
    forever #5 clk = ~clk;
  end

  logic              alloc_valid = 1'b0;
  logic [NODE_W-1:0] alloc_src = '0;
  logic              alloc_sync = 1'b0;
  logic              dat_valid = 1'b0;
  logic [       1:0] dat_kind = '0;
  logic [ CTX_W-1:0] dat_txn = '0;
  logic [NODE_W-1:0] dat_src = '0;
  logic              rsp_valid = 1'b0;
  logic              rsp_other = 1'b0;
  logic [ CTX_W-1:0] rsp_ctx = '0;
  logic [NODE_W-1:0] rsp_src = '0;
  logic              rsp_err = 1'b0;
  logic              txrsp_ready = 1'b0;
  logic              txsnp_ready = 1'b0;
  logic [ NODES-1:0] members = '0;
  logic              early_comp = 1'b0;

  bh_fv_dvm_core #(
      .DVM_ENTRIES(E),
      .NODES      (NODES),
      .CHECKS     (CHECKS),
      .ANSWER_MAX (ANSWER_MAX),
      .PAYLOAD_MAX(PAYLOAD_MAX),
      .RESET_LEN  (2)
  ) u_harness (
      .clk        (clk),
      .alloc_valid(alloc_valid),
      .alloc_src  (alloc_src),
      .alloc_sync (alloc_sync),
      .dat_valid  (dat_valid),
      .dat_kind   (dat_kind),
      .dat_txn    (dat_txn),
      .dat_src    (dat_src),
      .rsp_valid  (rsp_valid),
      .rsp_other  (rsp_other),
      .rsp_ctx    (rsp_ctx),
      .rsp_src    (rsp_src),
      .rsp_err    (rsp_err),
      .txrsp_ready(txrsp_ready),
      .txsnp_ready(txsnp_ready),
      .members    (members),
      .early_comp (early_comp)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // Every input is drawn at the falling edge from the harness model, so each
  // flit obeys the harness assumptions: a payload names a DBID given out, and
  // under PROGRESS the oldest pair held by a target is answered first, which
  // meets every ANSWER_MAX deadline because no two P2 flits share a cycle.
  function automatic logic [NODE_W-1:0] any_node();
    return NODE_W'($urandom_range(NODES - 1));
  endfunction

  always @(negedge clk) begin
    int pick_entry;
    int pick_ctx;
    int pick_node;
    int oldest;
    bit ready;

    ready = u_harness.rst_n;

    // Domain and control
    if ($urandom_range(31) == 0) members = NODES'($urandom);
    if ($urandom_range(255) == 0) early_comp = !early_comp;
    txsnp_ready = PROGRESS || $urandom_range(3) != 0;
    txrsp_ready = PROGRESS || $urandom_range(3) != 0;

    // Admission
    alloc_valid = ready && u_harness.alloc.free_count != '0 && $urandom_range(2) == 0;
    alloc_src   = any_node();
    alloc_sync  = $urandom_range(4) == 0;

    // Payload: the entry that has waited longest, or a stray flit
    pick_entry  = -1;
    oldest      = -1;
    for (int entry = 0; entry < E; entry++) begin
      if (u_harness.live_q[entry] && !u_harness.data_q[entry]
          && int'(u_harness.payload_age_q[entry]) > oldest) begin
        pick_entry = entry;
        oldest     = int'(u_harness.payload_age_q[entry]);
      end
    end
    dat_valid = 1'b0;
    dat_kind  = 2'd0;
    dat_txn   = '0;
    dat_src   = any_node();
    if (ready && pick_entry >= 0 && (oldest >= PAYLOAD_DUE || $urandom_range(
            EARLY_ODDS
        ) == 0)) begin
      dat_valid = 1'b1;
      dat_txn   = CTX_W'(pick_entry);
      dat_src   = u_harness.src_q[pick_entry];
      dat_kind  = $urandom_range(15) == 0 ? 2'($urandom_range(1, 2)) : 2'd0;
    end else if (ready && !PROGRESS && $urandom_range(15) == 0) begin
      // Another opcode, a TxnID past the entries, or a repeat to a live entry
      dat_valid = 1'b1;
      dat_txn   = CTX_W'($urandom);
      dat_kind  = 2'($urandom);
      if (dat_kind != 2'd3 && int'(dat_txn) < E && !u_harness.live_q[int'(dat_txn)])
        dat_kind = 2'd3;
    end

    // Answers: the oldest pair held by a target, or a stray flit. A target
    // never answers a pair it does not hold yet, because the walker would
    // still send it the pair after the answer.
    pick_ctx  = -1;
    pick_node = -1;
    oldest    = -1;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int node = 0; node < NODES; node++) begin
        if (u_harness.sent_q[ctx][node] && int'(u_harness.answer_age_q[ctx][node]) > oldest) begin
          pick_ctx  = ctx;
          pick_node = node;
          oldest    = int'(u_harness.answer_age_q[ctx][node]);
        end
      end
    end
    rsp_valid = 1'b0;
    rsp_other = 1'b0;
    rsp_ctx   = '0;
    rsp_src   = any_node();
    rsp_err   = $urandom_range(19) == 0;
    if (ready && pick_ctx >= 0 && (oldest >= ANSWER_DUE || $urandom_range(
            EARLY_ODDS + 1
        ) == 0)) begin
      rsp_valid = 1'b1;
      rsp_ctx   = CTX_W'(pick_ctx);
      rsp_src   = NODE_W'(pick_node);
    end else if (ready && !PROGRESS && $urandom_range(7) == 0) begin
      rsp_valid = 1'b1;
      rsp_other = $urandom_range(3) == 0;
      rsp_ctx   = CTX_W'($urandom);
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (u_harness.owed_q[ctx] != '0 && $urandom_range(1) == 0) rsp_ctx = CTX_W'(ctx);
      end
      if (int'(rsp_ctx) < CONTEXTS && u_harness.owed_q[rsp_ctx][rsp_src]
          && !u_harness.sent_q[rsp_ctx][rsp_src]) begin
        rsp_other = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Run and result
  // ===========================================================================
  int unsigned cycle = 0;
  int unsigned dbids = 0;
  int unsigned comps = 0;
  int unsigned strays = 0;
  int unsigned sync_done = 0;
  int          longest = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog at cycle %0d", cycle);
    if (u_harness.rst_n) begin
      if (u_harness.dbid_fire) dbids++;
      if (u_harness.comp_fire) comps++;
      if (u_harness.stray) strays++;
      if (u_harness.done_seen[E]) sync_done++;
      for (int entry = 0; entry < E; entry++) begin
        if (int'(u_harness.comp_age_q[entry]) > longest)
          longest = int'(u_harness.comp_age_q[entry]);
      end
    end
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    $display("DBIDResp %0d, Comp %0d, stray answers %0d, Sync contexts done %0d", dbids, comps,
             strays, sync_done);
    $display("longest wait from payload to Comp %0d cycles", longest);
    if (dbids < 500 || comps + E < dbids) $error("operations did not complete");
    else if (sync_done == 0) $error("no Sync context completed");
    else if (!PROGRESS && strays == 0) $error("no stray answer was sent");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
