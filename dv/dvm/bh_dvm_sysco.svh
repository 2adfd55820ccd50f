// =============================================================================
// bh_dvm_sysco.svh : SYSCOREQ and SYSCOACK handshakes of every node
// =============================================================================

class bh_dvm_sysco;
  typedef enum int {
    SYSCO_OUT,
    SYSCO_JOIN,
    SYSCO_IN,
    SYSCO_LEAVE,
    SYSCO_REJOIN
  } sysco_state_e;

  // Bounds on the acknowledge, in testbench cycles from the request change:
  // the node's own bound plus the cycles of sampling on both sides
  localparam int RISE_LIMIT = 5;
  localparam int FALL_LIMIT = 7;

  virtual bh_dvm_tb_if vif;
  bh_dvm_cfg           cfg;
  bh_dvm_ref           ref_model;
  bh_dvm_sb            sb;
  bh_dvm_node          by_id[int];

  sysco_state_e        state      [DVM_NODES];
  longint              dwell_end  [DVM_NODES];
  bit                  want_in    [DVM_NODES];
  bit                  ack_last   [DVM_NODES];
  node_vec_t           req_now;
  node_vec_t           req_driven;
  node_vec_t           rejoin;
  node_vec_t           req_owed;
  node_vec_t           req_fell;
  int                  rejoins;
  int                  rise_worst;
  int                  fall_worst;
  longint              join_cycle [DVM_NODES];
  longint              leave_base [DVM_NODES];
  longint              rejoin_at  [DVM_NODES];
  bit                  churn_on;
  int                  joins;
  int                  leaves;

  function new(bh_dvm_cfg cfg, virtual bh_dvm_tb_if vif, bh_dvm_ref ref_model);
    this.cfg       = cfg;
    this.vif       = vif;
    this.ref_model = ref_model;
  endfunction

  // After reset every SYSCOACK is low and every node is out of the domain
  function void reset();
    for (int n = 0; n < DVM_NODES; n++) begin
      state[n]     = SYSCO_OUT;
      want_in[n]   = 0;
      ack_last[n]  = 0;
      req_now[n]   = 0;
      dwell_end[n] = 0;
    end
    req_now    = '0;
    req_driven = '0;
    rejoin     = '0;
    req_owed   = '0;
    req_fell   = '0;
    churn_on   = 0;
    foreach (by_id[k]) by_id[k].powered = 0;
    vif.syscoreq <= '0;
  endfunction

  function void enter(int node);
    want_in[node] = 1;
  endfunction

  function void depart(int node);
    want_in[node] = 0;
  endfunction

  // SYSCOREQ high in the first cycle after reset, called as rst_n rises
  function void raise_now(int node);
    want_in[node]    = 1;
    state[node]      = SYSCO_JOIN;
    join_cycle[node] = cycle;
    req_now[node]    = 1;
    req_driven[node] = 1;
    ref_model.note_req(node, 1);
    if (by_id.exists(node)) by_id[node].powered = 1;
    vif.syscoreq <= req_now;
  endfunction

  function bit is_in(int node);
    return state[node] == SYSCO_IN;
  endfunction

  function bit settled();
    for (int n = 0; n < DVM_NODES; n++) begin
      if (state[n] == SYSCO_REJOIN) return 0;
      if (want_in[n] && cfg.strap[n] && state[n] != SYSCO_IN) return 0;
      if (!want_in[n] && state[n] != SYSCO_OUT) return 0;
    end
    return 1;
  endfunction

  function bh_dvm_node node_model(int node);
    return by_id.exists(node) ? by_id[node] : null;
  endfunction

  // Four-phase handshake per node. A node outside the strap raises its
  // request like the others and must never see an acknowledge.
  function void step();
    logic [DVM_NODES-1:0] ack;
    ack = vif.syscoack;
    for (int n = 0; n < DVM_NODES; n++) begin
      bit         ack_bit;
      bh_dvm_node model;
      if (ack[n] === 1'bx || ack[n] === 1'bz) begin
        tb_error($sformatf("SYSCOACK[%0d] is %b", n, ack[n]));
        continue;
      end
      ack_bit = ack[n];
      if (ack_bit != ack_last[n]) begin
        ref_model.note_ack(n, ack_bit);
        if (ack_bit && !req_owed[n])
          tb_error($sformatf("SYSCOACK[%0d] rose with no request since it was last low", n));
        if (ack_bit) begin
          req_owed[n] = 0;
          req_fell[n] = 0;
        end
        if (!ack_bit && req_now[n] && !rejoin[n])
          tb_error($sformatf("SYSCOACK[%0d] fell while SYSCOREQ is high", n));
        if (ack_bit && !cfg.strap[n])
          tb_error($sformatf("SYSCOACK[%0d] rose for a NodeID outside the strap", n));
        ack_last[n] = ack_bit;
      end

      // A request sampled high in OFF, or raised again after it fell in ON,
      // is owed a rise even if it falls before the acknowledge rises
      if (vif.syscoreq[n] === 1'b1 && (!ack_bit || req_fell[n])) req_owed[n] = 1;
      if (vif.syscoreq[n] !== 1'b1 && ack_bit) req_fell[n] = 1;

      // Random churn of the nodes that take part in it
      if (churn_on && cfg.churn_pct > 0 && by_id.exists(
              n
          ) && cycle >= dwell_end[n] && $urandom_range(
              999
          ) < cfg.churn_pct) begin
        want_in[n]   = !want_in[n];
        dwell_end[n] = cycle + $urandom_range(cfg.dwell_max, cfg.dwell_min);
      end

      model = node_model(n);
      case (state[n])
        SYSCO_OUT:
        if (want_in[n]) begin
          state[n]      = SYSCO_JOIN;
          req_now[n]    = 1;
          join_cycle[n] = cycle;
          if (model != null) begin
            model.powered = 1;
            model.tlb.reset();
          end
        end
        SYSCO_JOIN: begin
          if (ack_bit) begin
            state[n] = SYSCO_IN;
            joins++;
            if (cycle - join_cycle[n] > rise_worst) rise_worst = int'(cycle - join_cycle[n]);
          end else if (cfg.strap[n] && cycle == join_cycle[n] + RISE_LIMIT) begin
            tb_error($sformatf(
                     "SYSCOACK[%0d] has not risen %0d cycles after SYSCOREQ", n, RISE_LIMIT));
          end else if (!cfg.strap[n] && !want_in[n]) begin
            // Outside the strap the request is ignored, so it may simply fall
            state[n]   = SYSCO_OUT;
            req_now[n] = 0;
          end
        end
        // A node that wants out finishes what it holds first, and lazy
        // invalidation stops from then until SYSCOACK falls
        SYSCO_IN: begin
          if (model != null) model.leaving = !want_in[n];
          if (!want_in[n] && (model == null || model.finished_all())) begin
            state[n] = SYSCO_LEAVE;
            req_now[n] = 0;
            leave_base[n] = cycle;
            rejoin_at[n] = ($urandom_range(99) < cfg.rejoin_pct) ? cycle + $urandom_range(4, 1) : 0;
            leaves++;
          end
        end
        SYSCO_LEAVE, SYSCO_REJOIN: begin
          if (!ack_bit) begin
            if (cycle - leave_base[n] > fall_worst) fall_worst = int'(cycle - leave_base[n]);
            if (state[n] == SYSCO_REJOIN) begin
              // The held request now starts a new handshake from OFF
              state[n]  = SYSCO_JOIN;
              rejoin[n] = 0;
              if (model != null) model.leaving = 0;
              join_cycle[n] = cycle;
            end else begin
              state[n] = SYSCO_OUT;
              if (model != null) begin
                model.powered = 0;
                model.leaving = 0;
              end
            end
          end else begin
            // A request raised again before the acknowledge fell is held
            if (state[n] == SYSCO_LEAVE && cycle == rejoin_at[n]) begin
              want_in[n] = 1;
              state[n]   = SYSCO_REJOIN;
              req_now[n] = 1;
              rejoin[n]  = 1;
              rejoins++;
            end
            // The fall is due a few cycles after the request fell and the
            // last answer owed by the node arrived
            if (sb != null && sb.may_owe(n)) leave_base[n] = cycle;
            if (sb != null && sb.last_answer_from.exists(
                    n
                ) && sb.last_answer_from[n] > leave_base[n])
              leave_base[n] = sb.last_answer_from[n];
            if (cycle == leave_base[n] + FALL_LIMIT)
              tb_error($sformatf(
                       "SYSCOACK[%0d] still high %0d cycles after nothing is owed", n, FALL_LIMIT));
          end
        end
        default: ;
      endcase
    end
    // The reference model sees a held request only once the acknowledge fell
    for (int n = 0; n < DVM_NODES; n++) begin
      if ((req_now[n] && !rejoin[n]) != req_driven[n])
        ref_model.note_req(n, req_now[n] && !rejoin[n]);
    end
    req_driven = req_now & ~rejoin;
    vif.syscoreq <= req_now;
  endfunction

endclass
