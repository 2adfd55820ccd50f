// =============================================================================
// bh_hnf_glitch_tb.sv : slice outputs held still under input glitches
// =============================================================================

module bh_hnf_glitch_tb;
  import bh_pkg::*;

  localparam int NUM_RNF = RED_NUM_RNF;
  localparam int CYCLES = 4000;
  localparam int RX_CHANNELS = 6;
  localparam int TX_CHANNELS = 5;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // ===========================================================================
  // Pins
  // ===========================================================================
  logic [NODEID_W-1:0] node_id;
  logic [NODEID_W-1:0] snf_node_id;

  logic rx_req, rx_ack, tx_req, tx_ack, txsactive;
  logic mem_rx_req, mem_rx_ack, mem_tx_req, mem_tx_ack, mem_txsactive;

  logic rxreq_flitpend, rxreq_flitv, rxreq_lcrdv;
  logic [REQ_FLIT_W-1:0] rxreq_flit;
  logic rxrsp0_flitpend, rxrsp0_flitv, rxrsp0_lcrdv;
  logic [RSP_FLIT_W-1:0] rxrsp0_flit;
  logic rxrsp1_flitpend, rxrsp1_flitv, rxrsp1_lcrdv;
  logic [RSP_FLIT_W-1:0] rxrsp1_flit;
  logic rxdat_flitpend, rxdat_flitv, rxdat_lcrdv;
  logic [DAT_FLIT_W-1:0] rxdat_flit;
  logic mem_rxrsp_flitpend, mem_rxrsp_flitv, mem_rxrsp_lcrdv;
  logic [RSP_FLIT_W-1:0] mem_rxrsp_flit;
  logic mem_rxdat_flitpend, mem_rxdat_flitv, mem_rxdat_lcrdv;
  logic [DAT_FLIT_W-1:0] mem_rxdat_flit;

  logic txrsp_flitpend, txrsp_flitv;
  logic [RSP_FLIT_W-1:0] txrsp_flit;
  logic txdat_flitpend, txdat_flitv;
  logic [DAT_FLIT_W-1:0] txdat_flit;
  logic txsnp_flitpend, txsnp_flitv;
  logic [SNP_FLIT_W-1:0] txsnp_flit;
  logic mem_txreq_flitpend, mem_txreq_flitv;
  logic [REQ_FLIT_W-1:0] mem_txreq_flit;
  logic mem_txdat_flitpend, mem_txdat_flitv;
  logic [DAT_FLIT_W-1:0] mem_txdat_flit;
  logic [TX_CHANNELS-1:0] tx_lcrdv;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  // ===========================================================================
  // Design under test, every input inverted while glitch is high
  // ===========================================================================
  logic glitch = 1'b0;

  bh_hnf #(
      .NUM_RNF   (RED_NUM_RNF),
      .SF_SETS   (RED_SF_SETS),
      .SF_WAYS   (RED_SF_WAYS),
      .SF_BANKS  (RED_SF_BANKS),
      .TRACKERS  (RED_TRACKERS),
      .BI_ENTRIES(RED_BI_ENTRIES),
      .DATA_LINES(RED_DATA_LINES)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n ^ glitch),
      .node_id             (node_id ^ {NODEID_W{glitch}}),
      .snf_node_id         (snf_node_id ^ {NODEID_W{glitch}}),
      .rx_linkactivereq    (rx_req ^ glitch),
      .rx_linkactiveack    (rx_ack),
      .tx_linkactivereq    (tx_req),
      .tx_linkactiveack    (tx_ack ^ glitch),
      .txsactive           (txsactive),
      .rxsactive           (!glitch),
      .rxreq_flitpend      (rxreq_flitpend ^ glitch),
      .rxreq_flitv         (rxreq_flitv ^ glitch),
      .rxreq_flit          (rxreq_flit ^ {REQ_FLIT_W{glitch}}),
      .rxreq_lcrdv         (rxreq_lcrdv),
      .rxrsp0_flitpend     (rxrsp0_flitpend ^ glitch),
      .rxrsp0_flitv        (rxrsp0_flitv ^ glitch),
      .rxrsp0_flit         (rxrsp0_flit ^ {RSP_FLIT_W{glitch}}),
      .rxrsp0_lcrdv        (rxrsp0_lcrdv),
      .rxrsp1_flitpend     (rxrsp1_flitpend ^ glitch),
      .rxrsp1_flitv        (rxrsp1_flitv ^ glitch),
      .rxrsp1_flit         (rxrsp1_flit ^ {RSP_FLIT_W{glitch}}),
      .rxrsp1_lcrdv        (rxrsp1_lcrdv),
      .rxdat_flitpend      (rxdat_flitpend ^ glitch),
      .rxdat_flitv         (rxdat_flitv ^ glitch),
      .rxdat_flit          (rxdat_flit ^ {DAT_FLIT_W{glitch}}),
      .rxdat_lcrdv         (rxdat_lcrdv),
      .txrsp_flitpend      (txrsp_flitpend),
      .txrsp_flitv         (txrsp_flitv),
      .txrsp_flit          (txrsp_flit),
      .txrsp_lcrdv         (tx_lcrdv[0] ^ glitch),
      .txdat_flitpend      (txdat_flitpend),
      .txdat_flitv         (txdat_flitv),
      .txdat_flit          (txdat_flit),
      .txdat_lcrdv         (tx_lcrdv[1] ^ glitch),
      .txsnp_flitpend      (txsnp_flitpend),
      .txsnp_flitv         (txsnp_flitv),
      .txsnp_flit          (txsnp_flit),
      .txsnp_lcrdv         (tx_lcrdv[2] ^ glitch),
      .mem_rx_linkactivereq(mem_rx_req ^ glitch),
      .mem_rx_linkactiveack(mem_rx_ack),
      .mem_tx_linkactivereq(mem_tx_req),
      .mem_tx_linkactiveack(mem_tx_ack ^ glitch),
      .mem_txsactive       (mem_txsactive),
      .mem_rxsactive       (!glitch),
      .mem_txreq_flitpend  (mem_txreq_flitpend),
      .mem_txreq_flitv     (mem_txreq_flitv),
      .mem_txreq_flit      (mem_txreq_flit),
      .mem_txreq_lcrdv     (tx_lcrdv[3] ^ glitch),
      .mem_txdat_flitpend  (mem_txdat_flitpend),
      .mem_txdat_flitv     (mem_txdat_flitv),
      .mem_txdat_flit      (mem_txdat_flit),
      .mem_txdat_lcrdv     (tx_lcrdv[4] ^ glitch),
      .mem_rxrsp_flitpend  (mem_rxrsp_flitpend ^ glitch),
      .mem_rxrsp_flitv     (mem_rxrsp_flitv ^ glitch),
      .mem_rxrsp_flit      (mem_rxrsp_flit ^ {RSP_FLIT_W{glitch}}),
      .mem_rxrsp_lcrdv     (mem_rxrsp_lcrdv),
      .mem_rxdat_flitpend  (mem_rxdat_flitpend ^ glitch),
      .mem_rxdat_flitv     (mem_rxdat_flitv ^ glitch),
      .mem_rxdat_flit      (mem_rxdat_flit ^ {DAT_FLIT_W{glitch}}),
      .mem_rxdat_lcrdv     (mem_rxdat_lcrdv),
      .psel                (psel ^ glitch),
      .penable             (penable ^ glitch),
      .pwrite              (pwrite ^ glitch),
      .paddr               (paddr ^ {APB_ADDR_W{glitch}}),
      .pwdata              (pwdata ^ {APB_DATA_W{glitch}}),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq)
  );

  // Every output pin
  logic [2047:0] pins_out;

  assign pins_out = {
    rx_ack, tx_req, txsactive, mem_rx_ack, mem_tx_req, mem_txsactive,
    rxreq_lcrdv, rxrsp0_lcrdv, rxrsp1_lcrdv, rxdat_lcrdv, mem_rxrsp_lcrdv, mem_rxdat_lcrdv,
    txrsp_flitpend, txrsp_flitv, txrsp_flit,
    txdat_flitpend, txdat_flitv, txdat_flit,
    txsnp_flitpend, txsnp_flitv, txsnp_flit,
    mem_txreq_flitpend, mem_txreq_flitv, mem_txreq_flit,
    mem_txdat_flitpend, mem_txdat_flitv, mem_txdat_flit,
    prdata, pready, pslverr, irq
  };

  // ===========================================================================
  // Glitch check
  // ===========================================================================
  logic [2047:0] pins_before;
  int            glitch_checks = 0;
  int            pin_changes = 0;
  int            irq_cycles = 0;
  int            pready_cycles = 0;

  always @(posedge clk) begin
    #1;
    if (pins_out != pins_before) begin
      pin_changes++;
    end
    if (irq) irq_cycles++;
    if (pready) pready_cycles++;
    pins_before = pins_out;
    glitch = 1'b1;
    #1;
    if (pins_out !== pins_before) begin
      fail($sformatf("cycle %0d: output moved with an input glitch: %h", cycle,
                     pins_out ^ pins_before));
    end
    glitch = 1'b0;
    #1;
    if (pins_out !== pins_before) begin
      fail($sformatf("cycle %0d: output did not settle after an input glitch", cycle));
    end
    glitch_checks++;
  end

  // ===========================================================================
  // Partner transmitters
  // ===========================================================================
  bh_link_tb_src #(
      .FLIT_W(REQ_FLIT_W)
  ) u_src_rxreq (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (rx_req && rx_ack),
      .ret     (!rx_req && rx_ack),
      .lcrdv   (rxreq_lcrdv),
      .flitpend(rxreq_flitpend),
      .flitv   (rxreq_flitv),
      .flit    (rxreq_flit)
  );

  bh_link_tb_src #(
      .FLIT_W(RSP_FLIT_W)
  ) u_src_rxrsp0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (rx_req && rx_ack),
      .ret     (!rx_req && rx_ack),
      .lcrdv   (rxrsp0_lcrdv),
      .flitpend(rxrsp0_flitpend),
      .flitv   (rxrsp0_flitv),
      .flit    (rxrsp0_flit)
  );

  bh_link_tb_src #(
      .FLIT_W(RSP_FLIT_W)
  ) u_src_rxrsp1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (rx_req && rx_ack),
      .ret     (!rx_req && rx_ack),
      .lcrdv   (rxrsp1_lcrdv),
      .flitpend(rxrsp1_flitpend),
      .flitv   (rxrsp1_flitv),
      .flit    (rxrsp1_flit)
  );

  bh_link_tb_src #(
      .FLIT_W(DAT_FLIT_W)
  ) u_src_rxdat (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (rx_req && rx_ack),
      .ret     (!rx_req && rx_ack),
      .lcrdv   (rxdat_lcrdv),
      .flitpend(rxdat_flitpend),
      .flitv   (rxdat_flitv),
      .flit    (rxdat_flit)
  );

  bh_link_tb_src #(
      .FLIT_W(RSP_FLIT_W)
  ) u_src_mem_rxrsp (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (mem_rx_req && mem_rx_ack),
      .ret     (!mem_rx_req && mem_rx_ack),
      .lcrdv   (mem_rxrsp_lcrdv),
      .flitpend(mem_rxrsp_flitpend),
      .flitv   (mem_rxrsp_flitv),
      .flit    (mem_rxrsp_flit)
  );

  bh_link_tb_src #(
      .FLIT_W(DAT_FLIT_W)
  ) u_src_mem_rxdat (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (mem_rx_req && mem_rx_ack),
      .ret     (!mem_rx_req && mem_rx_ack),
      .lcrdv   (mem_rxdat_lcrdv),
      .flitpend(mem_rxdat_flitpend),
      .flitv   (mem_rxdat_flitv),
      .flit    (mem_rxdat_flit)
  );

  // ===========================================================================
  // Partner receivers
  // ===========================================================================
  // Credits go out while the slice's TX link is in RUN and come back as flits
  logic [TX_CHANNELS-1:0] tx_flitv;
  int                     tx_owed[TX_CHANNELS];
  int                     tx_flits = 0;
  logic                   tx_home;
  logic                   mem_tx_home;

  assign tx_flitv = {mem_txdat_flitv, mem_txreq_flitv, txsnp_flitv, txdat_flitv, txrsp_flitv};
  assign tx_home = tx_owed[0] == 0 && tx_owed[1] == 0 && tx_owed[2] == 0;
  assign mem_tx_home = tx_owed[3] == 0 && tx_owed[4] == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_lcrdv   <= '0;
      tx_ack     <= 1'b0;
      mem_tx_ack <= 1'b0;
      for (int channel = 0; channel < TX_CHANNELS; channel++) tx_owed[channel] = 0;
    end else begin
      for (int channel = 0; channel < TX_CHANNELS; channel++) begin
        logic link_run;
        link_run = (channel < 3) ? (tx_req && tx_ack) : (mem_tx_req && mem_tx_ack);
        if (tx_flitv[channel]) begin
          tx_owed[channel]--;
          tx_flits++;
        end
        if (link_run && tx_owed[channel] < MAX_LCRD && $urandom_range(3) != 0) begin
          tx_lcrdv[channel] <= 1'b1;
          tx_owed[channel]++;
        end else begin
          tx_lcrdv[channel] <= 1'b0;
        end
      end
      if (tx_req && !tx_ack) tx_ack <= 1'b1;
      else if (!tx_req && tx_ack && tx_home && tx_lcrdv[2:0] == '0) tx_ack <= 1'b0;
      if (mem_tx_req && !mem_tx_ack) mem_tx_ack <= 1'b1;
      else if (!mem_tx_req && mem_tx_ack && mem_tx_home && tx_lcrdv[4:3] == '0) mem_tx_ack <= 1'b0;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic logic [REQ_FLIT_W-1:0] rand_req();
    req_flit_t value;
    for (int i = 0; i < REQ_FLIT_W; i += 32) value[i+:32] = $urandom();
    value.src_id      = NODEID_W'($urandom_range(NUM_RNF - 1));
    value.tgt_id      = node_id;
    value.opcode      = REQ_READ_SHARED + 7'($urandom_range(3));
    value.size        = '1;
    value.allow_retry = 1'b1;
    value.excl        = 1'b0;
    value.addr[5:0]   = '0;
    return value;
  endfunction

  function automatic logic [RSP_FLIT_W-1:0] rand_rsp();
    rsp_flit_t value;
    for (int i = 0; i < RSP_FLIT_W; i += 32) value[i+:32] = $urandom();
    value.opcode = RSP_SNP_RESP + 5'($urandom_range(8));
    return value;
  endfunction

  function automatic logic [DAT_FLIT_W-1:0] rand_dat();
    dat_flit_t value;
    for (int i = 0; i < DAT_FLIT_W; i += 32) value[i+:32] = $urandom();
    value.opcode = DAT_SNP_RESP_DATA + 4'($urandom_range(5));
    return value;
  endfunction

  task automatic load_traffic(input int count);
    for (int index = 0; index < count; index++) begin
      u_src_rxreq.push(rand_req());
      u_src_rxrsp0.push(rand_rsp());
      u_src_rxrsp1.push(rand_rsp());
      u_src_rxdat.push(rand_dat());
      u_src_mem_rxrsp.push(rand_rsp());
      u_src_mem_rxdat.push(rand_dat());
    end
  endtask

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // Register reads and writes, with both TX links taken down and up again
  task automatic apb_traffic(input int rounds);
    apb_access(1'b1, REG_IRQ_ENABLE, 32'h0000_03FE);
    for (int round = 0; round < rounds; round++) begin
      unique case ($urandom_range(5))
        0: apb_access(1'b0, REG_STATUS, '0);
        1: apb_access(1'b0, REG_ERR_INFO, '0);
        2: apb_access(1'b0, REG_ERR_COUNT, '0);
        3: apb_access(1'b1, REG_IRQ_STATUS, $urandom());
        4: apb_access(1'b1, REG_CTRL, 32'h0000_0037);
        default: apb_access(1'b1, REG_CTRL, 32'h0000_0007);
      endcase
      repeat ($urandom_range(20)) @(posedge clk);
    end
    apb_access(1'b1, REG_CTRL, 32'h0000_0007);
  endtask

  // A flit in STOP is dropped and logged, which raises irq
  task automatic run_phase(input int cycles);
    apb_access(1'b1, REG_IRQ_ENABLE, 32'h0000_03FE);
    u_src_rxrsp1.push(rand_rsp());
    u_src_rxrsp1.force_send();
    repeat (4) @(posedge clk);
    rx_req     <= 1'b1;
    mem_rx_req <= 1'b1;
    load_traffic(cycles / 4);
    fork
      apb_traffic(cycles / 40);
      begin
        repeat (cycles / 2) @(posedge clk);
        rx_req     <= 1'b0;
        mem_rx_req <= 1'b0;
        repeat (cycles / 8) @(posedge clk);
        rx_req     <= 1'b1;
        mem_rx_req <= 1'b1;
      end
    join
  endtask

  initial begin
    rst_n       = 1'b0;
    node_id     = 7'h20;
    snf_node_id = 7'h21;
    rx_req      = 1'b0;
    mem_rx_req  = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    run_phase(CYCLES / 2);

    // Reset in the middle of traffic, with the partners reset alongside
    rst_n      <= 1'b0;
    rx_req     <= 1'b0;
    mem_rx_req <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_phase(CYCLES / 2);

    $display("glitch checks %0d, cycles with an output change %0d, TX flits %0d", glitch_checks,
             pin_changes, tx_flits);
    $display("cycles with irq %0d, with pready %0d", irq_cycles, pready_cycles);
    if (glitch_checks < CYCLES / 2 || pin_changes < CYCLES / 20 || tx_flits < 50
        || irq_cycles < 20 || pready_cycles < 50) begin
      fail("stimulus too thin");
    end
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
