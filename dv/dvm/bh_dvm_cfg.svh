// =============================================================================
// bh_dvm_cfg.svh : run configuration of the DVM node testbench
// =============================================================================

class bh_dvm_cfg;
  string     test_name              = "rand";
  int        entries;
  int        home_id;

  // Nodes of the mesh: NodeIDs 0 to nodes-1 issue requests and answer snoops
  int        nodes                  = 12;
  node_vec_t strap;
  node_vec_t enable                 = '1;

  // Requester models
  int        ops_per_node           = 60;
  int        outstanding            = 4;
  int        sync_pct               = 15;
  int        issue_gap_max          = 12;
  int        payload_delay_max      = 12;
  int        sync_payload_delay_max = -1;
  int        resend_delay_max       = 8;
  int        pcrd_return_pct        = 0;
  int        qos_zero_node          = -1;
  bit        qos_high_others        = 0;

  // Target models
  int        answer_delay_min       = 1;
  int        answer_delay_max       = 24;
  int        resp_err_pct           = 0;
  int        lazy_pct               = 50;

  // Mesh
  int        mesh_delay_min         = 0;
  int        mesh_delay_max         = 6;
  int        credit_hold_pct        = 10;
  int        link_gap_pct           = 5;
  int        txsnp_depth            = 15;

  // Membership churn
  int        churn_pct              = 0;
  int        dwell_min              = 40;
  int        dwell_max              = 400;
  int        start_in_pct           = 100;
  int        members                = -1;
  bit        spread_ids             = 0;
  int        ids                    [$];
  bit        junk_fields            = 0;
  int        rejoin_pct             = 0;

  // Node options
  bit        early_comp             = 0;
  int        toggle_period          = 0;

  // Limits
  longint    cycle_limit            = 400000;
  int        stall_limit            = 6000;
  int        retry_bound            = 1024;
  int        verbose                = 0;

  function new(int entries, int home_id);
    this.entries = entries;
    this.home_id = home_id;
  endfunction

  function void apply_plusargs();
    int    value;
    string list;
    if ($value$plusargs("TEST=%s", test_name));
    if ($value$plusargs("NODES=%d", value)) nodes = value;
    if ($value$plusargs("OPS=%d", value)) ops_per_node = value;
    if ($value$plusargs("OUTSTANDING=%d", value)) outstanding = value;
    if ($value$plusargs("SYNC_PCT=%d", value)) sync_pct = value;
    if ($value$plusargs("PAYLOAD_DELAY=%d", value)) payload_delay_max = value;
    if ($value$plusargs("SYNC_PAYLOAD_DELAY=%d", value)) sync_payload_delay_max = value;
    if ($value$plusargs("ANSWER_DELAY=%d", value)) answer_delay_max = value;
    if ($value$plusargs("ANSWER_DELAY_MIN=%d", value)) answer_delay_min = value;
    if ($value$plusargs("RESEND_DELAY=%d", value)) resend_delay_max = value;
    if ($value$plusargs("ISSUE_GAP=%d", value)) issue_gap_max = value;
    if ($value$plusargs("MESH_DELAY_MIN=%d", value)) mesh_delay_min = value;
    if ($value$plusargs("MEMBERS=%d", value)) members = value;
    if ($value$plusargs("REJOIN_PCT=%d", value)) rejoin_pct = value;
    if ($value$plusargs("RESP_ERR_PCT=%d", value)) resp_err_pct = value;
    if ($value$plusargs("LAZY_PCT=%d", value)) lazy_pct = value;
    if ($value$plusargs("MESH_DELAY=%d", value)) mesh_delay_max = value;
    if ($value$plusargs("CHURN_PCT=%d", value)) churn_pct = value;
    if ($value$plusargs("START_IN_PCT=%d", value)) start_in_pct = value;
    if ($value$plusargs("EARLY_COMP=%d", value)) early_comp = value[0];
    if ($value$plusargs("TOGGLE=%d", value)) toggle_period = value;
    if ($value$plusargs("PCRD_RETURN_PCT=%d", value)) pcrd_return_pct = value;
    if ($value$plusargs("CYCLE_LIMIT=%d", value)) cycle_limit = value;
    if ($value$plusargs("STALL_LIMIT=%d", value)) stall_limit = value;
    if ($value$plusargs("RETRY_BOUND=%d", value)) retry_bound = value;
    if ($value$plusargs("VERBOSE=%d", value)) verbose = value;
    if ($value$plusargs("MAX_ERRORS=%d", value)) max_errors = value;
    if ($test$plusargs("NO_BACKPRESSURE")) begin
      credit_hold_pct = 0;
      link_gap_pct    = 0;
      mesh_delay_max  = 0;
    end
    if ($value$plusargs("QOS_ZERO_NODE=%d", value)) qos_zero_node = value;
    if ($test$plusargs("QOS_HIGH_OTHERS")) qos_high_others = 1;
    if ($test$plusargs("SPREAD_IDS")) spread_ids = 1;
    if ($value$plusargs("NODE_IDS=%s", list)) begin
      parse_ids(list);
      nodes = ids.size();
    end
    if ($test$plusargs("JUNK_FIELDS")) junk_fields = 1;
    strap = '0;
    for (int k = 0; k < nodes; k++) strap[node_id(k)] = 1'b1;

    // NodeIDs left out of the strap, which still run a model
    if (test_name == "minor_strap") begin
      strap[node_id(3)]  = 1'b0;
      strap[node_id(7)]  = 1'b0;
      strap[node_id(10)] = 1'b0;
    end
  endfunction

  // NodeID of node model k: 0 to nodes-1, with spread_ids the odd NodeIDs
  // from 127 down, so that the upper words of every vector are used, or the
  // listed NodeIDs
  function int node_id(int k);
    if (ids.size() > 0) return ids[k];
    return spread_ids ? DVM_NODES - 1 - 2 * k : k;
  endfunction

  // Comma-separated decimal NodeIDs
  function void parse_ids(string list);
    int value;
    value = 0;
    ids.delete();
    for (int k = 0; k < list.len(); k++) begin
      if (list[k] == ",") begin
        ids.push_back(value);
        value = 0;
      end else value = value * 10 + int'(list[k] - "0");
    end
    ids.push_back(value);
  endfunction

  function void print();
    tb_info($sformatf(
            "test %s, %0d entries, %0d nodes, %0d ops each, early Comp %0d",
            test_name,
            entries,
            nodes,
            ops_per_node,
            early_comp
            ));
    tb_info($sformatf(
            "sync %0d%%, RespErr %0d%%, churn %0d, mesh delay %0d, payload delay %0d",
            sync_pct,
            resp_err_pct,
            churn_pct,
            mesh_delay_max,
            payload_delay_max
            ));
  endfunction

endclass
