// =============================================================================
// tb_trk_tests.svh : directed tracker tests
// =============================================================================

  localparam line_t LINE_A = 46'h0000_0012_3400;
  localparam line_t LINE_B = 46'h0000_0056_7800;
  localparam line_t LINE_C = 46'h0000_009a_bc00;

  // ---------------------------------------------------------------------------
  // ReadShared miss: DMT read in stage 4, CompAck, release
  // ---------------------------------------------------------------------------
  task automatic test_rs_miss();
    int k;
    int n_before;
    reset_dut();
    n_before = mem_reqs.size();
    send(1, REQ_READ_SHARED, LINE_A, k);
    wait_quiet();
    if (mem_reqs.size() != n_before + 1) begin
      fail("expected exactly one memory request");
    end else begin
      mem_req_t r;
      r = mem_reqs[n_before];
      if ((r.kind != MEM_READ_DMT) || (r.return_nid != 1) || (r.return_txn != txns[k].txn)
            || (r.resp != RESP_UC) || (r.resp_err != RESP_ERR_OK) || r.receipt
            || (r.idx != txns[k].idx)) begin
        fail("ReadShared miss memory request fields");
      end
      // Allocation is cycle 1 and the decision is held a cycle, so cycle 5
      if (r.cycle - txns[k].alloc_cycle != 4) begin
        fail($sformatf(
             "memory request %0d cycles after allocation, expected 4", r.cycle - txns[k].alloc_cycle
             ));
      end
    end
    expect_data(k, RESP_UC);
    expect_state(1, LINE_A, CS_UC);
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 1, 1, 1, 0);
    if (snp_jobs.size() != 0) begin
      fail("snoop sent for a miss");
    end
    if (released != 1) begin
      fail("entry not released");
    end
  endtask

  // ---------------------------------------------------------------------------
  // ReadUnique with two sharers: SnpUnique, DMT read only after the summary
  // ---------------------------------------------------------------------------
  task automatic test_ru_sharers();
    int k;
    reset_dut();
    cache[2][LINE_A] = CS_SC;
    cache[3][LINE_A] = CS_SC;
    sf_preload(LINE_A, (NUM_RNF'(1) << 2) | (NUM_RNF'(1) << 3), 0, 0, 0);
    send(1, REQ_READ_UNIQUE, LINE_A, k);
    wait_quiet();
    if (count_snp(LINE_A, SNP_UNIQUE) != 1) begin
      fail("expected one SnpUnique");
    end else if (snp_jobs[0].targets != ((NUM_RNF'(1) << 2) | (NUM_RNF'(1) << 3))) begin
      fail($sformatf("SnpUnique targets %h", snp_jobs[0].targets));
    end
    if (count_mem(LINE_A, MEM_READ_DMT) != 1) begin
      fail("expected one DMT read");
    end else if (mem_reqs[0].cycle <= done_cycle[txns[k].idx]) begin
      fail("Unique DMT read issued before the snoop summary");
    end
    expect_data(k, RESP_UC);
    expect_state(1, LINE_A, CS_UC);
    expect_state(2, LINE_A, CS_I);
    expect_state(3, LINE_A, CS_I);
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 1, 1, 1, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Same-line requests run in accept order
  // ---------------------------------------------------------------------------
  task automatic test_chain();
    int k1;
    int k2;
    int k3;
    int k4;
    reset_dut();
    send(1, REQ_READ_SHARED, LINE_A, k1);
    send(2, REQ_READ_UNIQUE, LINE_A, k2);
    send(3, REQ_READ_SHARED, LINE_A, k3);
    send(4, REQ_READ_SHARED, LINE_B, k4);
    wait_quiet();
    expect_data(k1, RESP_UC);
    expect_data(k2, RESP_UC);
    expect_data(k3, RESP_SC);
    expect_data(k4, RESP_UC);
    expect_state(1, LINE_A, CS_I);
    expect_state(2, LINE_A, CS_SC);
    expect_state(3, LINE_A, CS_SC);
    expect_filter(LINE_A, 1, (NUM_RNF'(1) << 2) | (NUM_RNF'(1) << 3), 0, 0, 0);
    if (!(txns[k1].data_cycle < txns[k2].data_cycle && txns[k2].data_cycle < txns[k3].data_cycle))
      begin
      fail("same-line requests not served in accept order");
    end
    // The unrelated line must not wait behind the chain
    if (txns[k4].data_cycle > txns[k2].data_cycle) begin
      fail("other line waited behind the chain");
    end
    if ((count_snp(LINE_A, SNP_UNIQUE) != 1) || (count_snp(LINE_A, SNP_SHARED) != 1)) begin
      fail("chain snoops");
    end
  endtask

  // ---------------------------------------------------------------------------
  // CopyBacks: dirty data written, unlisted requester dropped, WriteClean
  // ---------------------------------------------------------------------------
  task automatic test_copy_back();
    int k1;
    int k2;
    int k3;
    reset_dut();
    cache[1][LINE_A] = CS_UD;
    sf_preload(LINE_A, NUM_RNF'(1) << 1, 1, 1, 1);
    send(1, REQ_WRITE_BACK_FULL, LINE_A, k1);
    wait_quiet();
    if (!txns[k1].got_dbid) begin
      fail("no CompDBIDResp");
    end
    if (count_mem(LINE_A, MEM_WRITE_FULL) != 1) begin
      fail("dirty CopyBack not written to memory");
    end
    expect_filter(LINE_A, 0);
    expect_state(1, LINE_A, CS_I);

    // Requester not listed: data dropped, filter untouched
    cache[2][LINE_B] = CS_UD;
    sf_preload(LINE_B, NUM_RNF'(1) << 3, 1, 3, 0);
    send(2, REQ_WRITE_BACK_FULL, LINE_B, k2);
    wait_quiet();
    if (!txns[k2].got_dbid) begin
      fail("no CompDBIDResp for the unlisted CopyBack");
    end
    if (count_mem(LINE_B, MEM_WRITE_FULL) != 0) begin
      fail("unlisted CopyBack written to memory");
    end
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 3, 1, 3, 0);

    // WriteCleanFull from UD leaves UC, owner kept and clean
    cache[3][LINE_B] = CS_UD;
    sf_preload(LINE_B, NUM_RNF'(1) << 3, 1, 3, 1);
    send(3, REQ_WRITE_CLEAN_FULL, LINE_B, k3);
    wait_quiet();
    if (count_mem(LINE_B, MEM_WRITE_FULL) != 1) begin
      fail("WriteCleanFull data not written");
    end
    expect_state(3, LINE_B, CS_UC);
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 3, 1, 3, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Evict: listed requester removed, unlisted one gets Comp only
  // ---------------------------------------------------------------------------
  task automatic test_evict();
    int k1;
    int k2;
    int k3;
    reset_dut();
    cache[2][LINE_A] = CS_SC;
    cache[3][LINE_A] = CS_SC;
    sf_preload(LINE_A, (NUM_RNF'(1) << 2) | (NUM_RNF'(1) << 3), 0, 0, 0);
    cache[2][LINE_A] = CS_I;
    send(2, REQ_EVICT, LINE_A, k1);
    send(4, REQ_EVICT, LINE_A, k2);
    wait_quiet();
    expect_comp(k1, RESP_I);
    expect_comp(k2, RESP_I);
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 3, 0, 0, 0);
    cache[3][LINE_A] = CS_I;
    send(3, REQ_EVICT, LINE_A, k3);
    wait_quiet();
    expect_comp(k3, RESP_I);
    expect_filter(LINE_A, 0);
    if (snp_jobs.size() != 0) begin
      fail("Evict sent a snoop");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Back-invalidation of a dirty victim, with a lookup that hits the pinned way
  // ---------------------------------------------------------------------------
  task automatic test_back_inv();
    int    set;
    line_t victim;
    line_t fresh;
    int    k1;
    int    k2;
    set = 5;
    reset_dut();
    for (int w = 0; w < SF_WAYS; w++) begin
      line_t l;
      l = line_in_set(set, w);
      cache[8%NUM_RNF+w%4][l] = (w == 0) ? CS_UD : CS_SC;
      sf_preload(l, NUM_RNF'(1) << (8 % NUM_RNF + w % 4), (w == 0), 8 % NUM_RNF + w % 4, (w == 0));
    end
    victim = line_in_set(set, 0);
    fresh  = line_in_set(set, 40);
    if (set_of(victim) != set || set_of(fresh) != set) begin
      fail("line_in_set is broken");
    end
    // The victim pointer starts at way 0, which holds the dirty line
    send(1, REQ_READ_SHARED, fresh, k1);
    send(2, REQ_READ_SHARED, victim, k2);
    wait_quiet();
    if (count_snp(victim, SNP_CLEAN_INVALID) < 1) begin
      fail("victim not snooped with SnpCleanInvalid");
    end
    if (!mem_writes.exists(victim)) begin
      fail("dirty victim data not written to memory");
    end
    if (lookups[txns[k2].idx] < 2) begin
      fail("lookup on the pinned victim way did not wait and replay");
    end
    // The request that caused the back-invalidation resumes without a second lookup
    if (lookups[txns[k1].idx] != 1) begin
      fail("request replayed after its back-invalidation");
    end
    expect_data(k1, RESP_UC);
    expect_state(1, fresh, CS_UC);
    expect_filter(fresh, 1, NUM_RNF'(1) << 1, 1, 1, 0);
    expect_data(k2, RESP_UC);
    expect_state(2, victim, CS_UC);
    expect_state(8 % NUM_RNF, victim, CS_I);
    expect_filter(victim, 1, NUM_RNF'(1) << 2, 1, 2, 0);
    if (errs_logged != 0) begin
      fail("error logged");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Every way of a set pinned: the waiter takes the first way released
  // ---------------------------------------------------------------------------
  task automatic test_full_set();
    int set;
    int keys  [SF_WAYS];
    int kw;
    int k_hot;
    set = 9;
    reset_dut();
    for (int w = 0; w < SF_WAYS; w++) begin
      send(w % NUM_RNF, REQ_READ_SHARED, line_in_set(set, w), keys[w], 0, 1);
    end
    repeat (60) @(posedge clk);
    send(NUM_RNF - 1, REQ_READ_SHARED, line_in_set(set, 100), kw);
    repeat (60) @(posedge clk);
    if (dut.u_table.phase[txns[kw].idx] != bh_trk_pkg::PH_WAIT_SET) begin
      fail("request on a fully pinned set is not waiting on the set");
    end
    // A same-line request that would take the way back must not overtake
    send(NUM_RNF - 2, REQ_READ_SHARED, line_in_set(set, 3), k_hot, 0, 1);
    txns[keys[3]].hold_ack = 0;
    repeat (200) @(posedge clk);
    if (!txns[kw].got_data) begin
      fail("waiter did not get the released way");
    end
    for (int w = 0; w < SF_WAYS; w++) begin
      txns[keys[w]].hold_ack = 0;
    end
    txns[k_hot].hold_ack = 0;
    wait_quiet();
    expect_data(kw, RESP_UC);
    expect_data(k_hot, RESP_UC);
    if (txns[k_hot].data_cycle < txns[kw].data_cycle) begin
      fail("same-line request overtook the set waiter");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ways held by the filter itself: replay until they free up
  // ---------------------------------------------------------------------------
  task automatic test_sf_busy();
    int k;
    reset_dut();
    sf_hold_busy[set_of(LINE_A)] = '1;
    send(1, REQ_READ_SHARED, LINE_A, k);
    repeat (40) @(posedge clk);
    if (txns[k].got_data) begin
      fail("read completed while every way was busy");
    end
    sf_hold_busy.delete();
    wait_quiet();
    expect_data(k, RESP_UC);
    if (lookups[txns[k].idx] < 2) begin
      fail("no replay");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Misses waiting on a fully pinned set: one per unpinned way, in wait order
  // ---------------------------------------------------------------------------
  localparam int SET_ORDER_WAITERS = 4;

  typedef struct {
    int waiters;
    int spacing;
    int gap;
    bit hold;
    bit short_read;
  } set_round_t;

  // Anything the tracker has done for a line at its interfaces
  function automatic bit line_touched(input line_t line, input int key);
    foreach (mem_reqs[i]) begin
      if (mem_reqs[i].line == line) begin
        return 1;
      end
    end
    foreach (snp_jobs[i]) begin
      if (snp_jobs[i].line == line) begin
        return 1;
      end
    end
    return txns[key].got_data || txns[key].got_comp || (find_way(line) >= 0);
  endfunction

  function automatic int read_cycle(input line_t line);
    foreach (mem_reqs[i]) begin
      if ((mem_reqs[i].line == line)
          && ((mem_reqs[i].kind == MEM_READ_DMT) || (mem_reqs[i].kind == MEM_READ_HOME))) begin
        return mem_reqs[i].cycle;
      end
    end
    return -1;
  endfunction

  task automatic expect_served(input int round, input int waiter, input int key, input line_t line,
                               input int way);
    // A waiter that takes a valid victim may read through the home
    if (!txns[key].got_data
        || ((count_mem(line, MEM_READ_DMT) + count_mem(line, MEM_READ_HOME)) != 1)) begin
      fail($sformatf("round %0d: waiter %0d not served after way %0d was unpinned", round, waiter,
                     way));
    end
  endtask

  // With hold set, waiters keep their CompAck, so only the holders unpin
  // ways. Otherwise each served waiter unpins its way for the next one.
  task automatic set_order_round(input int round, input int set, input set_round_t cfg_round,
                                 output bit inverted);
    int    holders     [SF_WAYS];
    line_t held_lines  [SF_WAYS];
    int    held_ways   [SF_WAYS];
    int    order       [SF_WAYS];
    int    waiter_keys [$];
    line_t waiter_lines[$];
    int    parked      [$];
    int    releases;
    int    last;
    int    errors_before;
    int    short_key;
    string entries;

    reset_dut();
    errors_before = errors;
    last          = cfg_round.waiters - 1;

    // Pin every way of the set
    for (int h = 0; h < SF_WAYS; h++) begin
      held_lines[h] = line_in_set(set, h);
      send(h % NUM_RNF, REQ_READ_SHARED, held_lines[h], holders[h], 0, 1);
    end
    repeat (60) @(posedge clk);
    for (int h = 0; h < SF_WAYS; h++) begin
      held_ways[h] = find_way(held_lines[h]);
      if ((held_ways[h] < 0) || !txns[holders[h]].got_data) begin
        fail($sformatf("round %0d: holder %0d did not take a way of set %0d", round, h, set));
      end
    end

    // Waiters join one after another
    for (int i = 0; i < cfg_round.waiters; i++) begin
      int    k;
      line_t l;
      l = line_in_set(set, 100 + i);
      if (cfg_round.short_read && (i == 0)) begin
        send(0, REQ_READ_SHARED, line_in_set(set + 1, 0), short_key);
      end
      send((SF_WAYS + i) % NUM_RNF, REQ_READ_SHARED, l, k, 0, cfg_round.hold);
      waiter_keys.push_back(k);
      waiter_lines.push_back(l);
      repeat (cfg_round.spacing) @(posedge clk);

      // Waiter 1 reuses the entry of the short read, below that of waiter 0.
      // Free entries are offered in turn, so wait for that one to come round.
      if (cfg_round.short_read && (i == 0)) begin
        wait_key_done(short_key);
        @(negedge clk);
        for (int c = 0; (c < 4) && (int'(admit.alloc_idx) >= txns[k].idx); c++) begin
          @(negedge clk);
        end
      end
    end

    // Entry order against wait order
    inverted = 0;
    entries  = "";
    foreach (waiter_keys[i]) begin
      entries = {entries, $sformatf(" %0d", txns[waiter_keys[i]].idx)};
      for (int j = i + 1; j < cfg_round.waiters; j++) begin
        if (txns[waiter_keys[j]].idx < txns[waiter_keys[i]].idx) begin
          inverted = 1;
        end
      end
    end

    // Each waiter looked up and then stays parked without replays
    repeat (30) @(posedge clk);
    foreach (waiter_keys[i]) begin
      int idx;
      idx = txns[waiter_keys[i]].idx;
      parked.push_back(lookups.exists(idx) ? lookups[idx] : 0);
    end
    repeat (60) @(posedge clk);
    foreach (waiter_keys[i]) begin
      int idx;
      idx = txns[waiter_keys[i]].idx;
      if ((parked[i] == 0) || (lookups[idx] != parked[i])
          || line_touched(waiter_lines[i], waiter_keys[i])) begin
        fail($sformatf("round %0d: waiter %0d is not parked on the full set", round, i));
      end
    end

    // Release one holder at a time, in an order unrelated to the way numbers,
    // and one more than the waiters need
    for (int j = 0; j < SF_WAYS; j++) begin
      order[j] = (7 * j + round) % SF_WAYS;
    end
    releases = cfg_round.hold ? cfg_round.waiters + 1 : 2;
    for (int j = 0; j < releases; j++) begin
      int h;
      h = order[j];
      txns[holders[h]].hold_ack = 0;
      repeat (cfg_round.gap) @(posedge clk);

      if (j == releases - 1) begin
        if ((count_snp(held_lines[h], SNP_CLEAN_INVALID) != 0)
            || (find_way(held_lines[h]) != held_ways[h])) begin
          fail($sformatf("round %0d: way %0d taken after the last waiter was served", round,
                         held_ways[h]));
        end
      end else if (cfg_round.hold) begin
        expect_served(round, j, waiter_keys[j], waiter_lines[j], held_ways[h]);
        if (find_way(waiter_lines[j]) != held_ways[h]) begin
          fail($sformatf("round %0d: waiter %0d took way %0d, the unpinned way was %0d", round, j,
                         find_way(waiter_lines[j]), held_ways[h]));
        end
        if (count_snp(held_lines[h], SNP_CLEAN_INVALID) != 1) begin
          fail($sformatf("round %0d: line of unpinned way %0d not back-invalidated once", round,
                         held_ways[h]));
        end
        for (int i = j + 1; i < cfg_round.waiters; i++) begin
          if (line_touched(waiter_lines[i], waiter_keys[i])) begin
            fail($sformatf("round %0d: waiter %0d served on release %0d, ahead of waiter %0d",
                           round, i, j, j));
          end
        end
      end else begin
        // Every waiter in turn on the one way, each evicting the line of the one before
        foreach (waiter_keys[i]) begin
          expect_served(round, i, waiter_keys[i], waiter_lines[i], held_ways[h]);
          if ((i > 0) && (read_cycle(waiter_lines[i]) <= read_cycle(waiter_lines[i-1]))) begin
            fail($sformatf("round %0d: waiter %0d served before waiter %0d", round, i, i - 1));
          end
          if ((i < last) && (count_snp(waiter_lines[i], SNP_CLEAN_INVALID) != 1)) begin
            fail($sformatf("round %0d: line of waiter %0d not passed on to waiter %0d", round, i,
                           i + 1));
          end
        end
        if (find_way(waiter_lines[last]) != held_ways[h]) begin
          fail($sformatf("round %0d: last waiter took way %0d, the unpinned way was %0d", round,
                         find_way(waiter_lines[last]), held_ways[h]));
        end
      end
    end

    // Remaining pins, then the end state
    for (int h = 0; h < SF_WAYS; h++) begin
      txns[holders[h]].hold_ack = 0;
    end
    foreach (waiter_keys[i]) begin
      txns[waiter_keys[i]].hold_ack = 0;
    end
    wait_quiet();
    foreach (waiter_keys[i]) begin
      int src;
      src = (SF_WAYS + i) % NUM_RNF;
      expect_data(waiter_keys[i], RESP_UC);
      if (cfg_round.hold || (i == last)) begin
        expect_state(src, waiter_lines[i], CS_UC);
        expect_filter(waiter_lines[i], 1, NUM_RNF'(1) << src, 1, src, 0);
      end else begin
        expect_state(src, waiter_lines[i], CS_I);
        expect_filter(waiter_lines[i], 0);
      end
    end
    if (errs_logged != 0) begin
      fail($sformatf("round %0d: error logged", round));
    end
    $display("set_order: round %0d, %0d waiters %0d idle cycles apart%s, unpins %0d apart, %s",
             round, cfg_round.waiters, cfg_round.spacing, cfg_round.hold ? " holding CompAck" : "",
             cfg_round.gap, $sformatf("entries%s, %s", entries,
                                      (errors == errors_before) ? "served in order" : "failed"));
  endtask

  task automatic test_set_order();
    set_round_t rounds[5];
    bit         inverted;
    bit         any_inverted;
    rounds[0] = '{waiters: 2, spacing: 16, gap: 150, hold: 1, short_read: 1};
    rounds[1] = '{waiters: 4, spacing: 0, gap: 300, hold: 1, short_read: 0};
    rounds[2] = '{waiters: 3, spacing: 5, gap: 100, hold: 1, short_read: 0};
    rounds[3] = '{waiters: 4, spacing: 24, gap: 300, hold: 0, short_read: 1};
    rounds[4] = '{waiters: 3, spacing: 2, gap: 250, hold: 0, short_read: 0};

    // Pinning a whole set and keeping misses waiting on it takes more request
    // entries than ways, so the reduced size cannot run this test.
    if (TRACKERS < SF_WAYS + SET_ORDER_WAITERS) begin
      fail($sformatf("set_order needs %0d request entries, this size has %0d",
                     SF_WAYS + SET_ORDER_WAITERS, TRACKERS));
      return;
    end

    any_inverted = 0;
    foreach (rounds[r]) begin
      set_order_round(r, 30 + 7 * r, rounds[r], inverted);
      any_inverted |= inverted;
    end

    // A tracker that wakes the lowest entry instead of the oldest waiter
    // passes every round in which entries rise with the wait order.
    if (!any_inverted) begin
      fail("set_order: no round had a later waiter on a lower entry than an earlier one");
    end
  endtask

  // ---------------------------------------------------------------------------
  // DMT disabled: home-bound read and CompData from the buffer
  // ---------------------------------------------------------------------------
  task automatic test_home_read();
    int k;
    int k2;
    reset_dut(0, 0);
    send(1, REQ_READ_SHARED, LINE_A, k);
    send(6, REQ_READ_NO_SNP, LINE_B, k2, 0, 0, 0);
    wait_quiet();
    if (count_mem(LINE_A, MEM_READ_HOME) != 1 || count_mem(LINE_A, MEM_READ_DMT) != 0) begin
      fail("DMT disabled but the read is not home-bound");
    end
    expect_data(k, RESP_UC);
    expect_data(k2, RESP_I);
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 1, 1, 1, 0);
    if (la_count != 2) begin
      fail("home-bound reads need one data line each");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dataless and one-shot requests
  // ---------------------------------------------------------------------------
  task automatic test_dataless();
    int k;
    int ko;
    int kn;
    reset_dut();

    // CleanUnique from SC with a dirty SD peer: data to memory, then Comp_UC
    cache[1][LINE_A] = CS_SC;
    cache[2][LINE_A] = CS_SD;
    sf_preload(LINE_A, (NUM_RNF'(1) << 1) | (NUM_RNF'(1) << 2), 1, 2, 1);
    send(1, REQ_CLEAN_UNIQUE, LINE_A, k);
    wait_quiet();
    expect_comp(k, RESP_UC);
    expect_state(1, LINE_A, CS_UC);
    expect_state(2, LINE_A, CS_I);
    if (count_mem(LINE_A, MEM_WRITE_FULL) != 1) begin
      fail("CleanUnique did not write the dirty data");
    end
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 1, 1, 1, 0);

    // MakeUnique while a peer holds UD: the peer drops its data
    cache[3][LINE_B] = CS_UD;
    sf_preload(LINE_B, NUM_RNF'(1) << 3, 1, 3, 1);
    send(4, REQ_MAKE_UNIQUE, LINE_B, k);
    wait_quiet();
    expect_comp(k, RESP_UC);
    expect_state(3, LINE_B, CS_I);
    expect_state(4, LINE_B, CS_UD);
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 4, 1, 4, 1);
    if (count_mem(LINE_B, MEM_WRITE_FULL) != 0) begin
      fail("MakeUnique wrote memory");
    end

    // ReadOnce of a UD line: data through the home, owner keeps it
    send(5, REQ_READ_ONCE, LINE_B, ko, 0, 0, 0);
    wait_quiet();
    expect_data(ko, RESP_I);
    expect_state(4, LINE_B, CS_UD);
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 4, 1, 4, 1);

    // ReadNoSnp without CompAck asks for a ReadReceipt
    send(6, REQ_READ_NO_SNP, 46'h1234, kn, 0, 0, 0);
    wait_quiet();
    expect_data(kn, RESP_I);
    if (!mem_reqs[mem_reqs.size()-1].receipt) begin
      fail("ReadNoSnp without CompAck did not ask for a ReadReceipt");
    end
  endtask

  // ---------------------------------------------------------------------------
  // DCT: SnpSharedFwd to the owner, fallback when it no longer has the line
  // ---------------------------------------------------------------------------
  task automatic test_dct();
    int k1;
    int k2;
    int k3;
    reset_dut(1, 1);
    cache[2][LINE_A] = CS_UD;
    sf_preload(LINE_A, NUM_RNF'(1) << 2, 1, 2, 1);
    send(1, REQ_READ_SHARED, LINE_A, k1);
    wait_quiet();
    if (count_snp(LINE_A, SNP_SHARED_FWD) != 1) begin
      fail("no SnpSharedFwd");
    end else if (snp_jobs[0].cycle - txns[k1].alloc_cycle != 4) begin
      fail($sformatf(
           "forwarded snoop %0d cycles after allocation, expected 4",
           snp_jobs[0].cycle - txns[k1].alloc_cycle
           ));
    end
    expect_data(k1, RESP_SC);
    expect_state(2, LINE_A, CS_SD);
    expect_filter(LINE_A, 1, (NUM_RNF'(1) << 1) | (NUM_RNF'(1) << 2), 1, 2, 1);

    // Stale owner: fallback DMT read
    cache[3][LINE_B] = CS_I;
    sf_preload(LINE_B, NUM_RNF'(1) << 3, 1, 3, 0);
    send(4, REQ_READ_SHARED, LINE_B, k2);
    wait_quiet();
    expect_data(k2, RESP_UC);
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 4, 1, 4, 0);

    // SnpUniqueFwd when the owner is the only other holder
    send(5, REQ_READ_UNIQUE, LINE_B, k3);
    wait_quiet();
    if (count_snp(LINE_B, SNP_UNIQUE_FWD) != 1) begin
      fail("no SnpUniqueFwd");
    end
    expect_data(k3, RESP_UC);
    expect_state(4, LINE_B, CS_I);
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 5, 1, 5, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Exclusives: EXOK load, passing and failing exclusive CleanUnique
  // ---------------------------------------------------------------------------
  task automatic test_excl();
    int k1;
    int k2;
    int k3;
    int k4;
    int k5;
    reset_dut();
    cache[2][LINE_A] = CS_SC;
    sf_preload(LINE_A, NUM_RNF'(1) << 2, 0, 0, 0);
    send(1, REQ_READ_SHARED, LINE_A, k1, 1);
    wait_quiet();
    expect_data(k1, RESP_SC, RESP_ERR_EXOK);

    // No monitor yet: fails, changes nothing, and sets the monitor
    send(2, REQ_CLEAN_UNIQUE, LINE_A, k2, 1);
    wait_quiet();
    expect_comp(k2, RESP_SC, RESP_ERR_OK);
    expect_state(1, LINE_A, CS_SC);
    expect_filter(LINE_A, 1, (NUM_RNF'(1) << 1) | (NUM_RNF'(1) << 2), 0, 0, 0);

    // Retry passes and clears the other monitor
    send(2, REQ_CLEAN_UNIQUE, LINE_A, k3, 1);
    wait_quiet();
    expect_comp(k3, RESP_UC, RESP_ERR_EXOK);
    expect_state(1, LINE_A, CS_I);
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 2, 1, 2, 0);

    // Exclusive load of an owned line: plain snoop, never DCT
    cfg.dct_en = 1'b1;
    send(1, REQ_READ_SHARED, LINE_A, k4, 1);
    wait_quiet();
    if (count_snp(LINE_A, SNP_SHARED_FWD) != 0) begin
      fail("exclusive load used DCT");
    end
    expect_data(k4, RESP_SC, RESP_ERR_EXOK);
    send(1, REQ_CLEAN_UNIQUE, LINE_A, k5, 1);
    wait_quiet();
    expect_comp(k5, RESP_UC, RESP_ERR_EXOK);
    expect_state(2, LINE_A, CS_I);
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 1, 1, 1, 0);
  endtask

  // ---------------------------------------------------------------------------
  // CMOs and WriteUnique
  // ---------------------------------------------------------------------------
  task automatic test_cmo_wu();
    int k;
    reset_dut();
    cache[2][LINE_A] = CS_UD;
    sf_preload(LINE_A, NUM_RNF'(1) << 2, 1, 2, 1);
    send(NUM_RNF + 2, REQ_CLEAN_SHARED, LINE_A, k);
    wait_quiet();
    expect_comp(k, RESP_I);
    expect_state(2, LINE_A, CS_UC);
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 2, 1, 2, 0);
    if (count_mem(LINE_A, MEM_WRITE_FULL) != 1) begin
      fail("CleanShared did not write the dirty data");
    end

    send(NUM_RNF + 2, REQ_CLEAN_INVALID, LINE_A, k);
    wait_quiet();
    expect_comp(k, RESP_I);
    expect_state(2, LINE_A, CS_I);
    expect_filter(LINE_A, 0);

    cache[3][LINE_B] = CS_SC;
    cache[4][LINE_B] = CS_SC;
    sf_preload(LINE_B, (NUM_RNF'(1) << 3) | (NUM_RNF'(1) << 4), 0, 0, 0);
    send(NUM_RNF + 1, REQ_WRITE_UNIQUE_PTL, LINE_B, k);
    wait_quiet();
    expect_comp(k, RESP_I);
    if (!txns[k].got_dbid) begin
      fail("WriteUnique got no DBIDResp");
    end
    if (count_mem(LINE_B, MEM_WRITE_PTL) != 1) begin
      fail("WriteUniquePtl not written as a partial write");
    end
    expect_state(3, LINE_B, CS_I);
    expect_filter(LINE_B, 0);

    send(NUM_RNF + 1, REQ_MAKE_INVALID, LINE_B, k);
    wait_quiet();
    expect_comp(k, RESP_I);
  endtask

  // ---------------------------------------------------------------------------
  // Sends back to back, from a falling edge, a rising edge and right behind
  // the previous send: every request is taken once and completes
  // ---------------------------------------------------------------------------
  task automatic test_send_b2b();
    int keys[12];
    reset_dut();
    for (int i = 0; i < 12; i++) begin
      send(i % NUM_RNF, REQ_READ_ONCE, line_t'(46'h500 + i), keys[i], 0, 0, 0);
      case (i % 3)
        1: @(posedge clk);
        2: @(negedge clk);
        default: ;
      endcase
    end
    wait_quiet();
    for (int i = 0; i < 12; i++) begin
      expect_data(keys[i], RESP_I);
    end
    if (lookups.size() == 0 || accepted != 12) begin
      fail($sformatf("%0d requests accepted, expected 12", accepted));
    end
  endtask

  // ---------------------------------------------------------------------------
  // CleanShared of an SD owner clears the owner, so later reads see none
  // ---------------------------------------------------------------------------
  task automatic test_clean_shared_sd();
    int k;
    reset_dut(1, 1);
    cache[2][LINE_A] = CS_SD;
    sf_preload(LINE_A, NUM_RNF'(1) << 2, 1, 2, 1);
    send(6, REQ_CLEAN_SHARED, LINE_A, k);
    wait_quiet();
    expect_comp(k, RESP_I);
    expect_state(2, LINE_A, CS_SC);
    expect_filter(LINE_A, 1, NUM_RNF'(1) << 2, 0);
    if (count_mem(LINE_A, MEM_WRITE_FULL) != 1) begin
      fail("CleanShared did not write the dirty data");
    end

    // ReadOnce with no owner reads memory without a snoop
    send(5, REQ_READ_ONCE, LINE_A, k, 0, 0, 0);
    wait_quiet();
    expect_data(k, RESP_I);
    if (count_snp(LINE_A, SNP_ONCE) != 0) begin
      fail("ReadOnce snooped the former SD owner");
    end

    // ReadUnique with one SC holder and no owner takes SnpUnique, not DCT
    cache[3][LINE_B] = CS_SD;
    sf_preload(LINE_B, NUM_RNF'(1) << 3, 1, 3, 1);
    send(6, REQ_CLEAN_SHARED, LINE_B, k);
    wait_quiet();
    send(4, REQ_READ_UNIQUE, LINE_B, k);
    wait_quiet();
    if (count_snp(LINE_B, SNP_UNIQUE_FWD) != 0) begin
      fail("ReadUnique forwarded from a holder that is no longer the owner");
    end
    if (count_snp(LINE_B, SNP_UNIQUE) != 1) begin
      fail("ReadUnique did not send SnpUnique to the SC holder");
    end
    expect_state(4, LINE_B, CS_UC);
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 4, 1, 4, 0);
  endtask

  // ---------------------------------------------------------------------------
  // WriteCleanFull: the data state decides the owner hint
  // ---------------------------------------------------------------------------
  task automatic test_write_clean();
    int k;
    reset_dut(1, 1);

    // SD_PD: written, owner cleared
    cache[2][LINE_A] = CS_SD;
    cache[3][LINE_A] = CS_SC;
    sf_preload(LINE_A, (NUM_RNF'(1) << 2) | (NUM_RNF'(1) << 3), 1, 2, 1);
    send(2, REQ_WRITE_CLEAN_FULL, LINE_A, k);
    wait_quiet();
    if (count_mem(LINE_A, MEM_WRITE_FULL) != 1) begin
      fail("WriteCleanFull SD_PD data not written");
    end
    expect_state(2, LINE_A, CS_SC);
    expect_filter(LINE_A, 1, (NUM_RNF'(1) << 2) | (NUM_RNF'(1) << 3), 0);

    // UC: not written, requester stays owner and clean
    cache[4][LINE_B] = CS_UC;
    sf_preload(LINE_B, NUM_RNF'(1) << 4, 1, 4, 1);
    send(4, REQ_WRITE_CLEAN_FULL, LINE_B, k);
    wait_quiet();
    if (count_mem(LINE_B, MEM_WRITE_FULL) != 0) begin
      fail("WriteCleanFull UC data written");
    end
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 4, 1, 4, 0);

    // SC from a requester still named owner: owner cleared
    cache[5][LINE_C] = CS_SC;
    sf_preload(LINE_C, NUM_RNF'(1) << 5, 1, 5, 0);
    send(5, REQ_WRITE_CLEAN_FULL, LINE_C, k);
    wait_quiet();
    if (count_mem(LINE_C, MEM_WRITE_FULL) != 0) begin
      fail("WriteCleanFull SC data written");
    end
    expect_filter(LINE_C, 1, NUM_RNF'(1) << 5, 0);

    // ReadUnique after it snoops with SnpUnique, not SnpUniqueFwd
    send(6, REQ_READ_UNIQUE, LINE_C, k);
    wait_quiet();
    if (count_snp(LINE_C, SNP_UNIQUE_FWD) != 0) begin
      fail("ReadUnique forwarded from a clean former owner");
    end
    if (count_snp(LINE_C, SNP_UNIQUE) != 1) begin
      fail("ReadUnique did not send SnpUnique to the SC holder");
    end
    expect_filter(LINE_C, 1, NUM_RNF'(1) << 6, 1, 6, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Comp held back on TXRSP keeps its entry
  // ---------------------------------------------------------------------------
  task automatic test_rsp_stall();
    int keys[3];
    reset_dut();
    cache[2][LINE_A] = CS_SC;
    sf_preload(LINE_A, NUM_RNF'(1) << 2, 0, 0, 0);
    cache[2][LINE_A] = CS_I;
    rsp_stall        = 1;
    send(2, REQ_EVICT, LINE_A, keys[0]);
    send(3, REQ_CLEAN_SHARED, LINE_B, keys[1]);
    send(4, REQ_WRITE_NO_SNP_FULL, LINE_C, keys[2]);
    repeat (30) @(posedge clk);
    foreach (keys[i]) begin
      if (txns[keys[i]].got_comp) begin
        fail("Comp sent while TXRSP was stalled");
      end
      if (!dut.live[txns[keys[i]].idx]) begin
        fail($sformatf("entry %0d retired before its Comp left", txns[keys[i]].idx));
      end
    end
    @(negedge clk);
    rsp_stall = 0;
    wait_quiet();
    expect_comp(keys[0], RESP_I);
    expect_comp(keys[1], RESP_I);
    expect_comp(keys[2], RESP_I, RESP_ERR_NDERR);
    expect_filter(LINE_A, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Atomics: snoops, line source, operation, answer and write-back
  // ---------------------------------------------------------------------------
  task automatic atomic_counts(input string what, input line_t line, input int reads,
                               input int writes, input int runs);
    if (count_mem(line, MEM_READ_HOME) != reads) begin
      fail($sformatf("%s: %0d home reads, expected %0d", what, count_mem(line, MEM_READ_HOME),
                     reads));
    end
    if (count_mem(line, MEM_READ_DMT) != 0) begin
      fail($sformatf("%s: DMT read", what));
    end
    if (count_mem(line, MEM_WRITE_FULL) != writes) begin
      fail($sformatf("%s: %0d full writes, expected %0d", what, count_mem(line, MEM_WRITE_FULL),
                     writes));
    end
    if (at_count != runs) begin
      fail($sformatf("%s: %0d operations run, expected %0d", what, at_count, runs));
    end
  endtask

  task automatic test_atomic();
    int k;

    // Miss, store: home read, Comp, one full write
    reset_dut();
    at_count = 0;
    send(1, REQ_ATOMIC_STORE, LINE_A, k);
    wait_quiet();
    expect_comp(k, RESP_I);
    if (!txns[k].got_dbid || txns[k].got_data) begin
      fail("AtomicStore answers");
    end
    atomic_counts("AtomicStore miss", LINE_A, 1, 1, 1);
    expect_filter(LINE_A, 0);

    // Dirty owner: SnpCleanInvalid, snoop data is the line
    cache[3][LINE_B] = CS_UD;
    sf_preload(LINE_B, NUM_RNF'(1) << 3, 1, 3, 1);
    send(2, REQ_ATOMIC_LOAD, LINE_B, k);
    wait_quiet();
    expect_data(k, RESP_I);
    if (count_snp(LINE_B, SNP_CLEAN_INVALID) != 1) begin
      fail("AtomicLoad over a dirty owner sent no SnpCleanInvalid");
    end
    atomic_counts("AtomicLoad dirty owner", LINE_B, 0, 1, 2);
    expect_state(3, LINE_B, CS_I);
    expect_filter(LINE_B, 0);

    // Sharers and an I/O requester: both snooped, then memory
    cache[1][LINE_C] = CS_SC;
    cache[2][LINE_C] = CS_SC;
    sf_preload(LINE_C, (NUM_RNF'(1) << 1) | (NUM_RNF'(1) << 2), 0, 0, 0);
    send(NUM_RNF + 1, REQ_ATOMIC_SWAP, LINE_C, k);
    wait_quiet();
    expect_data(k, RESP_I);
    if ((count_snp(LINE_C, SNP_CLEAN_INVALID) != 1)
        || (snp_jobs[snp_jobs.size()-1].targets != ((NUM_RNF'(1) << 1) | (NUM_RNF'(1) << 2)))) begin
      fail("AtomicSwap snoop targets");
    end
    atomic_counts("AtomicSwap sharers", LINE_C, 1, 1, 3);
    expect_state(1, LINE_C, CS_I);
    expect_state(2, LINE_C, CS_I);
    expect_filter(LINE_C, 0);

    // SnpMe: the requester's own dirty copy is snooped
    reset_dut();
    at_count = 0;
    cache[1][LINE_A] = CS_UD;
    sf_preload(LINE_A, NUM_RNF'(1) << 1, 1, 1, 1);
    send(1, REQ_ATOMIC_COMPARE, LINE_A, k, 0, 0, -1, 1);
    wait_quiet();
    expect_data(k, RESP_I);
    if ((count_snp(LINE_A, SNP_CLEAN_INVALID) != 1) || (snp_jobs[0].targets != NUM_RNF'(1) << 1))
    begin
      fail("AtomicCompare with SnpMe did not snoop the requester");
    end
    atomic_counts("AtomicCompare SnpMe", LINE_A, 0, 1, 1);
    expect_state(1, LINE_A, CS_I);

    // Without SnpMe the requester is not snooped
    cache[1][LINE_B] = CS_SC;
    sf_preload(LINE_B, NUM_RNF'(1) << 1, 0, 0, 0);
    send(1, REQ_ATOMIC_STORE + 7'(ATOMIC_SMAX), LINE_B, k);
    wait_quiet();
    expect_comp(k, RESP_I);
    if (count_snp(LINE_B, SNP_CLEAN_INVALID) != 0) begin
      fail("atomic without SnpMe snooped the requester");
    end
    atomic_counts("AtomicStore stale requester", LINE_B, 1, 1, 2);
    expect_filter(LINE_B, 0);

    // Line read with DERR: the operation runs and the answer carries DERR
    reset_dut();
    at_count    = 0;
    rd_done_err = RESP_ERR_DERR;
    send(1, REQ_ATOMIC_LOAD + 7'(ATOMIC_ADD), LINE_A, k);
    wait_quiet();
    expect_data(k, RESP_I, RESP_ERR_DERR);
    atomic_counts("AtomicLoad DERR", LINE_A, 1, 1, 1);
    send(1, REQ_ATOMIC_STORE, LINE_B, k);
    wait_quiet();
    expect_comp(k, RESP_I, RESP_ERR_DERR);
    atomic_counts("AtomicStore DERR", LINE_B, 1, 1, 2);

    // Line read with NDERR: no operation and no write
    rd_done_err = RESP_ERR_NDERR;
    send(1, REQ_ATOMIC_STORE, LINE_C, k);
    wait_quiet();
    expect_comp(k, RESP_I, RESP_ERR_NDERR);
    atomic_counts("AtomicStore NDERR", LINE_C, 1, 0, 2);
    send(NUM_RNF + 1, REQ_ATOMIC_SWAP, LINE_A, k);
    wait_quiet();
    expect_data(k, RESP_I, RESP_ERR_NDERR);
    atomic_counts("AtomicSwap NDERR", LINE_A, 2, 1, 2);
    rd_done_err = RESP_ERR_OK;
  endtask

  // ---------------------------------------------------------------------------
  // Errors: unsupported opcode completes with NDERR, stray CompAck is logged
  // ---------------------------------------------------------------------------
  task automatic test_errors();
    int        k;
    txn_t      stray;
    resp_err_e wr_errs[2] = '{RESP_ERR_DERR, RESP_ERR_NDERR};
    reset_dut();
    send(1, REQ_WRITE_NO_SNP_FULL, LINE_A, k);
    wait_quiet();
    expect_comp(k, RESP_I, RESP_ERR_NDERR);
    if (!err_types.exists(int'(ERR_BAD_REQUEST))) begin
      fail("unsupported opcode not logged");
    end
    stray                  = '{default: 0};
    stray.src              = 3;
    stray.txn              = 4000;
    stray.idx              = 5;
    txns[txn_key(3, 4000)] = stray;
    ack_pending.push_back('{ready_cycle: cycle, key: txn_key(3, 4000)});
    repeat (5) @(posedge clk);
    if (!err_types.exists(int'(ERR_UNKNOWN_DBID))) begin
      fail("CompAck to a free entry not logged");
    end
    if (dut.live != '0) begin
      fail("stray CompAck changed an entry");
    end

    // A CopyBack whose memory write fails is logged with its line and the SN-F
    foreach (wr_errs[n]) begin
      int errs_before;
      errs_before = errs_logged;
      err_types.delete(int'(ERR_MEM_WRITE));
      cache[1][LINE_C] = CS_UD;
      sf_preload(LINE_C, NUM_RNF'(1) << 1, 1, 1, 1);
      wr_comp_err = wr_errs[n];
      send(1, REQ_WRITE_BACK_FULL, LINE_C, k);
      wait_quiet();
      wr_comp_err = RESP_ERR_OK;
      if (!err_types.exists(int'(ERR_MEM_WRITE)) || (errs_logged != errs_before + 1)) begin
        fail($sformatf("memory write %s not logged once", wr_errs[n].name()));
      end else if ((last_err_addr != {LINE_C, LINE_OFFSET_W'(0)})
                   || (last_err_src != NODEID_W'(SNF_ID))) begin
        fail($sformatf("memory write error logged at %h from %0d", last_err_addr, last_err_src));
      end
    end

    // A write that completes without error logs nothing
    begin
      int errs_before;
      errs_before = errs_logged;
      cache[1][LINE_C] = CS_UD;
      sf_preload(LINE_C, NUM_RNF'(1) << 1, 1, 1, 1);
      send(1, REQ_WRITE_BACK_FULL, LINE_C, k);
      wait_quiet();
      if (errs_logged != errs_before) begin
        fail("clean memory write logged an error");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with backpressure on every neighbour
  // ---------------------------------------------------------------------------
  // Twenty lines share one set, so the filter fills and back-invalidates
  localparam int POOL = 24;

  task automatic test_random(input int count);
    line_t pool [POOL];
    int    k;
    int    dmt;
    int    dct;
    if (!$value$plusargs("DMT=%d", dmt)) begin
      dmt = 1;
    end
    if (!$value$plusargs("DCT=%d", dct)) begin
      dct = 0;
    end
    reset_dut(dmt[0], dct[0]);
    random_latency = 1;
    for (int i = 0; i < POOL; i++) begin
      pool[i] = (i < 20) ? line_in_set(3, i) : line_t'(46'h300 + i);
    end
    fork
      begin
        repeat (count * 8) begin
          @(negedge clk);
          sf_stall  = ($urandom_range(0, 9) == 0);
          up_stall  = ($urandom_range(0, 5) == 0);
          snp_stall = ($urandom_range(0, 4) == 0);
          mem_stall = ($urandom_range(0, 4) == 0);
          cd_stall  = ($urandom_range(0, 4) == 0);
          rsp_stall = ($urandom_range(0, 4) == 0);
        end
        sf_stall  = 0;
        up_stall  = 0;
        snp_stall = 0;
        mem_stall = 0;
        cd_stall  = 0;
        rsp_stall = 0;
      end
      begin
        for (int i = 0; i < count; i++) begin
          int    src;
          line_t l;
          int    pick;
          src  = $urandom_range(0, NUM_RNF - 1);
          l    = pool[$urandom_range(0, POOL - 1)];
          pick = $urandom_range(0, 5);
          // Requests follow the requester state rules
          while ((accepted - released) >= TRACKERS - 2) begin
            @(posedge clk);
          end
          if (req_open(src, l)) begin
            continue;
          end
          case (state_of(
              src, l
          ))
            CS_I: begin
              case (pick)
                0, 1: send(src, REQ_READ_SHARED, l, k);
                2: send(src, REQ_READ_UNIQUE, l, k);
                3: send(src, REQ_READ_ONCE, l, k, 0, 0, 1);
                4: send(src, REQ_MAKE_UNIQUE, l, k);
                default: send(src, REQ_READ_CLEAN, l, k);
              endcase
            end
            CS_SC: begin
              if (pick < 3) begin
                send(src, REQ_CLEAN_UNIQUE, l, k);
              end else begin
                cache[src][l] = CS_I;
                send(src, REQ_EVICT, l, k);
              end
            end
            CS_UC: begin
              if (pick < 3) begin
                send(src, REQ_WRITE_EVICT_FULL, l, k);
              end else begin
                cache[src][l] = CS_UD;
              end
            end
            CS_UD, CS_SD: begin
              if (pick < 4) begin
                send(src, REQ_WRITE_BACK_FULL, l, k);
              end else begin
                send(src, REQ_WRITE_CLEAN_FULL, l, k);
              end
            end
            default: ;
          endcase
          repeat ($urandom_range(0, 3)) @(posedge clk);
        end
      end
    join
    wait_quiet(20000);
    check_coherence(pool);
    begin
      int bi_jobs;
      bi_jobs = 0;
      foreach (snp_jobs[i]) begin
        if (snp_jobs[i].idx >= TRACKERS) begin
          bi_jobs++;
        end
      end
      $display("random: %0d requests, %0d snoop jobs (%0d back-invalidations), %0d memory requests",
               accepted, snp_jobs.size(), bi_jobs, mem_reqs.size());
      $display("random: %0d cycles with a CompAck on each RSP channel", acks_dual);
      if (bi_jobs == 0) begin
        fail("no back-invalidation happened");
      end
      if (acks_dual == 0) begin
        fail("no cycle used both RSP channels");
      end
    end
  endtask

  // A requester keeps one request per line
  function automatic bit req_open(input int src, input line_t line);
    foreach (txns[key]) begin
      if ((txns[key].src == src) && (txns[key].line == line)) begin
        case (txns[key].opcode)
          REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL: begin
            if (!txns[key].got_dbid) begin
              return 1;
            end
          end
          REQ_EVICT: begin
            if (!txns[key].got_comp) begin
              return 1;
            end
          end
          REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE: begin
            if (!txns[key].got_comp || !txns[key].ack_sent) begin
              return 1;
            end
          end
          default: begin
            if (!txns[key].got_data || (txns[key].exp_ack && !txns[key].ack_sent)) begin
              return 1;
            end
          end
        endcase
      end
    end
    return 0;
  endfunction

  // Single Unique holder and a filter that lists every holder
  task automatic check_line(input line_t line);
    int uniques;
    int valids;
    int way;
    uniques = 0;
    valids  = 0;
    way     = find_way(line);
    for (int r = 0; r < NUM_RNF; r++) begin
      cache_state_e st;
      st = state_of(r, line);
      if (st != CS_I) begin
        valids++;
        if (way < 0 || !sfm[set_of(line)][way].presence[r]) begin
          fail($sformatf("RN %0d holds line %h in %s but the filter does not list it", r, line,
                         st.name()));
        end
      end
      if (st inside {CS_UC, CS_UCE, CS_UD, CS_UDP}) begin
        uniques++;
      end
    end
    if (uniques > 1 || (uniques == 1 && valids > 1)) begin
      fail($sformatf("line %h has a Unique copy beside another", line));
    end
  endtask

  task automatic check_coherence(input line_t lines[POOL]);
    foreach (lines[i]) begin
      check_line(lines[i]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Back-invalidation crossing a WriteBackFull of the victim line
  // ---------------------------------------------------------------------------
  task automatic test_bi_copy_back();
    int    set;
    line_t victim;
    int    k1;
    int    k2;
    int    k3;
    set = 12;
    reset_dut();
    for (int w = 0; w < SF_WAYS; w++) begin
      line_t l;
      l = line_in_set(set, w);
      cache[1][l] = (w == 0) ? CS_UD : CS_SC;
      sf_preload(l, NUM_RNF'(1) << 1, (w == 0), 1, (w == 0));
    end
    victim = line_in_set(set, 0);
    // The WriteBack arrives one cycle after the read that evicts its line
    send(2, REQ_READ_SHARED, line_in_set(set, 50), k1);
    send(1, REQ_WRITE_BACK_FULL, victim, k2);
    send(3, REQ_READ_SHARED, victim, k3);
    wait_quiet();
    expect_data(k1, RESP_UC);
    if (!txns[k2].got_dbid) begin
      fail("WriteBack got no CompDBIDResp");
    end
    if (!mem_writes.exists(victim) || (mem_writes[victim] != 1)) begin
      fail("victim data must reach memory exactly once");
    end
    expect_state(1, victim, CS_I);
    expect_data(k3, RESP_UC);
    expect_state(3, victim, CS_UC);
    if (count_snp(victim, SNP_CLEAN_INVALID) != 1) begin
      fail("victim not snooped once");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic, then a request in the first cycle after reset
  // ---------------------------------------------------------------------------
  task automatic test_reset_mid();
    int k;
    reset_dut();
    for (int i = 0; i < 6; i++) begin
      send(i % NUM_RNF, REQ_READ_UNIQUE, LINE_A, k);
      send(i % NUM_RNF, REQ_READ_SHARED, line_t'(46'h500 + i), k);
    end
    repeat (7) @(posedge clk);
    if (dut.live == '0) begin
      fail("no traffic in flight at reset");
    end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reset_models();
    if (admit.release_valid || sf.lk_valid || snp.job_valid || mem.req_valid || dat.la_valid
          || txrsp.valid || sf.up_valid) begin
      fail("tracker drives a transfer in reset");
    end
    rst_n = 1'b1;
    send(2, REQ_READ_SHARED, LINE_B, k);
    if (txns[k].alloc_cycle != cycle - 1) begin
      fail("request not accepted in the first cycle after reset");
    end
    wait_quiet();
    expect_data(k, RESP_UC);
    expect_filter(LINE_B, 1, NUM_RNF'(1) << 2, 1, 2, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Address-disjoint ReadShared stream into full sets, 40-cycle memory
  // ---------------------------------------------------------------------------
  // Occupancy of request entries, back-invalidation entries and data lines
  bit  occ_on;
  int  occ_cycles;
  real occ_req_sum;
  real occ_bi_sum;
  real occ_line_sum;
  int  occ_req_max;
  int  occ_bi_max;
  int  occ_line_max;

  always @(posedge clk) begin
    if (rst_n && occ_on) begin
      int req_live;
      int bi_live;
      int lines;
      req_live = $countones(dut.live[TRACKERS-1:0]);
      bi_live  = $countones(dut.live[ENTRIES-1:TRACKERS]);
      lines    = DATA_LINES - free_lines;
      occ_cycles++;
      occ_req_sum += req_live;
      occ_bi_sum += bi_live;
      occ_line_sum += lines;
      occ_req_max  = (req_live > occ_req_max) ? req_live : occ_req_max;
      occ_bi_max   = (bi_live > occ_bi_max) ? bi_live : occ_bi_max;
      occ_line_max = (lines > occ_line_max) ? lines : occ_line_max;
    end
  end

  task automatic test_stream(input int count);
    int  k;
    int  start;
    int  cycles;
    int  mesh;
    real rate;
    reset_dut();
    // Mesh delay each way: snoop out and back, data to the requester, CompAck
    if (!$value$plusargs("MESH=%d", mesh)) begin
      mesh = 0;
    end
    mem_latency = 40 + mesh;
    snp_latency = (mesh > 0) ? 2 * mesh + 3 : 6;
    ack_delay   = (mesh > 0) ? mesh + 2 : 2;
    occ_on      = 0;
    occ_cycles  = 0;
    occ_req_sum = 0;
    occ_bi_sum  = 0;
    occ_line_sum = 0;
    occ_req_max = 0;
    occ_bi_max  = 0;
    occ_line_max = 0;
    start       = cycle;
    for (int i = 0; i < count; i++) begin
      while ((accepted - released) >= TRACKERS - 2) begin
        @(posedge clk);
      end
      // Every set is full from here on
      occ_on = (i >= 64 * SF_WAYS + 200);
      send(i % NUM_RNF, REQ_READ_SHARED, line_in_set(i % 64, i / 64 + 1), k);
    end
    occ_on = 0;
    cycles = cycle - start;
    wait_quiet(20000);
    rate = real'(count) / real'(cycles);
    begin
      int total;
      total = 0;
      foreach (lookups[i]) begin
        total += lookups[i];
      end
      $display("stream: %0d reads accepted in %0d cycles (%0.3f per cycle), %0d lookups", count,
               cycles, rate, total);
      foreach (outcomes[o]) begin
        $display("  stage 4 outcome %s: %0d", o, outcomes[o]);
      end
      if (occ_cycles > 0) begin
        $display("  full sets, mesh %0d: request entries %0.1f (peak %0d), BI entries %0.1f (peak %0d), data lines %0.1f (peak %0d)",
                 mesh, occ_req_sum / occ_cycles, occ_req_max, occ_bi_sum / occ_cycles, occ_bi_max,
                 occ_line_sum / occ_cycles, occ_line_max);
      end
    end
    if ((TRACKERS >= FULL_TRACKERS) && (rate < 0.95)) begin
      fail("acceptance below 0.95 per cycle");
    end
    mem_latency = 10;
    snp_latency = 6;
    ack_delay   = 2;
  endtask

  // ---------------------------------------------------------------------------
  // Two CompAcks in one cycle, one on each RSP channel
  // ---------------------------------------------------------------------------
  int ack_pair_cycles;
  int ack_with_summary;
  int err_count_max;

  always @(posedge clk) begin
    if (rst_n && dut.ack_valid[0] && dut.ack_valid[1]) begin
      ack_pair_cycles++;
    end
    if (rst_n && dut.res_valid && ((dut.ack_valid[0] && (dut.ack_idx[0] == dut.res_idx))
                                || (dut.ack_valid[1] && (dut.ack_idx[1] == dut.res_idx)))) begin
      ack_with_summary++;
    end
    if (rst_n && err.valid && (int'(err.count) > err_count_max)) begin
      err_count_max = int'(err.count);
    end
  end

  task automatic test_ack_pair();
    int   keys[4];
    int   errs_before;
    txn_t stray;
    reset_dut();
    ack_pair_cycles = 0;
    err_count_max   = 0;
    for (int i = 0; i < 4; i++) begin
      send(i + 1, REQ_READ_SHARED, LINE_A + line_t'(i), keys[i], 0, 1);
    end
    repeat (40) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      if (!txns[keys[i]].got_data || !dut.live[txns[keys[i]].idx]) begin
        fail("read not waiting for its CompAck");
      end
    end
    // Released together, so the driver sends them two by two
    for (int i = 0; i < 4; i++) begin
      txns[keys[i]].hold_ack = 0;
    end
    wait_quiet();
    if (ack_pair_cycles != 2) begin
      fail($sformatf("%0d cycles with two CompAcks, expected 2", ack_pair_cycles));
    end
    if (errs_logged != 0) begin
      fail("CompAck pair logged an error");
    end

    // Two CompAcks for free entries in one cycle are two events
    for (int n = 0; n < 2; n++) begin
      stray                      = '{default: 0};
      stray.src                  = 3 + n;
      stray.txn                  = 4000 + n;
      stray.idx                  = 5 + n;
      txns[txn_key(3 + n, 4000 + n)] = stray;
    end
    errs_before = errs_logged;
    ack_pending.push_back('{ready_cycle: cycle, key: txn_key(3, 4000)});
    ack_pending.push_back('{ready_cycle: cycle, key: txn_key(4, 4001)});
    repeat (6) @(posedge clk);
    if ((errs_logged != errs_before + 2) || (err_count_max != 2)) begin
      fail($sformatf("two unknown CompAcks gave %0d events, at most %0d in a cycle",
                     errs_logged - errs_before, err_count_max));
    end
    if (!err_types.exists(int'(ERR_UNKNOWN_DBID))) begin
      fail("unknown CompAck not typed");
    end
    if (dut.live != '0) begin
      fail("stray CompAcks changed an entry");
    end

    // The same DBID on both channels: one completes it and one is unknown
    send(1, REQ_READ_SHARED, LINE_B, keys[0], 0, 1);
    repeat (40) @(posedge clk);
    errs_before = errs_logged;
    ack_pending.push_back('{ready_cycle: cycle, key: keys[0]});
    txns[keys[0]].hold_ack = 0;
    repeat (6) @(posedge clk);
    if (errs_logged != errs_before + 1) begin
      fail($sformatf("duplicate CompAck in one cycle gave %0d events", errs_logged - errs_before));
    end
    wait_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // A failed memory write in the cycle of another error event
  // ---------------------------------------------------------------------------
  localparam logic [ERR_TYPES-1:0] MASK_MEM_ACK = (ERR_TYPES'(1) << ERR_MEM_WRITE)
                                                | (ERR_TYPES'(1) << ERR_UNKNOWN_DBID);
  localparam logic [ERR_TYPES-1:0] MASK_MEM_BAD = (ERR_TYPES'(1) << ERR_MEM_WRITE)
                                                | (ERR_TYPES'(1) << ERR_BAD_REQUEST);

  int                   err_multi_cycles;
  int                   err_multi_count;
  logic [ERR_TYPES-1:0] err_multi_mask;

  always @(posedge clk) begin
    if (rst_n && err.valid && (err.count > ERR_EVENTS_W'(1))) begin
      err_multi_cycles++;
      err_multi_count = int'(err.count);
      err_multi_mask  = err.type_mask;
    end
  end

  // Starts a CopyBack whose write fails and returns the cycle its Comp is due
  task automatic failing_write(output int due);
    int k;
    int reqs_before;
    reqs_before = mem_reqs.size();
    cache[1][LINE_C] = CS_UD;
    sf_preload(LINE_C, NUM_RNF'(1) << 1, 1, 1, 1);
    wr_comp_err = RESP_ERR_DERR;
    send(1, REQ_WRITE_BACK_FULL, LINE_C, k);
    while (!((mem_reqs.size() > reqs_before) && (mem_reqs[$].kind == MEM_WRITE_FULL))) begin
      @(posedge clk);
    end
    due = mem_reqs[$].cycle + mem_latency;
  endtask

  // Every event is logged, and a cycle that holds all of them shows them all
  task automatic err_check(input string what, input int errs_before, input int multi_before,
                           input int events, input logic [ERR_TYPES-1:0] mask, inout bit aligned);
    if (errs_logged != errs_before + events) begin
      fail($sformatf("%s: %0d events, expected %0d", what, errs_logged - errs_before, events));
    end
    if ((err_multi_cycles == multi_before + 1) && (err_multi_count == events)) begin
      aligned = 1;
      if (err_multi_mask != mask) begin
        fail($sformatf("%s: type mask %h, expected %h", what, err_multi_mask, mask));
      end
    end
  endtask

  task automatic stray_ack(input int txn, input int due);
    txn_t stray;
    stray                      = '{default: 0};
    stray.src                  = 3;
    stray.txn                  = txn;
    stray.idx                  = TRACKERS - 1;
    txns[txn_key(3, txn)] = stray;
    ack_pending.push_back('{ready_cycle: due, key: txn_key(3, txn)});
  endtask

  task automatic test_err_align();
    int due;
    int k;
    int errs_before;
    int multi_before;
    bit aligned;
    reset_dut();
    mem_latency      = 12;
    err_multi_cycles = 0;

    // One unknown CompAck on RXRSP0 against the failed write's Comp
    one_channel      = 1;
    aligned          = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      errs_before  = errs_logged;
      multi_before = err_multi_cycles;
      failing_write(due);
      stray_ack(4000 + offset, due + offset);
      wait_quiet();
      err_check($sformatf("CompAck offset %0d", offset), errs_before, multi_before, 2,
                MASK_MEM_ACK, aligned);
    end
    if (!aligned) begin
      fail("no unknown CompAck met the failed write in one cycle");
    end
    one_channel = 0;

    // Unknown CompAcks on both channels against the failed write's Comp
    aligned     = 0;
    for (int offset = -4; offset <= 4; offset++) begin
      errs_before  = errs_logged;
      multi_before = err_multi_cycles;
      failing_write(due);
      stray_ack(4100 + offset, due + offset);
      stray_ack(4200 + offset, due + offset);
      wait_quiet();
      err_check($sformatf("CompAck pair offset %0d", offset), errs_before, multi_before, 3,
                MASK_MEM_ACK, aligned);
    end
    if (!aligned) begin
      fail("no CompAck pair met the failed write in one cycle");
    end

    // Bad request against the failed write's Comp
    aligned = 0;
    for (int lead = 0; lead <= 8; lead++) begin
      errs_before  = errs_logged;
      multi_before = err_multi_cycles;
      failing_write(due);
      while (cycle < due - lead) begin
        @(posedge clk);
      end
      send(2, REQ_WRITE_NO_SNP_FULL, LINE_A, k);
      wait_quiet();
      err_check($sformatf("bad request lead %0d", lead), errs_before, multi_before, 2,
                MASK_MEM_BAD, aligned);
    end
    if (!aligned) begin
      fail("no bad request met the failed write in one cycle");
    end
    wr_comp_err = RESP_ERR_OK;
    mem_latency = 10;
  endtask

  // ---------------------------------------------------------------------------
  // CompAck in the cycle of its own entry's last snoop summary
  // ---------------------------------------------------------------------------
  task automatic test_ack_summary();
    int k;
    reset_dut(1, 1);
    ack_with_summary = 0;
    for (int c = 0; c < 2; c++) begin
      line_t l;
      l = LINE_A + line_t'(c);
      cache[2][l] = CS_UD;
      sf_preload(l, NUM_RNF'(1) << 2, 1, 2, 1);
      one_channel = (c == 0);
      // The forwarded data reaches the requester before the owner answers
      snp_hold = 1;
      send(1, REQ_READ_SHARED, l, k, 0, 1);
      repeat (30) @(posedge clk);
      if (!txns[k].got_data || (snp_pending.size() != 1)) begin
        fail("forwarded data or held snoop response missing");
      end
      @(posedge clk);
      snp_hold          = 0;
      txns[k].hold_ack  = 0;
      snp_pending[0].ready_cycle = cycle;
      foreach (ack_pending[i]) begin
        ack_pending[i].ready_cycle = cycle;
      end
      wait_quiet();
      if (ack_with_summary != c + 1) begin
        fail("CompAck and snoop summary did not meet in one cycle");
      end
      expect_data(k, RESP_SC);
      expect_state(2, l, CS_SD);
      expect_filter(l, 1, (NUM_RNF'(1) << 1) | (NUM_RNF'(1) << 2), 1, 2, 1);
    end
    one_channel = 0;
  endtask

  // ---------------------------------------------------------------------------
  // More dirty-victim misses than back-invalidation entries
  // ---------------------------------------------------------------------------
  // Stage 4 outcome of each request, seen from outside the decision
  int bi_push_cycle [int];
  int bi_push_order [$];
  int bi_start_order[$];
  int bi_start_cycle[int];
  int bi_born       [int];
  int bi_life_max;
  int bi_queue_jumps;

  always @(posedge clk) begin
    if (rst_n && dut.s4_valid && dut.d_bi_wait) begin
      bi_push_cycle[int'(dut.s4_idx)] = cycle;
      bi_push_order.push_back(int'(dut.s4_idx));
    end
    if (rst_n && dut.bi_valid) begin
      if (bi_push_cycle.exists(int'(dut.s4_idx))) begin
        bi_start_order.push_back(int'(dut.s4_idx));
      end else if (bi_push_order.size() != bi_start_order.size()) begin
        bi_queue_jumps++;
      end
      bi_start_cycle[int'(dut.s4_idx)] = cycle;
      bi_born[int'(dut.bi_free_idx)] = cycle;
    end
    if (rst_n && dut.bi_retire_valid && bi_born.exists(int'(dut.bi_retire_idx))) begin
      int life;
      life = cycle - bi_born[int'(dut.bi_retire_idx)];
      if (life > bi_life_max) begin
        bi_life_max = life;
      end
    end
  end

  localparam int REPLAY_CYCLES = 8;

  task automatic test_bi_queue();
    int misses;
    int keys  [$];
    int k;
    int bound;
    misses = 6 * BI_ENTRIES + 4;
    reset_dut();
    bi_push_cycle.delete();
    bi_push_order.delete();
    bi_start_order.delete();
    bi_start_cycle.delete();
    bi_born.delete();
    bi_life_max    = 0;
    bi_queue_jumps = 0;
    mem_latency    = 40;
    // Every way of each set holds a line that one requester has dirty
    for (int s = 0; s < misses; s++) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        line_t l;
        int    rnf;
        l   = line_in_set(s, w);
        rnf = (s + w) % NUM_RNF;
        cache[rnf][l] = CS_UD;
        sf_preload(l, NUM_RNF'(1) << rnf, 1, rnf, 1);
      end
    end
    // New misses keep arriving while earlier ones wait, so some reach the
    // decision in a cycle in which an entry has just become free
    for (int s = 0; s < misses; s++) begin
      while ((accepted - released) >= TRACKERS - 2) begin
        @(posedge clk);
      end
      send((s + 3) % NUM_RNF, REQ_READ_SHARED, line_in_set(s, 200), k);
      keys.push_back(k);
    end
    wait_quiet(20000);
    foreach (keys[i]) begin
      expect_data(keys[i], RESP_UC);
    end
    $display("bi_queue: %0d misses, %0d waited, longest back-invalidation %0d cycles", misses,
             bi_push_order.size(), bi_life_max);
    if (bi_push_order.size() < misses - BI_ENTRIES) begin
      fail($sformatf("only %0d misses waited for an entry", bi_push_order.size()));
    end
    if (bi_start_order != bi_push_order) begin
      fail("waiters did not start their back-invalidations in queue order");
    end
    if (bi_queue_jumps != 0) begin
      fail($sformatf("%0d misses took an entry ahead of the queue", bi_queue_jumps));
    end
    bound = ((TRACKERS + BI_ENTRIES - 1) / BI_ENTRIES) * bi_life_max + TRACKERS * REPLAY_CYCLES;
    foreach (bi_push_order[i]) begin
      int idx;
      int wait_cycles;
      idx = bi_push_order[i];
      wait_cycles = bi_start_cycle[idx] - bi_push_cycle[idx];
      if (wait_cycles > bound) begin
        fail($sformatf("entry %0d waited %0d cycles for a back-invalidation entry, bound %0d", idx,
                       wait_cycles, bound));
      end
    end
    mem_latency = 10;
  endtask

  // ---------------------------------------------------------------------------
  // Failing exclusive CleanUnique that misses: no way, wait, snoop or write
  // ---------------------------------------------------------------------------
  task automatic preload_set(input int set, input int ways, input bit dirty);
    for (int w = 0; w < ways; w++) begin
      line_t l;
      int    rnf;
      l   = line_in_set(set, w);
      rnf = (set + w) % NUM_RNF;
      cache[rnf][l] = dirty ? CS_UD : CS_SC;
      sf_preload(l, NUM_RNF'(1) << rnf, dirty, rnf, dirty);
    end
  endtask

  task automatic expect_set_kept(input int set, input int ways, input bit dirty);
    for (int w = 0; w < ways; w++) begin
      line_t l;
      int    rnf;
      l   = line_in_set(set, w);
      rnf = (set + w) % NUM_RNF;
      expect_filter(l, 1, NUM_RNF'(1) << rnf, dirty, rnf, dirty);
      if (count_snp(l, SNP_CLEAN_INVALID) != 0) begin
        fail($sformatf("line %h of set %0d back-invalidated", l, set));
      end
    end
  endtask

  task automatic test_excl_miss();
    localparam int FULL_SET   = 11;
    localparam int SPARE_SET  = 12;
    localparam int PINNED_SET = 13;
    localparam int BUSY_BASE  = 20;
    int    k;
    int    k_rs;
    int    keys   [SF_WAYS];
    int    bi_keys[$];
    int    snoops;
    line_t fresh;

    // Full set, victims valid, back-invalidation entries free
    reset_dut();
    bi_push_cycle.delete();
    preload_set(FULL_SET, SF_WAYS, 0);
    fresh = line_in_set(FULL_SET, 60);
    send(2, REQ_CLEAN_UNIQUE, fresh, k, 1);
    wait_quiet();
    expect_comp(k, RESP_SC, RESP_ERR_OK);
    expect_state(2, fresh, CS_I);
    expect_filter(fresh, 0);
    expect_set_kept(FULL_SET, SF_WAYS, 0);
    if (snp_jobs.size() != 0) begin
      fail("failing exclusive CleanUnique led to a snoop");
    end

    // One invalid way left: the CleanUnique must not pin it
    preload_set(SPARE_SET, SF_WAYS - 1, 0);
    send(2, REQ_CLEAN_UNIQUE, line_in_set(SPARE_SET, 60), k, 1, 1);
    repeat (40) @(posedge clk);
    send(3, REQ_READ_SHARED, line_in_set(SPARE_SET, 61), k_rs);
    repeat (100) @(posedge clk);
    txns[k].hold_ack = 0;
    wait_quiet();
    expect_comp(k, RESP_SC, RESP_ERR_OK);
    expect_data(k_rs, RESP_UC);
    expect_filter(line_in_set(SPARE_SET, 60), 0);
    expect_filter(line_in_set(SPARE_SET, 61), 1, NUM_RNF'(1) << 3, 1, 3, 0);
    expect_set_kept(SPARE_SET, SF_WAYS - 1, 0);

    // Every way pinned: the CleanUnique does not wait on the set. Only a
    // size with more trackers than ways can pin a whole set.
    if (TRACKERS > SF_WAYS) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        send(w % NUM_RNF, REQ_READ_SHARED, line_in_set(PINNED_SET, w), keys[w], 0, 1);
      end
      repeat (60) @(posedge clk);
      send(2, REQ_CLEAN_UNIQUE, line_in_set(PINNED_SET, 60), k, 1);
      repeat (60) @(posedge clk);
      if (!txns[k].got_comp) begin
        fail("failing exclusive CleanUnique waited on a pinned set");
      end
      for (int w = 0; w < SF_WAYS; w++) begin
        txns[keys[w]].hold_ack = 0;
      end
      wait_quiet();
      expect_comp(k, RESP_SC, RESP_ERR_OK);
      expect_filter(line_in_set(PINNED_SET, 60), 0);
    end

    // Every back-invalidation entry busy: no wait for one
    mem_latency = 300;
    snoops = snp_jobs.size();
    for (int s = 0; s <= BI_ENTRIES; s++) begin
      preload_set(BUSY_BASE + s, SF_WAYS, 1);
    end
    for (int s = 0; s < BI_ENTRIES; s++) begin
      send(3, REQ_READ_SHARED, line_in_set(BUSY_BASE + s, 60), k_rs);
      bi_keys.push_back(k_rs);
    end
    repeat (40) @(posedge clk);
    send(2, REQ_CLEAN_UNIQUE, line_in_set(BUSY_BASE + BI_ENTRIES, 60), k, 1);
    repeat (60) @(posedge clk);
    if (!txns[k].got_comp) begin
      fail("failing exclusive CleanUnique waited for a back-invalidation entry");
    end
    if (bi_push_cycle.exists(txns[k].idx)) begin
      fail("failing exclusive CleanUnique joined the back-invalidation queue");
    end
    wait_quiet(20000);
    mem_latency = 10;
    expect_comp(k, RESP_SC, RESP_ERR_OK);
    foreach (bi_keys[i]) begin
      expect_data(bi_keys[i], RESP_UC);
    end
    if (snp_jobs.size() - snoops != BI_ENTRIES) begin
      fail($sformatf("%0d snoops for %0d back-invalidations", snp_jobs.size() - snoops,
                     BI_ENTRIES));
    end
    expect_set_kept(BUSY_BASE + BI_ENTRIES, SF_WAYS, 1);
    if (errs_logged != 0) begin
      fail("error logged");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Early home-bound read: what each request did at the tracker's interfaces
  // ---------------------------------------------------------------------------
  typedef struct {
    int                      idx;
    int                      src;
    line_t                   line;
    logic [REQ_OPCODE_W-1:0] opcode;
    bit                      excl;
    bit                      victim;
    line_t                   victim_line;
    logic [NUM_RNF-1:0]      victim_presence;
    bit                      victim_owner;
    bit                      spare;
    int                      bi_idx;
    int                      beside_idx;
    int                      bi_job_cycle;
    int                      bi_line_cycle;
    int                      bi_done_cycle;
    bit                      bi_dirty;
    int                      bi_writes;
    int                      bi_comps;
    int                      handover_cycle;
    int                      up_cycle;
    int                      lines;
    int                      line_cycle;
    bit                      line_second;
    int                      reads;
    int                      read_cycle;
    mem_kind_e               read_kind;
    int                      rd_done_cycle;
    int                      cd_cycle;
    int                      cds;
    int                      comp_cycle;
  } hist_t;

  hist_t hist    [int];
  int    hist_key[int];
  int    bi_key  [int];
  bit    hist_on;
  int    dmt_before_write;
  int    comp_before_write;
  int    decide_key = -1;

  function automatic bit is_read(input logic [REQ_OPCODE_W-1:0] opcode);
    return opcode inside {REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE};
  endfunction

  // Every holder has answered and every write of the victim has its Comp
  function automatic bit handed(input hist_t h);
    return (h.bi_done_cycle >= 0) && (h.bi_comps == h.bi_writes)
        && (!h.bi_dirty || (h.bi_writes > 0));
  endfunction

  // A miss that allocates and takes a valid victim waits for its way
  function automatic bit needs_way(input hist_t h);
    return h.victim && !((h.opcode == REQ_CLEAN_UNIQUE) && h.excl);
  endfunction

  function automatic int hist_of(input int idx);
    if ((idx < TRACKERS) && hist_key.exists(idx)) begin
      return hist_key[idx];
    end
    return -1;
  endfunction

  task automatic hist_reset();
    hist.delete();
    hist_key.delete();
    bi_key.delete();
    hist_on           = 1;
    decide_key        = -1;
    dmt_before_write  = 0;
    comp_before_write = 0;
  endtask

  // Outputs of a cycle are checked against the inputs of earlier cycles only
  task automatic hist_step();
    int key;
    int idx;

    // Allocation
    if (admit.alloc_valid && admit.alloc_ready) begin
      hist_t h;
      h                = '{default: 0};
      h.idx            = int'(admit.alloc_idx);
      h.src            = int'(admit.alloc_req.src_id);
      h.line           = admit.alloc_req.addr[ADDR_W-1:LINE_OFFSET_W];
      h.opcode         = admit.alloc_req.opcode;
      h.excl           = admit.alloc_req.excl;
      h.bi_idx         = -1;
      h.beside_idx     = -1;
      h.bi_job_cycle   = -1;
      h.bi_line_cycle  = -1;
      h.bi_done_cycle  = -1;
      h.handover_cycle = -1;
      h.up_cycle       = -1;
      h.line_cycle     = -1;
      h.read_cycle     = -1;
      h.rd_done_cycle  = -1;
      h.cd_cycle       = -1;
      h.comp_cycle     = -1;
      key              = txn_key(h.src, int'(admit.alloc_req.txn_id));
      hist[key]        = h;
      hist_key[h.idx]  = key;
    end

    // Back-invalidation job, matched to its miss by the victim line when first offered
    if (snp.job_valid && (int'(snp.job_idx) >= TRACKERS)) begin
      foreach (hist_key[i]) begin
        key = hist_key[i];
        if (hist[key].victim && (hist[key].bi_idx < 0) && (hist[key].victim_line == snp.job_line))
        begin
          hist[key].bi_idx       = int'(snp.job_idx);
          hist[key].bi_job_cycle = cycle;
          bi_key[int'(snp.job_idx)] = key;
          if ((hist[key].beside_idx >= 0) && (hist[key].beside_idx != int'(snp.job_idx))) begin
            fail($sformatf({"second line port offered to entry %0d beside the pick of entry %0d, ",
                            "not its own back-invalidation %0d"}, hist[key].idx,
                           hist[key].beside_idx, snp.job_idx));
          end
          if (snp.job_opcode != SNP_CLEAN_INVALID) begin
            fail($sformatf("back-invalidation %0d sent %s", snp.job_idx, snp.job_opcode.name()));
          end
          if (snp.job_targets != hist[key].victim_presence) begin
            fail($sformatf("back-invalidation %0d snooped %h, the victim is held by %h",
                           snp.job_idx, snp.job_targets, hist[key].victim_presence));
          end
        end
      end
    end

    // Line allocations
    if (dat.la_valid && dat.la_ready) begin
      idx = int'(dat.la_idx);
      key = hist_of(idx);
      if (key >= 0) begin
        hist[key].lines++;
        hist[key].line_cycle  = cycle;
        hist[key].line_second = 0;
      end else if (bi_key.exists(idx) && (hist[bi_key[idx]].bi_idx == idx)) begin
        hist[bi_key[idx]].bi_line_cycle = cycle;
      end
    end
    if (dat.la_second_valid) begin
      key = hist_of(int'(dat.la_second_idx));
      if ((key < 0) || !is_read(hist[key].opcode) || !hist[key].victim) begin
        fail($sformatf("second line port offered to entry %0d, no read with a valid victim",
                       dat.la_second_idx));
      end else begin
        // The back-invalidation's job can leave after its line, so a
        // reserved line is matched once the job is seen
        if (dat.la_valid && !dat.la_reserved) begin
          fail($sformatf("second line port offered to entry %0d beside the pick of entry %0d",
                         dat.la_second_idx, dat.la_idx));
        end else if (dat.la_valid && (hist[key].bi_idx >= 0)
                     && (int'(dat.la_idx) != hist[key].bi_idx)) begin
          fail($sformatf({"second line port offered to entry %0d beside the pick of entry %0d, ",
                          "not its own back-invalidation %0d"}, dat.la_second_idx, dat.la_idx,
                         hist[key].bi_idx));
        end else if (dat.la_valid) begin
          hist[key].beside_idx = int'(dat.la_idx);
        end
        if (dat.la_second_ready) begin
          hist[key].lines++;
          hist[key].line_cycle  = cycle;
          hist[key].line_second = 1;
        end
      end
    end

    // CompData
    if (dat.cd_valid) begin
      key = hist_of(int'(dat.cd_idx));
      if (key >= 0) begin
        if (needs_way(hist[key]) && !handed(hist[key])) begin
          fail($sformatf("CompData of entry %0d before its back-invalidation handed the way over",
                         dat.cd_idx));
        end
        if (needs_way(hist[key]) && (hist[key].up_cycle < 0)) begin
          fail($sformatf("CompData of entry %0d before its filter write was taken", dat.cd_idx));
        end
        if (hist[key].cd_cycle < 0) begin
          hist[key].cd_cycle = cycle;
        end
        if (dat.cd_ready) begin
          hist[key].cds++;
        end
      end
    end

    // Filter writes of a miss's own line
    if (sf.up_valid && sf.up_entry_valid) begin
      foreach (hist_key[i]) begin
        key = hist_key[i];
        if ((hist[key].line == sf.up_line) && (hist[key].cd_cycle < 0)
            && (hist[key].comp_cycle < 0)) begin
          if (needs_way(hist[key]) && !handed(hist[key])) begin
            fail($sformatf("filter write of entry %0d's line before the handover", i));
          end
          if (sf.up_ready && sf.up_presence[hist[key].src] && (hist[key].up_cycle < 0)) begin
            hist[key].up_cycle = cycle;
          end
        end
      end
    end

    // Memory requests
    if (mem.req_valid && mem.req_ready) begin
      idx = int'(mem.req_idx);
      key = hist_of(idx);
      if ((key >= 0) && (mem.req_kind inside {MEM_READ_DMT, MEM_READ_HOME})) begin
        hist[key].reads++;
        if (hist[key].read_cycle < 0) begin
          hist[key].read_cycle = cycle;
          hist[key].read_kind  = mem.req_kind;
        end
        if (needs_way(hist[key]) && (mem.req_kind == MEM_READ_DMT)) begin
          if (!handed(hist[key])) begin
            fail($sformatf("DMT read of entry %0d before its back-invalidation handed the way over",
                           idx));
          end
          if (hist[key].up_cycle < 0) begin
            dmt_before_write++;
          end
        end
      end else if (bi_key.exists(idx) && (hist[bi_key[idx]].bi_idx == idx)) begin
        hist[bi_key[idx]].bi_writes++;
      end
    end

    // Comp of a dataless miss
    if (txrsp.valid && txrsp.ready && (txrsp.flit.opcode == RSP_COMP)) begin
      key = txn_key(int'(txrsp.flit.tgt_id), int'(txrsp.flit.txn_id));
      if (hist.exists(key) && (hist[key].comp_cycle < 0)) begin
        hist[key].comp_cycle = cycle;
        if (needs_way(hist[key]) && !handed(hist[key])) begin
          fail($sformatf("Comp of entry %0d before its back-invalidation handed the way over",
                         hist[key].idx));
        end
        if (needs_way(hist[key]) && (hist[key].up_cycle < 0)) begin
          comp_before_write++;
        end
      end
    end

    // Inputs of this cycle. The decision follows the lookup result by a cycle.
    if (decide_key >= 0) begin
      hist[decide_key].spare = dat.lines_spare;
      decide_key = -1;
    end
    if (sf.rs_valid) begin
      key = hist_of(int'(sf.rs_idx));
      if ((key >= 0) && (hist[key].bi_idx < 0)) begin
        hist[key].victim          = sf.rs_alloc_ok && !sf.rs_hit && sf.rs_victim_valid;
        hist[key].victim_line     = sf.rs_victim_line;
        hist[key].victim_presence = sf.rs_victim_presence;
        hist[key].victim_owner    = sf.rs_victim_owner_valid;
        decide_key                = key;
      end
    end
    if (snp.done_valid && bi_key.exists(int'(snp.done_idx))) begin
      key = bi_key[int'(snp.done_idx)];
      if (hist[key].bi_idx == int'(snp.done_idx)) begin
        hist[key].bi_done_cycle = cycle;
        hist[key].bi_dirty      = snp.done_dirty;
      end
    end
    if (mem.wr_comp_valid && bi_key.exists(int'(mem.wr_comp_idx))) begin
      key = bi_key[int'(mem.wr_comp_idx)];
      if (hist[key].bi_idx == int'(mem.wr_comp_idx)) begin
        hist[key].bi_comps++;
      end
    end
    if (mem.rd_done_valid) begin
      key = hist_of(int'(mem.rd_done_idx));
      if (key >= 0) begin
        hist[key].rd_done_cycle = cycle;
      end
    end
    foreach (hist_key[i]) begin
      key = hist_key[i];
      if (hist[key].victim && (hist[key].handover_cycle < 0) && handed(hist[key])) begin
        hist[key].handover_cycle = cycle;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && hist_on) begin
      hist_step();
    end
  end

  // A read sent before the way was handed over
  function automatic bit early_read(input int key);
    return needs_way(hist[key]) && (hist[key].reads > 0) && (hist[key].read_kind == MEM_READ_HOME)
        && ((hist[key].handover_cycle < 0) || (hist[key].read_cycle <= hist[key].handover_cycle));
  endfunction

  // One read, one line for a home-bound read, and one CompData from it
  task automatic expect_one_read(input string what, input int key);
    hist_t h;
    h = hist[key];
    if (h.reads != 1) begin
      fail($sformatf("%s: %0d memory reads, expected 1", what, h.reads));
      return;
    end
    if (h.read_kind == MEM_READ_HOME) begin
      if ((h.lines != 1) || (h.cds != 1)) begin
        fail($sformatf("%s: home-bound read with %0d lines and %0d CompData", what, h.lines,
                       h.cds));
      end
    end else if ((h.lines != 0) || (h.cds != 0)) begin
      fail($sformatf("%s: DMT read with %0d lines and %0d CompData from the home", what, h.lines,
                     h.cds));
    end
    if (!txns[key].got_data) begin
      fail($sformatf("%s: no CompData reached the requester", what));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Full sets with a chosen victim in way 0
  // ---------------------------------------------------------------------------
  typedef enum int {
    VICTIM_SHARED,
    VICTIM_SHARED_PAIR,
    VICTIM_CLEAN_OWNER,
    VICTIM_DIRTY_OWNER,
    VICTIM_SHARED_DIRTY,
    VICTIM_PARTIAL
  } victim_kind_e;

  // Holders are RN-Fs 0 to 3, so requesters from 4 up find the line in I
  task automatic place_victim(input line_t line, input victim_kind_e kind, input int holder);
    int other;
    other = (holder + 1) % 4;
    case (kind)
      VICTIM_SHARED: begin
        cache[holder][line] = CS_SC;
        sf_preload(line, NUM_RNF'(1) << holder, 0, 0, 0);
      end
      VICTIM_SHARED_PAIR: begin
        cache[holder][line] = CS_SC;
        cache[other][line]  = CS_SC;
        sf_preload(line, (NUM_RNF'(1) << holder) | (NUM_RNF'(1) << other), 0, 0, 0);
      end
      VICTIM_CLEAN_OWNER: begin
        cache[holder][line] = CS_UC;
        sf_preload(line, NUM_RNF'(1) << holder, 1, holder, 0);
      end
      VICTIM_DIRTY_OWNER: begin
        cache[holder][line] = CS_UD;
        sf_preload(line, NUM_RNF'(1) << holder, 1, holder, 1);
      end
      VICTIM_SHARED_DIRTY: begin
        cache[holder][line] = CS_SD;
        cache[other][line]  = CS_SC;
        sf_preload(line, (NUM_RNF'(1) << holder) | (NUM_RNF'(1) << other), 1, holder, 1);
      end
      default: begin
        cache[holder][line] = CS_UDP;
        sf_preload(line, NUM_RNF'(1) << holder, 1, holder, 1);
      end
    endcase
  endtask

  task automatic fill_set(input int set, input victim_kind_e kind);
    for (int w = 0; w < SF_WAYS; w++) begin
      place_victim(line_in_set(set, w), (w == 0) ? kind : VICTIM_SHARED, (set + w) % 4);
    end
  endtask

  function automatic bit owner_kind(input victim_kind_e kind);
    return !(kind inside {VICTIM_SHARED, VICTIM_SHARED_PAIR});
  endfunction

  function automatic string op_name(input logic [REQ_OPCODE_W-1:0] opcode);
    req_opcode_e op;
    op = req_opcode_e'(opcode);
    return op.name();
  endfunction

  // Victim gone from every cache and from the filter, and written if dirty
  task automatic expect_victim_gone(input string what, input line_t victim,
                                    input victim_kind_e kind);
    for (int r = 0; r < NUM_RNF; r++) begin
      if (state_of(r, victim) != CS_I) begin
        fail($sformatf("%s: RN %0d still holds the victim in %s", what, r,
                       state_of(r, victim).name()));
      end
    end
    expect_filter(victim, 0);
    if ((count_mem(victim, MEM_WRITE_FULL) + count_mem(victim, MEM_WRITE_PTL))
        != ((kind inside {VICTIM_DIRTY_OWNER, VICTIM_SHARED_DIRTY, VICTIM_PARTIAL}) ? 1 : 0)) begin
      fail($sformatf("%s: victim written %0d times", what,
                     count_mem(victim, MEM_WRITE_FULL) + count_mem(victim, MEM_WRITE_PTL)));
    end
    if ((kind == VICTIM_PARTIAL) && (count_mem(victim, MEM_WRITE_PTL) != 1)) begin
      fail($sformatf("%s: partial victim not written with WriteNoSnpPtl", what));
    end
  endtask

  // Requester now sole owner of the new line
  task automatic expect_owner(input string what, input int key, input bit dirty = 0);
    int src;
    src = txns[key].src;
    expect_state(src, txns[key].line, (txns[key].opcode == REQ_MAKE_UNIQUE) ? CS_UD
                 : (txns[key].opcode == REQ_CLEAN_UNIQUE) ? CS_UCE : CS_UC);
    expect_filter(txns[key].line, 1, NUM_RNF'(1) << src, 1, src, dirty);
  endtask

  // Delay of the DMT read of a miss into an invalid way, from its allocation
  task automatic reference_delay(output int delay);
    int k;
    send(5, REQ_READ_SHARED, LINE_C, k);
    wait_quiet();
    delay = hist[k].read_cycle - txns[k].alloc_cycle;
    if ((hist[k].reads != 1) || (hist[k].read_kind != MEM_READ_DMT)) begin
      fail("invalid-way miss did not send one DMT read");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Idle miss into a full set: line, read and snoop all in the decision's cycle
  // ---------------------------------------------------------------------------
  task automatic test_early_idle();
    logic [REQ_OPCODE_W-1:0] ops  [3] = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_UNIQUE};
    victim_kind_e            kinds[4] = '{
        VICTIM_CLEAN_OWNER, VICTIM_SHARED_PAIR, VICTIM_DIRTY_OWNER, VICTIM_SHARED
    };
    int                      delay;
    int                      set;
    reset_dut();
    hist_reset();
    reference_delay(delay);
    $display("early_idle: invalid-way miss sends its DMT read %0d cycles after allocation", delay);

    set = 4;
    foreach (ops[o]) begin
      foreach (kinds[v]) begin
        int    k;
        int    due;
        line_t fresh;
        line_t victim;
        hist_t h;
        string what;
        set++;
        fill_set(set, kinds[v]);
        victim = line_in_set(set, 0);
        fresh  = line_in_set(set, 40);
        what   = $sformatf("%s over %s", op_name(ops[o]), kinds[v].name());
        send(4 + (set % 4), ops[o], fresh, k);
        wait_quiet();
        h   = hist[k];
        due = txns[k].alloc_cycle + delay;
        if (!h.victim || (h.bi_idx < TRACKERS) || (h.victim_line != victim)) begin
          fail($sformatf("%s: no back-invalidation of the way 0 victim", what));
          continue;
        end
        if (h.bi_job_cycle != due) begin
          fail($sformatf("%s: SnpCleanInvalid job %0d cycles after allocation, expected %0d", what,
                         h.bi_job_cycle - txns[k].alloc_cycle, delay));
        end
        if (owner_kind(kinds[v]) && (h.bi_line_cycle != due)) begin
          fail($sformatf("%s: back-invalidation line %0d cycles after allocation, expected %0d",
                         what, h.bi_line_cycle - txns[k].alloc_cycle, delay));
        end
        if (!owner_kind(kinds[v]) && (h.bi_line_cycle >= 0)) begin
          fail($sformatf("%s: back-invalidation of a victim without owner took a line", what));
        end
        if (!h.line_second || (h.lines != 1) || (h.line_cycle != due)) begin
          fail($sformatf("%s: own line on the %s port at +%0d, expected the second port at +%0d",
                         what, h.line_second ? "second" : "usual",
                         h.line_cycle - txns[k].alloc_cycle, delay));
        end
        if ((h.reads != 1) || (h.read_kind != MEM_READ_HOME) || (h.read_cycle != due)) begin
          fail($sformatf("%s: %0d reads, first %s at +%0d, expected MEM_READ_HOME at +%0d", what,
                         h.reads, h.read_kind.name(), h.read_cycle - txns[k].alloc_cycle, delay));
        end
        expect_one_read(what, k);
        expect_data(k, RESP_UC);
        expect_owner(what, k);
        expect_victim_gone(what, victim, kinds[v]);
        $display({"early_idle: %s, job +%0d, BI line %s, own line +%0d, home read +%0d, ",
                  "handover +%0d, CompData +%0d"}, what, h.bi_job_cycle - txns[k].alloc_cycle,
                 (h.bi_line_cycle >= 0) ? $sformatf("+%0d", h.bi_line_cycle - txns[k].alloc_cycle)
                 : "none", h.line_cycle - txns[k].alloc_cycle, h.read_cycle - txns[k].alloc_cycle,
                 h.handover_cycle - txns[k].alloc_cycle, h.cd_cycle - txns[k].alloc_cycle);
      end
    end
    if (errs_logged != 0) begin
      fail("error logged");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Read data in long before the handover: CompData waits for the way
  // ---------------------------------------------------------------------------
  task automatic test_early_hold();
    victim_kind_e            kinds[3] = '{VICTIM_DIRTY_OWNER, VICTIM_PARTIAL, VICTIM_SHARED_DIRTY};
    logic [REQ_OPCODE_W-1:0] ops  [3] = '{REQ_READ_UNIQUE, REQ_READ_SHARED, REQ_READ_CLEAN};
    foreach (kinds[v]) begin
      int    k;
      int    set;
      int    start;
      line_t fresh;
      line_t victim;
      hist_t h;
      string what;
      bit    flag;
      reset_dut();
      hist_reset();
      set    = 20 + v;
      victim = line_in_set(set, 0);
      fresh  = line_in_set(set, 40);
      what   = $sformatf("%s over %s", op_name(ops[v]), kinds[v].name());
      fill_set(set, kinds[v]);

      // Read data returns while the summary is held
      snp_hold = 1;
      send(6, ops[v], fresh, k, 0, 1);
      start = cycle;
      while ((hist[k].rd_done_cycle < 0) && (cycle - start < 200)) begin
        @(posedge clk);
      end
      if (hist[k].rd_done_cycle < 0) begin
        fail($sformatf("%s: home-bound read data never returned", what));
      end
      repeat (80) @(posedge clk);
      if ((hist[k].cd_cycle >= 0) || (hist[k].up_cycle >= 0) || txns[k].got_data) begin
        fail($sformatf("%s: CompData or filter write while the snoop summary is held", what));
      end

      // Summary in, the victim's write Comp held back
      mem_latency = 60;
      @(negedge clk);
      snp_hold = 0;
      start = cycle;
      while ((hist[k].bi_writes == 0) && (cycle - start < 200)) begin
        @(posedge clk);
      end
      if (hist[k].bi_writes == 0) begin
        fail($sformatf("%s: dirty victim not written", what));
      end
      @(negedge clk);
      up_stall = 1;
      while ((hist[k].bi_comps == 0) && (cycle - start < 400)) begin
        @(posedge clk);
      end
      if ((hist[k].cd_cycle >= 0) || txns[k].got_data) begin
        fail($sformatf("%s: CompData before the victim's write Comp", what));
      end

      // Way handed over, the filter write held back
      repeat (40) @(posedge clk);
      if ((hist[k].cd_cycle >= 0) || txns[k].got_data) begin
        fail($sformatf("%s: CompData while its filter write is held", what));
      end
      @(negedge clk);
      up_stall = 0;
      start = cycle;
      while (!txns[k].got_data && (cycle - start < 200)) begin
        @(posedge clk);
      end

      // CompAck held: the entry stays
      repeat (40) @(posedge clk);
      if (!dut.live[txns[k].idx]) begin
        fail($sformatf("%s: entry completed before its CompAck", what));
      end
      txns[k].hold_ack = 0;
      wait_quiet();
      mem_latency = 10;

      h = hist[k];
      expect_one_read(what, k);
      if (!early_read(k)) begin
        fail($sformatf("%s: the read was not sent before the handover", what));
      end
      expect_data(k, RESP_UC);
      expect_owner(what, k);
      expect_victim_gone(what, victim, kinds[v]);
      if (!h.line_second || (h.cd_cycle <= h.up_cycle) || (h.up_cycle <= h.handover_cycle)) begin
        fail($sformatf("%s: order of handover %0d, filter write %0d and CompData %0d", what,
                       h.handover_cycle, h.up_cycle, h.cd_cycle));
      end
      $display({"early_hold: %s, read data +%0d, summary +%0d, write Comp +%0d, ",
                "filter write +%0d, CompData +%0d"}, what, h.rd_done_cycle - txns[k].alloc_cycle,
               h.bi_done_cycle - txns[k].alloc_cycle, h.handover_cycle - txns[k].alloc_cycle,
               h.up_cycle - txns[k].alloc_cycle, h.cd_cycle - txns[k].alloc_cycle);
      if (errs_logged != 0) begin
        fail($sformatf("%s: error logged", what));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Spare-line flag: with DMT on, only a read decided while it is high goes early
  // ---------------------------------------------------------------------------
  // One miss over a clean owner, answered after 30 cycles
  task automatic spare_case(input string what, input int set, input int delay, input bit early);
    int    k;
    hist_t h;
    fill_set(set, VICTIM_CLEAN_OWNER);
    snp_latency = 30;
    send(4 + (set % 4), REQ_READ_SHARED, line_in_set(set, 40), k);
    wait_quiet();
    snp_latency = 6;
    h = hist[k];
    expect_one_read(what, k);
    expect_data(k, RESP_UC);
    expect_owner(what, k);
    expect_victim_gone(what, line_in_set(set, 0), VICTIM_CLEAN_OWNER);
    if (early) begin
      if ((h.read_kind != MEM_READ_HOME) || (h.read_cycle != txns[k].alloc_cycle + delay)
          || !h.line_second) begin
        fail($sformatf("%s: %s %0d cycles after allocation, expected MEM_READ_HOME at %0d", what,
                       h.read_kind.name(), h.read_cycle - txns[k].alloc_cycle, delay));
      end
    end else begin
      if ((h.read_kind != MEM_READ_DMT) || (h.read_cycle <= h.handover_cycle) || (h.lines != 0))
      begin
        fail($sformatf("%s: %s at +%0d with %0d lines, handover at +%0d, expected DMT after it",
                       what, h.read_kind.name(), h.read_cycle - txns[k].alloc_cycle, h.lines,
                       h.handover_cycle - txns[k].alloc_cycle));
      end
    end
    $display("early_spare: %s, %s +%0d, handover +%0d", what, h.read_kind.name(),
             h.read_cycle - txns[k].alloc_cycle, h.handover_cycle - txns[k].alloc_cycle);
  endtask

  // Misses over shared victims with every summary held, so each early read
  // keeps its line. The flag stays high while half the lines are free.
  task automatic spare_fill();
    localparam int MISSES = DATA_LINES / 2 + 4;
    int keys[MISSES];
    int early_count;
    int expected;
    expected = DATA_LINES - DATA_LINES / 2 + 1;
    snp_hold = 1;
    for (int i = 0; i < MISSES; i++) begin
      fill_set(40 + i, VICTIM_SHARED);
      send(4 + (i % 4), REQ_READ_SHARED, line_in_set(40 + i, 40), keys[i]);
      repeat (6) @(posedge clk);
    end
    repeat (60) @(posedge clk);
    early_count = 0;
    for (int i = 0; i < MISSES; i++) begin
      if (hist[keys[i]].reads != 0) begin
        early_count++;
        if ((i >= expected) || (hist[keys[i]].read_kind != MEM_READ_HOME)) begin
          fail($sformatf("spare fill: miss %0d read memory with %0d lines in use", i,
                         DATA_LINES - free_lines));
        end
      end else if (i < expected) begin
        fail($sformatf("spare fill: miss %0d did not read early with %0d lines free", i,
                       DATA_LINES - i));
      end
    end
    @(negedge clk);
    snp_hold = 0;
    wait_quiet();
    for (int i = 0; i < MISSES; i++) begin
      string what;
      what = $sformatf("spare fill miss %0d", i);
      expect_one_read(what, keys[i]);
      expect_data(keys[i], RESP_UC);
      if ((i >= expected) && ((hist[keys[i]].read_kind != MEM_READ_DMT)
                              || (hist[keys[i]].read_cycle <= hist[keys[i]].handover_cycle))) begin
        fail($sformatf("%s: expected a DMT read after the handover", what));
      end
    end
    $display("early_spare: %0d misses with summaries held, %0d read early, expected %0d",
             MISSES, early_count, expected);
  endtask

  task automatic test_early_spare();
    int delay;
    reset_dut(1, 0);
    hist_reset();
    reference_delay(delay);
    spare_force = 0;
    spare_case("DMT on, flag low", 5, delay, 0);
    spare_force = 1;
    spare_case("DMT on, flag high", 6, delay, 1);
    spare_force = -1;
    spare_case("DMT on, flag from lines", 7, delay, 1);

    reset_dut(0, 0);
    hist_reset();
    spare_force = 0;
    spare_case("DMT off, flag low", 8, delay, 1);
    spare_force = 1;
    spare_case("DMT off, flag high", 9, delay, 1);
    spare_force = -1;

    // Holding more misses than the lines allow needs more entries than the
    // reduced size has
    if ((TRACKERS >= DATA_LINES) && (BI_ENTRIES >= DATA_LINES / 2 + 4)) begin
      reset_dut(1, 0);
      hist_reset();
      spare_fill();
    end
    if (errs_logged != 0) begin
      fail("error logged");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Second line port refused or not offered: one line and one read, later
  // ---------------------------------------------------------------------------
  task automatic expect_late_line(input string what, input int key, input int delay);
    hist_t h;
    h = hist[key];
    expect_one_read(what, key);
    if ((h.lines != 1) || h.line_second || (h.line_cycle <= txns[key].alloc_cycle + delay)) begin
      fail($sformatf("%s: %0d lines, last on the %s port at +%0d", what, h.lines,
                     h.line_second ? "second" : "usual", h.line_cycle - txns[key].alloc_cycle));
    end
    if ((h.read_kind != MEM_READ_HOME) || (h.read_cycle < h.line_cycle)) begin
      fail($sformatf("%s: %s at %0d, its line at %0d", what, h.read_kind.name(),
                     h.read_cycle - txns[key].alloc_cycle, h.line_cycle - txns[key].alloc_cycle));
    end
  endtask

  task automatic give_lines(input int count);
    @(negedge clk);
    free_lines += count;
  endtask

  task automatic take_lines(input int count);
    @(negedge clk);
    free_lines -= count;
  endtask

  task automatic test_early_second();
    victim_kind_e kinds[2] = '{VICTIM_CLEAN_OWNER, VICTIM_SHARED_PAIR};
    int           delay;
    int           met;

    // Second port held not ready, summaries held: the line and the read
    // still come before the handover
    reset_dut(1, 0);
    hist_reset();
    reference_delay(delay);
    foreach (kinds[v]) begin
      int    k;
      string what;
      what = $sformatf("second port stalled, %s", kinds[v].name());
      fill_set(10 + v, kinds[v]);
      second_stall = 1;
      snp_hold     = 1;
      send(5, REQ_READ_SHARED, line_in_set(10 + v, 40), k);
      repeat (100) @(posedge clk);
      if ((hist[k].lines != 1) || (hist[k].reads != 1)) begin
        fail($sformatf("%s: %0d lines and %0d reads while the summary is held", what,
                       hist[k].lines, hist[k].reads));
      end
      @(negedge clk);
      snp_hold = 0;
      wait_quiet();
      @(negedge clk);
      second_stall = 0;
      expect_late_line(what, k, delay);
      if (!early_read(k)) begin
        fail($sformatf("%s: read not sent before the handover", what));
      end
      expect_data(k, RESP_UC);
      expect_owner(what, k);
      $display("early_second: %s, line +%0d, read +%0d, handover +%0d", what,
               hist[k].line_cycle - txns[k].alloc_cycle, hist[k].read_cycle - txns[k].alloc_cycle,
               hist[k].handover_cycle - txns[k].alloc_cycle);
    end

    // Out of lines with other entries waiting on the usual port
    reset_dut(0, 0);
    hist_reset();
    begin
      int keys[5];
      string names[5] = '{"ReadNoSnp", "owner-victim miss", "WriteBackFull", "shared-victim miss",
                          "invalid-way miss"};
      take_lines(DATA_LINES - BI_LINES);
      fill_set(12, VICTIM_CLEAN_OWNER);
      fill_set(13, VICTIM_SHARED_PAIR);
      cache[7][LINE_B] = CS_UD;
      sf_preload(LINE_B, NUM_RNF'(1) << 7, 1, 7, 1);
      send(6, REQ_READ_NO_SNP, LINE_A, keys[0], 0, 0, 0);
      send(5, REQ_READ_SHARED, line_in_set(12, 40), keys[1]);
      send(7, REQ_WRITE_BACK_FULL, LINE_B, keys[2]);
      send(4, REQ_READ_UNIQUE, line_in_set(13, 40), keys[3]);
      send(6, REQ_READ_CLEAN, LINE_C, keys[4]);
      repeat (80) @(posedge clk);
      foreach (keys[i]) begin
        if ((hist[keys[i]].lines != 0) || (hist[keys[i]].reads != 0)) begin
          fail($sformatf("%s: line or read with no line free", names[i]));
        end
      end
      for (int n = 0; n < DATA_LINES - BI_LINES; n++) begin
        give_lines(1);
        repeat (3) @(posedge clk);
      end
      wait_quiet();
      foreach (keys[i]) begin
        if (keys[i] == keys[2]) begin
          if ((hist[keys[i]].lines != 1) || !txns[keys[i]].got_dbid) begin
            fail($sformatf("%s: %0d lines", names[i], hist[keys[i]].lines));
          end
        end else begin
          expect_one_read(names[i], keys[i]);
          if ((hist[keys[i]].lines != 1) || hist[keys[i]].line_second) begin
            fail($sformatf("%s: line not taken once on the usual port", names[i]));
          end
        end
      end
      expect_data(keys[1], RESP_UC);
      expect_data(keys[3], RESP_UC);
      expect_data(keys[4], RESP_UC);
    end

    // A pick of the usual port transfers in the decision cycle of a miss
    met = 0;
    for (int offset = -3; offset <= 3; offset++) begin
      int    kx;
      int    km;
      string what;
      reset_dut(0, 0);
      hist_reset();
      what = $sformatf("pick at offset %0d", offset);
      take_lines(DATA_LINES - BI_LINES);
      fill_set(14, VICTIM_SHARED_PAIR);
      send(6, REQ_READ_NO_SNP, LINE_A, kx, 0, 0, 0);
      repeat (20) @(posedge clk);
      send(5, REQ_READ_SHARED, line_in_set(14, 40), km);
      while (cycle < txns[km].alloc_cycle + delay + offset) begin
        @(posedge clk);
      end
      give_lines(DATA_LINES - BI_LINES);
      wait_quiet();
      expect_one_read({what, ", ReadNoSnp"}, kx);
      expect_one_read({what, ", miss"}, km);
      expect_data(km, RESP_UC);
      if (hist[kx].line_cycle == txns[km].alloc_cycle + delay) begin
        met++;
        expect_late_line({what, ", miss"}, km, delay);
      end
      $display("early_second: %s, ReadNoSnp line +%0d, miss line +%0d on the %s port, read +%0d",
               what, hist[kx].line_cycle - txns[km].alloc_cycle,
               hist[km].line_cycle - txns[km].alloc_cycle,
               hist[km].line_second ? "second" : "usual",
               hist[km].read_cycle - txns[km].alloc_cycle);
    end
    if (met == 0) begin
      fail("no pick of the usual port met the decision of a miss");
    end
    if (errs_logged != 0) begin
      fail("error logged");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Errors on the early read, and dataless misses over a valid victim
  // ---------------------------------------------------------------------------
  task automatic test_early_errors();
    logic [REQ_OPCODE_W-1:0] reads [2] = '{REQ_READ_UNIQUE, REQ_READ_CLEAN};
    resp_err_e               errs  [2] = '{RESP_ERR_NDERR, RESP_ERR_DERR};
    logic [REQ_OPCODE_W-1:0] uniques[2] = '{REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE};
    victim_kind_e            kinds [2] = '{VICTIM_CLEAN_OWNER, VICTIM_DIRTY_OWNER};
    int                      set;
    reset_dut();
    hist_reset();
    set = 20;

    // Read data with an error, back well before the handover
    foreach (reads[o]) begin
      foreach (errs[e]) begin
        int    k;
        string what;
        set++;
        what = $sformatf("%s, %s, %s", op_name(reads[o]), errs[e].name(), kinds[e].name());
        fill_set(set, kinds[e]);
        rd_done_err = errs[e];
        snp_latency = 40;
        send(4 + (set % 4), reads[o], line_in_set(set, 40), k);
        wait_quiet();
        rd_done_err = RESP_ERR_OK;
        snp_latency = 6;
        expect_one_read(what, k);
        if (!early_read(k) || (hist[k].rd_done_cycle >= hist[k].handover_cycle)) begin
          fail($sformatf("%s: read not early, or its data not back before the handover", what));
        end
        expect_data(k, RESP_UC, errs[e]);
        expect_owner(what, k);
        expect_victim_gone(what, line_in_set(set, 0), kinds[e]);
      end
    end

    // CleanUnique and MakeUnique: no memory read, Comp after the handover
    foreach (uniques[o]) begin
      foreach (kinds[v]) begin
        int    k;
        line_t fresh;
        string what;
        set++;
        what  = $sformatf("%s over %s", op_name(uniques[o]), kinds[v].name());
        fresh = line_in_set(set, 40);
        fill_set(set, kinds[v]);
        snp_hold = 1;
        send(4 + (set % 4), uniques[o], fresh, k);
        repeat (60) @(posedge clk);
        if (txns[k].got_comp || (hist[k].up_cycle >= 0)) begin
          fail($sformatf("%s: Comp or filter write while the summary is held", what));
        end
        @(negedge clk);
        snp_hold = 0;
        wait_quiet();
        if ((hist[k].reads != 0) || (hist[k].lines != 0)
            || (count_mem(fresh, MEM_READ_HOME) + count_mem(fresh, MEM_READ_DMT) != 0)) begin
          fail($sformatf("%s: %0d memory reads and %0d lines", what, hist[k].reads, hist[k].lines));
        end
        if (!needs_way(hist[k]) || (hist[k].comp_cycle <= hist[k].handover_cycle)) begin
          fail($sformatf("%s: Comp at %0d, handover at %0d", what, hist[k].comp_cycle,
                         hist[k].handover_cycle));
        end
        expect_comp(k, RESP_UC);
        expect_owner(what, k, uniques[o] == REQ_MAKE_UNIQUE);
        expect_victim_gone(what, line_in_set(set, 0), kinds[v]);
      end
    end
    if (errs_logged != 0) begin
      fail("error logged");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random misses into full sets with mixed victims
  // ---------------------------------------------------------------------------
  task automatic test_early_random(input int count);
    localparam int SETS = 24;
    int    dmt;
    int    keys    [$];
    line_t touched [$];
    int    early_count;
    int    late_home;
    int    dmt_reads;
    int    victim_reads;
    int    dataless;
    int    second_lines;
    if (!$value$plusargs("DMT=%d", dmt)) begin
      dmt = 1;
    end
    reset_dut(dmt[0], 0);
    hist_reset();
    random_latency = 1;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        victim_kind_e kind;
        kind = victim_kind_e'($urandom_range(0, 5));
        place_victim(line_in_set(s, w), kind, $urandom_range(0, 3));
        touched.push_back(line_in_set(s, w));
      end
    end
    fork
      begin
        repeat (count * 6) begin
          @(negedge clk);
          up_stall     = ($urandom_range(0, 5) == 0);
          snp_stall    = ($urandom_range(0, 5) == 0);
          mem_stall    = ($urandom_range(0, 5) == 0);
          cd_stall     = ($urandom_range(0, 5) == 0);
          second_stall = ($urandom_range(0, 3) == 0);
        end
        up_stall     = 0;
        snp_stall    = 0;
        mem_stall    = 0;
        cd_stall     = 0;
        second_stall = 0;
      end
      begin
        for (int i = 0; i < count; i++) begin
          int                      k;
          int                      pick;
          line_t                   l;
          logic [REQ_OPCODE_W-1:0] op;
          while ((accepted - released) >= TRACKERS - 2) begin
            @(posedge clk);
          end
          l    = line_in_set($urandom_range(0, SETS - 1), 100 + i);
          pick = $urandom_range(0, 9);
          case (pick)
            0, 1, 2: op = REQ_READ_SHARED;
            3, 4:    op = REQ_READ_CLEAN;
            5, 6:    op = REQ_READ_UNIQUE;
            7:       op = REQ_CLEAN_UNIQUE;
            8:       op = REQ_MAKE_UNIQUE;
            default: op = REQ_READ_SHARED;
          endcase
          send($urandom_range(4, NUM_RNF - 1), op, l, k);
          keys.push_back(k);
          touched.push_back(l);
          repeat ($urandom_range(0, 2)) @(posedge clk);
        end
      end
    join
    wait_quiet(40000);

    early_count  = 0;
    late_home    = 0;
    dmt_reads    = 0;
    victim_reads = 0;
    dataless     = 0;
    second_lines = 0;
    foreach (keys[i]) begin
      string what;
      hist_t h;
      h    = hist[keys[i]];
      what = $sformatf("%s %0d to line %h", op_name(h.opcode), i, h.line);
      if (is_read(h.opcode)) begin
        expect_one_read(what, keys[i]);
        if (needs_way(h)) begin
          victim_reads++;
          if (early_read(keys[i])) begin
            early_count++;
          end else if (h.read_kind == MEM_READ_HOME) begin
            late_home++;
          end
        end
        if (h.read_kind == MEM_READ_DMT) begin
          dmt_reads++;
        end
        if (h.line_second) begin
          second_lines++;
        end
        if (!dmt[0] && (h.read_kind != MEM_READ_HOME)) begin
          fail($sformatf("%s: DMT read with DMT off", what));
        end
        if (dmt[0] && needs_way(h) && (h.spare != (h.read_kind == MEM_READ_HOME))) begin
          fail($sformatf("%s: %s with the spare-line flag %0d at the decision", what,
                         h.read_kind.name(), h.spare));
        end
      end else begin
        dataless++;
        if ((h.reads != 0) || (h.lines != 0) || !txns[keys[i]].got_comp) begin
          fail($sformatf("%s: %0d reads, %0d lines, Comp %0d", what, h.reads, h.lines,
                         txns[keys[i]].got_comp));
        end
      end
    end
    foreach (touched[i]) begin
      check_line(touched[i]);
    end
    if (free_lines != DATA_LINES) begin
      fail($sformatf("%0d data lines not freed", DATA_LINES - free_lines));
    end
    $display({"early_random: %0d requests (%0d dataless), %0d reads over a valid victim, ",
              "%0d early, %0d home-bound after the handover, %0d DMT reads, ",
              "%0d lines on the second port"}, keys.size(), dataless, victim_reads, early_count,
             late_home, dmt_reads, second_lines);
    $display({"early_random: %0d DMT reads and %0d Comps of misses over a valid victim left ",
              "before their filter write was taken"}, dmt_before_write, comp_before_write);
    if ((victim_reads == 0) || (early_count == 0)) begin
      fail("no read over a valid victim went early");
    end
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================
  initial begin
    string name;
    int    count;
    errors   = 0;
    txn_next = 0;
    cycle    = 0;
    if (!$value$plusargs("TEST=%s", name)) begin
      name = "all";
    end
    if (!$value$plusargs("COUNT=%d", count)) begin
      count = 400;
    end
    case (name)
      "rs_miss":      test_rs_miss();
      "ru_sharers":   test_ru_sharers();
      "chain":        test_chain();
      "copy_back":    test_copy_back();
      "evict":        test_evict();
      "back_inv":     test_back_inv();
      "full_set":     test_full_set();
      "sf_busy":      test_sf_busy();
      "set_order":    test_set_order();
      "home_read":    test_home_read();
      "dataless":     test_dataless();
      "dct":          test_dct();
      "excl":         test_excl();
      "cmo_wu":       test_cmo_wu();
      "clean_shared_sd": test_clean_shared_sd();
      "write_clean":  test_write_clean();
      "err_align":    test_err_align();
      "rsp_stall":    test_rsp_stall();
      "send_b2b":     test_send_b2b();
      "errors":       test_errors();
      "atomic":       test_atomic();
      "random":       test_random(count);
      "bi_copy_back": test_bi_copy_back();
      "reset_mid":    test_reset_mid();
      "stream":       test_stream(count);
      "ack_pair":     test_ack_pair();
      "ack_summary":  test_ack_summary();
      "bi_queue":     test_bi_queue();
      "excl_miss":    test_excl_miss();
      "early_idle":   test_early_idle();
      "early_hold":   test_early_hold();
      "early_spare":  test_early_spare();
      "early_second": test_early_second();
      "early_errors": test_early_errors();
      "early_random": test_early_random(count);
      default: begin
        test_rs_miss();
        test_ru_sharers();
        test_chain();
        test_copy_back();
        test_evict();
        test_back_inv();
        test_sf_busy();
        test_home_read();
        test_dataless();
        test_dct();
        test_excl();
        test_cmo_wu();
        test_errors();
        test_atomic();
        test_bi_copy_back();
        test_reset_mid();
        test_ack_pair();
        test_ack_summary();
        test_bi_queue();
        test_excl_miss();
      end
    endcase
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end
