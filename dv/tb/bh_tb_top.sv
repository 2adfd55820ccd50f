// =============================================================================
// bh_tb_top.sv : top-level testbench of the HN-F slice
// =============================================================================

module tb;
  timeunit 1ps;
  timeprecision 1ps;

  import bh_pkg::*;
  import bh_tb_pkg::*;

  // ===========================================================================
  // Size and straps
  // ===========================================================================
  parameter bit REDUCED = 1'b0;
  parameter int HOME_ID = 100;
  parameter int SNF_ID  = 101;

  // Length of the reset that RESET_AT asks for
  parameter int MID_RESET_CYCLES = 16;

  localparam int NUM_RNF    = REDUCED ? RED_NUM_RNF    : FULL_NUM_RNF;
  localparam int SF_SETS    = REDUCED ? RED_SF_SETS    : FULL_SF_SETS;
  localparam int SF_WAYS    = REDUCED ? RED_SF_WAYS    : FULL_SF_WAYS;
  localparam int SF_BANKS   = REDUCED ? RED_SF_BANKS   : FULL_SF_BANKS;
  localparam int TRACKERS   = REDUCED ? RED_TRACKERS   : FULL_TRACKERS;
  localparam int BI_ENTRIES = REDUCED ? RED_BI_ENTRIES : FULL_BI_ENTRIES;
  localparam int DATA_LINES = REDUCED ? RED_DATA_LINES : FULL_DATA_LINES;

  localparam int CLK_HIGH_PS  = 1562;
  localparam int CLK_LOW_PS   = 1563;
  localparam int RESET_CYCLES = 16;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always begin
    #(CLK_LOW_PS) clk = 1'b1;
    #(CLK_HIGH_PS) clk = 1'b0;
  end

  // Reset at start, and once more in mid-traffic when RESET_AT names a cycle
  initial begin
    longint unsigned reset_at;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    if ($value$plusargs("RESET_AT=%d", reset_at)) begin
      repeat (reset_at) @(posedge clk);
      rst_n <= 1'b0;
      repeat (MID_RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // Reset asked for by a test
  always @(posedge clk) begin
    if (reset_request) begin
      reset_request = 1'b0;
      rst_n <= 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================
  bh_tb_link_if req_link (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bh_tb_link_if mem_link (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bh_tb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bh_tb_chan_if #(.W(REQ_FLIT_W)) rxreq (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(RSP_FLIT_W)) rxrsp (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(RSP_FLIT_W)) rxrsp1 (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(DAT_FLIT_W)) rxdat (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(RSP_FLIT_W)) txrsp (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(DAT_FLIT_W)) txdat (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(SNP_FLIT_W)) txsnp (.clk(clk), .rst_n(rst_n));

  bh_tb_chan_if #(.W(REQ_FLIT_W)) mem_txreq (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(DAT_FLIT_W)) mem_txdat (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(RSP_FLIT_W)) mem_rxrsp (.clk(clk), .rst_n(rst_n));
  bh_tb_chan_if #(.W(DAT_FLIT_W)) mem_rxdat (.clk(clk), .rst_n(rst_n));

  // ===========================================================================
  // Device under test
  // ===========================================================================
  bh_hnf #(
      .NUM_RNF   (NUM_RNF),
      .SF_SETS   (SF_SETS),
      .SF_WAYS   (SF_WAYS),
      .SF_BANKS  (SF_BANKS),
      .TRACKERS  (TRACKERS),
      .BI_ENTRIES(BI_ENTRIES),
      .DATA_LINES(DATA_LINES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_id             (NODEID_W'(HOME_ID)),
      .snf_node_id         (NODEID_W'(SNF_ID)),
      .rx_linkactivereq    (req_link.rx_req),
      .rx_linkactiveack    (req_link.rx_ack),
      .tx_linkactivereq    (req_link.tx_req),
      .tx_linkactiveack    (req_link.tx_ack),
      .txsactive           (req_link.sactive_in),
      .rxsactive           (req_link.sactive_out),
      .rxreq_flitpend      (rxreq.flitpend),
      .rxreq_flitv         (rxreq.flitv),
      .rxreq_flit          (rxreq.flit),
      .rxreq_lcrdv         (rxreq.lcrdv),
      .rxrsp0_flitpend     (rxrsp.flitpend),
      .rxrsp0_flitv        (rxrsp.flitv),
      .rxrsp0_flit         (rxrsp.flit),
      .rxrsp0_lcrdv        (rxrsp.lcrdv),
      .rxrsp1_flitpend     (rxrsp1.flitpend),
      .rxrsp1_flitv        (rxrsp1.flitv),
      .rxrsp1_flit         (rxrsp1.flit),
      .rxrsp1_lcrdv        (rxrsp1.lcrdv),
      .rxdat_flitpend      (rxdat.flitpend),
      .rxdat_flitv         (rxdat.flitv),
      .rxdat_flit          (rxdat.flit),
      .rxdat_lcrdv         (rxdat.lcrdv),
      .txrsp_flitpend      (txrsp.flitpend),
      .txrsp_flitv         (txrsp.flitv),
      .txrsp_flit          (txrsp.flit),
      .txrsp_lcrdv         (txrsp.lcrdv),
      .txdat_flitpend      (txdat.flitpend),
      .txdat_flitv         (txdat.flitv),
      .txdat_flit          (txdat.flit),
      .txdat_lcrdv         (txdat.lcrdv),
      .txsnp_flitpend      (txsnp.flitpend),
      .txsnp_flitv         (txsnp.flitv),
      .txsnp_flit          (txsnp.flit),
      .txsnp_lcrdv         (txsnp.lcrdv),
      .mem_rx_linkactivereq(mem_link.rx_req),
      .mem_rx_linkactiveack(mem_link.rx_ack),
      .mem_tx_linkactivereq(mem_link.tx_req),
      .mem_tx_linkactiveack(mem_link.tx_ack),
      .mem_txsactive       (mem_link.sactive_in),
      .mem_rxsactive       (mem_link.sactive_out),
      .mem_txreq_flitpend  (mem_txreq.flitpend),
      .mem_txreq_flitv     (mem_txreq.flitv),
      .mem_txreq_flit      (mem_txreq.flit),
      .mem_txreq_lcrdv     (mem_txreq.lcrdv),
      .mem_txdat_flitpend  (mem_txdat.flitpend),
      .mem_txdat_flitv     (mem_txdat.flitv),
      .mem_txdat_flit      (mem_txdat.flit),
      .mem_txdat_lcrdv     (mem_txdat.lcrdv),
      .mem_rxrsp_flitpend  (mem_rxrsp.flitpend),
      .mem_rxrsp_flitv     (mem_rxrsp.flitv),
      .mem_rxrsp_flit      (mem_rxrsp.flit),
      .mem_rxrsp_lcrdv     (mem_rxrsp.lcrdv),
      .mem_rxdat_flitpend  (mem_rxdat.flitpend),
      .mem_rxdat_flitv     (mem_rxdat.flitv),
      .mem_rxdat_flit      (mem_rxdat.flit),
      .mem_rxdat_lcrdv     (mem_rxdat.lcrdv),
      .psel                (apb.psel),
      .penable             (apb.penable),
      .pwrite              (apb.pwrite),
      .paddr               (apb.paddr),
      .pwdata              (apb.pwdata),
      .prdata              (apb.prdata),
      .pready              (apb.pready),
      .pslverr             (apb.pslverr),
      .irq                 (apb.irq)
  );

  // ===========================================================================
  // Test
  // ===========================================================================
  bh_tb_cfg  cfg;
  bh_tb_env  env;
  bh_tb_test test;

  initial begin
    cfg = new(NUM_RNF, SF_SETS, SF_WAYS, SF_BANKS, TRACKERS, BI_ENTRIES, DATA_LINES, HOME_ID,
              SNF_ID);
    if (cfg.randomize() == 0) $fatal(1, "configuration did not randomize");
    cfg.apply_plusargs();
    cfg.print();
    env = new(cfg, req_link, mem_link, rxreq, rxrsp, rxrsp1, rxdat, txrsp, txdat, txsnp, mem_txreq,
              mem_txdat, mem_rxrsp, mem_rxdat, apb);
    map_sets();
    env.build_pools();
    test = new(cfg, env);
    test.run();
    error_count += dut.ref_chk.errors();

    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  end

  // Directed tests need lines of chosen filter sets. At reduced size they are
  // found with the filter's own index function, so they hold whatever the hash.
  function automatic void map_sets();
`ifndef BH_TB_NO_SF_PEEK
    line_t line;
    int    filled;
    int    sets;
    if (!REDUCED) begin
      map_low_sets();
      return;
    end
    sets   = SF_SETS;
    filled = 0;
    line   = line_t'('h10_0000);
    while (filled < sets) begin
      int set;
      set = int'(dut.u_sf.u_peek.set_of(line));
      if (env.add_set_line(set, line)) filled++;
      line++;
    end
`endif
  endfunction

  // At full size only the first MAPPED_SETS sets are mapped, for the tests
  // that pin ways of one set
  localparam int MAPPED_SETS = 16;

  function automatic void map_low_sets();
`ifndef BH_TB_NO_SF_PEEK
    line_t line;
    int    filled;
    if (cfg.test_name.substr(0, 5) != "model_" && cfg.test_name != "set_wait_order") return;
    filled = 0;
    line   = line_t'('h10_0000);
    while (filled < MAPPED_SETS) begin
      int set;
      set = int'(dut.u_sf.u_peek.set_of(line));
      if (set < MAPPED_SETS && env.add_set_line(set, line)) filled++;
      line++;
    end
`endif
  endfunction

  // Watchdog
  longint unsigned run_cycles = 0;

  always @(posedge clk) begin
    run_cycles <= run_cycles + 1;
    if (cfg != null && run_cycles == cfg.cycle_limit)
      $fatal(1, "watchdog: %0d cycles without the end of the test", run_cycles);
  end

  // ===========================================================================
  // Latency monitor
  // ===========================================================================
  longint unsigned monitor_cycle = 0;
  longint unsigned read_shared_seen[logic [NODEID_W+TXNID_W-1:0]];

  always @(posedge clk) begin
    req_flit_t request;
    req_flit_t memory;
    snp_flit_t snoop;
    monitor_cycle <= monitor_cycle + 1;
    if (rst_n === 1'b1) begin
      if (rxreq.flitv === 1'b1) begin
        request = rxreq.flit;
        req_arrival[int'(request.src_id)*4096+int'(request.txn_id)] = monitor_cycle;
        if (request.opcode == REQ_READ_SHARED)
          read_shared_seen[{request.src_id, request.txn_id}] = monitor_cycle;
      end
      if (mem_txreq.flitv === 1'b1) begin
        memory = mem_txreq.flit;
        if (memory.opcode == REQ_READ_NO_SNP &&
            read_shared_seen.exists({memory.return_nid, memory.return_txn_id})) begin
          latency_miss.push_back(
              int'(monitor_cycle - read_shared_seen[{memory.return_nid, memory.return_txn_id}]));
          read_shared_seen.delete({memory.return_nid, memory.return_txn_id});
        end
      end
      if (txsnp.flitv === 1'b1) begin
        snoop = txsnp.flit;
        if (snoop.opcode == SNP_SHARED_FWD &&
            read_shared_seen.exists({snoop.fwd_nid, snoop.fwd_txn_id})) begin
          latency_fwd.push_back(
              int'(monitor_cycle - read_shared_seen[{snoop.fwd_nid, snoop.fwd_txn_id}]));
          read_shared_seen.delete({snoop.fwd_nid, snoop.fwd_txn_id});
        end
      end
    end
  end

  // ===========================================================================
  // Flit log of the victim latency test
  // ===========================================================================
  always @(posedge clk) begin
    req_flit_t request;
    req_flit_t memory;
    snp_flit_t snoop;
    rsp_flit_t answer;
    dat_flit_t data;
    if (rst_n === 1'b1 && flit_log_on) begin
      if (rxreq.flitv === 1'b1) begin
        request = rxreq.flit;
        if (request.opcode == REQ_READ_SHARED)
          logged_requests.push_back('{monitor_cycle, request.addr[ADDR_W-1:LINE_OFFSET_W],
                                      int'(request.src_id), int'(request.txn_id)});
      end
      if (mem_txreq.flitv === 1'b1) begin
        memory = mem_txreq.flit;
        if (memory.opcode == REQ_READ_NO_SNP)
          logged_mem_reads.push_back('{monitor_cycle, memory.addr[ADDR_W-1:LINE_OFFSET_W],
                                       int'(memory.return_nid), int'(memory.return_txn_id)});
      end
      if (txsnp.flitv === 1'b1) begin
        snoop = txsnp.flit;
        if (snoop.opcode == SNP_CLEAN_INVALID)
          logged_snoops.push_back('{monitor_cycle, snoop.addr[ADDR_W-1:LINE_OFFSET_W],
                                    int'(snoop.tgt_id), int'(snoop.txn_id)});
      end
      if (rxrsp.flitv === 1'b1) begin
        answer = rxrsp.flit;
        if (answer.opcode == RSP_SNP_RESP)
          logged_snoop_answers.push_back('{monitor_cycle, '0, int'(answer.src_id),
                                           int'(answer.txn_id)});
      end
      if (rxrsp1.flitv === 1'b1) begin
        answer = rxrsp1.flit;
        if (answer.opcode == RSP_SNP_RESP)
          logged_snoop_answers.push_back('{monitor_cycle, '0, int'(answer.src_id),
                                           int'(answer.txn_id)});
      end
      if (txdat.flitv === 1'b1) begin
        data = txdat.flit;
        if (data.opcode == DAT_COMP_DATA)
          logged_comp_data.push_back('{monitor_cycle, '0, int'(data.tgt_id), int'(data.txn_id)});
      end
    end
  end

  // ===========================================================================
  // Filter superset check
  // ===========================================================================
`ifndef BH_TB_NO_SF_PEEK
  always @(posedge clk) begin
    if (rst_n === 1'b1 && env != null && cfg.sf_check && !env.in_reset &&
        monitor_cycle % 16 == 0) begin
      foreach (env.rnf[a]) begin
        line_t held[$];
        env.rnf[a].valid_lines(held);
        foreach (held[k]) begin
          logic [NUM_RNF-1:0] presence;
          presence = dut.u_sf.u_peek.presence_of(held[k]);
          env.sb.sf_observe(a, held[k], presence[a] === 1'b1);
        end
      end
      env.sb.sf_sweep_done();
    end
  end
`endif

  // ===========================================================================
  // Filter fill check
  // ===========================================================================
  always @(posedge clk) begin
    if (fill_check_ask) begin
      int unsigned present;
      present = 0;
`ifndef BH_TB_NO_SF_PEEK
      for (int n = 0; n < fill_check_lines; n++) begin
        logic [NUM_RNF-1:0] presence;
        presence = dut.u_sf.u_peek.presence_of(fill_check_base + line_t'(n));
        if (presence != '0) present++;
      end
`endif
      fill_check_present = present;
      fill_check_ask     = 1'b0;
      fill_check_done    = 1'b1;
    end
  end

  // ===========================================================================
  // Filter peek of chosen lines
  // ===========================================================================
  always @(posedge clk) begin
    if (peek_ask) begin
      peek_presence.delete();
      peek_owner.delete();
      foreach (peek_line[k]) begin
        logic [127:0] presence;
        int           owner;
        presence = '0;
        owner    = -1;
`ifndef BH_TB_NO_SF_PEEK
        presence[NUM_RNF-1:0] = dut.u_sf.u_peek.presence_of(peek_line[k]);
        if (dut.u_sf.u_peek.owner_of(peek_line[k]) >> $clog2(NUM_RNF) != 0)
          owner = int'(dut.u_sf.u_peek.owner_of(peek_line[k])) % NUM_RNF;
`endif
        peek_presence.push_back(presence);
        peek_owner.push_back(owner);
      end
      peek_ask  = 1'b0;
      peek_done = 1'b1;
    end
  end

  // ===========================================================================
  // Flits that meet in one cycle on RXRSP0, RXRSP1 and RXDAT
  // ===========================================================================
  always @(posedge clk) begin
    rsp_flit_t first;
    rsp_flit_t second;
    dat_flit_t data;
    bit        both;
    bit        with_data;
    if (rst_n === 1'b1) begin
      first     = rxrsp.flit;
      second    = rxrsp1.flit;
      data      = rxdat.flit;
      both      = rxrsp.flitv === 1'b1 && rxrsp1.flitv === 1'b1 &&
                  first.opcode != RSP_LCRD_RETURN && second.opcode != RSP_LCRD_RETURN;
      with_data = rxdat.flitv === 1'b1 &&
                  data.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL};
      if (both && first.opcode == RSP_COMP_ACK && second.opcode == RSP_COMP_ACK) meet_two_acks++;
      if (both && first.txn_id == second.txn_id &&
          ((first.opcode == RSP_COMP_ACK &&
            second.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) ||
           (second.opcode == RSP_COMP_ACK &&
            first.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED})))
        meet_ack_snoop++;
      if (both && with_data && first.opcode == RSP_SNP_RESP && second.opcode == RSP_SNP_RESP &&
          first.txn_id == second.txn_id && data.txn_id == first.txn_id)
        meet_triple++;
      if (rxrsp.flitv === 1'b1 && with_data && first.opcode == RSP_SNP_RESP &&
          data.txn_id == first.txn_id)
        meet_resp_data++;
    end
  end

  // ===========================================================================
  // Port assertions
  // ===========================================================================
  property pend_before_valid(logic pend, logic valid);
    @(posedge clk) disable iff (rst_n !== 1'b1) valid |-> $past(pend);
  endproperty

  txrsp_pend_a : assert property (pend_before_valid(txrsp.flitpend, txrsp.flitv));
  txdat_pend_a : assert property (pend_before_valid(txdat.flitpend, txdat.flitv));
  txsnp_pend_a : assert property (pend_before_valid(txsnp.flitpend, txsnp.flitv));
  mem_txreq_pend_a : assert property (pend_before_valid(mem_txreq.flitpend, mem_txreq.flitv));
  mem_txdat_pend_a : assert property (pend_before_valid(mem_txdat.flitpend, mem_txdat.flitv));

  // Outputs stay low through reset, from the first reset cycle on
  reset_quiet_a : assert property (
    @(posedge clk) (rst_n === 1'b0 && $past(rst_n) === 1'b0) |->
      !(rxreq.lcrdv || rxrsp.lcrdv || rxrsp1.lcrdv || rxdat.lcrdv || mem_rxrsp.lcrdv || mem_rxdat.lcrdv ||
        req_link.rx_ack || req_link.tx_req || mem_link.rx_ack || mem_link.tx_req ||
        txrsp.flitv || txdat.flitv || txsnp.flitv || mem_txreq.flitv || mem_txdat.flitv ||
        txrsp.flitpend || txdat.flitpend || txsnp.flitpend || mem_txreq.flitpend ||
        mem_txdat.flitpend || req_link.sactive_in || mem_link.sactive_in || apb.pready ||
        apb.pslverr || apb.irq)
  );

  sactive_a : assert property (
    @(posedge clk) (rst_n === 1'b1 && $past(rst_n) === 1'b1) |->
      (req_link.sactive_in === 1'b1 && mem_link.sactive_in === 1'b1)
  );

endmodule
