// =============================================================================
// bh_dvm_tb_top.sv : top-level testbench of the DVM node
// =============================================================================

module tb_dvm;
  timeunit 1ps; timeprecision 1ps;

  import bh_pkg::*;
  import bh_dvm_pkg::*;
  import bh_dvm_tb_pkg::*;

  // ===========================================================================
  // Size and straps
  // ===========================================================================
  parameter int DVM_ENTRIES = FULL_DVM_ENTRIES;
  parameter int HOME_ID = 120;

  // Length of a reset asked for by a test
  parameter int MID_RESET_CYCLES = RESET_CYCLES;

  localparam int CLK_HIGH_PS = 1562;
  localparam int CLK_LOW_PS = 1563;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always begin
    #(CLK_LOW_PS) clk = 1'b1;
    #(CLK_HIGH_PS) clk = 1'b0;
  end

  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Reset asked for by a test
  always @(posedge clk) begin
    if (reset_request) begin
      reset_request = 1'b0;
      rst_n <= 1'b0;
      repeat (MID_RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================
  bh_tb_link_if link (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bh_tb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bh_dvm_tb_if dom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bh_tb_chan_if #(
      .W(REQ_FLIT_W)
  ) rxreq (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bh_tb_chan_if #(
      .W(RSP_FLIT_W)
  ) rxrsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bh_tb_chan_if #(
      .W(DAT_FLIT_W)
  ) rxdat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bh_tb_chan_if #(
      .W(RSP_FLIT_W)
  ) txrsp (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bh_tb_chan_if #(
      .W(SNP_FLIT_W)
  ) txsnp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ===========================================================================
  // Device under test
  // ===========================================================================
  bh_dvm #(
      .DVM_ENTRIES(DVM_ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (NODEID_W'(HOME_ID)),
      .rn_strap        (dom.rn_strap),
      .rx_linkactivereq(link.rx_req),
      .rx_linkactiveack(link.rx_ack),
      .tx_linkactivereq(link.tx_req),
      .tx_linkactiveack(link.tx_ack),
      .txsactive       (link.sactive_in),
      .rxsactive       (link.sactive_out),
      .rxreq_flitpend  (rxreq.flitpend),
      .rxreq_flitv     (rxreq.flitv),
      .rxreq_flit      (rxreq.flit),
      .rxreq_lcrdv     (rxreq.lcrdv),
      .rxrsp_flitpend  (rxrsp.flitpend),
      .rxrsp_flitv     (rxrsp.flitv),
      .rxrsp_flit      (rxrsp.flit),
      .rxrsp_lcrdv     (rxrsp.lcrdv),
      .rxdat_flitpend  (rxdat.flitpend),
      .rxdat_flitv     (rxdat.flitv),
      .rxdat_flit      (rxdat.flit),
      .rxdat_lcrdv     (rxdat.lcrdv),
      .txrsp_flitpend  (txrsp.flitpend),
      .txrsp_flitv     (txrsp.flitv),
      .txrsp_flit      (txrsp.flit),
      .txrsp_lcrdv     (txrsp.lcrdv),
      .txsnp_flitpend  (txsnp.flitpend),
      .txsnp_flitv     (txsnp.flitv),
      .txsnp_flit      (txsnp.flit),
      .txsnp_lcrdv     (txsnp.lcrdv),
      .syscoreq        (dom.syscoreq),
      .syscoack        (dom.syscoack),
      .psel            (apb.psel),
      .penable         (apb.penable),
      .pwrite          (apb.pwrite),
      .paddr           (apb.paddr),
      .pwdata          (apb.pwdata),
      .prdata          (apb.prdata),
      .pready          (apb.pready),
      .pslverr         (apb.pslverr),
      .irq             (apb.irq)
  );

  // ===========================================================================
  // Test
  // ===========================================================================
  bh_dvm_cfg  cfg;
  bh_dvm_env  env;
  bh_dvm_test test;

  initial begin
    cfg = new(DVM_ENTRIES, HOME_ID);
    cfg.apply_plusargs();
    cfg.print();
    dom.rn_strap = cfg.strap;
    env = new(cfg, link, rxreq, rxrsp, rxdat, txrsp, txsnp, dom, apb);
    test = new(cfg, env);
    test.run();

    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  end

  // Watchdog
  longint unsigned run_cycles = 0;

  always @(posedge clk) begin
    run_cycles <= run_cycles + 1;
    if (cfg != null && run_cycles == cfg.cycle_limit)
      $fatal(1, "watchdog: %0d cycles without the end of the test", run_cycles);
  end

  // Outputs are known once reset has been seen
  always @(posedge clk) begin
    if (rst_n === 1'b1 && run_cycles > RESET_CYCLES) begin
      if ($isunknown(
              {
                txrsp.flitv,
                txsnp.flitv,
                rxreq.lcrdv,
                rxrsp.lcrdv,
                rxdat.lcrdv,
                link.rx_ack,
                link.tx_req,
                dom.syscoack,
                apb.pready,
                apb.irq
              }
          ))
        tb_error("a control output of the node is unknown");
    end
  end

endmodule
