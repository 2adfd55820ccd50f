// =============================================================================
// bh_link_tb.sv : link layer unit testbench
// =============================================================================

module bh_link_tb;
  import bh_pkg::*;

  localparam int N_FLITS = 200;
  localparam int WATCHDOG = 20000;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG);
    end
  end

  // ===========================================================================
  // Pins and unit streams
  // ===========================================================================
  logic rx_req;
  logic rx_ack;
  logic tx_req;
  logic tx_ack;
  logic txsactive;
  logic mem_rx_req;
  logic mem_rx_ack;
  logic mem_tx_req;
  logic mem_tx_ack;
  logic mem_txsactive;

  logic rxreq_flitpend, rxreq_flitv, rxreq_lcrdv;
  logic [REQ_FLIT_W-1:0] rxreq_flit;
  logic rxrsp_flitpend, rxrsp_flitv, rxrsp_lcrdv;
  logic [RSP_FLIT_W-1:0] rxrsp_flit;
  logic rxrsp1_flitpend, rxrsp1_flitv, rxrsp1_lcrdv;
  logic [RSP_FLIT_W-1:0] rxrsp1_flit;
  logic rxdat_flitpend, rxdat_flitv, rxdat_lcrdv;
  logic [DAT_FLIT_W-1:0] rxdat_flit;
  logic txrsp_flitpend, txrsp_flitv, txrsp_lcrdv;
  logic [RSP_FLIT_W-1:0] txrsp_flit;
  logic txdat_flitpend, txdat_flitv, txdat_lcrdv;
  logic [DAT_FLIT_W-1:0] txdat_flit;
  logic txsnp_flitpend, txsnp_flitv, txsnp_lcrdv;
  logic [SNP_FLIT_W-1:0] txsnp_flit;

  logic mem_txreq_flitpend, mem_txreq_flitv, mem_txreq_lcrdv;
  logic [REQ_FLIT_W-1:0] mem_txreq_flit;
  logic mem_txdat_flitpend, mem_txdat_flitv, mem_txdat_lcrdv;
  logic [DAT_FLIT_W-1:0] mem_txdat_flit;
  logic mem_rxrsp_flitpend, mem_rxrsp_flitv, mem_rxrsp_lcrdv;
  logic [RSP_FLIT_W-1:0] mem_rxrsp_flit;
  logic mem_rxdat_flitpend, mem_rxdat_flitv, mem_rxdat_lcrdv;
  logic [DAT_FLIT_W-1:0] mem_rxdat_flit;

  // RXREQ pins can be driven straight from the test, past the partner model
  logic                  src_rxreq_flitv;
  logic [REQ_FLIT_W-1:0] src_rxreq_flit;
  logic                  direct_flitv;
  logic [REQ_FLIT_W-1:0] direct_flit;

  assign rxreq_flitv = src_rxreq_flitv || direct_flitv;
  assign rxreq_flit  = direct_flitv ? direct_flit : src_rxreq_flit;

  logic rxreq_credit_en;
  logic rxrsp1_en;
  logic tx_deact;
  logic mem_tx_deact;
  link_state_e tx_state, rx_state, mem_tx_state, mem_rx_state;

  bh_req_chan_if rxreq ();
  bh_rsp_chan_if rxrsp ();
  bh_rsp_chan_if rxrsp1 ();
  bh_dat_chan_if rxdat ();
  bh_rsp_chan_if txrsp ();
  bh_dat_chan_if txdat ();
  bh_snp_chan_if txsnp ();
  bh_req_chan_if mem_txreq ();
  bh_dat_chan_if mem_txdat ();
  bh_rsp_chan_if mem_rxrsp ();
  bh_dat_chan_if mem_rxdat ();
  bh_err_if err_req ();
  bh_err_if err_mem ();

  // ===========================================================================
  // Input glitches
  // ===========================================================================
  // While glitch is high, in the middle of a cycle, every input of the design
  // is inverted. Outputs that come straight from flops must not move.
  logic glitch = 1'b0;

  logic rxreq_ready_tb, rxrsp_ready_tb, rxrsp1_ready_tb, rxdat_ready_tb;
  logic mem_rxrsp_ready_tb, mem_rxdat_ready_tb;
  logic txrsp_valid_tb, txdat_valid_tb, txsnp_valid_tb, mem_txreq_valid_tb, mem_txdat_valid_tb;
  logic [RSP_FLIT_W-1:0] txrsp_flit_tb;
  logic [DAT_FLIT_W-1:0] txdat_flit_tb;
  logic [SNP_FLIT_W-1:0] txsnp_flit_tb;
  logic [REQ_FLIT_W-1:0] mem_txreq_flit_tb;
  logic [DAT_FLIT_W-1:0] mem_txdat_flit_tb;

  assign rxreq.ready      = rxreq_ready_tb ^ glitch;
  assign rxrsp.ready      = rxrsp_ready_tb ^ glitch;
  assign rxrsp1.ready     = rxrsp1_ready_tb ^ glitch;
  assign rxdat.ready      = rxdat_ready_tb ^ glitch;
  assign mem_rxrsp.ready  = mem_rxrsp_ready_tb ^ glitch;
  assign mem_rxdat.ready  = mem_rxdat_ready_tb ^ glitch;
  assign txrsp.valid      = txrsp_valid_tb ^ glitch;
  assign txrsp.flit       = txrsp_flit_tb ^ {RSP_FLIT_W{glitch}};
  assign txdat.valid      = txdat_valid_tb ^ glitch;
  assign txdat.flit       = txdat_flit_tb ^ {DAT_FLIT_W{glitch}};
  assign txsnp.valid      = txsnp_valid_tb ^ glitch;
  assign txsnp.flit       = txsnp_flit_tb ^ {SNP_FLIT_W{glitch}};
  assign mem_txreq.valid  = mem_txreq_valid_tb ^ glitch;
  assign mem_txreq.flit   = mem_txreq_flit_tb ^ {REQ_FLIT_W{glitch}};
  assign mem_txdat.valid  = mem_txdat_valid_tb ^ glitch;
  assign mem_txdat.flit   = mem_txdat_flit_tb ^ {DAT_FLIT_W{glitch}};

  // Every pin driven by the design
  logic [1023:0] pins_out;

  assign pins_out = {
    rx_ack, tx_req, txsactive, mem_rx_ack, mem_tx_req, mem_txsactive,
    rxreq_lcrdv, rxrsp_lcrdv, rxrsp1_lcrdv, rxdat_lcrdv, mem_rxrsp_lcrdv, mem_rxdat_lcrdv,
    txrsp_flitpend, txrsp_flitv, txrsp_flit,
    txdat_flitpend, txdat_flitv, txdat_flit,
    txsnp_flitpend, txsnp_flitv, txsnp_flit,
    mem_txreq_flitpend, mem_txreq_flitv, mem_txreq_flit,
    mem_txdat_flitpend, mem_txdat_flitv, mem_txdat_flit
  };

  // ===========================================================================
  // Design under test
  // ===========================================================================
  bh_link_req u_link_req (
      .clk             (clk),
      .rst_n           (rst_n ^ glitch),
      .rx_linkactivereq(rx_req ^ glitch),
      .rx_linkactiveack(rx_ack),
      .tx_linkactivereq(tx_req),
      .tx_linkactiveack(tx_ack ^ glitch),
      .txsactive       (txsactive),
      .rxsactive       (!glitch),
      .rxreq_flitpend  (rxreq_flitpend ^ glitch),
      .rxreq_flitv     (rxreq_flitv ^ glitch),
      .rxreq_flit      (rxreq_flit ^ {REQ_FLIT_W{glitch}}),
      .rxreq_lcrdv     (rxreq_lcrdv),
      .rxrsp0_flitpend (rxrsp_flitpend ^ glitch),
      .rxrsp0_flitv    (rxrsp_flitv ^ glitch),
      .rxrsp0_flit     (rxrsp_flit ^ {RSP_FLIT_W{glitch}}),
      .rxrsp0_lcrdv    (rxrsp_lcrdv),
      .rxrsp1_flitpend (rxrsp1_flitpend ^ glitch),
      .rxrsp1_flitv    (rxrsp1_flitv ^ glitch),
      .rxrsp1_flit     (rxrsp1_flit ^ {RSP_FLIT_W{glitch}}),
      .rxrsp1_lcrdv    (rxrsp1_lcrdv),
      .rxdat_flitpend  (rxdat_flitpend ^ glitch),
      .rxdat_flitv     (rxdat_flitv ^ glitch),
      .rxdat_flit      (rxdat_flit ^ {DAT_FLIT_W{glitch}}),
      .rxdat_lcrdv     (rxdat_lcrdv),
      .txrsp_flitpend  (txrsp_flitpend),
      .txrsp_flitv     (txrsp_flitv),
      .txrsp_flit      (txrsp_flit),
      .txrsp_lcrdv     (txrsp_lcrdv ^ glitch),
      .txdat_flitpend  (txdat_flitpend),
      .txdat_flitv     (txdat_flitv),
      .txdat_flit      (txdat_flit),
      .txdat_lcrdv     (txdat_lcrdv ^ glitch),
      .txsnp_flitpend  (txsnp_flitpend),
      .txsnp_flitv     (txsnp_flitv),
      .txsnp_flit      (txsnp_flit),
      .txsnp_lcrdv     (txsnp_lcrdv ^ glitch),
      .rxreq_credit_en (rxreq_credit_en ^ glitch),
      .rxrsp1_en       (rxrsp1_en ^ glitch),
      .tx_deact        (tx_deact ^ glitch),
      .tx_state        (tx_state),
      .rx_state        (rx_state),
      .rxreq           (rxreq.src),
      .rxrsp0          (rxrsp.src),
      .rxrsp1          (rxrsp1.src),
      .rxdat           (rxdat.src),
      .txrsp           (txrsp.dst),
      .txdat           (txdat.dst),
      .txsnp           (txsnp.dst),
      .err             (err_req.src)
  );

  bh_link_mem u_link_mem (
      .clk             (clk),
      .rst_n           (rst_n ^ glitch),
      .rx_linkactivereq(mem_rx_req ^ glitch),
      .rx_linkactiveack(mem_rx_ack),
      .tx_linkactivereq(mem_tx_req),
      .tx_linkactiveack(mem_tx_ack ^ glitch),
      .txsactive       (mem_txsactive),
      .rxsactive       (!glitch),
      .txreq_flitpend  (mem_txreq_flitpend),
      .txreq_flitv     (mem_txreq_flitv),
      .txreq_flit      (mem_txreq_flit),
      .txreq_lcrdv     (mem_txreq_lcrdv ^ glitch),
      .txdat_flitpend  (mem_txdat_flitpend),
      .txdat_flitv     (mem_txdat_flitv),
      .txdat_flit      (mem_txdat_flit),
      .txdat_lcrdv     (mem_txdat_lcrdv ^ glitch),
      .rxrsp_flitpend  (mem_rxrsp_flitpend ^ glitch),
      .rxrsp_flitv     (mem_rxrsp_flitv ^ glitch),
      .rxrsp_flit      (mem_rxrsp_flit ^ {RSP_FLIT_W{glitch}}),
      .rxrsp_lcrdv     (mem_rxrsp_lcrdv),
      .rxdat_flitpend  (mem_rxdat_flitpend ^ glitch),
      .rxdat_flitv     (mem_rxdat_flitv ^ glitch),
      .rxdat_flit      (mem_rxdat_flit ^ {DAT_FLIT_W{glitch}}),
      .rxdat_lcrdv     (mem_rxdat_lcrdv),
      .tx_deact        (mem_tx_deact ^ glitch),
      .tx_state        (mem_tx_state),
      .rx_state        (mem_rx_state),
      .txreq           (mem_txreq.dst),
      .txdat           (mem_txdat.dst),
      .rxrsp           (mem_rxrsp.src),
      .rxdat           (mem_rxdat.src),
      .err             (err_mem.src)
  );

  // ===========================================================================
  // Partner link control
  // ===========================================================================
  // The partner receiver acknowledges at once and drops ACK when every credit
  // it gave has come back.
  logic sink_home;
  logic mem_sink_home;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_ack     <= 1'b0;
      mem_tx_ack <= 1'b0;
    end else begin
      if (tx_req && !tx_ack) begin
        tx_ack <= 1'b1;
      end else if (!tx_req && tx_ack && sink_home) begin
        tx_ack <= 1'b0;
      end
      if (mem_tx_req && !mem_tx_ack) begin
        mem_tx_ack <= 1'b1;
      end else if (!mem_tx_req && mem_tx_ack && mem_sink_home) begin
        mem_tx_ack <= 1'b0;
      end
    end
  end

  // Opcode views of the transmit pins
  dat_flit_t mem_txdat_flit_view;
  req_flit_t mem_txreq_flit_view;
  dat_flit_t txdat_flit_view;
  rsp_flit_t txrsp_flit_view;
  snp_flit_t txsnp_flit_view;

  assign mem_txdat_flit_view = mem_txdat_flit;
  assign mem_txreq_flit_view = mem_txreq_flit;
  assign txdat_flit_view     = txdat_flit;
  assign txrsp_flit_view     = txrsp_flit;
  assign txsnp_flit_view     = txsnp_flit;

  // ===========================================================================
  // Partner models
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
      .flitv   (src_rxreq_flitv),
      .flit    (src_rxreq_flit)
  );

  bh_link_tb_src #(
      .FLIT_W(RSP_FLIT_W)
  ) u_src_rxrsp (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (rx_req && rx_ack),
      .ret     (!rx_req && rx_ack),
      .lcrdv   (rxrsp_lcrdv),
      .flitpend(rxrsp_flitpend),
      .flitv   (rxrsp_flitv),
      .flit    (rxrsp_flit)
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

  bh_link_tb_sink #(
      .FLIT_W(RSP_FLIT_W)
  ) u_sink_txrsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .grant  (tx_req && tx_ack),
      .flitv  (txrsp_flitv),
      .flit   (txrsp_flit),
      .is_lcrd(txrsp_flit_view.opcode == RSP_LCRD_RETURN),
      .lcrdv  (txrsp_lcrdv)
  );

  bh_link_tb_sink #(
      .FLIT_W(DAT_FLIT_W)
  ) u_sink_txdat (
      .clk    (clk),
      .rst_n  (rst_n),
      .grant  (tx_req && tx_ack),
      .flitv  (txdat_flitv),
      .flit   (txdat_flit),
      .is_lcrd(txdat_flit_view.opcode == DAT_LCRD_RETURN),
      .lcrdv  (txdat_lcrdv)
  );

  bh_link_tb_sink #(
      .FLIT_W(SNP_FLIT_W)
  ) u_sink_txsnp (
      .clk    (clk),
      .rst_n  (rst_n),
      .grant  (tx_req && tx_ack),
      .flitv  (txsnp_flitv),
      .flit   (txsnp_flit),
      .is_lcrd(txsnp_flit_view.opcode == SNP_LCRD_RETURN),
      .lcrdv  (txsnp_lcrdv)
  );

  bh_link_tb_sink #(
      .FLIT_W(REQ_FLIT_W)
  ) u_sink_mem_txreq (
      .clk    (clk),
      .rst_n  (rst_n),
      .grant  (mem_tx_req && mem_tx_ack),
      .flitv  (mem_txreq_flitv),
      .flit   (mem_txreq_flit),
      .is_lcrd(mem_txreq_flit_view.opcode == REQ_LCRD_RETURN),
      .lcrdv  (mem_txreq_lcrdv)
  );

  bh_link_tb_sink #(
      .FLIT_W(DAT_FLIT_W)
  ) u_sink_mem_txdat (
      .clk    (clk),
      .rst_n  (rst_n),
      .grant  (mem_tx_req && mem_tx_ack),
      .flitv  (mem_txdat_flitv),
      .flit   (mem_txdat_flit),
      .is_lcrd(mem_txdat_flit_view.opcode == DAT_LCRD_RETURN),
      .lcrdv  (mem_txdat_lcrdv)
  );

  assign sink_home = (u_sink_txrsp.outstanding == 0) && (u_sink_txdat.outstanding == 0)
      && (u_sink_txsnp.outstanding == 0);
  assign mem_sink_home = (u_sink_mem_txreq.outstanding == 0) && (u_sink_mem_txdat.outstanding == 0);

  // ===========================================================================
  // Unit-side models
  // ===========================================================================
  bh_link_tb_recv #(
      .FLIT_W(REQ_FLIT_W)
  ) u_recv_rxreq (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rxreq.valid),
      .flit (rxreq.flit),
      .ready(rxreq_ready_tb)
  );

  bh_link_tb_recv #(
      .FLIT_W(RSP_FLIT_W)
  ) u_recv_rxrsp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rxrsp.valid),
      .flit (rxrsp.flit),
      .ready(rxrsp_ready_tb)
  );

  bh_link_tb_recv #(
      .FLIT_W(RSP_FLIT_W)
  ) u_recv_rxrsp1 (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rxrsp1.valid),
      .flit (rxrsp1.flit),
      .ready(rxrsp1_ready_tb)
  );

  bh_link_tb_recv #(
      .FLIT_W(DAT_FLIT_W)
  ) u_recv_rxdat (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rxdat.valid),
      .flit (rxdat.flit),
      .ready(rxdat_ready_tb)
  );

  bh_link_tb_recv #(
      .FLIT_W(RSP_FLIT_W)
  ) u_recv_mem_rxrsp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_rxrsp.valid),
      .flit (mem_rxrsp.flit),
      .ready(mem_rxrsp_ready_tb)
  );

  bh_link_tb_recv #(
      .FLIT_W(DAT_FLIT_W)
  ) u_recv_mem_rxdat (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_rxdat.valid),
      .flit (mem_rxdat.flit),
      .ready(mem_rxdat_ready_tb)
  );

  bh_link_tb_drv #(
      .FLIT_W(RSP_FLIT_W)
  ) u_drv_txrsp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(txrsp_valid_tb),
      .flit (txrsp_flit_tb),
      .ready(txrsp.ready)
  );

  bh_link_tb_drv #(
      .FLIT_W(DAT_FLIT_W)
  ) u_drv_txdat (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(txdat_valid_tb),
      .flit (txdat_flit_tb),
      .ready(txdat.ready)
  );

  bh_link_tb_drv #(
      .FLIT_W(SNP_FLIT_W)
  ) u_drv_txsnp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(txsnp_valid_tb),
      .flit (txsnp_flit_tb),
      .ready(txsnp.ready)
  );

  bh_link_tb_drv #(
      .FLIT_W(REQ_FLIT_W)
  ) u_drv_mem_txreq (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_txreq_valid_tb),
      .flit (mem_txreq_flit_tb),
      .ready(mem_txreq.ready)
  );

  bh_link_tb_drv #(
      .FLIT_W(DAT_FLIT_W)
  ) u_drv_mem_txdat (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(mem_txdat_valid_tb),
      .flit (mem_txdat_flit_tb),
      .ready(mem_txdat.ready)
  );

  // ===========================================================================
  // Monitors
  // ===========================================================================
  // Outputs fall at the first edge that samples reset, and TXSACTIVE rises
  // at the first edge that samples it released
  logic reset_sampled = 1'b1;

  always @(posedge clk) begin
    reset_sampled <= !rst_n;
  end

  always @(negedge clk) begin
    if (reset_sampled) begin
      if ({rxreq_lcrdv, rxrsp_lcrdv, rxrsp1_lcrdv, rxdat_lcrdv, mem_rxrsp_lcrdv, mem_rxdat_lcrdv}
          != '0) begin
        fail("LCRDV high after an edge in reset");
      end
      if ({rx_ack, mem_rx_ack, tx_req, mem_tx_req} != '0) begin
        fail("LINKACTIVE output high after an edge in reset");
      end
      if ({txrsp_flitv, txdat_flitv, txsnp_flitv, mem_txreq_flitv, mem_txdat_flitv} != '0) begin
        fail("FLITV high after an edge in reset");
      end
      if ({txrsp_flitpend, txdat_flitpend, txsnp_flitpend, mem_txreq_flitpend,
           mem_txdat_flitpend} != '0) begin
        fail("FLITPEND high after an edge in reset");
      end
      if (txsactive || mem_txsactive) begin
        fail("TXSACTIVE high after an edge in reset");
      end
    end else if (!txsactive || !mem_txsactive) begin
      fail("TXSACTIVE low out of reset");
    end
  end

  // Pins that come from flops hold still while every input glitches
  logic [1023:0] pins_before;
  bit            glitch_on = 1'b0;
  int            glitch_checks = 0;

  always @(posedge clk) begin
    if (glitch_on) begin
      #1;
      pins_before = pins_out;
      glitch = 1'b1;
      #1;
      if (pins_out !== pins_before) begin
        fail($sformatf("output moved with an input glitch: %h", pins_out ^ pins_before));
      end
      glitch = 1'b0;
      #1;
      if (pins_out !== pins_before) begin
        fail("output did not settle after an input glitch");
      end
      glitch_checks++;
    end
  end

  // A credit is seen only up to the partner's first DEACTIVATE cycle
  logic rx_req_q = 1'b0;
  logic mem_rx_req_q = 1'b0;
  int   deact_credits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!rx_req && !rx_req_q && {rxreq_lcrdv, rxrsp_lcrdv, rxrsp1_lcrdv, rxdat_lcrdv} != '0) begin
        fail("requester port LCRDV after the first DEACTIVATE cycle");
      end
      if (!mem_rx_req && !mem_rx_req_q && {mem_rxrsp_lcrdv, mem_rxdat_lcrdv} != '0) begin
        fail("memory port LCRDV after the first DEACTIVATE cycle");
      end
      if (!rx_req && rx_req_q) begin
        deact_credits += $countones({rxreq_lcrdv, rxrsp_lcrdv, rxrsp1_lcrdv, rxdat_lcrdv});
      end
      if (!mem_rx_req && mem_rx_req_q) begin
        deact_credits += $countones({mem_rxrsp_lcrdv, mem_rxdat_lcrdv});
      end
    end
    rx_req_q     <= rx_req;
    mem_rx_req_q <= mem_rx_req;
  end

  // Protocol flits only while the slice requests the link
  always @(posedge clk) begin
    if (rst_n) begin
      if (txsnp_flitv && !tx_req && txsnp_flit_view.opcode != SNP_LCRD_RETURN) begin
        fail("TXSNP protocol flit after LINKACTIVEREQ fell");
      end
      if (mem_txreq_flitv && !mem_tx_req && mem_txreq_flit_view.opcode != REQ_LCRD_RETURN) begin
        fail("TXREQ protocol flit after LINKACTIVEREQ fell");
      end
    end
  end

  // LINKACTIVEACK falls in the second cycle after the later of the first
  // cycle with the request low and the last flit that spends a credit
  int   ack_checks = 0;
  logic rx_ack_q = 1'b0;
  logic mem_rx_ack_q = 1'b0;
  int   req_low_cycle = 0;
  int   req_flit_cycle = 0;
  int   mem_low_cycle = 0;
  int   mem_flit_cycle = 0;

  function automatic int ack_fall_cycle(input int low_cycle, input int flit_cycle);
    return ((low_cycle > flit_cycle) ? low_cycle : flit_cycle) + 2;
  endfunction

  // Request fall, last flit and ACK fall of each port
  always @(posedge clk) begin
    if (rst_n && !reset_sampled) begin
      if (rx_req_q && !rx_req) begin
        req_low_cycle = cycle;
      end
      if (!rx_req && (rxreq_flitv || rxrsp_flitv || rxrsp1_flitv || rxdat_flitv)) begin
        req_flit_cycle = cycle;
      end
      if (rx_ack_q && !rx_ack) begin
        ack_checks++;
        if (cycle != ack_fall_cycle(req_low_cycle, req_flit_cycle)) begin
          fail($sformatf("requester port LINKACTIVEACK fell at %0d, request low at %0d, last flit at %0d",
                         cycle, req_low_cycle, req_flit_cycle));
        end
      end
      if (mem_rx_req_q && !mem_rx_req) begin
        mem_low_cycle = cycle;
      end
      if (!mem_rx_req && (mem_rxrsp_flitv || mem_rxdat_flitv)) begin
        mem_flit_cycle = cycle;
      end
      if (mem_rx_ack_q && !mem_rx_ack) begin
        ack_checks++;
        if (cycle != ack_fall_cycle(mem_low_cycle, mem_flit_cycle)) begin
          fail($sformatf("memory port LINKACTIVEACK fell at %0d, request low at %0d, last flit at %0d",
                         cycle, mem_low_cycle, mem_flit_cycle));
        end
      end
    end
    rx_ack_q     <= rx_ack;
    mem_rx_ack_q <= mem_rx_ack;
  end

  int                       err_req_count;
  int                       err_mem_count;
  int                       err_req_last;
  int                       err_mem_last;
  err_type_e                err_req_type;
  logic      [NODEID_W-1:0] err_req_src;
  logic      [  ADDR_W-1:0] err_req_addr;
  logic      [NODEID_W-1:0] err_mem_src;

  // Events are counted from err.count, and the last report is kept
  always @(posedge clk) begin
    if (!rst_n) begin
      err_req_count <= 0;
      err_mem_count <= 0;
    end else begin
      if (err_req.valid) begin
        err_req_count <= err_req_count + int'(err_req.count);
        err_req_last  <= int'(err_req.count);
        err_req_type  <= err_req.err_type;
        err_req_src   <= err_req.src_id;
        err_req_addr  <= err_req.addr;
        if (err_req.count == '0 || err_req.type_mask != err_type_bit(1'b1, ERR_LINK_PROTOCOL)) begin
          fail($sformatf("requester port error count %0d mask %h", err_req.count,
                         err_req.type_mask));
        end
      end else if (err_req.count != '0 || err_req.type_mask != '0) begin
        fail("requester port error count without valid");
      end
      if (err_mem.valid) begin
        err_mem_count <= err_mem_count + int'(err_mem.count);
        err_mem_last  <= int'(err_mem.count);
        err_mem_src   <= err_mem.src_id;
        if (err_mem.err_type != ERR_LINK_PROTOCOL || err_mem.addr != '0) begin
          fail($sformatf("memory port error type %0d", err_mem.err_type));
        end
        if (err_mem.count == '0 || err_mem.type_mask != err_type_bit(1'b1, ERR_LINK_PROTOCOL)) begin
          fail("memory port error count or mask");
        end
      end else if (err_mem.count != '0 || err_mem.type_mask != '0) begin
        fail("memory port error count without valid");
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  function automatic logic [REQ_FLIT_W-1:0] rand_req();
    req_flit_t value;
    for (int i = 0; i < REQ_FLIT_W; i += 32) begin
      value[i+:32] = $urandom();
    end
    value.opcode = REQ_READ_SHARED + 7'($urandom_range(3));
    return value;
  endfunction

  function automatic logic [RSP_FLIT_W-1:0] rand_rsp();
    rsp_flit_t value;
    for (int i = 0; i < RSP_FLIT_W; i += 32) begin
      value[i+:32] = $urandom();
    end
    value.opcode = RSP_SNP_RESP + 5'($urandom_range(8));
    return value;
  endfunction

  function automatic logic [SNP_FLIT_W-1:0] rand_snp();
    snp_flit_t value;
    for (int i = 0; i < SNP_FLIT_W; i += 32) begin
      value[i+:32] = $urandom();
    end
    value.opcode = SNP_SHARED + 5'($urandom_range(3));
    return value;
  endfunction

  function automatic logic [DAT_FLIT_W-1:0] rand_dat();
    dat_flit_t value;
    for (int i = 0; i < DAT_FLIT_W; i += 32) begin
      value[i+:32] = $urandom();
    end
    value.opcode = DAT_SNP_RESP_DATA + 4'($urandom_range(5));
    return value;
  endfunction

  // Queue n flits on every channel in both directions
  task automatic load_traffic(input int n);
    logic [REQ_FLIT_W-1:0] req;
    logic [RSP_FLIT_W-1:0] rsp;
    logic [SNP_FLIT_W-1:0] snp;
    logic [DAT_FLIT_W-1:0] dat;
    for (int i = 0; i < n; i++) begin
      req = rand_req();
      u_src_rxreq.push(req);
      u_recv_rxreq.expect_flit(req);
      rsp = rand_rsp();
      u_src_rxrsp.push(rsp);
      u_recv_rxrsp.expect_flit(rsp);
      if (rxrsp1_en) begin
        rsp = rand_rsp();
        u_src_rxrsp1.push(rsp);
        u_recv_rxrsp1.expect_flit(rsp);
      end
      dat = rand_dat();
      u_src_rxdat.push(dat);
      u_recv_rxdat.expect_flit(dat);
      rsp = rand_rsp();
      u_src_mem_rxrsp.push(rsp);
      u_recv_mem_rxrsp.expect_flit(rsp);
      dat = rand_dat();
      u_src_mem_rxdat.push(dat);
      u_recv_mem_rxdat.expect_flit(dat);

      rsp = rand_rsp();
      u_drv_txrsp.push(rsp);
      u_sink_txrsp.expect_flit(rsp);
      dat = rand_dat();
      u_drv_txdat.push(dat);
      u_sink_txdat.expect_flit(dat);
      snp = rand_snp();
      u_drv_txsnp.push(snp);
      u_sink_txsnp.expect_flit(snp);
      req = rand_req();
      u_drv_mem_txreq.push(req);
      u_sink_mem_txreq.expect_flit(req);
      dat = rand_dat();
      u_drv_mem_txdat.push(dat);
      u_sink_mem_txdat.expect_flit(dat);
    end
  endtask

  function automatic int pending();
    return u_recv_rxreq.expected.size() + u_recv_rxrsp.expected.size()
        + u_recv_rxrsp1.expected.size()
        + u_recv_rxdat.expected.size() + u_recv_mem_rxrsp.expected.size()
        + u_recv_mem_rxdat.expected.size() + u_sink_txrsp.expected.size()
        + u_sink_txdat.expected.size() + u_sink_txsnp.expected.size()
        + u_sink_mem_txreq.expected.size() + u_sink_mem_txdat.expected.size();
  endfunction

  task automatic wait_drained();
    while (pending() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic set_src_delay(input int delay);
    u_src_rxreq.delay     = delay;
    u_src_rxrsp.delay     = delay;
    u_src_rxrsp1.delay    = delay;
    u_src_rxdat.delay     = delay;
    u_src_mem_rxrsp.delay = delay;
    u_src_mem_rxdat.delay = delay;
  endtask

  task automatic set_random_pace();
    u_src_rxreq.gap_pct        = 30;
    u_src_rxrsp.gap_pct        = 30;
    u_src_rxrsp1.gap_pct       = 30;
    u_recv_rxrsp1.ready_pct    = 70;
    u_src_rxdat.gap_pct        = 30;
    u_src_mem_rxrsp.gap_pct    = 30;
    u_src_mem_rxdat.gap_pct    = 30;
    u_recv_rxreq.ready_pct     = 50;
    u_recv_mem_rxrsp.ready_pct = 60;
    u_recv_mem_rxdat.ready_pct = 60;
    u_drv_txrsp.gap_pct        = 30;
    u_drv_txdat.gap_pct        = 30;
    u_drv_txsnp.gap_pct        = 30;
    u_drv_mem_txreq.gap_pct    = 30;
    u_drv_mem_txdat.gap_pct    = 30;
    u_sink_txrsp.grant_pct     = 40;
    u_sink_txdat.grant_pct     = 40;
    u_sink_txsnp.grant_pct     = 40;
    u_sink_mem_txreq.grant_pct = 40;
    u_sink_mem_txdat.grant_pct = 40;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic link_up();
    rx_req     <= 1'b1;
    mem_rx_req <= 1'b1;
    wait (rx_state == LINK_RUN && tx_state == LINK_RUN
          && mem_rx_state == LINK_RUN && mem_tx_state == LINK_RUN);
    @(posedge clk);
  endtask

  task automatic check_no_bubble(input string name, input longint unsigned first,
                                 input longint unsigned last, input int count);
    if (last - first + 1 != longint'(count)) begin
      fail($sformatf("%s: %0d flits took %0d cycles", name, count, last - first + 1));
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Both directions at full rate, with REQ credits held back at first
  task automatic test_full_rate();
    int delay;
    if (!$value$plusargs("DELAY=%d", delay)) begin
      delay = 0;
    end
    set_src_delay(delay);
    rxreq_credit_en <= 1'b0;
    load_traffic(N_FLITS);
    link_up();
    repeat (50) @(posedge clk);
    if (u_recv_rxreq.received != 0 || u_src_rxreq.credits != 0) begin
      fail("REQ credits given while credit_en low");
    end
    if (u_recv_rxrsp.received == 0) begin
      fail("RSP did not flow while REQ credits were held");
    end
    rxreq_credit_en <= 1'b1;
    wait_drained();

    check_no_bubble("rxreq", u_recv_rxreq.first_cycle, u_recv_rxreq.last_cycle, N_FLITS);
    check_no_bubble("rxrsp0", u_recv_rxrsp.first_cycle, u_recv_rxrsp.last_cycle, N_FLITS);
    check_no_bubble("rxrsp1", u_recv_rxrsp1.first_cycle, u_recv_rxrsp1.last_cycle, N_FLITS);
    if (u_recv_rxrsp.first_cycle != u_recv_rxrsp1.first_cycle) begin
      fail("the two RSP channels did not run in the same cycles");
    end
    check_no_bubble("rxdat", u_recv_rxdat.first_cycle, u_recv_rxdat.last_cycle, N_FLITS);
    check_no_bubble("mem_rxrsp", u_recv_mem_rxrsp.first_cycle, u_recv_mem_rxrsp.last_cycle,
                    N_FLITS);
    check_no_bubble("mem_rxdat", u_recv_mem_rxdat.first_cycle, u_recv_mem_rxdat.last_cycle,
                    N_FLITS);
    check_no_bubble("txrsp", u_sink_txrsp.first_cycle, u_sink_txrsp.last_cycle, N_FLITS);
    check_no_bubble("txdat", u_sink_txdat.first_cycle, u_sink_txdat.last_cycle, N_FLITS);
    check_no_bubble("txsnp", u_sink_txsnp.first_cycle, u_sink_txsnp.last_cycle, N_FLITS);
    check_no_bubble("mem_txreq", u_sink_mem_txreq.first_cycle, u_sink_mem_txreq.last_cycle,
                    N_FLITS);
    check_no_bubble("mem_txdat", u_sink_mem_txdat.first_cycle, u_sink_mem_txdat.last_cycle,
                    N_FLITS);
  endtask

  // Random pacing and backpressure on every channel
  task automatic test_random();
    set_random_pace();
    load_traffic(N_FLITS);
    link_up();
    wait_drained();
  endtask

  // LCrdReturn flits mixed into the traffic are consumed and regranted
  task automatic test_lcrd_return();
    logic [RSP_FLIT_W-1:0] rsp;
    logic [DAT_FLIT_W-1:0] dat;
    int                    returns = 0;
    for (int i = 0; i < N_FLITS; i++) begin
      rsp = rand_rsp();
      u_src_rxrsp.push(rsp);
      u_recv_rxrsp.expect_flit(rsp);
      dat = rand_dat();
      u_src_mem_rxdat.push(dat);
      u_recv_mem_rxdat.expect_flit(dat);
      if ($urandom_range(3) == 0) begin
        u_src_rxrsp.push('0);
        u_src_mem_rxdat.push('0);
        returns++;
      end
    end
    link_up();
    wait_drained();
    if (u_recv_rxrsp.received != N_FLITS || u_recv_mem_rxdat.received != N_FLITS) begin
      fail("LCrdReturn flit passed to the unit");
    end
    if (returns == 0) begin
      fail("no LCrdReturn sent");
    end
  endtask

  // Flits without a credit are dropped and logged
  task automatic test_no_credit();
    req_flit_t                  req;
    rsp_flit_t                  rsp;
    logic      [RSP_FLIT_W-1:0] value;

    rxreq_credit_en <= 1'b0;
    link_up();
    req = req_flit_t'(rand_req());
    u_src_rxreq.push(req);
    u_src_rxreq.force_send();
    repeat (5) @(posedge clk);
    if (err_req_count != 1 || err_req_type != ERR_LINK_PROTOCOL || err_req_src != req.src_id
        || err_req_addr != req.addr) begin
      fail(
          $sformatf(
          "REQ drop not logged: count %0d src %0d addr %h", err_req_count, err_req_src, err_req_addr
          ));
    end
    if (u_recv_rxreq.received != 0) begin
      fail("dropped REQ flit passed on");
    end

    // Fill the memory RSP buffer, then overrun it
    u_recv_mem_rxrsp.ready_pct = 0;
    for (int i = 0; i < 8; i++) begin
      value = rand_rsp();
      u_src_mem_rxrsp.push(value);
      u_recv_mem_rxrsp.expect_flit(value);
    end
    repeat (30) @(posedge clk);
    if (u_src_mem_rxrsp.credits != 0 || u_src_mem_rxrsp.sent != 8) begin
      fail("memory RSP credits beyond its buffer");
    end
    rsp = rsp_flit_t'(rand_rsp());
    u_src_mem_rxrsp.push(rsp);
    u_src_mem_rxrsp.force_send();
    repeat (5) @(posedge clk);
    if (err_mem_count != 1 || err_mem_src != rsp.src_id) begin
      fail("memory RSP drop not logged");
    end
    u_recv_mem_rxrsp.ready_pct = 100;

    // A 16th credit on a TX channel is ignored and logged without a source
    if (u_sink_txsnp.outstanding != MAX_LCRD || u_sink_mem_txdat.outstanding != MAX_LCRD) begin
      fail("TX credits not at 15 before the excess credit");
    end
    u_sink_txsnp.force_credit();
    repeat (5) @(posedge clk);
    if (err_req_count != 2 || err_req_src != '0) begin
      fail("excess TXSNP credit not logged");
    end
    u_sink_mem_txdat.force_credit();
    repeat (5) @(posedge clk);
    if (err_mem_count != 2 || err_mem_src != '0) begin
      fail("excess memory TXDAT credit not logged");
    end

    // Credits still work after the errors, and a full TX counter still sends
    begin
      logic [SNP_FLIT_W-1:0] snp;
      logic [DAT_FLIT_W-1:0] dat;
      for (int i = 0; i < 20; i++) begin
        snp = rand_snp();
        u_drv_txsnp.push(snp);
        u_sink_txsnp.expect_flit(snp);
        dat = rand_dat();
        u_drv_mem_txdat.push(dat);
        u_sink_mem_txdat.expect_flit(dat);
      end
    end
    rxreq_credit_en <= 1'b1;
    req = req_flit_t'(rand_req());
    u_src_rxreq.push(req);
    u_recv_rxreq.expect_flit(req);
    wait_drained();
    if (err_req_count != 2 || err_mem_count != 2) begin
      fail("extra errors logged");
    end
  endtask

  // Expects exactly one more link error on the requester port
  task automatic check_link_error(input string name, input int count,
                                  input logic [NODEID_W-1:0] src);
    if (err_req_count != count + 1) begin
      fail($sformatf("%s: %0d errors logged, expected 1", name, err_req_count - count));
    end else if (err_req_type != ERR_LINK_PROTOCOL || err_req_src != src || err_req_addr != '0) begin
      fail($sformatf(
           "%s: logged type %0d src %0d addr %h", name, err_req_type, err_req_src, err_req_addr));
    end
  endtask

  // A 16th credit on each requester TX channel in turn, then RSP and DAT
  // flits with no credit outstanding
  task automatic test_excess_credit();
    rsp_flit_t                  rsp;
    dat_flit_t                  dat;
    logic      [RSP_FLIT_W-1:0] rsp_value;
    logic      [SNP_FLIT_W-1:0] snp_value;
    logic      [DAT_FLIT_W-1:0] dat_value;
    int                         count;
    int                         sent_before;

    link_up();
    wait (u_sink_txrsp.outstanding == MAX_LCRD && u_sink_txdat.outstanding == MAX_LCRD
          && u_sink_txsnp.outstanding == MAX_LCRD);
    u_sink_txrsp.grant_pct = 0;
    u_sink_txdat.grant_pct = 0;
    u_sink_txsnp.grant_pct = 0;
    repeat (4) @(posedge clk);

    // Excess credits, one channel at a time
    count = err_req_count;
    u_sink_txrsp.force_credit();
    repeat (5) @(posedge clk);
    check_link_error("excess TXRSP credit", count, '0);

    count = err_req_count;
    u_sink_txdat.force_credit();
    repeat (5) @(posedge clk);
    check_link_error("excess TXDAT credit", count, '0);

    count = err_req_count;
    u_sink_txsnp.force_credit();
    repeat (5) @(posedge clk);
    check_link_error("excess TXSNP credit", count, '0);

    // The dropped credits are not used: 15 flits go out on each channel and
    // the 16th waits for a real credit
    for (int i = 0; i <= MAX_LCRD; i++) begin
      rsp_value = rand_rsp();
      u_drv_txrsp.push(rsp_value);
      u_sink_txrsp.expect_flit(rsp_value);
      dat_value = rand_dat();
      u_drv_txdat.push(dat_value);
      u_sink_txdat.expect_flit(dat_value);
      snp_value = rand_snp();
      u_drv_txsnp.push(snp_value);
      u_sink_txsnp.expect_flit(snp_value);
    end
    repeat (40) @(posedge clk);
    if (u_sink_txrsp.received != MAX_LCRD || u_sink_txdat.received != MAX_LCRD
        || u_sink_txsnp.received != MAX_LCRD) begin
      fail($sformatf(
           "flits sent on 15 credits: RSP %0d DAT %0d SNP %0d",
           u_sink_txrsp.received,
           u_sink_txdat.received,
           u_sink_txsnp.received
           ));
    end
    u_sink_txrsp.grant_pct = 100;
    u_sink_txdat.grant_pct = 100;
    u_sink_txsnp.grant_pct = 100;

    // Fill the RXRSP buffer, then overrun it
    u_recv_rxrsp.ready_pct = 0;
    sent_before = u_src_rxrsp.sent;
    for (int i = 0; i < 8; i++) begin
      rsp_value = rand_rsp();
      u_src_rxrsp.push(rsp_value);
      u_recv_rxrsp.expect_flit(rsp_value);
    end
    repeat (30) @(posedge clk);
    if (u_src_rxrsp.credits != 0 || u_src_rxrsp.sent - sent_before != 8) begin
      fail("RXRSP credits beyond its buffer");
    end
    count = err_req_count;
    rsp   = rsp_flit_t'(rand_rsp());
    u_src_rxrsp.push(rsp);
    u_src_rxrsp.force_send();
    repeat (5) @(posedge clk);
    check_link_error("RXRSP drop", count, rsp.src_id);

    // The same for RXDAT
    u_recv_rxdat.ready_pct = 0;
    sent_before = u_src_rxdat.sent;
    for (int i = 0; i < 8; i++) begin
      dat_value = rand_dat();
      u_src_rxdat.push(dat_value);
      u_recv_rxdat.expect_flit(dat_value);
    end
    repeat (30) @(posedge clk);
    if (u_src_rxdat.credits != 0 || u_src_rxdat.sent - sent_before != 8) begin
      fail("RXDAT credits beyond its buffer");
    end
    count = err_req_count;
    dat   = dat_flit_t'(rand_dat());
    u_src_rxdat.push(dat);
    u_src_rxdat.force_send();
    repeat (5) @(posedge clk);
    check_link_error("RXDAT drop", count, dat.src_id);

    // Everything held drains and nothing more is logged
    count = err_req_count;
    u_recv_rxrsp.ready_pct = 100;
    u_recv_rxdat.ready_pct = 100;
    wait_drained();
    if (err_req_count != count || err_mem_count != 0) begin
      fail("extra errors logged");
    end
  endtask

  // Deactivate and reactivate every link under traffic
  task automatic test_deactivate();
    set_random_pace();
    load_traffic(N_FLITS);
    link_up();
    repeat (40) @(posedge clk);

    // TXSNP pauses so that it holds credits when the link goes down
    u_drv_txsnp.gap_pct = 100;
    repeat (30) @(posedge clk);

    // Slice TX links return their credits and stop
    tx_deact     <= 1'b1;
    mem_tx_deact <= 1'b1;
    wait (tx_state == LINK_STOP && mem_tx_state == LINK_STOP);
    if (u_sink_txsnp.returned == 0) begin
      fail("no TXSNP credit returned on deactivation");
    end
    if (u_sink_txrsp.outstanding + u_sink_txdat.outstanding + u_sink_txsnp.outstanding != 0) begin
      fail("requester TX credits left after STOP");
    end
    begin
      int held = u_sink_txsnp.received;
      repeat (30) @(posedge clk);
      if (u_sink_txsnp.received != held || tx_req) begin
        fail("requester TX sent while deactivated");
      end
    end

    // Partner TX links return credits to the slice
    rx_req     <= 1'b0;
    mem_rx_req <= 1'b0;
    wait (rx_state == LINK_STOP && mem_rx_state == LINK_STOP);
    if (rx_ack || mem_rx_ack) begin
      fail("LINKACTIVEACK high in STOP");
    end
    if (u_src_rxreq.credits + u_src_rxrsp.credits + u_src_rxrsp1.credits + u_src_rxdat.credits
        + u_src_mem_rxrsp.credits + u_src_mem_rxdat.credits != 0) begin
      fail("partner credits left after RX STOP");
    end
    repeat (20) @(posedge clk);

    // Reactivate and finish the traffic
    u_drv_txsnp.gap_pct = 30;
    tx_deact     <= 1'b0;
    mem_tx_deact <= 1'b0;
    link_up();
    wait_drained();
  endtask

  // Reset in the middle of traffic with a flit in the last reset cycle, then
  // a flit in the first cycle after it
  task automatic test_reset();
    req_flit_t req;

    set_random_pace();
    load_traffic(N_FLITS);
    link_up();
    repeat (60 + $urandom_range(40)) @(posedge clk);

    rx_req     <= 1'b0;
    mem_rx_req <= 1'b0;
    rst_n      <= 1'b0;
    repeat (2) @(posedge clk);

    // Ignored, and not logged, because reset is sampled with it
    req = req_flit_t'(rand_req());
    direct_flitv <= 1'b1;
    direct_flit  <= req;
    @(posedge clk);

    // The link is in STOP and gave no credit, so the flit is dropped and logged
    req = req_flit_t'(rand_req());
    rst_n       <= 1'b1;
    direct_flit <= req;
    @(posedge clk);
    direct_flitv <= 1'b0;
    repeat (10) @(posedge clk);
    if (rxreq.valid || u_recv_rxreq.received != 0) begin
      fail("flit in reset or in the first cycle after reset was taken");
    end
    if (err_req_count != 1 || err_req_type != ERR_LINK_PROTOCOL || err_req_src != req.src_id) begin
      fail($sformatf("flits around reset: %0d errors logged", err_req_count));
    end
    if (rx_state != LINK_STOP || tx_state != LINK_RUN) begin
      fail($sformatf("link states after reset: rx %s tx %s", rx_state.name(), tx_state.name()));
    end

    load_traffic(N_FLITS / 2);
    link_up();
    wait_drained();
  endtask

  // Reset for exactly one edge in RUN under traffic, with the partner raising
  // both RX requests again in the first cycle after it
  task automatic test_reset_one_cycle();
    set_random_pace();
    load_traffic(N_FLITS);
    link_up();
    repeat (40 + $urandom_range(20)) @(posedge clk);

    rx_req     <= 1'b0;
    mem_rx_req <= 1'b0;
    rst_n      <= 1'b0;
    @(posedge clk);
    rst_n      <= 1'b1;
    rx_req     <= 1'b1;
    mem_rx_req <= 1'b1;
    @(posedge clk);
    if (rx_state != LINK_STOP || mem_rx_state != LINK_STOP || tx_state != LINK_STOP
        || mem_tx_state != LINK_STOP) begin
      fail("a link not in STOP in the first cycle after reset");
    end

    load_traffic(N_FLITS / 2);
    link_up();
    wait_drained();
  endtask

  // With 15 credits held on TXSNP and on the memory TXREQ, the partner gives a
  // credit in the cycle of a flit. That credit is the 15th held, not a 16th,
  // and deactivation returns all 15.
  task automatic test_credit_with_flit();
    logic [SNP_FLIT_W-1:0] snp;
    logic [REQ_FLIT_W-1:0] req;

    link_up();
    wait (u_sink_txsnp.outstanding == MAX_LCRD && u_sink_mem_txreq.outstanding == MAX_LCRD);
    repeat (4) @(posedge clk);

    @(negedge clk);
    u_sink_txsnp.echo     = 1'b1;
    u_sink_mem_txreq.echo = 1'b1;
    snp = rand_snp();
    u_drv_txsnp.push(snp);
    u_sink_txsnp.expect_flit(snp);
    req = rand_req();
    u_drv_mem_txreq.push(req);
    u_sink_mem_txreq.expect_flit(req);
    wait (u_sink_txsnp.received == 1 && u_sink_mem_txreq.received == 1);
    @(negedge clk);
    u_sink_txsnp.echo     = 1'b0;
    u_sink_mem_txreq.echo = 1'b0;
    if (u_sink_txsnp.echoed != 1 || u_sink_mem_txreq.echoed != 1) begin
      fail($sformatf("credits given with a flit: TXSNP %0d, TXREQ %0d", u_sink_txsnp.echoed,
                     u_sink_mem_txreq.echoed));
    end
    repeat (4) @(posedge clk);

    tx_deact     <= 1'b1;
    mem_tx_deact <= 1'b1;
    wait (tx_state == LINK_STOP && mem_tx_state == LINK_STOP);
    if (u_sink_txsnp.returned != MAX_LCRD || u_sink_mem_txreq.returned != MAX_LCRD) begin
      fail($sformatf("credits returned: TXSNP %0d, TXREQ %0d", u_sink_txsnp.returned,
                     u_sink_mem_txreq.returned));
    end
    if (u_sink_txsnp.outstanding != 0 || u_sink_mem_txreq.outstanding != 0) begin
      fail("TX credits left after STOP");
    end
    repeat (10) @(posedge clk);

    tx_deact     <= 1'b0;
    mem_tx_deact <= 1'b0;
    load_traffic(N_FLITS / 4);
    link_up();
    wait_drained();
  endtask

  // Drops both RX requests in a cycle that shows LCRDV on every RX channel.
  // The partner counts those credits and returns them with the others.
  task automatic deactivate_on_credits(input string name, input bit rsp1_on);
    bit found = 1'b0;
    int start_count;
    start_count = deact_credits;
    for (int wait_cycle = 0; wait_cycle < 400 && !found; wait_cycle++) begin
      @(posedge clk);
      #1;
      if (rxreq_lcrdv && rxrsp_lcrdv && (rxrsp1_lcrdv || !rsp1_on) && rxdat_lcrdv
          && mem_rxrsp_lcrdv && mem_rxdat_lcrdv) begin
        rx_req     <= 1'b0;
        mem_rx_req <= 1'b0;
        found      = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("%s: no cycle with LCRDV on every RX channel", name));
      return;
    end
    wait (rx_state == LINK_STOP && mem_rx_state == LINK_STOP);
    @(posedge clk);
    if (deact_credits - start_count != (rsp1_on ? 6 : 5)) begin
      fail($sformatf("%s: %0d credits in the first DEACTIVATE cycle", name,
                     deact_credits - start_count));
    end
    if (rx_ack || mem_rx_ack) begin
      fail($sformatf("%s: LINKACTIVEACK high in STOP", name));
    end
    if (u_src_rxreq.credits + u_src_rxrsp.credits + u_src_rxrsp1.credits + u_src_rxdat.credits
        + u_src_mem_rxrsp.credits + u_src_mem_rxdat.credits != 0) begin
      fail($sformatf("%s: partner credits left after RX STOP", name));
    end
    if (u_src_rxreq.returned == 0 || u_src_rxrsp.returned == 0 || u_src_rxdat.returned == 0
        || u_src_mem_rxrsp.returned == 0 || u_src_mem_rxdat.returned == 0
        || (rsp1_on && u_src_rxrsp1.returned == 0)) begin
      fail($sformatf("%s: a channel returned no credit", name));
    end
  endtask

  // Deactivation with a credit in flight on every RX channel of both ports:
  // first on the credits given at link-up, then under full-rate traffic
  task automatic test_deact_inflight();
    link_up();
    deactivate_on_credits("link-up", 1'b1);
    repeat (5) @(posedge clk);

    load_traffic(N_FLITS);
    link_up();
    repeat (30) @(posedge clk);
    deactivate_on_credits("traffic", 1'b1);
    repeat (5) @(posedge clk);
    link_up();
    wait_drained();
  endtask

  // RXRSP1 off: no credit on it, a flit on it is dropped and logged, and
  // deactivation does not wait for it. The bit is taken only in STOP.
  task automatic test_rsp1_off();
    rsp_flit_t rsp;
    int        count;

    rxrsp1_en <= 1'b0;
    @(posedge clk);
    load_traffic(N_FLITS / 2);
    link_up();
    repeat (20) @(posedge clk);

    // Turning it on in RUN changes nothing yet
    rxrsp1_en <= 1'b1;
    repeat (20) @(posedge clk);
    if (u_src_rxrsp1.granted != 0) begin
      fail("RXRSP1 credit while off");
    end

    count = err_req_count;
    rsp   = rsp_flit_t'(rand_rsp());
    u_src_rxrsp1.push(rsp);
    u_src_rxrsp1.force_send();
    repeat (5) @(posedge clk);
    check_link_error("RXRSP1 flit while off", count, rsp.src_id);

    deactivate_on_credits("RXRSP1 off", 1'b0);

    // Taken in STOP, so the next link-up grants on RXRSP1
    load_traffic(N_FLITS / 2);
    link_up();
    wait_drained();
    if (u_src_rxrsp1.granted == 0 || u_recv_rxrsp1.received != N_FLITS / 2) begin
      fail("RXRSP1 not running after it was turned on in STOP");
    end

    // Off again in RUN: still running until the next STOP
    load_traffic(N_FLITS / 2);
    rxrsp1_en <= 1'b0;
    wait_drained();
    if (u_recv_rxrsp1.received != N_FLITS) begin
      fail("RXRSP1 stopped before STOP");
    end
    rx_req     <= 1'b0;
    mem_rx_req <= 1'b0;
    wait (rx_state == LINK_STOP && mem_rx_state == LINK_STOP);
    if (u_src_rxrsp1.credits != 0) begin
      fail("RXRSP1 credits left after STOP");
    end
    repeat (5) @(posedge clk);
    begin
      int granted;
      granted = u_src_rxrsp1.granted;
      load_traffic(N_FLITS);
      link_up();
      repeat (30) @(posedge clk);
      deactivate_on_credits("RXRSP1 off again", 1'b0);
      link_up();
      wait_drained();
      if (u_src_rxrsp1.granted != granted) begin
        fail("RXRSP1 credit after it was turned off in STOP");
      end
    end
  endtask

  // Several dropped flits and excess credits in one cycle are one event each
  task automatic test_error_burst();
    req_flit_t req;
    rsp_flit_t rsp;
    rsp_flit_t rsp1;
    dat_flit_t dat;

    // TX links come up on their own, and the RX links stay in STOP
    wait (u_sink_txrsp.outstanding == MAX_LCRD && u_sink_txdat.outstanding == MAX_LCRD
          && u_sink_txsnp.outstanding == MAX_LCRD && u_sink_mem_txreq.outstanding == MAX_LCRD
          && u_sink_mem_txdat.outstanding == MAX_LCRD);
    repeat (2) @(posedge clk);

    // Everything at once
    req  = req_flit_t'(rand_req());
    rsp  = rsp_flit_t'(rand_rsp());
    rsp1 = rsp_flit_t'(rand_rsp());
    dat  = dat_flit_t'(rand_dat());
    u_src_rxreq.push(req);
    u_src_rxrsp.push(rsp);
    u_src_rxrsp1.push(rsp1);
    u_src_rxdat.push(dat);
    u_src_mem_rxrsp.push(rsp1);
    u_src_mem_rxdat.push(dat);
    u_src_rxreq.force_send();
    u_src_rxrsp.force_send();
    u_src_rxrsp1.force_send();
    u_src_rxdat.force_send();
    u_src_mem_rxrsp.force_send();
    u_src_mem_rxdat.force_send();
    u_sink_txrsp.force_credit();
    u_sink_txdat.force_credit();
    u_sink_txsnp.force_credit();
    u_sink_mem_txreq.force_credit();
    u_sink_mem_txdat.force_credit();
    repeat (5) @(posedge clk);
    if (err_req_count != 7 || err_req_last != 7 || err_req_src != req.src_id
        || err_req_addr != req.addr) begin
      fail($sformatf("requester burst: %0d events (%0d in one report) src %0d addr %h",
                     err_req_count, err_req_last, err_req_src, err_req_addr));
    end
    if (err_mem_count != 4 || err_mem_last != 4 || err_mem_src != rsp1.src_id) begin
      fail($sformatf("memory burst: %0d events (%0d in one report) src %0d", err_mem_count,
                     err_mem_last, err_mem_src));
    end

    // RSP1 comes before DAT, and the address is zero without a REQ flit
    rsp1 = rsp_flit_t'(rand_rsp());
    dat  = dat_flit_t'(rand_dat());
    u_src_rxrsp1.push(rsp1);
    u_src_rxdat.push(dat);
    u_src_mem_rxdat.push(dat);
    u_src_rxrsp1.force_send();
    u_src_rxdat.force_send();
    u_src_mem_rxdat.force_send();
    u_sink_mem_txdat.force_credit();
    repeat (5) @(posedge clk);
    if (err_req_count != 9 || err_req_last != 2 || err_req_src != rsp1.src_id
        || err_req_addr != '0) begin
      fail($sformatf("RSP1 and DAT drops: %0d events src %0d addr %h", err_req_count,
                     err_req_src, err_req_addr));
    end
    if (err_mem_count != 6 || err_mem_last != 2 || err_mem_src != dat.src_id) begin
      fail($sformatf("memory DAT drop and credit: %0d events src %0d", err_mem_count,
                     err_mem_src));
    end

    // Credits alone have no source
    u_sink_txrsp.force_credit();
    u_sink_txsnp.force_credit();
    repeat (5) @(posedge clk);
    if (err_req_count != 11 || err_req_last != 2 || err_req_src != '0 || err_req_addr != '0) begin
      fail($sformatf("excess credits: %0d events src %0d", err_req_count, err_req_src));
    end
  endtask

  // Random traffic, deactivation and reset, with every input glitched in the
  // middle of every cycle
  task automatic reset_all();
    rx_req     <= 1'b0;
    mem_rx_req <= 1'b0;
    rst_n      <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic set_full_pace();
    u_src_rxreq.gap_pct        = 0;
    u_src_rxrsp.gap_pct        = 0;
    u_src_rxrsp1.gap_pct       = 0;
    u_src_rxdat.gap_pct        = 0;
    u_src_mem_rxrsp.gap_pct    = 0;
    u_src_mem_rxdat.gap_pct    = 0;
    u_recv_rxreq.ready_pct     = 100;
    u_recv_rxrsp.ready_pct     = 100;
    u_recv_rxrsp1.ready_pct    = 100;
    u_recv_rxdat.ready_pct     = 100;
    u_recv_mem_rxrsp.ready_pct = 100;
    u_recv_mem_rxdat.ready_pct = 100;
  endtask

  task automatic test_glitch();
    glitch_on = 1'b1;
    test_deactivate();
    reset_all();
    set_full_pace();
    test_deact_inflight();
    reset_all();
    test_random();
    glitch_on = 1'b0;
    if (glitch_checks < 1000) begin
      fail($sformatf("only %0d glitch checks", glitch_checks));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "full_rate";
    end

    rst_n           = 1'b0;
    rx_req          <= 1'b0;
    mem_rx_req      <= 1'b0;
    rxreq_credit_en = 1'b1;
    rxrsp1_en       = 1'b1;
    tx_deact        = 1'b0;
    mem_tx_deact    = 1'b0;
    direct_flitv    = 1'b0;
    direct_flit     = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "full_rate":     test_full_rate();
      "random":        test_random();
      "lcrd_return":   test_lcrd_return();
      "no_credit":     test_no_credit();
      "excess_credit": test_excess_credit();
      "deactivate":    test_deactivate();
      "reset":         test_reset();
      "deact_inflight": test_deact_inflight();
      "rsp1_off":      test_rsp1_off();
      "error_burst":   test_error_burst();
      "reset_one_cycle": test_reset_one_cycle();
      "credit_with_flit": test_credit_with_flit();
      "glitch":        test_glitch();
      default:         $fatal(1, "unknown test %s", test_name);
    endcase

    if ((test_name == "deactivate" || test_name == "deact_inflight" || test_name == "rsp1_off")
        && ack_checks < 2) begin
      fail($sformatf("only %0d LINKACTIVEACK falls checked", ack_checks));
    end
    if (test_name != "no_credit" && test_name != "excess_credit" && test_name != "reset"
        && test_name != "rsp1_off" && test_name != "error_burst"
        && (err_req_count != 0 || err_mem_count != 0)) begin
      fail($sformatf("unexpected link errors: %0d %0d", err_req_count, err_mem_count));
    end

    errors += u_sink_txrsp.errors + u_sink_txdat.errors + u_sink_txsnp.errors
        + u_sink_mem_txreq.errors + u_sink_mem_txdat.errors + u_recv_rxreq.errors
        + u_recv_rxrsp.errors + u_recv_rxrsp1.errors + u_recv_rxdat.errors + u_recv_mem_rxrsp.errors
        + u_recv_mem_rxdat.errors;
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
