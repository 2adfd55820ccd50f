// =============================================================================
// bh_tb_test_flows.svh : flow scenarios of the coherence paths
// =============================================================================

  task automatic run_flow_test(string name, output bit found);
    found = 1;
    case (name)
      "udp_snoop_merge":       run_udp_snoop_merge();
      "udp_read_nderr":        run_udp_read_nderr();
      "udp_unique_nderr":      run_udp_unique_nderr();
      "udp_read_derr":         run_udp_read_derr();
      "bi_cross_wb_late_data": run_bi_cross_wb_late_data();
      "err_write_data":        run_err_write_data();
      "err_mem_write":         run_err_mem_write();
      "excl_cu_fail_full_set": run_excl_cu_fail_full_set();
      "wuptl_full_be":         run_wuptl_full_be();
      "wuptl_full_cover":      run_wuptl_full_cover();
      "mem_wdata_fields":      run_mem_wdata_fields();
      default:                 run_early_test(name, found);
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================
  localparam int WRITE_WAIT = 200;

  // CTRL with the given DMT and DCT enables, written while no request is open
  task automatic flow_ctrl(bit dmt, bit dct);
    if (cfg.dmt_on == dmt && cfg.dct_on == dct) return;
    cfg.dmt_en = dmt;
    cfg.dct_en = dct;
    env.apb.write(REG_CTRL, cfg.ctrl_value());
    cfg.dmt_on = dmt;
    cfg.dct_on = dct;
  endtask

  // RN-F 1 in UDP: both RN-F 1 and 2 read the line to SC, then RN-F 1 drops
  // its copy while its CleanUnique is outstanding and stores part of the line
  task automatic make_udp(line_t line, output bit ok);
    agent(1).request(REQ_READ_SHARED, line);
    wait_quiet("first sharer");
    agent(2).request(REQ_READ_SHARED, line);
    wait_quiet("second sharer");
    agent(1).udp_line[line] = 1;
    agent(1).request(REQ_CLEAN_UNIQUE, line);
    wait_quiet("CleanUnique to UDP");
    ok = agent(1).state_of(line) == CS_UDP && agent(2).state_of(line) == CS_I;
    if (!ok)
      tb_error($sformatf("%h: RN-F 1 holds %s and RN-F 2 %s, expected UDP and I", line,
                         state_name(agent(1).state_of(line)), state_name(agent(2).state_of(line))));
  endtask

  // Memory writes of one line in the SN-F log since it was last cleared
  function void line_writes(line_t line, ref bh_tb_mem_op found[$]);
    found.delete();
    foreach (env.snf.write_log[k]) if (env.snf.write_log[k].line == line)
      found.push_back(env.snf.write_log[k]);
  endfunction

  // The slice can write memory after the requester has completed, so the
  // write is waited for, and then its response and any log event
  task automatic wait_mem_write(line_t line, string what);
    bh_tb_mem_op writes[$];
    for (int waited = 0; waited < WRITE_WAIT; waited++) begin
      line_writes(line, writes);
      if (writes.size() > 0) break;
      cycles(1);
    end
    wait_quiet(what);
    cycles(16);
  endtask

  // Exactly one write of the line, of the given kind and byte enables
  task automatic expect_one_write(line_t line, logic [REQ_OPCODE_W-1:0] opcode, line_mask_t be,
                                  line_poison_t poison, string what);
    bh_tb_mem_op writes[$];
    wait_mem_write(line, what);
    line_writes(line, writes);
    if (writes.size() != 1) begin
      tb_error($sformatf("%s: %0d memory writes of %h, expected one", what, writes.size(), line));
      return;
    end
    if (writes[0].req.opcode != opcode || writes[0].be != be || writes[0].poison != poison)
      tb_error($sformatf("%s: memory write %s BE %h poison %b, expected %s BE %h poison %b", what,
                         opcode_name(writes[0].req.opcode), writes[0].be, writes[0].poison,
                         opcode_name(opcode), be, poison));
  endtask

  task automatic expect_no_write(line_t line, string what);
    bh_tb_mem_op writes[$];
    cycles(WRITE_WAIT);
    line_writes(line, writes);
    if (writes.size() != 0)
      tb_error($sformatf("%s: %0d memory writes of %h, expected none", what, writes.size(), line));
  endtask

  // Bytes of poisoned granules are not compared
  function void expect_memory(line_t line, line_data_t data, line_poison_t poison, string what);
    line_data_t keep;
    keep = ~poison_bits(poison);
    if ((env.snf.read_mem(line) & keep) != (data & keep))
      tb_error($sformatf("%s: memory line %h\n  seen     %h\n  expected %h", what, line,
                         env.snf.read_mem(line), data));
    if (env.snf.read_poison(line) != poison)
      tb_error($sformatf("%s: memory poison of %h is %b, expected %b", what, line,
                         env.snf.read_poison(line), poison));
  endfunction

  function line_data_t merge_bytes(line_data_t base, line_data_t top, line_mask_t mask);
    return (base & ~mask_bits(mask)) | (top & mask_bits(mask));
  endfunction

  // Granules with any byte of the mask in the given halves
  function line_poison_t granules_in(line_mask_t mask, bit [1:0] halves);
    line_poison_t hit;
    for (int g = 0; g < GRANULES; g++)
      hit[g] = halves[g / (GRANULES / 2)] && mask[g*8+:8] != '0;
    return hit;
  endfunction

  // Error log after a run with injected errors: one event per injected error,
  // the type bits of those errors, and one of them captured in ERR_INFO
  task automatic check_injected_log();
    logic [APB_DATA_W-1:0] info;
    logic [APB_DATA_W-1:0] count;
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] addr_lo;
    logic [APB_DATA_W-1:0] addr_hi;
    logic [APB_DATA_W-1:0] expected_status;
    int                    expected_count;
    bit                    matched;

    expected_count  = cfg.injected_type.size();
    expected_status = '0;
    foreach (cfg.injected_type[k]) expected_status[cfg.injected_type[k]] = 1'b1;
    env.apb.read(REG_ERR_COUNT, count);
    env.apb.read(REG_IRQ_STATUS, status);
    env.apb.read(REG_ERR_INFO, info);
    env.apb.read(REG_ERR_ADDR_LO, addr_lo);
    env.apb.read(REG_ERR_ADDR_HI, addr_hi);
    tb_info($sformatf("error log: %0d events injected, ERR_COUNT %0d, IRQ_STATUS %h, ERR_INFO %h",
                      expected_count, count, status, info));

    if (count != APB_DATA_W'((expected_count > 'hFFFF) ? 'hFFFF : expected_count))
      tb_error($sformatf("ERR_COUNT %0d after %0d injected errors", count, expected_count));
    if (status != expected_status)
      tb_error($sformatf("IRQ_STATUS %h, expected %h", status, expected_status));
    if (expected_count == 0) begin
      if (info != '0) tb_error($sformatf("ERR_INFO %h with no error injected", info));
      return;
    end
    if (info[0] != 1'b1 || info[1] != (expected_count > 1))
      tb_error($sformatf("ERR_INFO %h: VALID or OVERFLOW wrong after %0d events", info,
                         expected_count));
    matched = 0;
    foreach (cfg.injected_type[k]) begin
      logic [ADDR_W-1:0] addr;
      addr = {cfg.injected_line[k], 6'b0};
      if (info[7:4] == cfg.injected_type[k] && int'(info[14:8]) == cfg.injected_source[k] &&
          addr_lo == addr[31:0] && addr_hi == APB_DATA_W'(addr[ADDR_W-1:32]))
        matched = 1;
    end
    if (!matched)
      tb_error($sformatf("ERR_INFO %h at %h_%h is none of the injected errors", info, addr_hi,
                         addr_lo));
  endtask

  // ===========================================================================
  // A UDP holder under every snoop that can reach it. The merge is checked at
  // the requester and in memory, beside the reference home.
  // ===========================================================================
  typedef enum int {
    MERGE_READ,
    MERGE_NO_WRITE,
    MERGE_PTL_WRITE,
    MERGE_DISCARD,
    MERGE_WRITE_UNIQUE,
    MERGE_ATOMIC
  } merge_e;

  typedef struct {
    logic [REQ_OPCODE_W-1:0] opcode;
    int                      node;
    int                      option;
    bit                      dct;
    logic [SNP_OPCODE_W-1:0] snoop;
    merge_e                  outcome;
  } merge_case_t;

  function merge_case_t merge_case(logic [REQ_OPCODE_W-1:0] opcode, int node, int option,
                                   bit dct, logic [SNP_OPCODE_W-1:0] snoop, merge_e outcome);
    merge_case_t one;
    one.opcode  = opcode;
    one.node    = node;
    one.option  = option;
    one.dct     = dct;
    one.snoop   = snoop;
    one.outcome = outcome;
    return one;
  endfunction

  task automatic run_udp_snoop_merge();
    merge_case_t cases[$];
    int          io;
    if (!cfg.use_io) begin
      tb_error("the test needs the I/O requester");
      return;
    end
    io = cfg.io_id;

    // Request, requester, options, DCT, snoop at the holder, outcome
    cases.push_back(merge_case(REQ_READ_SHARED, 2, 0, 1, SNP_SHARED_FWD, MERGE_READ));
    cases.push_back(merge_case(REQ_READ_SHARED, 3, 0, 0, SNP_SHARED, MERGE_READ));
    cases.push_back(merge_case(REQ_READ_SHARED, 3, OPT_EXCL, 1, SNP_SHARED, MERGE_READ));
    cases.push_back(merge_case(REQ_READ_CLEAN, 2, 0, 1, SNP_SHARED_FWD, MERGE_READ));
    cases.push_back(merge_case(REQ_READ_CLEAN, 4, 0, 0, SNP_CLEAN, MERGE_READ));
    cases.push_back(merge_case(REQ_READ_ONCE, 2, 0, 1, SNP_ONCE, MERGE_READ));
    cases.push_back(merge_case(REQ_READ_ONCE, io, 0, 0, SNP_ONCE, MERGE_READ));
    cases.push_back(merge_case(REQ_READ_UNIQUE, 2, 0, 1, SNP_UNIQUE_FWD, MERGE_NO_WRITE));
    cases.push_back(merge_case(REQ_READ_UNIQUE, 3, 0, 0, SNP_UNIQUE, MERGE_NO_WRITE));
    cases.push_back(merge_case(REQ_CLEAN_SHARED, 2, 0, 1, SNP_CLEAN_SHARED, MERGE_PTL_WRITE));
    cases.push_back(merge_case(REQ_CLEAN_INVALID, io, 0, 1, SNP_CLEAN_INVALID, MERGE_PTL_WRITE));
    cases.push_back(merge_case(REQ_MAKE_INVALID, 3, 0, 1, SNP_MAKE_INVALID, MERGE_DISCARD));
    cases.push_back(merge_case(REQ_MAKE_UNIQUE, 2, 0, 1, SNP_MAKE_INVALID, MERGE_DISCARD));
    cases.push_back(merge_case(REQ_WRITE_UNIQUE_FULL, io, 0, 1, SNP_MAKE_INVALID,
                               MERGE_WRITE_UNIQUE));
    cases.push_back(merge_case(REQ_WRITE_UNIQUE_PTL, 4, 0, 1, SNP_CLEAN_INVALID,
                               MERGE_WRITE_UNIQUE));
    cases.push_back(merge_case(REQ_ATOMIC_STORE + REQ_OPCODE_W'(ATOMIC_EOR), io,
                               atomic_option(3, 16, 0, 0), 1, SNP_CLEAN_INVALID, MERGE_ATOMIC));
    cases.push_back(merge_case(REQ_ATOMIC_LOAD + REQ_OPCODE_W'(ATOMIC_ADD), 3,
                               atomic_option(2, 36, 0, 0), 1, SNP_CLEAN_INVALID, MERGE_ATOMIC));

    foreach (cases[k]) begin
      merge_case_t one;
      line_t       line;
      bit          ok;
      line_data_t  old_line;
      line_data_t  held_data;
      line_mask_t  held;
      line_data_t  merged;
      bh_tb_txn    txn;
      string       what;
      one  = cases[k];
      line = line_t'('h5_1000 + k);
      what = $sformatf("%s from node %0d over UDP (DCT %0d)", opcode_name(one.opcode), one.node,
                       one.dct);
      flow_ctrl(1, 1);
      make_udp(line, ok);
      if (!ok) continue;
      flow_ctrl(1, one.dct);

      old_line  = env.snf.read_mem(line);
      held      = agent(1).lines[line].valid;
      held_data = agent(1).lines[line].data;
      merged    = merge_bytes(old_line, held_data, held);
      env.snf.write_log.delete();
      agent(1).last_snoop.delete(line);

      agent(one.node).request(one.opcode, line, one.option);
      wait_quiet(what);
      txn = agent(one.node).last_done[line];

      if (!agent(1).last_snoop.exists(line) || agent(1).last_snoop[line] != one.snoop)
        tb_error($sformatf("%s: holder saw snoop %0h, expected %0h", what,
                           agent(1).last_snoop.exists(line) ? agent(1).last_snoop[line] : 'hFF,
                           one.snoop));
      if (agent(1).state_of(line) != CS_I)
        tb_error($sformatf("%s: holder left in %s", what, state_name(agent(1).state_of(line))));
      if (txn == null || txn.opcode != one.opcode) begin
        tb_error($sformatf("%s: request did not complete", what));
        continue;
      end
      if (txn.resp_err != ((one.option & OPT_EXCL) != 0 ? RESP_ERR_EXOK : RESP_ERR_OK))
        tb_error($sformatf("%s: RespErr %0d", what, txn.resp_err));

      case (one.outcome)
        // Home-bound read filled around the snooped bytes, then the whole
        // line written back
        MERGE_READ: begin
          if (txn.data != merged || txn.data_src != cfg.home_id)
            tb_error($sformatf("%s: data from node %0d\n  seen     %h\n  expected %h", what,
                               txn.data_src, txn.data, merged));
          expect_one_write(line, REQ_WRITE_NO_SNP_FULL, '1, '0, what);
          expect_memory(line, merged, '0, what);
        end
        // ReadUnique takes the merged line dirty, so memory is not written
        MERGE_NO_WRITE: begin
          if (txn.data != merged || txn.data_src != cfg.home_id || txn.resp != RESP_UD_PD)
            tb_error($sformatf("%s: Resp %0d from node %0d\n  seen     %h\n  expected %h", what,
                               txn.resp, txn.data_src, txn.data, merged));
          expect_no_write(line, what);
          expect_memory(line, old_line, '0, what);
        end
        // Dataless requests write exactly the snooped bytes
        MERGE_PTL_WRITE: begin
          expect_one_write(line, REQ_WRITE_NO_SNP_PTL, held, '0, what);
          expect_memory(line, merged, '0, what);
        end
        // SnpMakeInvalid discards the dirty bytes
        MERGE_DISCARD: begin
          expect_no_write(line, what);
          expect_memory(line, old_line, '0, what);
        end
        // Requester bytes over the snooped bytes, without a memory read
        MERGE_WRITE_UNIQUE: begin
          line_mask_t covered;
          covered = txn.write_mask;
          if (one.opcode == REQ_WRITE_UNIQUE_PTL) covered = covered | held;
          expect_one_write(line, (covered == '1) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL,
                           covered, '0, what);
          expect_memory(line, (one.opcode == REQ_WRITE_UNIQUE_PTL) ?
                        merge_bytes(merged, txn.write_data, txn.write_mask) :
                        txn.write_data, '0, what);
        end
        // The operation runs on the merged line, which is written in full
        default: begin
          expect_one_write(line, REQ_WRITE_NO_SNP_FULL, '1, '0, what);
          expect_memory(line, env.sb.value(line), '0, what);
        end
      endcase
    end

    // Back-invalidation of a UDP line: the victim is the least recent way
    udp_back_invalidation();
    flow_ctrl(1, 1);
  endtask

  // The UDP line is the oldest of a full set, and misses in that set follow
  // until a back-invalidation takes it. The snooped bytes are written with
  // WriteNoSnpPtl.
  task automatic udp_back_invalidation();
    line_t       line;
    bit          ok;
    line_data_t  old_line;
    line_data_t  merged;
    line_mask_t  held;
    int          set;
    set  = 6;
    line = env.set_line(set, 1);
    flow_ctrl(1, 1);
    make_udp(line, ok);
    if (!ok) return;
    fill_set(set, 2, 5, cfg.sf_ways - 1);
    old_line = env.snf.read_mem(line);
    held   = agent(1).lines[line].valid;
    merged = merge_bytes(old_line, agent(1).lines[line].data, held);
    env.snf.write_log.delete();
    agent(1).last_snoop.delete(line);
    for (int tag = 40; tag < 40 + cfg.sf_ways && agent(1).state_of(line) == CS_UDP; tag++) begin
      agent(3).request(REQ_READ_SHARED, env.set_line(set, tag));
      wait_quiet("miss in the full set");
    end
    if (agent(1).state_of(line) != CS_I || !agent(1).last_snoop.exists(line) ||
        agent(1).last_snoop[line] != SNP_CLEAN_INVALID) begin
      tb_error($sformatf("%h: no back-invalidation reached the UDP holder (%s)", line,
                         state_name(agent(1).state_of(line))));
      return;
    end
    expect_one_write(line, REQ_WRITE_NO_SNP_PTL, held, '0, "back-invalidation of UDP");
    expect_memory(line, merged, '0, "back-invalidation of UDP");
  endtask

  // ===========================================================================
  // A merged read over UDP data whose home-bound read returns NDERR. The
  // requester gets NDERR, and only the holder's dirty bytes reach memory, so
  // bytes the slice never had keep their old value.
  // ===========================================================================
  task automatic run_udp_read_nderr();
    logic [REQ_OPCODE_W-1:0] opcodes[4];
    bit                      dct[4];
    opcodes = '{REQ_READ_SHARED, REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_ONCE};
    dct     = '{1, 0, 1, 1};
    foreach (opcodes[k]) begin
      line_t      line;
      bit         ok;
      line_data_t old_line;
      line_data_t merged;
      line_mask_t held;
      bh_tb_txn   txn;
      string      what;
      line = line_t'('h5_2000 + k);
      what = $sformatf("%s over UDP with NDERR (DCT %0d)", opcode_name(opcodes[k]), dct[k]);
      flow_ctrl(1, 1);
      make_udp(line, ok);
      if (!ok) continue;
      flow_ctrl(1, dct[k]);
      old_line = env.snf.read_mem(line);
      held   = agent(1).lines[line].valid;
      merged = merge_bytes(old_line, agent(1).lines[line].data, held);
      env.snf.write_log.delete();

      cfg.mem_nderr_pct = 100;
      agent(3).request(opcodes[k], line);
      wait_quiet(what);
      cfg.mem_nderr_pct = 0;

      txn = agent(3).last_done[line];
      if (txn == null || txn.opcode != opcodes[k] || txn.resp_err != RESP_ERR_NDERR)
        tb_error($sformatf("%s: the requester did not see NDERR", what));
      if (agent(1).state_of(line) != CS_I)
        tb_error($sformatf("%s: holder left in %s", what, state_name(agent(1).state_of(line))));
      expect_one_write(line, REQ_WRITE_NO_SNP_PTL, held, '0, what);
      expect_memory(line, merged, '0, what);
      if ((env.snf.read_mem(line) & ~mask_bits(held)) != (old_line & ~mask_bits(held)))
        tb_error($sformatf("%s: bytes the holder never wrote changed in memory", what));

      // A later read is served from memory and sees the dirty bytes
      agent(4).request(REQ_READ_SHARED, line);
      wait_quiet({what, ": later read"});
    end
    flow_ctrl(1, 1);
  endtask

  // ===========================================================================
  // A merged read over UDP data whose home-bound read returns DERR without
  // Poison. Exactly the granules that memory bytes fill are poisoned, in the
  // CompData, in the write of the merged line and in memory.
  // ===========================================================================
  task automatic run_udp_read_derr();
    logic [REQ_OPCODE_W-1:0] opcodes[3];
    opcodes = '{REQ_READ_SHARED, REQ_READ_CLEAN, REQ_READ_ONCE};
    foreach (opcodes[k]) begin
      line_t        line;
      bit           ok;
      line_data_t   merged;
      line_mask_t   held;
      line_poison_t filled;
      bh_tb_txn     txn;
      string        what;
      line = line_t'('h5_2200 + k);
      what = $sformatf("%s over UDP with DERR", opcode_name(opcodes[k]));
      make_udp(line, ok);
      if (!ok) continue;
      held   = agent(1).lines[line].valid;
      merged = merge_bytes(env.snf.read_mem(line), agent(1).lines[line].data, held);
      filled = '0;
      for (int g = 0; g < GRANULES; g++) filled[g] = held[g*8+:8] != '1;
      env.snf.write_log.delete();

      cfg.poison_expected    = 1;
      cfg.mem_derr_pct       = 100;
      cfg.mem_derr_no_poison = 1;
      agent(3).request(opcodes[k], line);
      wait_quiet(what);
      cfg.mem_derr_pct       = 0;
      cfg.mem_derr_no_poison = 0;

      txn = agent(3).last_done[line];
      if (txn == null || txn.opcode != opcodes[k] || txn.resp_err != RESP_ERR_DERR ||
          txn.poison != filled)
        tb_error($sformatf("%s: CompData RespErr %0d Poison %b, expected DERR and %b", what,
                           (txn == null) ? 2'b0 : txn.resp_err, (txn == null) ? '0 : txn.poison,
                           filled));
      expect_one_write(line, REQ_WRITE_NO_SNP_FULL, '1, filled, what);
      expect_memory(line, merged, filled, what);

      // A clean rewrite leaves the line without poison for the final checks
      void'(agent(3).try_drop(line));
      env.snf.write_log.delete();
      agent(4).request(REQ_MAKE_UNIQUE, line);
      agent(4).request(REQ_WRITE_BACK_FULL, line);
      wait_quiet({what, ": clean rewrite"});
      wait_mem_write(line, {what, ": clean rewrite"});
      expect_memory(line, env.sb.value(line), '0, {what, ": clean rewrite"});
      cfg.poison_expected = 0;
    end
  endtask

  // ===========================================================================
  // ReadUnique over UDP data whose home-bound read returns NDERR. The
  // requester gets NDERR and installs nothing, yet the holder's stores were
  // serialized before the read, so a later read must still return them.
  // ===========================================================================
  task automatic run_udp_unique_nderr();
    bit dct[2];
    dct = '{1, 0};
    foreach (dct[k]) begin
      line_t      line;
      bit         ok;
      line_data_t merged;
      bh_tb_txn   txn;
      string      what;
      line = line_t'('h5_2100 + k);
      what = $sformatf("ReadUnique over UDP with NDERR (DCT %0d)", dct[k]);
      flow_ctrl(1, 1);
      make_udp(line, ok);
      if (!ok) continue;
      flow_ctrl(1, dct[k]);
      merged = merge_bytes(env.snf.read_mem(line), agent(1).lines[line].data,
                           agent(1).lines[line].valid);

      cfg.mem_nderr_pct = 100;
      agent(3).request(REQ_READ_UNIQUE, line);
      wait_quiet(what);
      cfg.mem_nderr_pct = 0;
      txn = agent(3).last_done[line];
      if (txn == null || txn.opcode != REQ_READ_UNIQUE || txn.resp_err != RESP_ERR_NDERR)
        tb_error($sformatf("%s: the requester did not see NDERR", what));

      agent(4).request(REQ_READ_SHARED, line);
      wait_quiet({what, ": later read"});
      txn = agent(4).last_done[line];
      if (txn == null || txn.data != merged)
        tb_error($sformatf("%s: later read lost the holder's bytes\n  seen     %h\n  expected %h",
                           what, (txn == null) ? '0 : txn.data, merged));
    end
    flow_ctrl(1, 1);
  endtask

  // ===========================================================================
  // A back-invalidation against a WriteBackFull whose CopyBackWrData is held
  // after CompDBIDResp. The owner's WriteBack and a miss in the same full set
  // are swept against each other. A snoop of the line between CompDBIDResp
  // and the data would mean two live transactions on one line.
  // ===========================================================================
  task automatic run_bi_cross_wb_late_data();
    int          iterations;
    int unsigned cb_start;
    int unsigned after_dbid;
    int unsigned crossed_early;
    if (!$value$plusargs("ROUNDS=%d", iterations)) iterations = 24;
    cb_start    = agent(1).crossing_count;
    after_dbid     = agent(1).crossing_after_dbid;
    for (int it = 0; it < iterations; it++) begin
      int              set;
      int              offset;
      int              wb_delay;
      int              miss_delay;
      int unsigned     bi_before;
      line_t           y;
      longint unsigned at;
      bh_tb_txn        back;
      set = 20 + it;
      y   = env.set_line(set, 1);

      // RN-F 1 ends in SD on Y, RN-F 2 in SC
      agent(1).request(REQ_READ_UNIQUE, y);
      wait_quiet("owner read");
      void'(agent(1).try_store(y, 1));
      agent(2).request(REQ_READ_SHARED, y);
      wait_quiet("sharer read");
      fill_set(set, 2, 5, cfg.sf_ways - 1);

      // WriteBack from eight cycles after the miss to eight before it, with
      // its data held 4 to 60 cycles
      bi_before  = env.sb.bi_snoops;
      offset     = (it % 17) - 8;
      wb_delay   = (offset > 0) ? offset : 0;
      miss_delay = (offset < 0) ? -offset : 0;
      at         = cycle + 12;
      agent(1).copy_back_delay[y] = 4 + (it * 7) % 57;
      env.schedule(at + longint'(wb_delay), 1, REQ_WRITE_BACK_FULL, y);
      env.schedule(at + longint'(miss_delay), 3, REQ_READ_SHARED, env.set_line(set, 40));
      if (it % 3 == 2) env.schedule(at + 1, 4, REQ_READ_SHARED, y);
      wait_quiet("back-invalidation against a WriteBack with late data");
      expect_back_invalidation(bi_before, "late CopyBack data");
      back = agent(1).last_done[y];
      if (back == null || back.opcode != REQ_WRITE_BACK_FULL)
        tb_error($sformatf("%h: the WriteBack did not complete", y));
      if (agent(1).state_of(y) != CS_I)
        tb_error($sformatf("RN-F 1 still holds %h in %s", y, state_name(agent(1).state_of(y))));
      agent(1).copy_back_delay.delete(y);
    end
    crossed_early = agent(1).crossing_count - cb_start
        - (agent(1).crossing_after_dbid - after_dbid);
    tb_info($sformatf("%0d snoops met the WriteBack before CompDBIDResp, %0d after it",
                      crossed_early, agent(1).crossing_after_dbid - after_dbid));
    if (crossed_early == 0) tb_error("no snoop met the WriteBack in flight");
    if (agent(1).crossing_after_dbid != after_dbid)
      tb_error("a snoop of the line reached the owner between CompDBIDResp and its data");
  endtask

  // ===========================================================================
  // Errors on requester write data: DERR poisons the granules that a flit
  // writes, a DataCheck error poisons the granule of the byte and is logged.
  // Memory and a later read carry the poison, with RespErr OK.
  // ===========================================================================
  task automatic run_err_write_data();
    line_t        line;
    line_data_t   data;
    line_poison_t poison;
    bh_tb_txn     txn;
    if (!cfg.use_io) begin
      tb_error("the test needs the I/O requester");
      return;
    end
    cfg.poison_expected = 1;

    // WriteBackFull with DERR on the lower half
    line = line_t'('h5_3000);
    copy_back_owner(line);
    data = agent(1).lines[line].data;
    agent(1).force_derr[line] = 2'b01;
    env.snf.write_log.delete();
    agent(1).request(REQ_WRITE_BACK_FULL, line);
    wait_quiet("WriteBack with DERR");
    wait_mem_write(line, "WriteBack with DERR");
    expect_memory(line, data, 8'h0F, "WriteBack with DERR");
    expect_no_log("WriteBack with DERR");
    poisoned_read(line, 8'h0F, "read after the DERR WriteBack");

    // WriteCleanFull with a DataCheck error in byte 41, so granule 5
    line = line_t'('h5_3001);
    copy_back_owner(line);
    data = agent(1).lines[line].data;
    agent(1).force_check_byte[line] = 41;
    env.snf.write_log.delete();
    agent(1).request(REQ_WRITE_CLEAN_FULL, line);
    wait_quiet("WriteClean with a DataCheck error");
    wait_mem_write(line, "WriteClean with a DataCheck error");
    expect_memory(line, data, 8'h20, "WriteClean with a DataCheck error");
    expect_logged(ERR_REQ_DATA_CHECK, 1, {line, 6'b0}, "WriteClean with a DataCheck error");
    cfg.forget_injected();
    if (agent(1).state_of(line) != CS_UC)
      tb_error($sformatf("%h: WriteClean left %s", line, state_name(agent(1).state_of(line))));
    void'(agent(1).try_drop(line));
    poisoned_read(line, 8'h20, "read after the WriteClean");

    // WriteUniquePtl from the I/O requester, DERR on the upper half
    line = line_t'('h5_3002);
    env.snf.write_log.delete();
    env.io.force_derr[line] = 2'b10;
    txn = env.io.issue(REQ_WRITE_UNIQUE_PTL, line);
    wait_quiet("WriteUniquePtl with DERR");
    if (txn.resp_err != RESP_ERR_OK) tb_error($sformatf("%s: RespErr %0d", txn.describe(),
                                                        txn.resp_err));
    poison = granules_in(txn.write_mask, 2'b10);
    expect_one_write(line, (txn.write_mask == '1) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL,
                     txn.write_mask, poison, "WriteUniquePtl with DERR");
    expect_memory(line, env.sb.value(line), poison, "WriteUniquePtl with DERR");
    expect_no_log("WriteUniquePtl with DERR");

    // WriteUniqueFull over an SC sharer, DataCheck error in byte 3
    line = line_t'('h5_3003);
    agent(2).request(REQ_READ_SHARED, line);
    wait_quiet("sharer read");
    env.io.force_check_byte[line] = 3;
    env.snf.write_log.delete();
    txn = env.io.issue(REQ_WRITE_UNIQUE_FULL, line);
    wait_quiet("WriteUniqueFull with a DataCheck error");
    wait_mem_write(line, "WriteUniqueFull with a DataCheck error");
    expect_memory(line, env.sb.value(line), 8'h01, "WriteUniqueFull with a DataCheck error");
    expect_logged(ERR_REQ_DATA_CHECK, cfg.io_id, {line, 6'b0},
                  "WriteUniqueFull with a DataCheck error");
    cfg.forget_injected();
    poisoned_read(line, 8'h01, "read after the WriteUniqueFull");

    // Clean rewrites of the poisoned lines for the final memory check
    for (int k = 0; k < 4; k++) begin
      agent(5).request(REQ_READ_UNIQUE, line_t'('h5_3000 + k));
      wait_quiet("owner read");
      void'(agent(5).try_store(line_t'('h5_3000 + k), 1));
      env.snf.write_log.delete();
      agent(5).request(REQ_WRITE_BACK_FULL, line_t'('h5_3000 + k));
      wait_quiet("clean rewrite");
      wait_mem_write(line_t'('h5_3000 + k), "clean rewrite");
      expect_memory(line_t'('h5_3000 + k), env.sb.value(line_t'('h5_3000 + k)), '0,
                    "clean rewrite");
    end
    cfg.poison_expected = 0;
  endtask

  // RN-F 1 owns the line in UD after a ReadUnique and a full store
  task automatic copy_back_owner(line_t line);
    agent(1).request(REQ_READ_UNIQUE, line);
    wait_quiet("owner read");
    void'(agent(1).try_store(line, 1));
    if (agent(1).state_of(line) != CS_UD)
      tb_error($sformatf("%h: RN-F 1 holds %s, expected UD", line,
                         state_name(agent(1).state_of(line))));
  endtask

  // A read of the line by RN-F 3 gets the poison of memory with RespErr OK
  task automatic poisoned_read(line_t line, line_poison_t poison, string what);
    bh_tb_txn txn;
    agent(3).request(REQ_READ_SHARED, line);
    wait_quiet(what);
    txn = agent(3).last_done[line];
    if (txn == null || txn.poison != poison || txn.resp_err != RESP_ERR_OK)
      tb_error($sformatf("%s: Poison %b RespErr %0d, expected %b and OK", what,
                         (txn == null) ? '0 : txn.poison, (txn == null) ? 2'b0 : txn.resp_err,
                         poison));
    void'(agent(3).try_drop(line));
  endtask

  task automatic expect_no_log(string what);
    env.apb.expect_read(REG_ERR_COUNT, '1, '0, {what, ": ERR_COUNT"});
    env.apb.expect_read(REG_ERR_INFO, '1, '0, {what, ": ERR_INFO"});
  endtask

  // ===========================================================================
  // Failed memory writes and a DataCheck error on memory read data. A failed
  // write is logged and the requester is not told. A DataCheck error poisons
  // the granule of the byte in the CompData and is logged.
  // ===========================================================================
  task automatic run_err_mem_write();
    line_t    line;
    bh_tb_txn txn;
    if (!cfg.use_io) begin
      tb_error("the test needs the I/O requester");
      return;
    end
    cfg.poison_expected = 1;

    // WriteBackFull whose memory write fails, with DERR and with NDERR
    for (int pass = 0; pass < 2; pass++) begin
      line = line_t'('h5_4000 + pass);
      copy_back_owner(line);
      env.snf.force_write_err[line] = (pass == 0) ? RESP_ERR_DERR : RESP_ERR_NDERR;
      env.snf.write_log.delete();
      agent(1).request(REQ_WRITE_BACK_FULL, line);
      wait_quiet("failed CopyBack write");
      wait_mem_write(line, "failed CopyBack write");
      if (agent(1).last_done[line].opcode != REQ_WRITE_BACK_FULL)
        tb_error($sformatf("%h: the WriteBack did not complete", line));
      expect_logged(ERR_MEM_WRITE, cfg.snf_id, {line, 6'b0}, "failed CopyBack write");
      cfg.forget_injected();
    end

    // WriteUniquePtl whose write fails: Comp with OK
    line = line_t'('h5_4002);
    env.snf.force_write_err[line] = RESP_ERR_NDERR;
    env.snf.write_log.delete();
    txn = env.io.issue(REQ_WRITE_UNIQUE_PTL, line);
    wait_quiet("failed WriteUnique write");
    wait_mem_write(line, "failed WriteUnique write");
    if (txn.resp_err != RESP_ERR_OK) tb_error($sformatf("%s: RespErr %0d", txn.describe(),
                                                        txn.resp_err));
    expect_logged(ERR_MEM_WRITE, cfg.snf_id, {line, 6'b0}, "failed WriteUnique write");
    cfg.forget_injected();

    // CleanInvalid over a UD owner whose dirty data write fails: Comp with OK
    line = line_t'('h5_4003);
    copy_back_owner(line);
    env.snf.force_write_err[line] = RESP_ERR_DERR;
    env.snf.write_log.delete();
    txn = agent(2).issue(REQ_CLEAN_INVALID, line);
    wait_quiet("failed CleanInvalid write");
    wait_mem_write(line, "failed CleanInvalid write");
    if (txn.resp_err != RESP_ERR_OK) tb_error($sformatf("%s: RespErr %0d", txn.describe(),
                                                        txn.resp_err));
    expect_logged(ERR_MEM_WRITE, cfg.snf_id, {line, 6'b0}, "failed CleanInvalid write");
    cfg.forget_injected();

    // Home-bound reads, with DMT off, whose data has a DataCheck error in
    // byte 20 (granule 2) or byte 63 (granule 7)
    flow_ctrl(0, 1);
    for (int pass = 0; pass < 2; pass++) begin
      line = line_t'('h5_4004 + pass);
      env.snf.force_read_check[line] = (pass == 0) ? 20 : 63;
      poisoned_read(line, (pass == 0) ? 8'h04 : 8'h80, "memory data with a DataCheck error");
      expect_logged(ERR_MEM_DATA_CHECK, cfg.snf_id, {line, 6'b0},
                    "memory data with a DataCheck error");
      cfg.forget_injected();
    end
    flow_ctrl(1, 1);
    cfg.poison_expected = 0;
  endtask

  // ===========================================================================
  // Failing exclusive CleanUnique behind a back-invalidation of its line
  // ===========================================================================
  // Filter entries of the given lines through the filter peek
  task automatic peek_filter(line_t lines[$], ref logic [127:0] presence[$], ref int owner[$]);
    peek_line = lines;
    peek_done = 0;
    peek_ask  = 1;
    while (!peek_done) cycles(1);
    presence = peek_presence;
    owner    = peek_owner;
  endtask

  function logic [127:0] holders_of(line_t line);
    logic [127:0] found;
    found = '0;
    foreach (env.rnf[a]) if (env.rnf[a].state_of(line) != CS_I) found[env.rnf[a].id] = 1'b1;
    return found;
  endfunction

  // RN-Fs 2 and 3 share x in SC and RN-F 1 fills the rest of the set, so x
  // is the victim of RN-F 1's miss on y. RN-F 2 then sends an exclusive
  // CleanUnique of x from an LP whose monitor never held x, 0 to 3 cycles
  // after the miss. Only the back-invalidation of x may snoop, and only x
  // and y may change in the filter. RN-F 1 sends first when both requests
  // leave in one cycle.
  task automatic run_excl_cu_fail_full_set();
    localparam int A = 2;
    localparam int B = 3;
    localparam int C = 1;
    int rounds;
    int y_first_rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 12;
    y_first_rounds = 0;
    for (int r = 0; r < rounds; r++) begin
      int              set;
      int              offset;
      int              lpid;
      bit              y_first;
      line_t           x;
      line_t           y;
      line_t           others[$];
      logic    [127:0] before_presence[$];
      logic    [127:0] after_presence[$];
      int              before_owner[$];
      int              after_owner[$];
      line_t           both[$];
      logic    [127:0] xy_presence[$];
      int              xy_owner[$];
      int unsigned     snoops[4];
      int              bi_first;
      longint unsigned at;
      bh_tb_txn        clean;
      bh_tb_txn        miss;
      string           what;
      set    = 2 + r;
      offset = r % 4;
      lpid   = (r / 4) % 2;
      x      = env.set_line(set, 1);
      y      = env.set_line(set, 40);
      what   = $sformatf("round %0d offset %0d set %0d", r, offset, set);

      agent(A).request(REQ_READ_SHARED, x);
      wait_quiet("first sharer of x");
      agent(B).request(REQ_READ_SHARED, x);
      wait_quiet("second sharer of x");
      if (agent(A).state_of(x) != CS_SC || agent(B).state_of(x) != CS_SC)
        tb_error($sformatf("%s: x %h held in %s and %s, expected SC and SC", what, x,
                           state_name(agent(A).state_of(x)), state_name(agent(B).state_of(x))));
      for (int k = 0; k < cfg.sf_ways - 1; k++) begin
        others.push_back(env.set_line(set, 2 + k));
        agent(C).request(REQ_READ_SHARED, others[k]);
        wait_quiet("set fill");
      end
      peek_filter(others, before_presence, before_owner);

      snoops[A] = agent(A).snoop_count;
      snoops[B] = agent(B).snoop_count;
      snoops[C] = agent(C).snoop_count;
      bi_first = env.sb.bi_snoop_line.size();
      at       = cycle + 2;
      env.schedule(at, C, REQ_READ_SHARED, y);
      env.schedule(at + longint'(offset), A, REQ_CLEAN_UNIQUE, x, OPT_EXCL | lpid * OPT_LPID1);
      wait_quiet("exclusive CleanUnique behind the miss");

      // The answer of the failing exclusive
      clean = agent(A).last_done[x];
      miss  = agent(C).last_done[y];
      if (clean.opcode != REQ_CLEAN_UNIQUE || clean.done_at < at) begin
        tb_error($sformatf("%s: no Comp for the CleanUnique of x", what));
        continue;
      end
      if (clean.comp_resp != RESP_SC || clean.resp_err != RESP_ERR_OK)
        tb_error($sformatf("%s: %s got Resp %0d RespErr %0d, expected SC with OK", what,
                           clean.describe(), clean.comp_resp, clean.resp_err));

      // A CleanUnique that reached the slice first hit x and may pin its way,
      // so the miss on y can then take another victim
      y_first = req_arrival[C*4096+miss.txn_id] < req_arrival[A*4096+clean.txn_id];
      if (y_first) y_first_rounds++;
      for (int k = bi_first; k < env.sb.bi_snoop_line.size(); k++) begin
        if (y_first && env.sb.bi_snoop_line[k] != x)
          tb_error($sformatf("%s: back-invalidation snoop of line %h, only x %h was expected",
                             what, env.sb.bi_snoop_line[k], x));
      end
      if (y_first && env.sb.bi_snoop_line.size() - bi_first != 2)
        tb_error($sformatf("%s: %0d back-invalidation snoops, expected 2 (to the holders of x)", what,
                           env.sb.bi_snoop_line.size() - bi_first));
      if (y_first) begin
        if (agent(A).snoop_count - snoops[A] != 1 || agent(B).snoop_count - snoops[B] != 1 ||
            agent(C).snoop_count - snoops[C] != 0)
          tb_error($sformatf("%s: snoops to the holders of x and the filler: %0d %0d %0d, expected 1 1 0",
                             what, agent(A).snoop_count - snoops[A],
                             agent(B).snoop_count - snoops[B], agent(C).snoop_count - snoops[C]));
      end

      // Filter afterwards: the other lines of the set unchanged and exact,
      // x gone and y held by RN-F 3 alone
      peek_filter(others, after_presence, after_owner);
      foreach (others[k]) begin
        if (y_first && (after_presence[k] != before_presence[k] ||
                        after_owner[k] != before_owner[k]))
          tb_error($sformatf("%s: filter entry of %h changed from %h owner %0d to %h owner %0d",
                             what, others[k], before_presence[k], before_owner[k],
                             after_presence[k], after_owner[k]));
        if (after_presence[k] != holders_of(others[k]))
          tb_error($sformatf("%s: filter lists %h for %h, held by %h", what, after_presence[k],
                             others[k], holders_of(others[k])));
      end
      both.push_back(x);
      both.push_back(y);
      peek_filter(both, xy_presence, xy_owner);
      if (y_first && xy_presence[0] != '0)
        tb_error($sformatf("%s: x %h still listed for %h", what, x, xy_presence[0]));
      if (xy_presence[1] != holders_of(y))
        tb_error($sformatf("%s: filter lists %h for y %h, held by %h", what, xy_presence[1], y,
                           holders_of(y)));
    end
    tb_info($sformatf("%0d of %0d rounds had the miss on y reach the slice first", y_first_rounds,
                      rounds));
    if (y_first_rounds * 4 < rounds * 3)
      tb_error("the miss on y reached the slice first in under three quarters of the rounds");
  endtask

  // ===========================================================================
  // WriteUniquePtl whose bytes cover the line
  // ===========================================================================
  // Requester bytes alone: the I/O requester and an RN-F in I write every
  // byte of a line that no RN-F holds
  task automatic run_wuptl_full_be();
    int rounds;
    int nodes[$];
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 4;
    if (cfg.use_io) nodes.push_back(cfg.io_id);
    nodes.push_back(3);
    for (int r = 0; r < rounds; r++) begin
      foreach (nodes[n]) begin
        line_t    line;
        bh_tb_rnf_agent node;
        string    what;
        line = line_t'('hE_1000 + 16 * r + n);
        node = env.requester(nodes[n]);
        what = $sformatf("WriteUniquePtl with BE all ones from node %0d, line %h", nodes[n], line);
        node.write_mask_next[line] = '1;
        node.request(REQ_WRITE_UNIQUE_PTL, line);
        expect_one_write(line, REQ_WRITE_NO_SNP_FULL, '1, '0, what);
        expect_memory(line, env.sb.value(line), '0, what);
      end
    end
  endtask

  // Requester bytes and the bytes of a UDP holder together cover the line
  task automatic run_wuptl_full_cover();
    int rounds;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
    for (int r = 0; r < rounds; r++) begin
      line_t          line;
      line_mask_t     held;
      line_mask_t     mask;
      bit             ok;
      int             node;
      bh_tb_rnf_agent writer;
      string          what;
      line = line_t'('hE_2000 + r);
      make_udp(line, ok);
      if (!ok) continue;
      held = agent(1).lines[line].valid;

      // Exactly the missing bytes, or those and some of the held ones
      mask = ~held;
      if (r % 2 == 1) mask |= {$urandom(), $urandom()};
      node   = (cfg.use_io && r % 3 != 2) ? cfg.io_id : 3;
      writer = env.requester(node);
      what   = $sformatf("WriteUniquePtl from node %0d over UDP, line %h BE %h held %h", node,
                         line, mask, held);
      writer.write_mask_next[line] = mask;
      env.snf.write_log.delete();
      writer.request(REQ_WRITE_UNIQUE_PTL, line);
      expect_one_write(line, REQ_WRITE_NO_SNP_FULL, '1, '0, what);
      if (agent(1).state_of(line) != CS_I)
        tb_error($sformatf("%s: holder kept %s", what, state_name(agent(1).state_of(line))));
      expect_memory(line, env.sb.value(line), '0, what);
    end
  endtask

  // ===========================================================================
  // Memory writes of every kind, for the fields of the write data
  // ===========================================================================
  // The reference checker compares every flit on the memory port with the
  // fields of its message. This test gives it a write of each kind.
  task automatic run_mem_wdata_fields();
    line_t line;
    bit    ok;

    // WriteUniqueFull and WriteUniquePtl of the I/O requester
    if (cfg.use_io) begin
      line = line_t'('hE_3000);
      env.requester(cfg.io_id).request(REQ_WRITE_UNIQUE_FULL, line);
      expect_one_write(line, REQ_WRITE_NO_SNP_FULL, '1, '0, "WriteUniqueFull");
      line = line_t'('hE_3001);
      env.requester(cfg.io_id).write_mask_next[line] = line_mask_t'(64'h00FF_00FF_00FF_00FF);
      env.requester(cfg.io_id).request(REQ_WRITE_UNIQUE_PTL, line);
      expect_one_write(line, REQ_WRITE_NO_SNP_PTL, line_mask_t'(64'h00FF_00FF_00FF_00FF), '0,
                       "WriteUniquePtl");
    end

    // WriteBackFull of a UD line
    line = line_t'('hE_3002);
    agent(1).request(REQ_READ_UNIQUE, line);
    wait_quiet("owner read");
    void'(agent(1).try_store(line, 1));
    agent(1).request(REQ_WRITE_BACK_FULL, line);
    expect_one_write(line, REQ_WRITE_NO_SNP_FULL, '1, '0, "WriteBackFull of UD");

    // Partial snoop data of a UDP holder, written by a CleanInvalid
    line = line_t'('hE_3003);
    make_udp(line, ok);
    if (ok) begin
      env.snf.write_log.delete();
      agent(3).request(REQ_CLEAN_INVALID, line);
      wait_mem_write(line, "CleanInvalid over UDP");
    end

    // Back-invalidation of a dirty victim
    begin
      int unsigned bi_before;
      line = env.set_line(5, 1);
      agent(1).request(REQ_READ_UNIQUE, line);
      wait_quiet("dirty victim");
      void'(agent(1).try_store(line, 1));
      fill_set(5, 2, 5, cfg.sf_ways - 1);
      bi_before = env.sb.bi_snoops;
      env.snf.write_log.delete();
      agent(3).request(REQ_READ_SHARED, env.set_line(5, 40));
      wait_mem_write(line, "back-invalidation of a dirty line");
      expect_back_invalidation(bi_before, "dirty victim");
    end
  endtask

  `include "bh_tb_test_early.svh"
