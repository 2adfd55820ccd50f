// =============================================================================
// bh_regs.sv : APB registers, error log and interrupt
// =============================================================================

module bh_regs
  import bh_pkg::*;
#(
    parameter int NUM_RNF    = FULL_NUM_RNF,
    parameter int SF_SETS    = FULL_SF_SETS,
    parameter int SF_WAYS    = FULL_SF_WAYS,
    parameter int SF_BANKS   = FULL_SF_BANKS,
    parameter int TRACKERS   = FULL_TRACKERS,
    parameter int BI_ENTRIES = FULL_BI_ENTRIES,
    parameter int DATA_LINES = FULL_DATA_LINES
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [NODEID_W-1:0]   node_id,
    input  logic [NODEID_W-1:0]   snf_node_id,

    // APB
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    bh_cfg_if.regs                cfg,

    // Error sources, lowest port first on equal type
    bh_err_if.log                 err_link_req,
    bh_err_if.log                 err_link_mem,
    bh_err_if.log                 err_admit,
    bh_err_if.log                 err_tracker,
    bh_err_if.log                 err_snp,
    bh_err_if.log                 err_data
);

  localparam int NUM_SOURCES = 6;
  localparam int NUM_TYPES = ERR_TYPES;
  localparam int COUNT_W = 16;
  localparam int EVENTS_W = $clog2(NUM_SOURCES * ((1 << ERR_EVENTS_W) - 1) + 1);

  // Types 1 to ERR_LINK_PROTOCOL exist, the rest never set IRQ_STATUS
  localparam logic [NUM_TYPES-1:0] TYPE_MASK =
      NUM_TYPES'((32'd1 << (int'(ERR_LINK_PROTOCOL) + 1)) - 32'd2);

  localparam logic [APB_DATA_W-1:0] CONFIG0_VALUE = {
    8'(DATA_LINES), 8'(BI_ENTRIES), 8'(TRACKERS), 8'(NUM_RNF)
  };
  localparam logic [APB_DATA_W-1:0] CONFIG1_VALUE = {8'(SF_BANKS), 8'(SF_WAYS), 16'(SF_SETS)};

  // ===========================================================================
  // Register state
  // ===========================================================================
  logic                       dmt_en_q;
  logic                       dct_en_q;
  logic                       rxrsp1_en_q;
  logic                       req_tx_deact_q;
  logic                       mem_tx_deact_q;
  logic      [   AGING_W-1:0] aging_q;
  logic      [ NUM_TYPES-1:0] irq_enable_q;
  logic      [ NUM_TYPES-1:0] irq_status_q;
  logic                       irq_q;

  logic                       log_valid_q;
  logic                       log_overflow_q;
  err_type_e                  log_type_q;
  logic      [  NODEID_W-1:0] log_src_q;
  logic      [    ADDR_W-1:0] log_addr_q;
  logic      [   COUNT_W-1:0] err_count_q;

  // ===========================================================================
  // APB
  // ===========================================================================
  // Read data and the address check are registered in the setup phase, and
  // pready follows in the access phase. An access phase with no setup seen
  // (one that straddles the end of reset) gets one wait state.
  logic                       access_q;
  logic      [APB_DATA_W-1:0] rdata_q;
  logic                       slverr_q;
  logic                       capture;
  logic                       write_en;
  logic      [APB_DATA_W-1:0] read_value;
  logic                       mapped;

  assign capture  = psel && !access_q;
  assign write_en = access_q && psel && penable && pwrite;

  always_comb begin
    mapped     = 1'b1;
    read_value = '0;
    unique case (paddr)
      REG_ID:          read_value = ID_VALUE;
      REG_VERSION:     read_value = VERSION_VALUE;
      REG_CONFIG0:     read_value = CONFIG0_VALUE;
      REG_CONFIG1:     read_value = CONFIG1_VALUE;
      REG_NODE_ID:     read_value = APB_DATA_W'({1'b0, snf_node_id, 1'b0, node_id});
      REG_CTRL: begin
        read_value[CTRL_DMT_EN]       = dmt_en_q;
        read_value[CTRL_DCT_EN]       = dct_en_q;
        read_value[CTRL_RXRSP1_EN]    = rxrsp1_en_q;
        read_value[CTRL_REQ_TX_DEACT] = req_tx_deact_q;
        read_value[CTRL_MEM_TX_DEACT] = mem_tx_deact_q;
      end
      REG_AGING:       read_value = APB_DATA_W'(aging_q);
      REG_STATUS: begin
        read_value = APB_DATA_W'({
          cfg.mem_rx_state,
          cfg.mem_tx_state,
          cfg.req_rx_state,
          cfg.req_tx_state,
          3'b000,
          cfg.sf_clear_done
        });
      end
      REG_ERR_INFO: begin
        read_value = APB_DATA_W'({1'b0, log_src_q, log_type_q, 2'b00, log_overflow_q, log_valid_q});
      end
      REG_ERR_ADDR_LO: read_value = log_addr_q[31:0];
      REG_ERR_ADDR_HI: read_value = APB_DATA_W'(log_addr_q[ADDR_W-1:32]);
      REG_ERR_CLEAR:   read_value = '0;
      REG_IRQ_ENABLE:  read_value = APB_DATA_W'(irq_enable_q);
      REG_IRQ_STATUS:  read_value = APB_DATA_W'(irq_status_q);
      REG_ERR_COUNT:   read_value = APB_DATA_W'(err_count_q);
      default:         mapped = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else begin
      access_q <= capture;
      slverr_q <= capture && !mapped;
      if (capture) begin
        rdata_q <= mapped ? read_value : '0;
      end
    end
  end

  assign pready  = access_q;
  assign pslverr = slverr_q;
  assign prdata  = rdata_q;

  // ===========================================================================
  // Control registers
  // ===========================================================================
  logic write_ok;

  assign write_ok = write_en && !slverr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dmt_en_q       <= 1'b1;
      dct_en_q       <= 1'b1;
      rxrsp1_en_q    <= 1'b1;
      req_tx_deact_q <= 1'b0;
      mem_tx_deact_q <= 1'b0;
      aging_q        <= AGING_W'(AGING_RESET);
      irq_enable_q   <= '0;
    end else if (write_ok) begin
      if (paddr == REG_CTRL) begin
        dmt_en_q       <= pwdata[CTRL_DMT_EN];
        dct_en_q       <= pwdata[CTRL_DCT_EN];
        rxrsp1_en_q    <= pwdata[CTRL_RXRSP1_EN];
        req_tx_deact_q <= pwdata[CTRL_REQ_TX_DEACT];
        mem_tx_deact_q <= pwdata[CTRL_MEM_TX_DEACT];
      end
      if (paddr == REG_AGING) begin
        aging_q <= pwdata[AGING_W-1:0];
      end
      if (paddr == REG_IRQ_ENABLE) begin
        irq_enable_q <= pwdata[NUM_TYPES-1:0];
      end
    end
  end

  assign cfg.dmt_en          = dmt_en_q;
  assign cfg.dct_en          = dct_en_q;
  assign cfg.rxrsp1_en       = rxrsp1_en_q;
  assign cfg.req_tx_deact    = req_tx_deact_q;
  assign cfg.mem_tx_deact    = mem_tx_deact_q;
  assign cfg.aging_threshold = aging_q;

  // ===========================================================================
  // Error events
  // ===========================================================================
  logic      [NUM_SOURCES-1:0] src_valid;
  err_type_e                   src_type  [NUM_SOURCES];
  logic      [     ADDR_W-1:0] src_addr  [NUM_SOURCES];
  logic      [   NODEID_W-1:0] src_id    [NUM_SOURCES];
  logic      [ERR_EVENTS_W-1:0] src_count [NUM_SOURCES];
  logic      [  NUM_TYPES-1:0] src_types [NUM_SOURCES];

  assign src_valid = {
    err_data.valid,
    err_snp.valid,
    err_tracker.valid,
    err_admit.valid,
    err_link_mem.valid,
    err_link_req.valid
  };

  assign src_count[0] = err_link_req.count;
  assign src_count[1] = err_link_mem.count;
  assign src_count[2] = err_admit.count;
  assign src_count[3] = err_tracker.count;
  assign src_count[4] = err_snp.count;
  assign src_count[5] = err_data.count;

  assign src_types[0] = err_link_req.type_mask;
  assign src_types[1] = err_link_mem.type_mask;
  assign src_types[2] = err_admit.type_mask;
  assign src_types[3] = err_tracker.type_mask;
  assign src_types[4] = err_snp.type_mask;
  assign src_types[5] = err_data.type_mask;

  assign src_type[0] = err_link_req.err_type;
  assign src_type[1] = err_link_mem.err_type;
  assign src_type[2] = err_admit.err_type;
  assign src_type[3] = err_tracker.err_type;
  assign src_type[4] = err_snp.err_type;
  assign src_type[5] = err_data.err_type;

  assign src_addr[0] = err_link_req.addr;
  assign src_addr[1] = err_link_mem.addr;
  assign src_addr[2] = err_admit.addr;
  assign src_addr[3] = err_tracker.addr;
  assign src_addr[4] = err_snp.addr;
  assign src_addr[5] = err_data.addr;

  assign src_id[0] = err_link_req.src_id;
  assign src_id[1] = err_link_mem.src_id;
  assign src_id[2] = err_admit.src_id;
  assign src_id[3] = err_tracker.src_id;
  assign src_id[4] = err_snp.src_id;
  assign src_id[5] = err_data.src_id;

  // Event count, type bits and the event to capture
  logic      [ EVENTS_W-1:0] events;
  logic      [NUM_TYPES-1:0] type_set;
  logic                      pick_found;
  err_type_e                 pick_type;
  logic      [   ADDR_W-1:0] pick_addr;
  logic      [ NODEID_W-1:0] pick_src;

  always_comb begin
    events     = '0;
    type_set   = '0;
    pick_found = 1'b0;
    pick_type  = ERR_NONE;
    pick_addr  = '0;
    pick_src   = '0;
    for (int source = 0; source < NUM_SOURCES; source++) begin
      events   = events + EVENTS_W'(src_count[source]);
      type_set = type_set | src_types[source];
      if (src_valid[source]) begin
        if (!pick_found || src_type[source] < pick_type) begin
          pick_found = 1'b1;
          pick_type  = src_type[source];
          pick_addr  = src_addr[source];
          pick_src   = src_id[source];
        end
      end
    end
  end

  // ===========================================================================
  // Error log
  // ===========================================================================
  // A clear and an event in one cycle: the clear goes first, then the event is
  // logged and counted.
  logic             log_clear;
  logic             log_held;
  logic [COUNT_W:0] count_sum;

  assign log_clear = write_ok && (paddr == REG_ERR_CLEAR) && pwdata[0];
  assign log_held  = log_valid_q && !log_clear;
  assign count_sum = (log_clear ? '0 : {1'b0, err_count_q}) + (COUNT_W + 1)'(events);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid_q    <= 1'b0;
      log_overflow_q <= 1'b0;
      log_type_q     <= ERR_NONE;
      log_src_q      <= '0;
      log_addr_q     <= '0;
      err_count_q    <= '0;
    end else begin
      if (pick_found && !log_held) begin
        log_valid_q    <= 1'b1;
        log_overflow_q <= (events > EVENTS_W'(1));
        log_type_q     <= pick_type;
        log_src_q      <= pick_src;
        log_addr_q     <= pick_addr;
      end else if (pick_found) begin
        log_overflow_q <= 1'b1;
      end else if (log_clear) begin
        log_valid_q    <= 1'b0;
        log_overflow_q <= 1'b0;
        log_type_q     <= ERR_NONE;
        log_src_q      <= '0;
        log_addr_q     <= '0;
      end
      err_count_q <= count_sum[COUNT_W] ? '1 : count_sum[COUNT_W-1:0];
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  logic [NUM_TYPES-1:0] irq_clear;

  assign irq_clear = (write_ok && (paddr == REG_IRQ_STATUS)) ? pwdata[NUM_TYPES-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | (type_set & TYPE_MASK);
      irq_q        <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

endmodule
