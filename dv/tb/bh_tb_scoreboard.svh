// =============================================================================
// bh_tb_scoreboard.svh : golden line values and coherence invariants
// =============================================================================

class bh_tb_scoreboard;
  bh_tb_cfg        cfg;
  bh_tb_rnf_agent  agents[$];
  bh_tb_snf        snf;

  // ---------------------------------------------------------------------------
  // Golden value per line, with a short history for reads that may be
  // serialized anywhere between their issue and their data
  // ---------------------------------------------------------------------------
  localparam int HISTORY = 64;

  line_data_t  golden[line_t];
  int unsigned version[line_t];
  line_data_t  history[line_t][$];

  // Filter check: first cycle each (agent, line) was seen missing, and the
  // last sweep that saw it so
  longint unsigned missing_since[logic [63:0]];
  int unsigned     missing_sweep[logic [63:0]];
  int unsigned     sweep;

  // Statistics
  int unsigned reads_checked;
  int unsigned stores;
  int unsigned unique_checks;
  int unsigned sf_checks;
  int unsigned bi_snoops;

  // Back-invalidation snoops in arrival order, for tests that time them
  line_t           bi_snoop_line[$];
  longint unsigned bi_snoop_cycle[$];

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  logic [REQ_OPCODE_W-1:0] cov_opcode;
  logic [RESP_W-1:0]       cov_resp;
  logic [SNP_OPCODE_W-1:0] cov_snoop;
  cache_state_e            cov_state;
  bit                      cov_copy_back;

  covergroup grant_cg;
    option.per_instance = 1;
    opcode_cp: coverpoint cov_opcode {
      bins read_shared   = {REQ_READ_SHARED};
      bins read_clean    = {REQ_READ_CLEAN};
      bins read_unique   = {REQ_READ_UNIQUE};
      bins read_once     = {REQ_READ_ONCE};
      bins read_no_snp   = {REQ_READ_NO_SNP};
      bins clean_unique  = {REQ_CLEAN_UNIQUE};
      bins make_unique   = {REQ_MAKE_UNIQUE};
      bins evict         = {REQ_EVICT};
      bins write_back    = {REQ_WRITE_BACK_FULL};
      bins write_clean   = {REQ_WRITE_CLEAN_FULL};
      bins write_evict   = {REQ_WRITE_EVICT_FULL};
    }
    resp_cp: coverpoint cov_resp {
      bins i     = {RESP_I};
      bins sc    = {RESP_SC};
      bins uc    = {RESP_UC};
      bins ud_pd = {RESP_UD_PD};
      bins sd_pd = {RESP_SD_PD};
    }
    opcode_resp_cx: cross opcode_cp, resp_cp;
  endgroup

  covergroup snoop_cg;
    option.per_instance = 1;
    snoop_cp: coverpoint cov_snoop {
      bins shared        = {SNP_SHARED};
      bins clean         = {SNP_CLEAN};
      bins once          = {SNP_ONCE};
      bins unique_snoop  = {SNP_UNIQUE};
      bins clean_shared  = {SNP_CLEAN_SHARED};
      bins clean_invalid = {SNP_CLEAN_INVALID};
      bins make_invalid  = {SNP_MAKE_INVALID};
      bins shared_fwd    = {SNP_SHARED_FWD};
      bins unique_fwd    = {SNP_UNIQUE_FWD};
    }
    state_cp: coverpoint cov_state;
    crossing_cp: coverpoint cov_copy_back;
    snoop_state_cx: cross snoop_cp, state_cp;
    snoop_crossing_cx: cross snoop_cp, crossing_cp;
  endgroup

  function new(bh_tb_cfg cfg);
    this.cfg = cfg;
    grant_cg = new();
    snoop_cg = new();
  endfunction

  function void reset();
    golden.delete();
    version.delete();
    history.delete();
    missing_since.delete();
    missing_sweep.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Golden values
  // ---------------------------------------------------------------------------
  function line_data_t value(line_t line);
    return golden.exists(line) ? golden[line] : mem_init(line);
  endfunction

  function int unsigned version_of(line_t line);
    return version.exists(line) ? version[line] : 0;
  endfunction

  function void store(line_t line, line_data_t data, line_mask_t mask);
    line_data_t bits;
    line_data_t next;
    bits = mask_bits(mask);
    next = (value(line) & ~bits) | (data & bits);
    if (!history.exists(line)) history[line].push_back(value(line));
    golden[line]  = next;
    version[line] = version_of(line) + 1;
    history[line].push_back(next);
    if (history[line].size() > HISTORY) void'(history[line].pop_front());
    stores++;
  endfunction

  // The line as memory holds it now, after its dirty copies were discarded
  function void reload(line_t line);
    store(line, snf.read_mem(line), '1);
  endfunction

  // A strict read must see the value now, others any value since version_from
  function bit read_matches(line_t line, line_data_t data, line_poison_t poison,
                            int unsigned version_from, bit strict, output line_data_t expected);
    line_data_t keep;
    int unsigned now_version;
    int unsigned oldest;
    keep        = ~poison_bits(poison);
    expected    = value(line);
    reads_checked++;
    if ((data & keep) == (expected & keep)) return 1;
    if (strict || !history.exists(line)) return 0;

    now_version = version_of(line);
    oldest      = now_version + 1 - history[line].size();
    for (int v = now_version; v >= int'(version_from) && v >= int'(oldest); v--) begin
      if ((history[line][v-oldest] & keep) == (data & keep)) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Single-Unique invariant, run on every state change of a line
  // ---------------------------------------------------------------------------
  function void check_line(line_t line);
    int unique_holders;
    int valid_holders;
    string holders;
    unique_holders = 0;
    valid_holders  = 0;
    holders        = "";
    unique_checks++;
    foreach (agents[a]) begin
      cache_state_e state;
      state = agents[a].state_of(line);
      if (state != CS_I) begin
        valid_holders++;
        holders = {holders, $sformatf(" %0d:%s", agents[a].id, state_name(state))};
      end
      if (is_unique(state)) unique_holders++;
    end
    if (unique_holders > 1 || (unique_holders == 1 && valid_holders > 1))
      tb_error($sformatf("line %h: Unique beside another copy (%s)", line, holders));
  endfunction

  // ---------------------------------------------------------------------------
  // Filter superset invariant, fed with the filter's presence bit
  // ---------------------------------------------------------------------------
  function logic [63:0] sf_key(int agent, line_t line);
    return {10'(agent), 8'h0, line};
  endfunction

  function void sf_observe(int agent, line_t line, bit present);
    logic [63:0] key;
    key = sf_key(agent, line);
    sf_checks++;
    if (present) begin
      if (missing_since.exists(key)) begin
        missing_since.delete(key);
        missing_sweep.delete(key);
      end
      return;
    end
    if (!missing_since.exists(key)) missing_since[key] = cycle;
    missing_sweep[key] = sweep;
    if (cycle - missing_since[key] > longint'(cfg.sf_grace)) begin
      tb_error($sformatf("line %h valid in RN-F %0d (%s) but not present in the filter for %0d cycles",
                         line, agents[agent].id, state_name(agents[agent].state_of(line)),
                         cycle - missing_since[key]));
      missing_since[key] = cycle;
    end
  endfunction

  // A line not seen missing in the last sweep starts its grace again
  function void sf_sweep_done();
    logic [63:0] stale[$];
    foreach (missing_sweep[key]) if (missing_sweep[key] != sweep) stale.push_back(key);
    foreach (stale[k]) begin
      missing_since.delete(stale[k]);
      missing_sweep.delete(stale[k]);
    end
    sweep++;
  endfunction

  function void note_bi_snoop(line_t line);
    bi_snoops++;
    bi_snoop_line.push_back(line);
    bi_snoop_cycle.push_back(cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Coverage samples
  // ---------------------------------------------------------------------------
  function void sample_grant(logic [REQ_OPCODE_W-1:0] opcode, logic [RESP_W-1:0] resp);
    cov_opcode = opcode;
    cov_resp   = resp;
    grant_cg.sample();
  endfunction

  function void sample_snoop(logic [SNP_OPCODE_W-1:0] opcode, cache_state_e state, bit copy_back);
    cov_snoop     = opcode;
    cov_state     = state;
    cov_copy_back = copy_back;
    snoop_cg.sample();
  endfunction

  function void report();
    tb_info($sformatf("scoreboard: %0d reads checked, %0d stores, %0d unique checks, %0d filter checks, %0d back-invalidation snoops",
                      reads_checked, stores, unique_checks, sf_checks, bi_snoops));
    tb_info($sformatf("coverage: grants %0.1f%%, snoops %0.1f%%", grant_cg.get_inst_coverage(),
                      snoop_cg.get_inst_coverage()));
  endfunction

endclass
