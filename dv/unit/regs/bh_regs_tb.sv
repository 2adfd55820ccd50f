// =============================================================================
// bh_regs_tb.sv : register block unit testbench
// =============================================================================

module bh_regs_tb
  import bh_pkg::*;
#(
    parameter bit REDUCED = 1'b0
);

  localparam int NUM_RNF = REDUCED ? RED_NUM_RNF : FULL_NUM_RNF;
  localparam int SF_SETS = REDUCED ? RED_SF_SETS : FULL_SF_SETS;
  localparam int SF_WAYS = REDUCED ? RED_SF_WAYS : FULL_SF_WAYS;
  localparam int SF_BANKS = REDUCED ? RED_SF_BANKS : FULL_SF_BANKS;
  localparam int TRACKERS = REDUCED ? RED_TRACKERS : FULL_TRACKERS;
  localparam int BI_ENTRIES = REDUCED ? RED_BI_ENTRIES : FULL_BI_ENTRIES;
  localparam int DATA_LINES = REDUCED ? RED_DATA_LINES : FULL_DATA_LINES;

  // Values from the register table of the specification
  localparam logic [31:0] CONFIG0_EXPECTED = REDUCED ? 32'h2004_1008 : 32'h2018_6040;
  localparam logic [31:0] CONFIG1_EXPECTED = REDUCED ? 32'h0110_0040 : 32'h0410_1000;

  localparam int NUM_SOURCES = 6;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
    end
  end

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic [  NODEID_W-1:0] node_id;
  logic [  NODEID_W-1:0] snf_node_id;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  bh_cfg_if cfg ();
  bh_err_if err_source[NUM_SOURCES] ();

  bh_regs #(
      .NUM_RNF   (NUM_RNF),
      .SF_SETS   (SF_SETS),
      .SF_WAYS   (SF_WAYS),
      .SF_BANKS  (SF_BANKS),
      .TRACKERS  (TRACKERS),
      .BI_ENTRIES(BI_ENTRIES),
      .DATA_LINES(DATA_LINES)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n ^ glitch),
      .node_id     (node_id),
      .snf_node_id (snf_node_id),
      .psel        (psel ^ glitch),
      .penable     (penable ^ glitch),
      .pwrite      (pwrite ^ glitch),
      .paddr       (paddr ^ {APB_ADDR_W{glitch}}),
      .pwdata      (pwdata ^ {APB_DATA_W{glitch}}),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .cfg         (cfg.regs),
      .err_link_req(err_source[0].log),
      .err_link_mem(err_source[1].log),
      .err_admit   (err_source[2].log),
      .err_tracker (err_source[3].log),
      .err_snp     (err_source[4].log),
      .err_data    (err_source[5].log)
  );

  // ===========================================================================
  // Error sources
  // ===========================================================================
  logic      [NUM_SOURCES-1:0] drive_valid;
  err_type_e                   drive_type  [NUM_SOURCES];
  logic      [     ADDR_W-1:0] drive_addr  [NUM_SOURCES];
  logic      [   NODEID_W-1:0] drive_src   [NUM_SOURCES];
  int                          drive_count [NUM_SOURCES];
  logic      [  ERR_TYPES-1:0] drive_mask  [NUM_SOURCES];

  // Inputs are inverted while glitch is high, in the middle of a cycle
  logic glitch = 1'b0;

  for (genvar source = 0; source < NUM_SOURCES; source++) begin : g_source
    assign err_source[source].valid     = drive_valid[source] ^ glitch;
    assign err_source[source].err_type  = err_type_e'(drive_type[source] ^ {ERR_TYPE_W{glitch}});
    assign err_source[source].addr      = drive_addr[source] ^ {ADDR_W{glitch}};
    assign err_source[source].src_id    = drive_src[source] ^ {NODEID_W{glitch}};
    assign err_source[source].count     =
        (drive_valid[source] ? ERR_EVENTS_W'(drive_count[source]) : '0) ^ {ERR_EVENTS_W{glitch}};
    assign err_source[source].type_mask =
        (drive_valid[source] ? drive_mask[source] : '0) ^ {ERR_TYPES{glitch}};
  end

  // Raise one event on a source in the next cycle
  task automatic post_event(input int source, input err_type_e kind);
    drive_valid[source] <= 1'b1;
    drive_type[source]  <= kind;
    drive_count[source] <= 1;
    drive_mask[source]  <= err_type_bit(1'b1, kind);
    drive_addr[source]  <= {$urandom(), $urandom()};
    drive_src[source]   <= NODEID_W'($urandom());
  endtask

  // Raise count events of the given types on one source in the next cycle.
  // The lowest type is the one the source reports.
  task automatic post_events(input int source, input int count, input logic [ERR_TYPES-1:0] kinds);
    int lowest;
    lowest = 0;
    for (int kind = ERR_TYPES - 1; kind > 0; kind--) begin
      if (kinds[kind]) begin
        lowest = kind;
      end
    end
    drive_valid[source] <= 1'b1;
    drive_type[source]  <= err_type_e'(lowest);
    drive_count[source] <= count;
    drive_mask[source]  <= kinds;
    drive_addr[source]  <= {$urandom(), $urandom()};
    drive_src[source]   <= NODEID_W'($urandom());
  endtask

  task automatic end_events();
    drive_valid <= '0;
  endtask

  // ===========================================================================
  // Reference of the error log
  // ===========================================================================
  // Built from the pins: an ERR_CLEAR or IRQ_STATUS write completes at the
  // edge that ends its access phase, and events of that cycle follow it.
  logic                ref_valid;
  logic                ref_overflow;
  logic [         3:0] ref_type;
  logic [NODEID_W-1:0] ref_src;
  logic [  ADDR_W-1:0] ref_addr;
  int                  ref_count;
  logic [        15:0] ref_irq_status;
  logic [        15:0] ref_irq_enable;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_valid      = 1'b0;
      ref_overflow   = 1'b0;
      ref_type       = '0;
      ref_src        = '0;
      ref_addr       = '0;
      ref_count      = 0;
      ref_irq_status = '0;
      ref_irq_enable = '0;
    end else begin
      int events;
      int best;

      if (psel && penable && pready && pwrite) begin
        if (paddr == 12'h03C && pwdata[0]) begin
          ref_valid    = 1'b0;
          ref_overflow = 1'b0;
          ref_type     = '0;
          ref_src      = '0;
          ref_addr     = '0;
          ref_count    = 0;
        end
        if (paddr == 12'h044) begin
          ref_irq_status &= ~pwdata[15:0];
        end
        if (paddr == 12'h040) begin
          ref_irq_enable = pwdata[15:0];
        end
      end

      events = 0;
      best   = -1;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (drive_valid[source]) begin
          events += drive_count[source];
          for (int kind = 1; kind <= 9; kind++) begin
            if (drive_mask[source][kind]) begin
              ref_irq_status[kind] = 1'b1;
            end
          end
          if (best < 0 || drive_type[source] < drive_type[best]) begin
            best = source;
          end
        end
      end
      ref_count = (ref_count + events > 16'hFFFF) ? 16'hFFFF : ref_count + events;
      if (events != 0) begin
        if (ref_valid) begin
          ref_overflow = 1'b1;
        end else begin
          ref_valid    = 1'b1;
          ref_overflow = (events > 1);
          ref_type     = drive_type[best];
          ref_src      = drive_src[best];
          ref_addr     = drive_addr[best];
        end
      end
    end
  end

  // irq may lag IRQ_STATUS by at most one cycle
  logic irq_expected_now;
  logic irq_expected_last;

  // Outputs fall at the first edge that samples reset
  logic reset_sampled = 1'b1;

  always @(posedge clk) begin
    reset_sampled <= !rst_n;
  end

  always @(negedge clk) begin
    if (reset_sampled) begin
      if (pready || pslverr || irq || prdata != '0) begin
        fail("pready, pslverr, prdata or irq high after an edge in reset");
      end
      irq_expected_last <= 1'b0;
    end else begin
      irq_expected_now = |(ref_irq_status & ref_irq_enable);
      if (irq != irq_expected_now && irq != irq_expected_last) begin
        fail($sformatf("irq %b, IRQ_STATUS and IRQ_ENABLE say %b", irq, irq_expected_now));
      end
      irq_expected_last <= irq_expected_now;
    end
  end

  // Outputs, controls included, hold still while every input glitches
  bit          glitch_on = 1'b0;
  int          glitch_checks = 0;
  logic [63:0] outputs_now;
  logic [63:0] outputs_before;

  assign outputs_now = {
    prdata,
    pready,
    pslverr,
    irq,
    cfg.dmt_en,
    cfg.dct_en,
    cfg.rxrsp1_en,
    cfg.req_tx_deact,
    cfg.mem_tx_deact,
    cfg.aging_threshold
  };

  task automatic flip_status();
    cfg.sf_clear_done = !cfg.sf_clear_done;
    cfg.req_tx_state  = link_state_e'(~cfg.req_tx_state);
    cfg.req_rx_state  = link_state_e'(~cfg.req_rx_state);
    cfg.mem_tx_state  = link_state_e'(~cfg.mem_tx_state);
    cfg.mem_rx_state  = link_state_e'(~cfg.mem_rx_state);
  endtask

  always @(posedge clk) begin
    if (glitch_on) begin
      #1;
      outputs_before = outputs_now;
      glitch = 1'b1;
      flip_status();
      #1;
      if (outputs_now !== outputs_before) begin
        fail($sformatf("output moved with an input glitch: %h", outputs_now ^ outputs_before));
      end
      glitch = 1'b0;
      flip_status();
      glitch_checks++;
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    if (pready !== 1'b1) begin
      fail($sformatf("wait state at 0x%03h", addr));
    end
    rdata  = prdata;
    slverr = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused_data;
    logic        slverr;
    apb_access(1'b1, addr, value, unused_data, slverr);
    if (slverr) begin
      fail($sformatf("pslverr on write to 0x%03h", addr));
    end
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value);
    logic slverr;
    apb_access(1'b0, addr, '0, value, slverr);
    if (slverr) begin
      fail($sformatf("pslverr on read of 0x%03h", addr));
    end
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] value;
    read_reg(addr, value);
    if (value !== expected) begin
      fail($sformatf("0x%03h reads %h, expected %h", addr, value, expected));
    end
  endtask

  // Starts just after the edge, so the reference has taken that edge's events
  task automatic check_log();
    #1;
    check_reg(12'h030, {17'b0, ref_src, ref_type, 2'b00, ref_overflow, ref_valid});
    check_reg(12'h034, ref_addr[31:0]);
    check_reg(12'h038, {12'b0, ref_addr[51:32]});
    check_reg(12'h044, {16'b0, ref_irq_status});
    check_reg(12'h048, ref_count);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic check_reset_values();
    check_reg(12'h000, 32'h4248_4E46);
    check_reg(12'h004, 32'h0001_0101);
    check_reg(12'h008, CONFIG0_EXPECTED);
    check_reg(12'h00C, CONFIG1_EXPECTED);
    check_reg(12'h010, {17'b0, snf_node_id, 1'b0, node_id});
    check_reg(12'h020, 32'h0000_0007);
    check_reg(12'h024, 32'h0000_0100);
    check_reg(12'h028, 32'h0000_0000);
    check_reg(12'h030, 32'h0000_0000);
    check_reg(12'h034, 32'h0000_0000);
    check_reg(12'h038, 32'h0000_0000);
    check_reg(12'h03C, 32'h0000_0000);
    check_reg(12'h040, 32'h0000_0000);
    check_reg(12'h044, 32'h0000_0000);
    check_reg(12'h048, 32'h0000_0000);
    if (!cfg.dmt_en || !cfg.dct_en || !cfg.rxrsp1_en || cfg.req_tx_deact || cfg.mem_tx_deact
        || cfg.aging_threshold != 16'd256) begin
      fail("control outputs not at reset values");
    end
  endtask

  task automatic test_access();
    logic [31:0] value;
    logic slverr;
    logic [11:0] read_only[] = '{
        12'h000,
        12'h004,
        12'h008,
        12'h00C,
        12'h010,
        12'h028,
        12'h030,
        12'h034,
        12'h038,
        12'h048
    };
    logic [31:0] original;

    check_reset_values();

    // CTRL: only its five bits are kept
    write_reg(12'h020, 32'hFFFF_FFFF);
    check_reg(12'h020, 32'h0000_0037);
    if (!cfg.dmt_en || !cfg.dct_en || !cfg.rxrsp1_en || !cfg.req_tx_deact || !cfg.mem_tx_deact)
    begin
      fail("CTRL outputs after writing ones");
    end
    write_reg(12'h020, 32'h0000_0000);
    check_reg(12'h020, 32'h0000_0000);
    if (cfg.dmt_en || cfg.dct_en || cfg.rxrsp1_en || cfg.req_tx_deact || cfg.mem_tx_deact) begin
      fail("CTRL outputs after writing zeros");
    end
    write_reg(12'h020, 32'h0000_0004);
    check_reg(12'h020, 32'h0000_0004);
    if (cfg.dmt_en || cfg.dct_en || !cfg.rxrsp1_en || cfg.req_tx_deact || cfg.mem_tx_deact) begin
      fail("CTRL outputs after writing RXRSP1_EN alone");
    end
    write_reg(12'h020, 32'h0000_0012);
    check_reg(12'h020, 32'h0000_0012);
    if (cfg.dmt_en || !cfg.dct_en || cfg.rxrsp1_en || !cfg.req_tx_deact || cfg.mem_tx_deact) begin
      fail("CTRL outputs after writing 0x12");
    end

    // AGING and IRQ_ENABLE hold 16 bits
    write_reg(12'h024, 32'hABCD_1234);
    check_reg(12'h024, 32'h0000_1234);
    if (cfg.aging_threshold != 16'h1234) begin
      fail("aging threshold output");
    end
    write_reg(12'h040, 32'h5A5A_FFFF);
    check_reg(12'h040, 32'h0000_FFFF);
    write_reg(12'h040, 32'h0000_0000);

    // Read-only registers ignore writes without an error
    foreach (read_only[index]) begin
      read_reg(read_only[index], original);
      apb_access(1'b1, read_only[index], ~original, value, slverr);
      if (slverr) begin
        fail($sformatf("pslverr on write to read-only 0x%03h", read_only[index]));
      end
      check_reg(read_only[index], original);
    end
    write_reg(12'h03C, 32'h0000_0000);
    check_reg(12'h03C, 32'h0000_0000);

    // Unmapped offsets: pslverr, read zero, write nothing
    for (int index = 0; index < 40; index++) begin
      logic [11:0] addr;
      addr = 12'($urandom());
      if (addr inside {12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h020, 12'h024, 12'h028,
                       12'h030, 12'h034, 12'h038, 12'h03C, 12'h040, 12'h044, 12'h048}) begin
        continue;
      end
      apb_access(1'b0, addr, '0, value, slverr);
      if (!slverr || value != '0) begin
        fail($sformatf("read of unmapped 0x%03h: pslverr %b data %h", addr, slverr, value));
      end
      apb_access(1'b1, addr, 32'hFFFF_FFFF, value, slverr);
      if (!slverr) begin
        fail($sformatf("write of unmapped 0x%03h without pslverr", addr));
      end
    end
    foreach (read_only[index]) begin
      if (read_only[index] == 12'h028) begin
        continue;
      end
      read_reg(read_only[index], value);
    end
    check_reg(12'h020, 32'h0000_0012);
    check_reg(12'h024, 32'h0000_1234);
    check_reg(12'h040, 32'h0000_0000);
    check_reg(12'h048, 32'h0000_0000);

    // STATUS follows its inputs
    cfg.sf_clear_done = 1'b1;
    cfg.req_tx_state  = LINK_RUN;
    cfg.req_rx_state  = LINK_DEACTIVATE;
    cfg.mem_tx_state  = LINK_ACTIVATE;
    cfg.mem_rx_state  = LINK_DEACTIVATE;
    check_reg(12'h028, 32'h0000_0DE1);
    cfg.sf_clear_done = 1'b0;
    cfg.req_tx_state  = LINK_STOP;
    cfg.req_rx_state  = LINK_RUN;
    cfg.mem_tx_state  = LINK_DEACTIVATE;
    cfg.mem_rx_state  = LINK_STOP;
    check_reg(12'h028, 32'h0000_0380);
  endtask

  task automatic test_errors();
    // One event is captured with its address and source
    post_event(3, ERR_UNKNOWN_DBID);
    @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_log();
    if (!ref_valid || ref_overflow || ref_count != 1) begin
      fail("reference after one event");
    end

    // A later event sets only OVERFLOW
    post_event(0, ERR_LINK_PROTOCOL);
    @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_log();

    // ERR_CLEAR empties the log and the count
    write_reg(12'h03C, 32'h1);
    check_log();
    check_reg(12'h030, 32'h0);
    check_reg(12'h048, 32'h0);

    // Events in one cycle: all counted, the lowest type kept, OVERFLOW set
    post_event(0, ERR_LINK_PROTOCOL);
    post_event(2, ERR_NO_GRANT);
    post_event(4, ERR_UNKNOWN_DBID);
    post_event(5, ERR_MEM_DATA_CHECK);
    @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_log();
    if (ref_type != ERR_NO_GRANT || !ref_overflow || ref_count != 4) begin
      fail("reference after simultaneous events");
    end

    // Equal types: the lower port wins
    write_reg(12'h03C, 32'h1);
    post_event(1, ERR_LINK_PROTOCOL);
    post_event(0, ERR_LINK_PROTOCOL);
    @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_log();

    // IRQ: enable, raise, clear by W1C
    write_reg(12'h040, 32'h0000_0020);
    repeat (2) @(posedge clk);
    if (!irq) begin
      fail("irq low with IRQ_STATUS bit 5 pending after enable");
    end
    write_reg(12'h044, 32'h0000_FFFF);
    repeat (2) @(posedge clk);
    if (irq) begin
      fail("irq high after IRQ_STATUS cleared");
    end
    check_log();
    post_event(4, ERR_UNKNOWN_DBID);
    @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    if (!irq) begin
      fail("irq low after enabled error");
    end
    write_reg(12'h044, 32'h0000_0020);
    repeat (2) @(posedge clk);
    if (irq) begin
      fail("irq high after W1C");
    end
    check_log();
  endtask

  // Several events from one unit in one cycle: each is counted, every type
  // bit is set, the lowest type is captured and OVERFLOW is set
  task automatic test_multi();
    post_events(0, 3, err_type_bit(1'b1, ERR_LINK_PROTOCOL));
    @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_log();
    if (ref_count != 3 || !ref_overflow || ref_type != ERR_LINK_PROTOCOL) begin
      fail("reference after three events of one unit");
    end

    // Two types from one unit, and one event from another unit
    write_reg(12'h03C, 32'h1);
    write_reg(12'h044, 32'hFFFF);
    post_events(4, 2, err_type_bit(1'b1, ERR_UNKNOWN_DBID) | err_type_bit(1'b1, ERR_LINK_PROTOCOL));
    post_event(5, ERR_MEM_DATA_CHECK);
    @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_log();
    if (ref_count != 3 || ref_type != ERR_UNKNOWN_DBID || ref_irq_status != 16'h02A0) begin
      fail("reference after two types from one unit");
    end

    // Seven events from every unit in one cycle
    write_reg(12'h03C, 32'h1);
    write_reg(12'h044, 32'hFFFF);
    post_events(0, 7, err_type_bit(1'b1, ERR_LINK_PROTOCOL));
    post_events(1, 7, err_type_bit(1'b1, ERR_LINK_PROTOCOL));
    post_events(2, 7, err_type_bit(1'b1, ERR_BAD_REQUEST) | err_type_bit(1'b1, ERR_NO_GRANT));
    post_events(3, 7, err_type_bit(1'b1, ERR_UNKNOWN_DBID) | err_type_bit(1'b1, ERR_MEM_WRITE));
    post_events(4, 7, err_type_bit(1'b1, ERR_UNKNOWN_DBID));
    post_events(5, 7,
                err_type_bit(1'b1, ERR_REQ_DATA_CHECK) | err_type_bit(1'b1, ERR_MEM_DATA_CHECK));
    @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_log();
    if (ref_count != 42 || ref_type != ERR_BAD_REQUEST) begin
      fail("reference after seven events from every unit");
    end
  endtask

  // Clears, W1C writes and events meet in random cycles
  task automatic test_random();
    logic [31:0] value;
    write_reg(12'h040, 32'h0000_03FE);
    for (int round = 0; round < 60; round++) begin
      fork
        begin
          repeat ($urandom_range(
              30, 5
          )) begin
            for (int source = 0; source < NUM_SOURCES; source++) begin
              if ($urandom_range(3) == 0) begin
                post_event(source, err_type_e'($urandom_range(9, 1)));
              end else if ($urandom_range(7) == 0) begin
                post_events(source, $urandom_range(7, 2),
                            ERR_TYPES'($urandom()) & 16'h03FE | 16'h0200);
              end else begin
                drive_valid[source] <= 1'b0;
              end
            end
            @(posedge clk);
          end
          end_events();
        end
        begin
          repeat ($urandom_range(
              3
          )) begin
            case ($urandom_range(
                2
            ))
              0:       write_reg(12'h03C, 32'h1);
              1:       write_reg(12'h044, $urandom());
              default: write_reg(12'h040, $urandom());
            endcase
          end
        end
      join
      repeat (2) @(posedge clk);
      check_log();
      read_reg(12'h040, value);
      if (value[15:0] != ref_irq_enable) begin
        fail("IRQ_ENABLE mismatch");
      end
    end
  endtask

  // ERR_COUNT stops at 0xFFFF with several events per unit in each cycle
  task automatic test_saturate_multi();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      post_events(source, 7, err_type_bit(1'b1, ERR_UNKNOWN_DBID));
    end
    repeat (1600) @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_reg(12'h048, 32'h0000_FFFF);
    check_log();
  endtask

  // Accesses, events and a reset with every input glitched in mid-cycle
  task automatic test_glitch();
    glitch_on = 1'b1;
    test_access();
    test_random();
    cfg.sf_clear_done = 1'b0;
    cfg.req_tx_state  = LINK_STOP;
    cfg.req_rx_state  = LINK_STOP;
    cfg.mem_tx_state  = LINK_STOP;
    cfg.mem_rx_state  = LINK_STOP;
    test_reset();
    glitch_on = 1'b0;
    if (glitch_checks < 1000) begin
      fail($sformatf("only %0d glitch checks", glitch_checks));
    end
  endtask

  // ERR_COUNT stops at 0xFFFF
  task automatic test_saturate();
    for (int source = 0; source < NUM_SOURCES; source++) begin
      post_event(source, ERR_UNKNOWN_DBID);
    end
    repeat (11000) @(posedge clk);
    end_events();
    repeat (2) @(posedge clk);
    check_reg(12'h048, 32'h0000_FFFF);
    check_log();
  endtask

  // Reset during events and accesses, then an access right after it
  task automatic test_reset();
    logic [31:0] value;
    logic        slverr;
    write_reg(12'h020, 32'h0000_0030);
    write_reg(12'h040, 32'h0000_FFFF);
    fork
      begin
        repeat (40) begin
          post_event($urandom_range(NUM_SOURCES - 1), err_type_e'($urandom_range(9, 1)));
          @(posedge clk);
        end
      end
      begin
        repeat (5) write_reg(12'h024, $urandom());
      end
    join_any
    rst_n   <= 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    paddr   <= 12'h024;
    pwrite  <= 1'b1;
    pwdata  <= 32'h0000_7777;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    disable fork;
    end_events();
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (3) @(posedge clk);

    // Setup phase in the first cycle after reset
    rst_n <= 1'b1;
    apb_access(1'b0, 12'h024, '0, value, slverr);
    if (slverr || value != 32'h0000_0100) begin
      fail($sformatf("first access after reset: %h", value));
    end
    check_reset_values();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "access";
    end

    rst_n             = 1'b0;
    node_id           = 7'h45;
    snf_node_id       = 7'h46;
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    drive_valid       = '0;
    cfg.sf_clear_done = 1'b0;
    cfg.req_tx_state  = LINK_STOP;
    cfg.req_rx_state  = LINK_STOP;
    cfg.mem_tx_state  = LINK_STOP;
    cfg.mem_rx_state  = LINK_STOP;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      drive_type[source] = ERR_NONE;
      drive_count[source] = 0;
      drive_mask[source] = '0;
      drive_addr[source] = '0;
      drive_src[source]  = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "access":   test_access();
      "errors":   test_errors();
      "random":   test_random();
      "saturate": test_saturate();
      "multi":    test_multi();
      "saturate_multi": test_saturate_multi();
      "glitch":   test_glitch();
      "reset":    test_reset();
      default:    $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (5) @(posedge clk);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
