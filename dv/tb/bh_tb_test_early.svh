// =============================================================================
// bh_tb_test_early.svh : reads that read memory beside a back-invalidation
// =============================================================================

  task automatic run_early_test(string name, output bit found);
    found = 1;
    case (name)
      "early_victims":    run_early_victims();
      "early_slow_snoop": run_early_slow_snoop();
      "early_mem_err":    run_early_mem_err();
      "early_line_short": run_early_line_short();
      default:            found = 0;
    endcase
  endtask

  // ===========================================================================
  // Full sets and one miss per set
  // ===========================================================================
  typedef enum int {
    VICTIM_UC,
    VICTIM_UD,
    VICTIM_SC,
    VICTIM_SD
  } victim_e;

  // One miss and the full set it falls into
  typedef struct {
    int                      set;
    int                      node;
    logic [REQ_OPCODE_W-1:0] opcode;
    line_t                   line;
    line_t                   ways[$];
    int                      holders[$];
  } early_miss_t;

  // How a round is run and what its misses must show
  typedef struct {
    victim_e         state;
    int              sharers;
    int              snoop_hold;
    int              comp_delay;
    logic [1:0]      mem_err;
    bit              derr_poison;
    int              check_byte;
    bit              must_be_early;
  } early_round_t;

  localparam int EARLY_MISS_TAG    = 40;
  localparam int EARLY_IDLE_MISSES = 4;

  int              early_next_set = 1;
  int              early_home;
  int              early_dmt;
  bit              early_watching;
  int              early_reads_seen;
  longint unsigned early_read_at[line_t];
  bit              early_read_home[line_t];

  // Memory reads as the SN-F takes them, last per line
  task automatic early_watch_reads();
    forever begin
      while (early_reads_seen < env.snf.read_log.size()) begin
        req_flit_t read;
        line_t     line;
        read = env.snf.read_log[early_reads_seen];
        line = read.addr[ADDR_W-1:LINE_OFFSET_W];
        early_read_at[line]   = cycle;
        early_read_home[line] = int'(read.return_nid) == cfg.home_id;
        early_reads_seen++;
      end
      cycles(1);
    end
  endtask

  // Every request must be served, so no granted credit is given back
  task automatic early_start();
    if (early_watching) return;
    cfg.pcrd_return_pct = 0;
    early_watching      = 1;
    early_reads_seen    = env.snf.read_log.size();
    fork
      early_watch_reads();
    join_none
  endtask

  function early_round_t early_round(victim_e state);
    early_round_t round;
    round.state         = state;
    round.sharers       = 2;
    round.snoop_hold    = 0;
    round.comp_delay    = 0;
    round.mem_err       = RESP_ERR_OK;
    round.derr_poison   = 1;
    round.check_byte    = -1;
    round.must_be_early = 0;
    return round;
  endfunction

  function string victim_name(victim_e state);
    case (state)
      VICTIM_UC: return "UC";
      VICTIM_UD: return "UD";
      VICTIM_SC: return "SC";
      default:   return "SD";
    endcase
  endfunction

  // Each round takes fresh sets, because ways left by an earlier round would
  // make the victim state unknown
  function bit early_sets(int count, ref int sets[$]);
    sets.delete();
    if (early_next_set + count > cfg.sf_sets) begin
      tb_error($sformatf("%0d more filter sets needed, %0d left", count,
                         cfg.sf_sets - early_next_set));
      return 0;
    end
    for (int k = 0; k < count; k++) sets.push_back(early_next_set + k);
    early_next_set += count;
    return 1;
  endfunction

  function logic [REQ_OPCODE_W-1:0] early_opcode(int index);
    case (index % 3)
      0:       return REQ_READ_SHARED;
      1:       return REQ_READ_CLEAN;
      default: return REQ_READ_UNIQUE;
    endcase
  endfunction

  // Every way of each set holds a line in the victim state of the round, so
  // whichever way the slice picks, its victim is in that state. The requester
  // of a set's miss holds nothing in the set.
  task automatic early_fill(ref early_miss_t misses[$], input early_round_t round);
    int holders;
    holders = (round.state == VICTIM_SC) ? round.sharers : (round.state == VICTIM_SD) ? 2 : 1;

    foreach (misses[m]) begin
      misses[m].ways.delete();
      misses[m].holders.delete();
      for (int w = 0; w < cfg.sf_ways; w++) misses[m].ways.push_back(env.set_line(misses[m].set,
                                                                                   1 + w));
      for (int h = 0; h < holders; h++)
        misses[m].holders.push_back((misses[m].node + 1 + h) % cfg.num_agents);
    end

    // First holder
    foreach (misses[m]) begin
      foreach (misses[m].ways[w])
        agent(misses[m].holders[0]).request(
            (round.state == VICTIM_SC) ? REQ_READ_SHARED : REQ_READ_UNIQUE, misses[m].ways[w]);
    end
    wait_quiet("first holders", 100000);
    if (round.state inside {VICTIM_UD, VICTIM_SD}) begin
      foreach (misses[m])
        foreach (misses[m].ways[w]) void'(agent(misses[m].holders[0]).try_store(misses[m].ways[w],
                                                                                1));
    end

    // Further sharers, one step at a time so each step finds the state it expects
    for (int h = 1; h < holders; h++) begin
      foreach (misses[m])
        foreach (misses[m].ways[w]) agent(misses[m].holders[h]).request(REQ_READ_SHARED,
                                                                         misses[m].ways[w]);
      wait_quiet("further sharers", 100000);
    end

    foreach (misses[m]) begin
      foreach (misses[m].ways[w]) begin
        foreach (misses[m].holders[h]) begin
          cache_state_e want;
          cache_state_e seen;
          case (round.state)
            VICTIM_UC: want = CS_UC;
            VICTIM_UD: want = CS_UD;
            VICTIM_SC: want = CS_SC;
            default:   want = (h == 0) ? CS_SD : CS_SC;
          endcase
          seen = agent(misses[m].holders[h]).state_of(misses[m].ways[w]);
          if (seen != want)
            tb_error($sformatf("%h: RN-F %0d holds %s after the fill, expected %s",
                               misses[m].ways[w], misses[m].holders[h], state_name(seen),
                               state_name(want)));
        end
      end
    end
  endtask

  // A way whose holders are all gone is the victim, and exactly one per set
  function int early_victim(early_miss_t miss);
    int found;
    found = -1;
    foreach (miss.ways[w]) begin
      bit kept;
      kept = 0;
      foreach (miss.holders[h]) if (agent(miss.holders[h]).state_of(miss.ways[w]) != CS_I) kept = 1;
      if (kept) continue;
      if (found >= 0) begin
        tb_error($sformatf("set %0d: %h and %h both invalidated by one miss", miss.set,
                           miss.ways[found], miss.ways[w]));
        return -1;
      end
      found = w;
    end
    if (found < 0) tb_error($sformatf("set %0d: no way invalidated by the miss %h", miss.set,
                                      miss.line));
    return found;
  endfunction

  // ===========================================================================
  // One round: fill, misses, checks
  // ===========================================================================
  task automatic early_run_round(int count, int first_node, early_round_t round, int index,
                                 ref early_miss_t misses[$]);
    int              sets[$];
    longint unsigned start;
    longint unsigned release_at;
    int unsigned     bi_before;
    int              bi_expected;
    int              home_before;
    int              dmt_before;

    early_start();
    misses.delete();
    if (!early_sets(count, sets)) return;
    foreach (sets[k]) begin
      early_miss_t miss;
      miss.set    = sets[k];
      miss.node   = (first_node + k) % cfg.num_agents;
      miss.opcode = early_opcode(index + k);
      miss.line   = env.set_line(sets[k], EARLY_MISS_TAG);
      misses.push_back(miss);
    end
    early_fill(misses, round);

    // Held snoop answers and delayed write Comps for every way, since the
    // victim is not known in advance
    start      = cycle;
    release_at = start + longint'(round.snoop_hold);
    foreach (misses[m]) begin
      foreach (misses[m].ways[w]) begin
        if (round.snoop_hold > 0)
          foreach (misses[m].holders[h]) hold_snoop(misses[m].holders[h], misses[m].ways[w],
                                                    release_at, -1);
        if (round.comp_delay > 0) env.snf.force_comp_delay[misses[m].ways[w]] = round.comp_delay;
      end
      if (round.check_byte >= 0) env.snf.force_read_check[misses[m].line] = round.check_byte;
    end
    cfg.mem_derr_pct       = (round.mem_err == RESP_ERR_DERR) ? 100 : 0;
    cfg.mem_nderr_pct      = (round.mem_err == RESP_ERR_NDERR) ? 100 : 0;
    cfg.mem_derr_no_poison = !round.derr_poison;

    bi_before   = env.sb.bi_snoops;
    bi_expected = 0;
    foreach (misses[m]) begin
      agent(misses[m].node).request(misses[m].opcode, misses[m].line);
      bi_expected += misses[m].holders.size();
    end
    wait_quiet("misses into full sets", 100000);

    cfg.mem_derr_pct       = 0;
    cfg.mem_nderr_pct      = 0;
    cfg.mem_derr_no_poison = 0;
    foreach (misses[m]) begin
      foreach (misses[m].ways[w]) begin
        foreach (misses[m].holders[h]) free_snoop(misses[m].holders[h], misses[m].ways[w]);
        env.snf.force_comp_delay.delete(misses[m].ways[w]);
      end
      env.snf.force_read_check.delete(misses[m].line);
    end

    // Checks of each miss
    home_before = early_home;
    dmt_before  = early_dmt;
    foreach (misses[m]) early_check_miss(misses[m], round, start, release_at,
                                         count <= cfg.bi_entries);
    if (env.sb.bi_snoops - bi_before != bi_expected)
      tb_error($sformatf("%0d back-invalidation snoops for %0d misses, expected %0d",
                         env.sb.bi_snoops - bi_before, count, bi_expected));
    tb_info($sformatf("round %0d: %0d %s victims, %0d read through the home, %0d by DMT", index,
                      count, victim_name(round.state), early_home - home_before,
                      early_dmt - dmt_before));
  endtask

  // With more misses than back-invalidation entries, some wait for an entry
  // and start only after the held answers, so `prompt` is clear
  task automatic early_check_miss(early_miss_t miss, early_round_t round, longint unsigned start,
                                  longint unsigned release_at, bit prompt);
    bh_tb_txn txn;
    bit       home;
    int       victim;
    line_t    line;

    line = miss.line;
    if (!agent(miss.node).last_done.exists(line) ||
        agent(miss.node).last_done[line].done_at < start) begin
      tb_error($sformatf("miss %h of RN-F %0d did not complete", line, miss.node));
      return;
    end
    txn  = agent(miss.node).last_done[line];
    home = txn.data_src == cfg.home_id;
    if (home) early_home++;
    else early_dmt++;

    if (txn.resp != RESP_UC)
      tb_error($sformatf("%s: Resp %0d, expected UC", txn.describe(), txn.resp));
    if (!(txn.data_src inside {cfg.home_id, cfg.snf_id}))
      tb_error($sformatf("%s: data from node %0d", txn.describe(), txn.data_src));
    if (!home && !cfg.dmt_on)
      tb_error($sformatf("%s: DMT read while DMT is disabled", txn.describe()));
    if (!home && round.must_be_early)
      tb_error($sformatf("%s: DMT read with every data line free", txn.describe()));

    // The memory read of an early read leaves before the victim's holders
    // answer, and a DMT read only after them
    if (!early_read_at.exists(line) || early_read_at[line] < start) begin
      tb_error($sformatf("%s: no memory read seen", txn.describe()));
    end else begin
      if (early_read_home[line] != home)
        tb_error($sformatf("%s: memory read %s, data from node %0d", txn.describe(),
                           early_read_home[line] ? "home-bound" : "DMT", txn.data_src));
      if (round.snoop_hold > 0 && prompt && home && early_read_at[line] >= release_at)
        tb_error($sformatf("%s: home-bound read at %0d, not before the snoop answers at %0d",
                           txn.describe(), early_read_at[line], release_at));
      if (round.snoop_hold > 0 && !home && early_read_at[line] <= release_at)
        tb_error($sformatf("%s: DMT read at %0d, before the snoop answers at %0d",
                           txn.describe(), early_read_at[line], release_at));
    end
    if (round.snoop_hold > 0 && txn.done_at <= release_at)
      tb_error($sformatf("%s: data at %0d, before the victim's holders answered at %0d",
                         txn.describe(), txn.done_at, release_at));

    // Memory errors reach the requester, which keeps no line after NDERR
    if (txn.resp_err != round.mem_err)
      tb_error($sformatf("%s: RespErr %0d, expected %0d", txn.describe(), txn.resp_err,
                         round.mem_err));
    if (round.mem_err == RESP_ERR_DERR && txn.poison == '0)
      tb_error($sformatf("%s: DERR data without Poison", txn.describe()));
    if (round.mem_err == RESP_ERR_NDERR && agent(miss.node).state_of(line) != CS_I)
      tb_error($sformatf("%s: RN-F %0d installed the line after NDERR", txn.describe(),
                         miss.node));
    if (round.check_byte >= 0 && home && txn.poison != line_poison_t'(1 << (round.check_byte / 8)))
      tb_error($sformatf("%s: Poison %b after a DataCheck error in byte %0d", txn.describe(),
                         txn.poison, round.check_byte));

    // Victim gone from every holder, its dirty data in memory, and the data
    // of the miss sent only after the Comp of that write
    victim = early_victim(miss);
    if (victim < 0) return;
    if (env.snf.read_mem(miss.ways[victim]) != env.sb.value(miss.ways[victim]))
      tb_error($sformatf("victim %h: memory %h\n  expected %h", miss.ways[victim],
                         env.snf.read_mem(miss.ways[victim]), env.sb.value(miss.ways[victim])));
    if (round.comp_delay > 0 && round.state inside {VICTIM_UD, VICTIM_SD}) begin
      if (!env.snf.comp_due.exists(miss.ways[victim]) ||
          env.snf.comp_due[miss.ways[victim]] < start)
        tb_error($sformatf("victim %h: no memory write", miss.ways[victim]));
      else if (txn.done_at <= env.snf.comp_due[miss.ways[victim]])
        tb_error($sformatf("%s: data at %0d, not after the Comp of the victim write due at %0d",
                           txn.describe(), txn.done_at, env.snf.comp_due[miss.ways[victim]]));
    end
  endtask

  task automatic early_report();
    $display("EARLY_READS home-bound %0d DMT %0d (misses that took a valid victim)", early_home,
             early_dmt);
    if (!cfg.dmt_on && early_dmt != 0)
      tb_error($sformatf("%0d DMT reads while DMT is disabled", early_dmt));
  endtask

  // ===========================================================================
  // Victims in every state, misses of every read kind
  // ===========================================================================
  task automatic run_early_victims();
    int          rounds;
    early_miss_t misses[$];
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      early_round_t round;
      round               = early_round(victim_e'(r % 4));
      round.sharers       = 2 + (r / 4) % 3;
      round.must_be_early = 1;
      early_run_round(EARLY_IDLE_MISSES, r, round, r, misses);
    end
    early_report();
  endtask

  // ===========================================================================
  // Slow snoop answers and late write Comps with fast memory, so the read data
  // waits in the home for the way
  // ===========================================================================
  task automatic run_early_slow_snoop();
    int          rounds;
    early_miss_t misses[$];
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 8;
    for (int r = 0; r < rounds; r++) begin
      early_round_t round;
      round               = early_round(victim_e'(r % 4));
      round.sharers       = 2 + r % 3;
      round.snoop_hold    = 60 + 20 * (r % 5);
      round.must_be_early = 1;

      // Dirty victims of every other group of rounds answer at once, and
      // memory holds the Comp of their write instead
      if (r / 4 % 2 == 1 && round.state inside {VICTIM_UD, VICTIM_SD}) begin
        round.snoop_hold = 0;
        round.comp_delay = 90;
      end
      early_run_round(EARLY_IDLE_MISSES, r, round, r, misses);
    end
    early_report();
  endtask

  // ===========================================================================
  // DERR with and without Poison, NDERR and a DataCheck error on the reads
  // ===========================================================================
  task automatic run_early_mem_err();
    early_miss_t misses[$];
    cfg.poison_expected = 1;
    for (int r = 0; r < 8; r++) begin
      early_round_t round;
      bh_tb_txn     txn;
      round               = early_round(victim_e'(r % 4));
      round.snoop_hold    = (r % 2 == 1) ? 80 : 0;
      round.must_be_early = 1;
      case (r / 2)
        0: round.mem_err = RESP_ERR_DERR;
        1: begin
          round.mem_err     = RESP_ERR_DERR;
          round.derr_poison = 0;
        end
        2: round.mem_err = RESP_ERR_NDERR;
        default: round.check_byte = (r % 2 == 0) ? 13 : 60;
      endcase
      if (round.check_byte < 0) begin
        early_run_round(EARLY_IDLE_MISSES, r, round, r, misses);
        continue;
      end

      // One miss, so the error log holds one event
      early_run_round(1, r, round, r, misses);
      if (misses.size() == 1 && agent(misses[0].node).last_done.exists(misses[0].line)) begin
        txn = agent(misses[0].node).last_done[misses[0].line];
        if (txn.data_src == cfg.home_id)
          expect_logged(ERR_MEM_DATA_CHECK, cfg.snf_id, {misses[0].line, 6'b0},
                        "early read with a DataCheck error");
      end
      cfg.forget_injected();
    end
    early_report();
  endtask

  // ===========================================================================
  // Many misses into full sets at once, with the victims' answers held, so the
  // early reads keep their data lines and later misses find fewer than half
  // of them free
  // ===========================================================================
  task automatic run_early_line_short();
    int          rounds;
    int          count;
    early_miss_t misses[$];
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
    count = (cfg.trackers * 2) / 5;
    for (int r = 0; r < rounds; r++) begin
      early_round_t round;
      round            = early_round((r % 2 == 0) ? VICTIM_UC : VICTIM_SC);
      round.snoop_hold = 150 + 50 * (r % 3);
      early_run_round(count, r, round, r, misses);
    end
    early_report();
    if (cfg.dmt_on && (early_home == 0 || early_dmt == 0))
      tb_error($sformatf("with DMT on, %0d early and %0d DMT reads: the data lines never ran short",
                         early_home, early_dmt));
  endtask
