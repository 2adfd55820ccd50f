// =============================================================================
// bh_fv_dvm_domain.sv : proof harness of the DVM domain handshakes
// =============================================================================

module bh_fv_dvm_domain
  import bh_pkg::*;
  import bh_dvm_pkg::*;
#(
    parameter int DVM_ENTRIES = 2,
    parameter int NODES       = 3,
    parameter int RISE_MAX    = 3,
    parameter int FALL_MAX    = 5,
    parameter int ANSWER_MAX  = 3,
    parameter int ENTRY_W     = $clog2(DVM_ENTRIES),
    parameter int CTX_W       = $clog2(DVM_ENTRIES + 1),
    parameter int NODE_W      = $clog2(NODES + 1)
) (
    input logic clk,

    // System coherency interface, strap and enable mask
    input logic [NODES-1:0] syscoreq,
    input logic [NODES-1:0] rn_strap,
    input logic [NODES-1:0] enable,

    // Admission and control
    input logic              alloc_valid,
    input logic [NODE_W-1:0] alloc_src,
    input logic              alloc_sync,
    input logic              early_comp,

    // Payloads
    input logic               dat_valid,
    input logic [ENTRY_W-1:0] dat_entry,
    input logic [ NODE_W-1:0] dat_src,
    input logic               dat_poison,

    // Answers
    input logic              rsp_valid,
    input logic [ CTX_W-1:0] rsp_ctx,
    input logic [NODE_W-1:0] rsp_src,
    input logic              rsp_error,

    input logic txrsp_ready,
    input logic txsnp_ready
);

  localparam int E = DVM_ENTRIES;
  localparam int CONTEXTS = E + 1;
  localparam int IDS = 2 ** NODE_W;
  localparam int WAIT_W = $clog2(FALL_MAX + 2);
  localparam logic [NODEID_W-1:0] MN_ID = NODEID_W'(100);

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
  // NodeIDs at and above NODES are outside the strap with SYSCOREQ low
  logic [DVM_NODES-1:0] syscoack;

  bh_dvm_alloc_if #(.ENTRIES(E)) alloc ();
  bh_dvm_dom_if dom ();
  bh_dvm_cfg_if #(.ENTRIES(E)) cfg ();
  bh_dat_chan_if rxdat ();
  bh_rsp_chan_if rxrsp ();
  bh_rsp_chan_if txrsp ();
  bh_snp_chan_if txsnp ();
  bh_err_if err ();

  assign alloc.alloc_valid  = alloc_valid;
  assign alloc.alloc_src    = NODEID_W'(alloc_src);
  assign alloc.alloc_txn_id = '0;
  assign alloc.alloc_qos    = '0;
  assign alloc.alloc_part1  = alloc_sync ? DVM_PART_W'(DVM_SYNC) : '0;
  assign cfg.early_comp     = early_comp;
  assign txrsp.ready        = txrsp_ready;
  assign txsnp.ready        = txsnp_ready;

  // Payload bytes are zero, so every check bit is one
  always_comb begin
    rxdat.valid           = dat_valid;
    rxdat.flit            = '0;
    rxdat.flit.opcode     = DAT_NON_COPY_BACK_WR_DATA;
    rxdat.flit.src_id     = NODEID_W'(dat_src);
    rxdat.flit.txn_id     = TXNID_W'(dat_entry);
    rxdat.flit.data_check = '1;
    rxdat.flit.poison     = POISON_W'(dat_poison);
  end

  always_comb begin
    rxrsp.valid         = rsp_valid;
    rxrsp.flit          = '0;
    rxrsp.flit.opcode   = RSP_SNP_RESP;
    rxrsp.flit.src_id   = NODEID_W'(rsp_src);
    rxrsp.flit.txn_id   = TXNID_W'(rsp_ctx);
    rxrsp.flit.resp_err = rsp_error ? RESP_ERR_NDERR : RESP_ERR_OK;
  end

  bh_dvm_domain u_domain (
      .clk     (clk),
      .rst_n   (rst_n),
      .rn_strap(DVM_NODES'(rn_strap)),
      .enable  (DVM_NODES'(enable)),
      .syscoreq(DVM_NODES'(syscoreq)),
      .syscoack(syscoack),
      .dom     (dom)
  );

  bh_dvm_core #(
      .DVM_ENTRIES(E)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(MN_ID),
      .alloc  (alloc),
      .dom    (dom),
      .cfg    (cfg),
      .rxdat  (rxdat),
      .rxrsp  (rxrsp),
      .txrsp  (txrsp),
      .txsnp  (txsnp),
      .err    (err)
  );

  // ===========================================================================
  // Shadow of contexts and handshakes
  // ===========================================================================
  // The capture of the member vector is read from the broadcast unit. A
  // captured target stays owed until its answer, which comes after both parts.
  logic                             capture_valid;
  logic [    CTX_W-1:0]             capture_ctx;
  logic [DVM_NODES-1:0]             capture_targets;
  logic                             snoop_fire;
  logic [    CTX_W-1:0]             snoop_ctx;
  logic [   NODE_W-1:0]             snoop_target;
  logic                             snoop_p2;
  logic                             answer_early;
  logic                             snoop_legal;
  logic [      IDS-1:0]             ack;
  logic [      IDS-1:0]             request;
  logic [      IDS-1:0]             members;
  logic [      IDS-1:0]             connected;

  logic [ CONTEXTS-1:0][   IDS-1:0] owed_q;
  logic [ CONTEXTS-1:0][   IDS-1:0] p1_q;
  logic [ CONTEXTS-1:0][   IDS-1:0] p2_q;
  logic [      IDS-1:0]             owed_any;
  logic [      IDS-1:0]             owed_prev_q;
  logic [      IDS-1:0]             ack_prev_q;
  logic [      IDS-1:0]             members_prev_q;
  logic [      IDS-1:0]             members_prev2_q;
  logic [      IDS-1:0]             connected_prev_q;
  logic [      IDS-1:0]             connected_prev2_q;
  logic [      IDS-1:0]             high_seen_q;
  logic [      IDS-1:0]             low_seen_q;
  logic [    NODES-1:0]             strap_q;
  logic [      IDS-1:0]             rose;
  logic [      IDS-1:0]             fell;
  logic [      IDS-1:0][WAIT_W-1:0] rise_wait_q;
  logic [      IDS-1:0][WAIT_W-1:0] fall_wait_q;
  logic [      IDS-1:0][WAIT_W-1:0] answer_wait_q;

  assign capture_valid = u_core.capture_valid;
  assign capture_ctx = u_core.capture_ctx;
  assign capture_targets = u_core.capture_targets;

  assign snoop_fire = txsnp.valid && txsnp.ready;
  assign snoop_ctx = CTX_W'(txsnp.flit.txn_id);
  assign snoop_target = NODE_W'(txsnp.flit.tgt_id);
  assign snoop_p2 = txsnp.flit.opcode == SNP_DVM_OP_P2;

  // An answer before both parts, and a part that its target may take
  assign answer_early = rsp_valid && int'(rsp_ctx) < CONTEXTS && owed_q[rsp_ctx][rsp_src]
                     && !p2_q[rsp_ctx][rsp_src];
  assign snoop_legal = int'(txsnp.flit.txn_id) < CONTEXTS && int'(txsnp.flit.tgt_id) < IDS
                    && owed_q[snoop_ctx][snoop_target]
                    && (snoop_p2 ? p1_q[snoop_ctx][snoop_target] && !p2_q[snoop_ctx][snoop_target]
                                 : !p1_q[snoop_ctx][snoop_target]);

  assign ack = IDS'(syscoack);
  assign request = IDS'(syscoreq & rn_strap);
  assign members = IDS'(dom.members);
  assign connected = IDS'(dom.connected);
  assign rose = ack & ~ack_prev_q;
  assign fell = ~ack & ack_prev_q;

  always_comb begin
    owed_any = '0;
    for (int c = 0; c < CONTEXTS; c++) owed_any |= owed_q[c];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q            <= '0;
      p1_q              <= '0;
      p2_q              <= '0;
      owed_prev_q       <= '0;
      ack_prev_q        <= '0;
      members_prev_q    <= '0;
      members_prev2_q   <= '0;
      connected_prev_q  <= '0;
      connected_prev2_q <= '0;
      high_seen_q       <= '0;
      low_seen_q        <= '0;
      rise_wait_q       <= '0;
      fall_wait_q       <= '0;
      answer_wait_q     <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        for (int n = 0; n < IDS; n++) begin
          if (capture_valid && capture_ctx == CTX_W'(c)) begin
            owed_q[c][n] <= capture_targets[n];
            p1_q[c][n]   <= 1'b0;
            p2_q[c][n]   <= 1'b0;
          end else begin
            if (rsp_valid && rsp_ctx == CTX_W'(c) && rsp_src == NODE_W'(n)) owed_q[c][n] <= 1'b0;
            if (snoop_fire && snoop_ctx == CTX_W'(c) && snoop_target == NODE_W'(n)) begin
              if (snoop_p2) p2_q[c][n] <= 1'b1;
              else p1_q[c][n] <= 1'b1;
            end
          end
        end
      end
      owed_prev_q <= owed_any;
      ack_prev_q <= ack;
      members_prev_q <= members;
      members_prev2_q <= members_prev_q;
      connected_prev_q <= connected;
      connected_prev2_q <= connected_prev_q;

      // Request levels seen since the acknowledge last changed
      high_seen_q <= (high_seen_q & ~(rose | fell)) | request;
      low_seen_q <= (low_seen_q & ~(rose | fell)) | ~request;

      // Cycles that the acknowledge has waited: to rise, since a request was
      // seen in OFF, and to fall, since the request was seen low in ON or
      // DISCONNECT and since the node last owed an answer
      for (int n = 0; n < IDS; n++) begin
        if (!ack[n] && (high_seen_q[n] || request[n])) begin
          if (rise_wait_q[n] != '1) rise_wait_q[n] <= rise_wait_q[n] + 1'b1;
        end else begin
          rise_wait_q[n] <= '0;
        end
        if (ack[n] && (low_seen_q[n] || !request[n])) begin
          if (fall_wait_q[n] != '1) fall_wait_q[n] <= fall_wait_q[n] + 1'b1;
        end else begin
          fall_wait_q[n] <= '0;
        end
        if (ack[n] && !owed_any[n]) begin
          if (answer_wait_q[n] != '1) answer_wait_q[n] <= answer_wait_q[n] + 1'b1;
        end else begin
          answer_wait_q[n] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) strap_q <= rn_strap;

  // ===========================================================================
  // Environment
  // ===========================================================================
  // The strap is stable, and targets answer a pair only after holding both
  // parts. Answers that no context owes are allowed and must be dropped.
  m_strap_stable :
  assume property (@(posedge clk) !rst_n || rn_strap == strap_q);

  m_alloc_room :
  assume property (@(posedge clk) !alloc_valid || alloc.free_count != '0);

  m_answer_after_parts :
  assume property (@(posedge clk) !answer_early);

  m_reset_quiet :
  assume property (@(posedge clk) rst_n || (!alloc_valid && !dat_valid && !rsp_valid));

  // Snoops go only to captured targets, P1 before P2, once each. The Sync
  // proof shows this with a free member vector, so it holds here as well.
  m_snoop_parts :
  assume property (@(posedge clk) !rst_n || !snoop_fire || snoop_legal);

  // ===========================================================================
  // Properties
  // ===========================================================================
  // SYSCOACK does not fall while a context that captured the node still owes
  // it a part or waits for its answer, nor in the cycle after a capture
  a_fall_owed :
  assert property (@(posedge clk) !rst_n || (fell & (owed_prev_q | owed_any)) == '0);

  // SYSCOACK falls only once the node has been out of the member vector for
  // two cycles
  a_fall_out_two :
  assert property (@(posedge clk) !rst_n || (fell & (members_prev_q | members_prev2_q)) == '0);

  // The same for the connected vector, so that no Sync broadcast can capture
  // a node whose SYSCOACK falls
  a_fall_out_two_connected :
  assert property (@(posedge clk) !rst_n || (fell & (connected_prev_q | connected_prev2_q)) == '0);

  // Only nodes with SYSCOACK high are captured or snooped
  a_capture_ack :
  assert property (@(posedge clk) !rst_n || !capture_valid || (IDS'(capture_targets) & ~ack) == '0);

  a_snoop_ack :
  assert property (@(posedge clk)
      !rst_n || !snoop_fire || (int'(txsnp.flit.tgt_id) < IDS && ack[snoop_target]));

  // Four-phase handshake: SYSCOACK rises only after SYSCOREQ was seen high,
  // and falls only after it was seen low, since its last change
  a_rise_request :
  assert property (@(posedge clk) !rst_n || (rose & ~high_seen_q) == '0);

  a_fall_request :
  assert property (@(posedge clk) !rst_n || (fell & ~low_seen_q) == '0);

  // A NodeID outside the strap never gets SYSCOACK or membership
  a_strap :
  assert property (@(posedge clk) !rst_n || ((ack | members) & ~IDS'(rn_strap)) == '0);

  a_member_ack :
  assert property (@(posedge clk) !rst_n || (members & ~ack) == '0);

  // Every member is connected, and every connected node has SYSCOACK high
  a_member_connected :
  assert property (@(posedge clk) !rst_n || (members & ~connected) == '0);

  a_connected_ack :
  assert property (@(posedge clk) !rst_n || (connected & ~(ack & IDS'(rn_strap))) == '0);

  // Handshake bounds of the specification. The fall may wait for the later
  // of the request fall and the last owed answer. An answer reaches the core
  // a cycle after the pins, and its count starts in the cycle after the core
  // takes it, so ANSWER_MAX is the pin bound less two.
  for (genvar n = 0; n < NODES; n++) begin : g_bound
    a_rise_bound :
    assert property (@(posedge clk) !rst_n || int'(rise_wait_q[n]) <= RISE_MAX);

    a_fall_bound :
    assert property (@(posedge clk)
        !rst_n || int'(fall_wait_q[n]) <= FALL_MAX || int'(answer_wait_q[n]) <= ANSWER_MAX);
  end

  // A node leaves after answering a broadcast, and joins again
  logic [IDS-1:0] served_q;
  logic [IDS-1:0] left_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_q <= '0;
      left_q   <= '0;
    end else begin
      if (capture_valid) served_q <= served_q | IDS'(capture_targets);
      left_q <= left_q | (fell & served_q);
    end
  end

  c_leave_after_answer :
  cover property (@(posedge clk) rst_n && fell[0] && served_q[0]);

  c_rejoin :
  cover property (@(posedge clk) rst_n && rose[0] && left_q[0]);

endmodule
