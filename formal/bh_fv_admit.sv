// =============================================================================
// bh_fv_admit.sv : proof harness of admission and the retry ledger
// =============================================================================

module bh_fv_admit
  import bh_pkg::*;
#(
    parameter int NUM_RNF  = 4,
    parameter int TRACKERS = 8,
    parameter int AGING    = 2,
    parameter int WAIT_MAX = 12,
    parameter int SRC_W    = 3,
    parameter int IDX_W    = $clog2(TRACKERS)
) (
    input logic             clk,

    // Requesters
    input logic             req_valid,
    input logic [      2:0] req_kind,
    input logic             req_allow_retry,
    input logic [      1:0] req_pcrd_type,
    input logic [SRC_W-1:0] req_src,
    input logic [      1:0] req_qos,
    input logic             rsp_ready,

    // Tracker
    input logic             alloc_ready,
    input logic [IDX_W-1:0] free_pick,
    input logic             release_valid,
    input logic [IDX_W-1:0] release_pick,

    // Watched requester for the grant bound
    input logic [SRC_W-1:0] watch_node
);

  localparam int RSV_COPY_BACK = (TRACKERS / 12 > 1) ? TRACKERS / 12 : 1;
  localparam int RSV_WRITE_ATOMIC = (TRACKERS / 24 > 1) ? TRACKERS / 24 : 1;
  localparam int SHARED_SIZE = TRACKERS - RSV_COPY_BACK - RSV_WRITE_ATOMIC;
  localparam int NODES = 2 ** SRC_W;
  localparam int COUNT_W = $clog2(TRACKERS + 1) + 1;
  localparam int WAIT_W = $clog2(WAIT_MAX + 2);
  localparam int LEDGER_W = 8;
  localparam logic [COUNT_W-1:0] POOL_SIZE[NUM_POOLS] = '{
      COUNT_W'(SHARED_SIZE),
      COUNT_W'(RSV_COPY_BACK),
      COUNT_W'(RSV_WRITE_ATOMIC)
  };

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
  bh_req_chan_if rxreq ();
  bh_admit_if #(.IDX_W(IDX_W)) admit ();
  bh_rsp_chan_if txrsp ();
  bh_cfg_if cfg ();
  bh_err_if err ();

  req_flit_t req;

  // Kinds: ReadShared, ReadUnique, WriteBackFull, Evict, WriteUniqueFull,
  // AtomicStore, PCrdReturn, and an unsupported opcode
  always_comb begin
    req              = '0;
    req.src_id       = NODEID_W'(req_src);
    req.txn_id       = TXNID_W'(req_kind);
    req.qos          = {req_qos, 2'b00};
    req.allow_retry  = req_allow_retry;
    req.pcrd_type    = PCRD_TYPE_W'(req_pcrd_type);
    req.size         = SIZE_W'(6);
    req.exp_comp_ack = req_kind < 3'd2;
    unique case (req_kind)
      3'd0: req.opcode = REQ_READ_SHARED;
      3'd1: req.opcode = REQ_READ_UNIQUE;
      3'd2: req.opcode = REQ_WRITE_BACK_FULL;
      3'd3: req.opcode = REQ_EVICT;
      3'd4: req.opcode = REQ_WRITE_UNIQUE_FULL;
      3'd5: begin
        req.opcode = REQ_ATOMIC_STORE;
        req.size   = SIZE_W'(3);
      end
      3'd6: req.opcode = REQ_PCRD_RETURN;
      default: req.opcode = REQ_WRITE_NO_SNP_FULL;
    endcase
  end

  assign rxreq.valid          = req_valid;
  assign rxreq.flit           = req;
  assign txrsp.ready          = rsp_ready;
  assign admit.alloc_ready    = alloc_ready;
  assign admit.alloc_idx      = free_pick;
  assign admit.release_valid  = release_valid;
  assign cfg.dmt_en           = 1'b1;
  assign cfg.dct_en           = 1'b1;
  assign cfg.aging_threshold  = AGING_W'(AGING);
  assign cfg.req_tx_deact     = 1'b0;
  assign cfg.mem_tx_deact     = 1'b0;
  assign cfg.sf_clear_done    = 1'b1;
  assign cfg.req_tx_state     = LINK_RUN;
  assign cfg.req_rx_state     = LINK_RUN;
  assign cfg.mem_tx_state     = LINK_RUN;
  assign cfg.mem_rx_state     = LINK_RUN;

  bh_admit #(
      .NUM_RNF (NUM_RNF),
      .TRACKERS(TRACKERS),
      .IDX_W   (IDX_W)
  ) u_admit (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(NODEID_W'(100)),
      .rxreq  (rxreq),
      .admit  (admit),
      .txrsp  (txrsp),
      .cfg    (cfg),
      .err    (err)
  );

  // ===========================================================================
  // Tracker free list
  // ===========================================================================
  logic [TRACKERS-1:0]                  busy_q;
  pool_e                                entry_pool_q [TRACKERS];
  logic                                 alloc_fire;
  logic [NUM_POOLS-1:0][COUNT_W-1:0]    used_q;

  assign alloc_fire         = admit.alloc_valid && admit.alloc_ready;
  assign admit.release_pool = entry_pool_q[release_pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int entry = 0; entry < TRACKERS; entry++) begin
        if (alloc_fire && free_pick == IDX_W'(entry)) begin
          busy_q[entry] <= 1'b1;
        end else if (release_valid && release_pick == IDX_W'(entry)) begin
          busy_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_fire) entry_pool_q[free_pick] <= admit.alloc_pool;
  end

  always_comb begin
    used_q = '0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      for (int p = 0; p < NUM_POOLS; p++) begin
        used_q[p] += COUNT_W'(busy_q[entry] && entry_pool_q[entry] == pool_e'(p));
      end
    end
  end

  // The tracker offers a free index whenever it has one
  m_free_pick :
  assume property (@(posedge clk) !rst_n || busy_q == '1 || !busy_q[free_pick]);

  m_release_busy :
  assume property (@(posedge clk) !release_valid || (rst_n && busy_q[release_pick]));

  // ===========================================================================
  // Requesters
  // ===========================================================================
  logic      req_wait_q;
  req_flit_t req_q;
  logic      rsp_wait_q;
  rsp_flit_t rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_wait_q <= 1'b0;
      rsp_wait_q <= 1'b0;
    end else begin
      req_wait_q <= rxreq.valid && !rxreq.ready;
      rsp_wait_q <= txrsp.valid && !txrsp.ready;
    end
    req_q <= req;
    rsp_q <= txrsp.flit;
  end

  m_req_hold :
  assume property (@(posedge clk) !rst_n || !req_wait_q || (req_valid && req == req_q));

  m_reset_quiet :
  assume property (@(posedge clk) rst_n || (!req_valid && !release_valid));

  // ===========================================================================
  // Ledger events
  // ===========================================================================
  logic                               retry;
  logic                               credit_use;
  logic                               grant;
  logic [NODES-1:0][NUM_POOLS-1:0][LEDGER_W-1:0] owed_q;
  logic [NODES-1:0][NUM_POOLS-1:0][LEDGER_W-1:0] granted_q;
  logic [NODES-1:0][NUM_POOLS-1:0][LEDGER_W-1:0] seen_owed_q;
  logic [NUM_POOLS-1:0][COUNT_W-1:0]            promised_q;
  logic                               rsp_fire;
  logic                               rsp_is_retry;
  logic                               rsp_is_grant;
  logic [SRC_W-1:0]                   rsp_node;
  logic [1:0]                         rsp_type;
  logic [SRC_W-1:0]                   grant_node;
  logic [1:0]                         grant_type;

  assign retry      = u_admit.fire && u_admit.action == 3'd2;
  assign credit_use = u_admit.fire && u_admit.uses_credit;
  assign grant      = u_admit.grant_take;
  assign grant_node = u_admit.cand_node[SRC_W-1:0];
  assign grant_type = u_admit.cand_type;

  assign rsp_fire     = txrsp.valid && txrsp.ready;
  assign rsp_is_retry = txrsp.flit.opcode == RSP_RETRY_ACK;
  assign rsp_is_grant = txrsp.flit.opcode == RSP_PCRD_GRANT;
  assign rsp_node     = txrsp.flit.tgt_id[SRC_W-1:0];
  assign rsp_type     = txrsp.flit.pcrd_type[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q      <= '0;
      granted_q   <= '0;
      seen_owed_q <= '0;
      promised_q  <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        for (int t = 0; t < NUM_POOLS; t++) begin
          owed_q[node][t] <= owed_q[node][t]
              + LEDGER_W'(retry && req_src == SRC_W'(node) && u_admit.credit_type == pool_e'(t))
              - LEDGER_W'(grant && grant_node == SRC_W'(node) && grant_type == 2'(t));
          granted_q[node][t] <= granted_q[node][t]
              + LEDGER_W'(grant && grant_node == SRC_W'(node) && grant_type == 2'(t))
              - LEDGER_W'(credit_use && req_src == SRC_W'(node) && u_admit.use_type == pool_e'(t));
          seen_owed_q[node][t] <= seen_owed_q[node][t]
              + LEDGER_W'(rsp_fire && rsp_is_retry && rsp_node == SRC_W'(node)
                         && rsp_type == 2'(t))
              - LEDGER_W'(rsp_fire && rsp_is_grant && rsp_node == SRC_W'(node)
                         && rsp_type == 2'(t));
        end
      end
      for (int p = 0; p < NUM_POOLS; p++) begin
        promised_q[p] <= promised_q[p]
            + COUNT_W'(grant && u_admit.grant_pool == pool_e'(p))
            - COUNT_W'(credit_use && u_admit.accept_pool == pool_e'(p));
      end
    end
  end

  // ===========================================================================
  // Credits given back
  // ===========================================================================
  // A PCrdReturn, or a resend with AllowRetry clear, spends one credit of its
  // type when the requester holds one
  logic [1:0]         kind_type;
  logic               port_use;
  logic [COUNT_W-1:0] promised_sum;
  logic [COUNT_W-1:0] promised_next_q;
  logic               armed_q;

  assign kind_type = req_kind < 3'd2 ? 2'd0 : req_kind < 3'd4 ? 2'd1 : 2'd2;
  assign port_use  = rxreq.valid && rxreq.ready
                  && ((req_kind == 3'd6 && req_pcrd_type != 2'd3
                       && granted_q[req_src][req_pcrd_type] != '0)
                   || (req_kind < 3'd6 && !req_allow_retry
                       && granted_q[req_src][kind_type] != '0));

  always_comb begin
    promised_sum = '0;
    for (int p = 0; p < NUM_POOLS; p++) promised_sum += COUNT_W'(u_admit.promised_q[p]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
    promised_next_q <= promised_sum + COUNT_W'(grant) - COUNT_W'(port_use);
  end

  // ===========================================================================
  // Grant bound
  // ===========================================================================
  // Cycles in which the watched record is owed, its type has room and the
  // response queue has space, and it still has no grant
  logic [SRC_W-1:0]  watch_q;
  logic              watch_owed;
  logic              watch_room;
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    watch_q <= watch_node;
  end

  m_watch_fixed :
  assume property (@(posedge clk) !rst_n || watch_node == watch_q);

  always_comb begin
    watch_owed = 1'b0;
    watch_room = 1'b0;
    for (int t = 0; t < NUM_POOLS; t++) begin
      watch_owed |= owed_q[watch_node][t] != '0;
      watch_room |= owed_q[watch_node][t] != '0 && u_admit.grant_room[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!watch_owed || (grant && grant_node == watch_node)) begin
      wait_q <= '0;
    end else if (watch_room && u_admit.rspq_space != '0 && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    a_pool_bound :
    assert property (@(posedge clk) !rst_n || used_q[p] + promised_q[p] <= POOL_SIZE[p]);
  end

  // Credits granted, entries in use and free entries make up each pool
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_account
    a_pool_account :
    assert property (@(posedge clk) !rst_n
        || used_q[p] + promised_q[p] + COUNT_W'(u_admit.pool_free[p]) == POOL_SIZE[p]);
  end

  a_grant_room :
  assert property (@(posedge clk) !rst_n || !grant
      || used_q[u_admit.grant_pool] + promised_q[u_admit.grant_pool]
         + COUNT_W'(alloc_fire && req_allow_retry && admit.alloc_pool == u_admit.grant_pool)
         < POOL_SIZE[u_admit.grant_pool]);

  a_credit_one :
  assert property (@(posedge clk) !rst_n || !armed_q || promised_sum == promised_next_q);

  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !alloc_fire || !busy_q[free_pick]);

  a_alloc_request :
  assert property (@(posedge clk)
      !rst_n || !admit.alloc_valid || (req_valid && req_kind < 3'd6));

  a_grant_owed :
  assert property (@(posedge clk) !rst_n || !grant || owed_q[grant_node][grant_type] != '0);

  a_grant_node :
  assert property (@(posedge clk) !rst_n || !grant || int'(u_admit.cand_node) < NODES);

  a_use_granted :
  assert property (@(posedge clk)
      !rst_n || !credit_use || granted_q[req_src][u_admit.use_type] != '0);

  a_grant_after_retry :
  assert property (@(posedge clk)
      !rst_n || !(rsp_fire && rsp_is_grant) || seen_owed_q[rsp_node][rsp_type] != '0);

  a_rsp_hold :
  assert property (@(posedge clk) !rst_n || !rsp_wait_q || (txrsp.valid && txrsp.flit == rsp_q));

  a_grant_bound :
  assert property (@(posedge clk) !rst_n || int'(wait_q) <= WAIT_MAX);

  c_grant :
  cover property (@(posedge clk) rst_n && rsp_fire && rsp_is_grant && rsp_node == watch_node);

endmodule
