// =============================================================================
// bh_gls_dvm_reset_tb.sv : DVM node netlist outputs after reset from X
// =============================================================================

module bh_gls_dvm_reset_tb;
  timeunit 1ps;
  timeprecision 1ps;

  import bh_pkg::*;
  import bh_dvm_pkg::*;

  parameter int DVM_ENTRIES = RED_DVM_ENTRIES;

  localparam int CLK_HIGH_PS    = 1562;
  localparam int CLK_LOW_PS     = 1563;
  localparam int RESET_CYCLES   = 16;
  localparam int IDLE_CYCLES    = 64;
  localparam int LINK_CYCLES    = 200;
  localparam int ACK_RISE_LIMIT = 3;
  localparam int ACK_FALL_LIMIT = 5;
  localparam int APB_TIMEOUT    = 32;
  localparam int HOME_ID        = 120;

  // NodeIDs 0 to 15 and 64 to 79 are requesters, and every third NodeID asks
  // to join, so requests are seen both inside and outside the strap
  localparam logic [DVM_NODES-1:0] STRAP = {48'h0, 16'hFFFF, 48'h0, 16'hFFFF};

  function automatic logic [DVM_NODES-1:0] every_third();
    logic [DVM_NODES-1:0] nodes = '0;
    for (int node = 0; node < DVM_NODES; node += 3) nodes[node] = 1'b1;
    return nodes;
  endfunction

  localparam logic [DVM_NODES-1:0] REQUEST = every_third();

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
  logic                  rxrsp_lcrdv;
  logic                  rxdat_lcrdv;
  logic                  txrsp_flitpend;
  logic                  txrsp_flitv;
  logic [RSP_FLIT_W-1:0] txrsp_flit;
  logic                  txsnp_flitpend;
  logic                  txsnp_flitv;
  logic [SNP_FLIT_W-1:0] txsnp_flit;

  logic [ DVM_NODES-1:0] syscoreq = '0;
  logic [ DVM_NODES-1:0] syscoack;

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
  bh_dvm #(
      .DVM_ENTRIES(DVM_ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (NODEID_W'(HOME_ID)),
      .rn_strap        (STRAP),
      .rx_linkactivereq(rx_linkactivereq),
      .rx_linkactiveack(rx_linkactiveack),
      .tx_linkactivereq(tx_linkactivereq),
      .tx_linkactiveack(tx_linkactiveack),
      .txsactive       (txsactive),
      .rxsactive       (rxsactive),
      .rxreq_flitpend  (1'b0),
      .rxreq_flitv     (1'b0),
      .rxreq_flit      ('0),
      .rxreq_lcrdv     (rxreq_lcrdv),
      .rxrsp_flitpend  (1'b0),
      .rxrsp_flitv     (1'b0),
      .rxrsp_flit      ('0),
      .rxrsp_lcrdv     (rxrsp_lcrdv),
      .rxdat_flitpend  (1'b0),
      .rxdat_flitv     (1'b0),
      .rxdat_flit      ('0),
      .rxdat_lcrdv     (rxdat_lcrdv),
      .txrsp_flitpend  (txrsp_flitpend),
      .txrsp_flitv     (txrsp_flitv),
      .txrsp_flit      (txrsp_flit),
      .txrsp_lcrdv     (1'b0),
      .txsnp_flitpend  (txsnp_flitpend),
      .txsnp_flitv     (txsnp_flitv),
      .txsnp_flit      (txsnp_flit),
      .txsnp_lcrdv     (1'b0),
      .syscoreq        (syscoreq),
      .syscoack        (syscoack),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          ('0),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  localparam int LINK_CONTROLS = 10;
  localparam int CONTROLS      = LINK_CONTROLS + DVM_NODES + 3;

  logic [LINK_CONTROLS-1:0] link_control;
  logic [     CONTROLS-1:0] control;

  assign link_control = {
    rxreq_lcrdv,
    rxrsp_lcrdv,
    rxdat_lcrdv,
    txrsp_flitpend,
    txrsp_flitv,
    txsnp_flitpend,
    txsnp_flitv,
    rx_linkactiveack,
    tx_linkactivereq,
    txsactive
  };

  assign control = {link_control, syscoack, pready, pslverr, irq};

  int errors = 0;
  int checked = 0;

  // Outputs are flops with a synchronous reset, so they hold 0 and prdata
  // reads zero from the second reset edge on
  task automatic check_known(input string phase, input bit expect_idle);
    if ($isunknown(control)) begin
      errors++;
      $error("%s: control outputs unknown: link %b syscoack %h apb %b", phase, link_control,
             syscoack, {pready, pslverr, irq});
    end else if (expect_idle && (control != '0 || prdata !== '0)) begin
      errors++;
      $error("%s: outputs active in reset: link %b syscoack %h apb %b prdata %h", phase,
             link_control, syscoack, {pready, pslverr, irq}, prdata);
    end
    checked++;
  endtask

  // ===========================================================================
  // APB read
  // ===========================================================================
  task automatic apb_read(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] expected,
                          input string name);
    int wait_cycles;

    @(posedge clk);
    psel  <= 1'b1;
    paddr <= address;
    @(posedge clk);
    penable <= 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      #1;
      check_known("apb", 1'b0);
      wait_cycles++;
    end while (pready !== 1'b1 && wait_cycles < APB_TIMEOUT);

    if (pready !== 1'b1) begin
      errors++;
      $error("apb: no pready within %0d cycles on %s", APB_TIMEOUT, name);
    end else if (prdata !== expected || pslverr !== 1'b0) begin
      errors++;
      $error("apb: %s read %h pslverr %b, expected %h", name, prdata, pslverr, expected);
    end else begin
      $display("apb: %s reads %h", name, prdata);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // ===========================================================================
  // SYSCOACK against the strap
  // ===========================================================================
  // The limit counts edges from the one that first samples the new SYSCOREQ
  task automatic wait_acknowledge(input logic [DVM_NODES-1:0] expected, input int limit,
                                  input string phase);
    int cycles = 0;

    while (syscoack !== expected && cycles < limit) begin
      @(posedge clk);
      #1;
      check_known(phase, 1'b0);
      if ((syscoack & ~STRAP) != '0) begin
        errors++;
        $error("%s: SYSCOACK outside rn_strap: %h", phase, syscoack & ~STRAP);
      end
      cycles++;
    end

    if (syscoack !== expected) begin
      errors++;
      $error("%s: SYSCOACK %h after %0d cycles, expected %h", phase, syscoack, cycles, expected);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    logic [DVM_NODES-1:0] joined;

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

    // Link up, the partner following the node's request
    rx_linkactivereq <= 1'b1;
    rxsactive        <= 1'b1;
    repeat (LINK_CYCLES) begin
      @(posedge clk);
      tx_linkactiveack <= tx_linkactivereq;
      #1;
      check_known("link", 1'b0);
    end
    if (rx_linkactiveack !== 1'b1 || tx_linkactivereq !== 1'b1 || txsactive !== 1'b1) begin
      errors++;
      $error("link: not up after %0d cycles: rx ack %b tx req %b txsactive %b", LINK_CYCLES,
             rx_linkactiveack, tx_linkactivereq, txsactive);
    end

    // Nodes join and leave the domain with nothing in flight
    joined = REQUEST & STRAP;
    @(posedge clk);
    syscoreq <= REQUEST;
    wait_acknowledge(joined, ACK_RISE_LIMIT + 1, "join");
    apb_read(DVM_REG_MEMBER0, joined[31:0], "MEMBER0");
    apb_read(DVM_REG_MEMBER2, joined[95:64], "MEMBER2");
    @(posedge clk);
    syscoreq <= '0;
    wait_acknowledge('0, ACK_FALL_LIMIT + 1, "leave");

    // Identification
    apb_read(DVM_REG_ID, DVM_ID_VALUE, "ID");
    apb_read(DVM_REG_VERSION, DVM_VERSION_VALUE, "VERSION");
    apb_read(DVM_REG_CONFIG0, {16'h0000, 8'(DVM_NODES), 8'(DVM_ENTRIES)}, "CONFIG0");

    repeat (4) begin
      @(posedge clk);
      #1;
      check_known("end", 1'b0);
    end

    $display("%0d samples of %0d control outputs, flit buses %s", checked, CONTROLS,
             $isunknown({txrsp_flit, txsnp_flit}) ? "partly unknown (never sent)" : "known");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
