// =============================================================================
// bh_gls_reset_tb.sv : control outputs of the netlist after reset from X
// =============================================================================

module bh_gls_reset_tb;
  timeunit 1ps;
  timeprecision 1ps;

  import bh_pkg::*;

  localparam int CLK_HIGH_PS  = 1562;
  localparam int CLK_LOW_PS   = 1563;
  localparam int RESET_CYCLES = 16;
  localparam int IDLE_CYCLES  = 64;
  localparam int LINK_CYCLES  = 200;
  localparam int APB_TIMEOUT  = 32;
  localparam int HOME_ID      = 100;
  localparam int SNF_ID       = 101;

  // ===========================================================================
  // Clock, reset and ports
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always begin
    #(CLK_LOW_PS) clk = 1'b1;
    #(CLK_HIGH_PS) clk = 1'b0;
  end

  logic                  rx_linkactivereq = 1'b0;
  logic                  rx_linkactiveack;
  logic                  tx_linkactivereq;
  logic                  tx_linkactiveack = 1'b0;
  logic                  txsactive;
  logic                  rxsactive = 1'b0;

  logic                  rxreq_lcrdv;
  logic                  rxrsp0_lcrdv;
  logic                  rxrsp1_lcrdv;
  logic                  rxdat_lcrdv;
  logic                  txrsp_flitpend;
  logic                  txrsp_flitv;
  logic [RSP_FLIT_W-1:0] txrsp_flit;
  logic                  txdat_flitpend;
  logic                  txdat_flitv;
  logic [DAT_FLIT_W-1:0] txdat_flit;
  logic                  txsnp_flitpend;
  logic                  txsnp_flitv;
  logic [SNP_FLIT_W-1:0] txsnp_flit;

  logic                  mem_rx_linkactivereq = 1'b0;
  logic                  mem_rx_linkactiveack;
  logic                  mem_tx_linkactivereq;
  logic                  mem_tx_linkactiveack = 1'b0;
  logic                  mem_txsactive;
  logic                  mem_rxsactive = 1'b0;

  logic                  mem_txreq_flitpend;
  logic                  mem_txreq_flitv;
  logic [REQ_FLIT_W-1:0] mem_txreq_flit;
  logic                  mem_txdat_flitpend;
  logic                  mem_txdat_flitv;
  logic [DAT_FLIT_W-1:0] mem_txdat_flit;
  logic                  mem_rxrsp_lcrdv;
  logic                  mem_rxdat_lcrdv;

  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  // ===========================================================================
  // Netlist
  // ===========================================================================
  bh_hnf dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .node_id             (NODEID_W'(HOME_ID)),
      .snf_node_id         (NODEID_W'(SNF_ID)),
      .rx_linkactivereq    (rx_linkactivereq),
      .rx_linkactiveack    (rx_linkactiveack),
      .tx_linkactivereq    (tx_linkactivereq),
      .tx_linkactiveack    (tx_linkactiveack),
      .txsactive           (txsactive),
      .rxsactive           (rxsactive),
      .rxreq_flitpend      (1'b0),
      .rxreq_flitv         (1'b0),
      .rxreq_flit          ('0),
      .rxreq_lcrdv         (rxreq_lcrdv),
      .rxrsp0_flitpend     (1'b0),
      .rxrsp0_flitv        (1'b0),
      .rxrsp0_flit         ('0),
      .rxrsp0_lcrdv        (rxrsp0_lcrdv),
      .rxrsp1_flitpend     (1'b0),
      .rxrsp1_flitv        (1'b0),
      .rxrsp1_flit         ('0),
      .rxrsp1_lcrdv        (rxrsp1_lcrdv),
      .rxdat_flitpend      (1'b0),
      .rxdat_flitv         (1'b0),
      .rxdat_flit          ('0),
      .rxdat_lcrdv         (rxdat_lcrdv),
      .txrsp_flitpend      (txrsp_flitpend),
      .txrsp_flitv         (txrsp_flitv),
      .txrsp_flit          (txrsp_flit),
      .txrsp_lcrdv         (1'b0),
      .txdat_flitpend      (txdat_flitpend),
      .txdat_flitv         (txdat_flitv),
      .txdat_flit          (txdat_flit),
      .txdat_lcrdv         (1'b0),
      .txsnp_flitpend      (txsnp_flitpend),
      .txsnp_flitv         (txsnp_flitv),
      .txsnp_flit          (txsnp_flit),
      .txsnp_lcrdv         (1'b0),
      .mem_rx_linkactivereq(mem_rx_linkactivereq),
      .mem_rx_linkactiveack(mem_rx_linkactiveack),
      .mem_tx_linkactivereq(mem_tx_linkactivereq),
      .mem_tx_linkactiveack(mem_tx_linkactiveack),
      .mem_txsactive       (mem_txsactive),
      .mem_rxsactive       (mem_rxsactive),
      .mem_txreq_flitpend  (mem_txreq_flitpend),
      .mem_txreq_flitv     (mem_txreq_flitv),
      .mem_txreq_flit      (mem_txreq_flit),
      .mem_txreq_lcrdv     (1'b0),
      .mem_txdat_flitpend  (mem_txdat_flitpend),
      .mem_txdat_flitv     (mem_txdat_flitv),
      .mem_txdat_flit      (mem_txdat_flit),
      .mem_txdat_lcrdv     (1'b0),
      .mem_rxrsp_flitpend  (1'b0),
      .mem_rxrsp_flitv     (1'b0),
      .mem_rxrsp_flit      ('0),
      .mem_rxrsp_lcrdv     (mem_rxrsp_lcrdv),
      .mem_rxdat_flitpend  (1'b0),
      .mem_rxdat_flitv     (1'b0),
      .mem_rxdat_flit      ('0),
      .mem_rxdat_lcrdv     (mem_rxdat_lcrdv),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              ('0),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  localparam int CONTROLS = 24;

  logic [CONTROLS-1:0] control;

  assign control = {
    rxreq_lcrdv,
    rxrsp0_lcrdv,
    rxrsp1_lcrdv,
    rxdat_lcrdv,
    txrsp_flitpend,
    txrsp_flitv,
    txdat_flitpend,
    txdat_flitv,
    txsnp_flitpend,
    txsnp_flitv,
    rx_linkactiveack,
    tx_linkactivereq,
    txsactive,
    mem_rx_linkactiveack,
    mem_tx_linkactivereq,
    mem_txsactive,
    mem_txreq_flitpend,
    mem_txreq_flitv,
    mem_txdat_flitpend,
    mem_txdat_flitv,
    mem_rxrsp_lcrdv,
    mem_rxdat_lcrdv,
    pready,
    pslverr
  };

  int errors = 0;
  int checked = 0;

  // Outputs are flops with a synchronous reset, so they hold 0 from the
  // second reset edge on
  task automatic check_known(input string phase, input bit expect_idle);
    if ($isunknown({control, irq})) begin
      errors++;
      $error("%s: control outputs unknown: %b irq %b", phase, control, irq);
    end else if (expect_idle && ({control, irq} != '0)) begin
      errors++;
      $error("%s: control outputs asserted in reset: %b irq %b", phase, control, irq);
    end
    checked++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    logic [APB_DATA_W-1:0] id_value;
    int                    wait_cycles;

    // Reset
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    repeat (RESET_CYCLES - 2) begin
      #1;
      check_known("reset", 1'b1);
      @(posedge clk);
    end
    rst_n <= 1'b1;

    // Idle after reset
    repeat (IDLE_CYCLES) begin
      @(posedge clk);
      #1;
      check_known("idle", 1'b0);
    end

    // Both links up, the partners following the slice's requests
    rx_linkactivereq     <= 1'b1;
    mem_rx_linkactivereq <= 1'b1;
    rxsactive            <= 1'b1;
    mem_rxsactive        <= 1'b1;
    repeat (LINK_CYCLES) begin
      @(posedge clk);
      tx_linkactiveack     <= tx_linkactivereq;
      mem_tx_linkactiveack <= mem_tx_linkactivereq;
      #1;
      check_known("link", 1'b0);
    end

    // APB read of the ID register
    @(posedge clk);
    psel  <= 1'b1;
    paddr <= REG_ID;
    @(posedge clk);
    penable <= 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      #1;
      check_known("apb", 1'b0);
      wait_cycles++;
    end while (pready !== 1'b1 && wait_cycles < APB_TIMEOUT);
    id_value = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
    if (pready !== 1'b1) begin
      errors++;
      $error("apb: no pready within %0d cycles", APB_TIMEOUT);
    end else if ($isunknown(id_value)) begin
      errors++;
      $error("apb: ID register read as %h", id_value);
    end

    repeat (4) begin
      @(posedge clk);
      #1;
      check_known("end", 1'b0);
    end

    $display("%0d samples of %0d control outputs, ID register %h", checked, CONTROLS + 1, id_value);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
