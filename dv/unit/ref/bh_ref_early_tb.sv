// =============================================================================
// bh_ref_early_tb.sv : reference checker against early-read flit sequences
// =============================================================================

module bh_ref_early_tb;
  import bh_pkg::*;
  import bh_ref_pkg::*;

  localparam int RNFS       = 8;
  localparam int TRACKERS   = 16;
  localparam int BI_ENTRIES = 4;
  localparam int SETS       = 64;
  localparam int FIRST_BI   = TRACKERS;

  localparam logic [NODEID_W-1:0] HOME = 7'd100;
  localparam logic [NODEID_W-1:0] SNF  = 7'd101;

  // Lines 0x40 and 0x83 share filter set 1 at this size, 0x82 is in set 0
  localparam line_t VICTIM     = line_t'('h83);
  localparam line_t MISS       = line_t'('h40);
  localparam line_t OTHER_SET  = line_t'('h82);

  localparam logic [LINE_BITS-1:0] PATTERN = {8{64'h0123_4567_89AB_CDEF}};

  bh_ref_home home;
  int         failures;
  ref_msg     queued[$];
  longint     queued_key[$];

  // ===========================================================================
  // Flits
  // ===========================================================================
  // The model takes flits in cycle order, and in the order they were made
  // within a cycle
  function automatic void deliver(ref_msg m);
    queued.push_back(m);
    queued_key.push_back(m.cycle * 1000 + longint'(queued.size()));
  endfunction

  function automatic void run_queued();
    int order[$];
    for (int k = 0; k < queued.size(); k++) order.push_back(k);
    order.sort() with (queued_key[item]);
    foreach (order[k]) home.handle(queued[order[k]]);
    queued.delete();
    queued_key.delete();
  endfunction

  function automatic void request(longint at, int source, int txn, line_t line);
    ref_msg m = new(CH_RXREQ, at);
    m.req              = '0;
    m.req.tgt_id       = HOME;
    m.req.src_id       = NODEID_W'(source);
    m.req.txn_id       = TXNID_W'(txn);
    m.req.opcode       = REQ_READ_SHARED;
    m.req.size         = SIZE_W'(6);
    m.req.addr         = {line, 6'b0};
    m.req.allow_retry  = 1'b1;
    m.req.exp_comp_ack = 1'b1;
    deliver(m);
  endfunction

  // A DMT read names its requester, a home-bound read names the home
  function automatic void memory_read(longint at, int dbid, line_t line, int return_node,
                                      int return_txn, logic [RESP_W-1:0] state);
    ref_msg m = new(CH_MEM_TXREQ, at);
    m.req               = '0;
    m.req.tgt_id        = SNF;
    m.req.src_id        = HOME;
    m.req.txn_id        = TXNID_W'(dbid);
    m.req.opcode        = REQ_READ_NO_SNP;
    m.req.size          = SIZE_W'(6);
    m.req.addr          = {line, 6'b0};
    m.req.return_nid    = NODEID_W'(return_node);
    m.req.return_txn_id = TXNID_W'(return_txn);
    m.req.dmt_resp      = state;
    deliver(m);
  endfunction

  function automatic void snoop(longint at, int dbid, int target, line_t line);
    ref_msg m = new(CH_TXSNP, at);
    m.snp        = '0;
    m.snp.tgt_id = NODEID_W'(target);
    m.snp.src_id = HOME;
    m.snp.txn_id = TXNID_W'(dbid);
    m.snp.opcode = SNP_CLEAN_INVALID;
    m.snp.addr   = {line, 6'b0};
    deliver(m);
  endfunction

  function automatic void response(longint at, logic [RSP_OPCODE_W-1:0] opcode, int source,
                                   int dbid);
    ref_msg m = new(CH_RXRSP, at);
    m.rsp        = '0;
    m.rsp.tgt_id = HOME;
    m.rsp.src_id = NODEID_W'(source);
    m.rsp.txn_id = TXNID_W'(dbid);
    m.rsp.opcode = opcode;
    m.rsp.resp   = RESP_I;
    deliver(m);
  endfunction

  function automatic void memory_write(longint at, int dbid, line_t line);
    ref_msg m = new(CH_MEM_TXREQ, at);
    m.req        = '0;
    m.req.tgt_id = SNF;
    m.req.src_id = HOME;
    m.req.txn_id = TXNID_W'(dbid);
    m.req.opcode = REQ_WRITE_NO_SNP_FULL;
    m.req.size   = SIZE_W'(6);
    m.req.addr   = {line, 6'b0};
    deliver(m);
  endfunction

  function automatic void memory_response(longint at, logic [RSP_OPCODE_W-1:0] opcode, int dbid,
                                          int write_id);
    ref_msg m = new(CH_MEM_RXRSP, at);
    m.rsp        = '0;
    m.rsp.tgt_id = HOME;
    m.rsp.src_id = SNF;
    m.rsp.txn_id = TXNID_W'(dbid);
    m.rsp.opcode = opcode;
    m.rsp.dbid   = TXNID_W'(write_id);
    deliver(m);
  endfunction

  // Both halves of a line: memory read data, CompData from the home, snoop
  // data from RN-F 2 and memory write data
  function automatic void line_data(longint at, chan_e chan, int target, int txn, int dbid,
                                    logic [RESP_W-1:0] state);
    for (int half = 0; half < 2; half++) begin
      ref_msg m = new(chan, at + half);
      m.dat            = '0;
      m.dat.tgt_id     = NODEID_W'(target);
      m.dat.txn_id     = TXNID_W'(txn);
      m.dat.resp       = state;
      case (chan)
        CH_MEM_RXDAT: begin
          m.dat.src_id   = SNF;
          m.dat.home_nid = HOME;
          m.dat.opcode   = DAT_COMP_DATA;
          m.dat.dbid     = TXNID_W'(dbid);
        end
        CH_RXDAT: begin
          m.dat.src_id = 7'd2;
          m.dat.opcode = DAT_SNP_RESP_DATA;
        end
        CH_MEM_TXDAT: begin
          m.dat.src_id = HOME;
          m.dat.opcode = DAT_NON_COPY_BACK_WR_DATA;
        end
        default: begin
          m.dat.src_id   = HOME;
          m.dat.home_nid = HOME;
          m.dat.opcode   = DAT_COMP_DATA;
          m.dat.dbid     = TXNID_W'(dbid);
        end
      endcase
      m.dat.data_id    = (half != 0) ? DATA_ID_HIGH : DATA_ID_LOW;
      m.dat.be         = '1;
      m.dat.data       = PATTERN[half*DATA_W+:DATA_W];
      m.dat.data_check = data_check_gen(m.dat.data);
      deliver(m);
    end
  endfunction

  function automatic void dmt_off(longint at);
    ref_msg m = new(CH_CTRL, at);
    m.ctrl                 = '0;
    m.ctrl[CTRL_DCT_EN]    = 1'b1;
    m.ctrl[CTRL_RXRSP1_EN] = 1'b1;
    deliver(m);
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  // RN-F 2 reads the victim line by DMT and holds it in UC
  function automatic void start(string name);
    home           = new(RNFS, TRACKERS, BI_ENTRIES, SETS);
    home.home_id   = HOME;
    home.snf_id    = SNF;
    home.self_test = 1;
    $display("--- %s", name);
    request(10, 2, 1, VICTIM);
    memory_read(16, 0, VICTIM, 2, 1, RESP_UC);
    response(40, RSP_COMP_ACK, 2, 0);
  endfunction

  function automatic void expect_errors(string name, int expected);
    int seen;
    run_queued();
    home.drain_check();
    seen = home.n_errors;
    if (seen != expected) begin
      failures++;
      $error("%s: %0d mismatches, expected %0d", name, seen, expected);
    end else begin
      $display("%s: %0d mismatches as expected", name, seen);
    end
  endfunction

  // RN-F 1 misses on a line of the victim's set. The back-invalidation snoops
  // RN-F 2 at `snoop_at` and RN-F 2 answers at `answer`. The early read sends
  // its ReadNoSnp at `read_at` and its CompData at `data_at`.
  function automatic void early(longint read_at, longint snoop_at, longint answer,
                                longint data_at, line_t line);
    request(100, 1, 5, line);
    snoop(snoop_at, FIRST_BI, 2, VICTIM);
    memory_read(read_at, 1, line, HOME, 1, RESP_I);
    line_data(read_at + 30, CH_MEM_RXDAT, HOME, 1, 1, RESP_I);
    response(answer, RSP_SNP_RESP, 2, FIRST_BI);
    line_data(data_at, CH_TXDAT, 1, 5, 1, RESP_UC);
    response(data_at + 10, RSP_COMP_ACK, 1, 1);
  endfunction

  initial begin
    // Early read served after the victim's answer, beside or apart from its snoop
    start("early read in order");
    early(106, 106, 120, 150, MISS);
    expect_errors("early read in order", 0);

    start("early read ahead of its snoop");
    early(106, 112, 120, 150, MISS);
    expect_errors("early read ahead of its snoop", 0);

    // CompData before the answer: the unpaired cause check and the pair check
    start("early CompData before the answer");
    early(106, 106, 200, 150, MISS);
    expect_errors("early CompData before the answer", 2);

    // Home-bound miss whose only back-invalidation is of another set
    start("home-bound read beside another set");
    early(106, 106, 120, 150, OTHER_SET);
    expect_errors("home-bound read beside another set", 1);

    // Home-bound miss with no back-invalidation, DMT on and off
    start("home-bound read into an invalid way");
    request(100, 1, 5, MISS);
    memory_read(106, 1, MISS, HOME, 1, RESP_I);
    line_data(136, CH_MEM_RXDAT, HOME, 1, 1, RESP_I);
    line_data(150, CH_TXDAT, 1, 5, 1, RESP_UC);
    response(160, RSP_COMP_ACK, 1, 1);
    expect_errors("home-bound read into an invalid way", 1);

    start("home-bound read with DMT off");
    dmt_off(50);
    request(100, 1, 5, MISS);
    memory_read(106, 1, MISS, HOME, 1, RESP_I);
    line_data(136, CH_MEM_RXDAT, HOME, 1, 1, RESP_I);
    line_data(150, CH_TXDAT, 1, 5, 1, RESP_UC);
    response(160, RSP_COMP_ACK, 1, 1);
    expect_errors("home-bound read with DMT off", 0);

    // Dirty victim: the CompData must also wait for the Comp of its write
    for (int late = 0; late < 2; late++) begin
      string name;
      name = late ? "early CompData before the victim's write Comp"
                  : "early CompData after the victim's write Comp";
      start(name);
      request(100, 1, 5, MISS);
      snoop(106, FIRST_BI, 2, VICTIM);
      memory_read(106, 1, MISS, HOME, 1, RESP_I);
      line_data(120, CH_RXDAT, HOME, FIRST_BI, 0, RESP_I_PD);
      memory_write(125, FIRST_BI, VICTIM);
      memory_response(130, RSP_DBID_RESP, FIRST_BI, 7);
      line_data(132, CH_MEM_TXDAT, SNF, 7, 0, RESP_I);
      line_data(136, CH_MEM_RXDAT, HOME, 1, 1, RESP_I);
      memory_response(late ? 200 : 140, RSP_COMP, FIRST_BI, 7);
      line_data(150, CH_TXDAT, 1, 5, 1, RESP_UC);
      response(160, RSP_COMP_ACK, 1, 1);
      expect_errors(name, late ? 2 : 0);
    end

    // DMT read of a miss with a valid victim, after and before the answer
    start("DMT read after the answer");
    request(100, 1, 5, MISS);
    snoop(106, FIRST_BI, 2, VICTIM);
    response(120, RSP_SNP_RESP, 2, FIRST_BI);
    memory_read(125, 1, MISS, 1, 5, RESP_UC);
    response(170, RSP_COMP_ACK, 1, 1);
    expect_errors("DMT read after the answer", 0);

    start("DMT read before the answer");
    request(100, 1, 5, MISS);
    snoop(106, FIRST_BI, 2, VICTIM);
    memory_read(110, 1, MISS, 1, 5, RESP_UC);
    response(120, RSP_SNP_RESP, 2, FIRST_BI);
    response(170, RSP_COMP_ACK, 1, 1);
    expect_errors("DMT read before the answer", 1);

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d scenarios wrong", failures);
    $finish;
  end

endmodule
