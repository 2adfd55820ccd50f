// =============================================================================
// bh_link_req.sv : link layer of the requester port
// =============================================================================

module bh_link_req
  import bh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINKACTIVE and SACTIVE
    input  logic rx_linkactivereq,
    output logic rx_linkactiveack,
    output logic tx_linkactivereq,
    input  logic tx_linkactiveack,
    output logic txsactive,
    // The slice keeps its receivers running whatever RXSACTIVE says
    // verilator lint_off UNUSEDSIGNAL
    input  logic rxsactive,
    // verilator lint_on UNUSEDSIGNAL

    // RX channels, FLITPEND unused because the buffers are never clock gated
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  rxreq_flitpend,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  rxreq_flitv,
    input  logic [REQ_FLIT_W-1:0] rxreq_flit,
    output logic                  rxreq_lcrdv,

    // verilator lint_off UNUSEDSIGNAL
    input  logic                  rxrsp0_flitpend,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  rxrsp0_flitv,
    input  logic [RSP_FLIT_W-1:0] rxrsp0_flit,
    output logic                  rxrsp0_lcrdv,

    // verilator lint_off UNUSEDSIGNAL
    input  logic                  rxrsp1_flitpend,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  rxrsp1_flitv,
    input  logic [RSP_FLIT_W-1:0] rxrsp1_flit,
    output logic                  rxrsp1_lcrdv,

    // verilator lint_off UNUSEDSIGNAL
    input  logic                  rxdat_flitpend,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  rxdat_flitv,
    input  logic [DAT_FLIT_W-1:0] rxdat_flit,
    output logic                  rxdat_lcrdv,

    // TX channels
    output logic                  txrsp_flitpend,
    output logic                  txrsp_flitv,
    output logic [RSP_FLIT_W-1:0] txrsp_flit,
    input  logic                  txrsp_lcrdv,

    output logic                  txdat_flitpend,
    output logic                  txdat_flitv,
    output logic [DAT_FLIT_W-1:0] txdat_flit,
    input  logic                  txdat_lcrdv,

    output logic                  txsnp_flitpend,
    output logic                  txsnp_flitv,
    output logic [SNP_FLIT_W-1:0] txsnp_flit,
    input  logic                  txsnp_lcrdv,

    // Control and status
    input  logic        rxreq_credit_en,
    input  logic        rxrsp1_en,
    input  logic        tx_deact,
    output link_state_e tx_state,
    output link_state_e rx_state,

    // Unit streams
    bh_req_chan_if.src rxreq,
    bh_rsp_chan_if.src rxrsp0,
    bh_rsp_chan_if.src rxrsp1,
    bh_dat_chan_if.src rxdat,
    bh_rsp_chan_if.dst txrsp,
    bh_dat_chan_if.dst txdat,
    bh_snp_chan_if.dst txsnp,

    bh_err_if.src err
);

  // Request buffer covers the credit loop plus admission stalls
  localparam int RXREQ_DEPTH = MAX_LCRD;
  localparam int RXRSP_DEPTH = 8;
  localparam int RXDAT_DEPTH = 8;

  // Incoming flits are decoded only for opcode and source
  // verilator lint_off UNUSEDSIGNAL
  req_flit_t                  rxreq_in;
  rsp_flit_t                  rxrsp0_in;
  rsp_flit_t                  rxrsp1_in;
  dat_flit_t                  rxdat_in;
  // verilator lint_on UNUSEDSIGNAL

  logic                       rx_grant_en;
  logic                       rx_accept_en;
  logic                       tx_take_en;
  logic                       tx_return_en;
  logic                       tx_pend_en;
  logic                       txsactive_q;
  logic                       rxrsp1_on_q;

  logic                       rxreq_home;
  logic                       rxrsp0_home;
  logic                       rxrsp1_home;
  logic                       rxdat_home;
  logic                       rxreq_dropped;
  logic                       rxrsp0_dropped;
  logic                       rxrsp1_dropped;
  logic                       rxdat_dropped;

  logic      [REQ_FLIT_W-1:0] rxreq_out;
  logic      [RSP_FLIT_W-1:0] rxrsp0_out;
  logic      [RSP_FLIT_W-1:0] rxrsp1_out;
  logic      [DAT_FLIT_W-1:0] rxdat_out;

  logic                       txrsp_excess;
  logic                       txdat_excess;
  logic                       txsnp_excess;

  logic                       err_valid_q;
  logic      [  NODEID_W-1:0] err_src_q;
  logic      [    ADDR_W-1:0] err_addr_q;

  assign rxreq_in  = req_flit_t'(rxreq_flit);
  assign rxrsp0_in = rsp_flit_t'(rxrsp0_flit);
  assign rxrsp1_in = rsp_flit_t'(rxrsp1_flit);
  assign rxdat_in  = dat_flit_t'(rxdat_flit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      txsactive_q <= 1'b0;
    end else begin
      txsactive_q <= 1'b1;
    end
  end

  assign txsactive = txsactive_q;

  // ===========================================================================
  // LINKACTIVE
  // ===========================================================================
  bh_link_rx_ctrl u_rx_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .linkactivereq(rx_linkactivereq),
      .linkactiveack(rx_linkactiveack),
      .credits_home (rxreq_home && rxrsp0_home && rxrsp1_home && rxdat_home),
      .grant_en     (rx_grant_en),
      .accept_en    (rx_accept_en),
      .state        (rx_state)
  );

  bh_link_tx_ctrl u_tx_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_deact     (tx_deact),
      .linkactivereq(tx_linkactivereq),
      .linkactiveack(tx_linkactiveack),
      .take_en      (tx_take_en),
      .return_en    (tx_return_en),
      .pend_en      (tx_pend_en),
      .state        (tx_state)
  );

  // ===========================================================================
  // RX channels
  // ===========================================================================
  // RXRSP1_EN is taken only while the RX link is in STOP, where no RX credit
  // is out, so a channel never turns off with credits held on it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rxrsp1_on_q <= 1'b1;
    end else if (rx_state == LINK_STOP) begin
      rxrsp1_on_q <= rxrsp1_en;
    end
  end

  // REQ credits wait for the filter clear
  bh_link_rx #(
      .FLIT_W(REQ_FLIT_W),
      .DEPTH (RXREQ_DEPTH)
  ) u_rxreq (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_en    (rx_grant_en && rxreq_credit_en),
      .accept_en   (rx_accept_en),
      .credits_home(rxreq_home),
      .dropped     (rxreq_dropped),
      .flitv       (rxreq_flitv),
      .flit        (rxreq_flit),
      .flit_is_lcrd(rxreq_in.opcode == REQ_LCRD_RETURN),
      .lcrdv       (rxreq_lcrdv),
      .out_valid   (rxreq.valid),
      .out_flit    (rxreq_out),
      .out_ready   (rxreq.ready)
  );

  bh_link_rx #(
      .FLIT_W(RSP_FLIT_W),
      .DEPTH (RXRSP_DEPTH)
  ) u_rxrsp0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_en    (rx_grant_en),
      .accept_en   (rx_accept_en),
      .credits_home(rxrsp0_home),
      .dropped     (rxrsp0_dropped),
      .flitv       (rxrsp0_flitv),
      .flit        (rxrsp0_flit),
      .flit_is_lcrd(rxrsp0_in.opcode == RSP_LCRD_RETURN),
      .lcrdv       (rxrsp0_lcrdv),
      .out_valid   (rxrsp0.valid),
      .out_flit    (rxrsp0_out),
      .out_ready   (rxrsp0.ready)
  );

  bh_link_rx #(
      .FLIT_W(RSP_FLIT_W),
      .DEPTH (RXRSP_DEPTH)
  ) u_rxrsp1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_en    (rx_grant_en && rxrsp1_on_q),
      .accept_en   (rx_accept_en),
      .credits_home(rxrsp1_home),
      .dropped     (rxrsp1_dropped),
      .flitv       (rxrsp1_flitv),
      .flit        (rxrsp1_flit),
      .flit_is_lcrd(rxrsp1_in.opcode == RSP_LCRD_RETURN),
      .lcrdv       (rxrsp1_lcrdv),
      .out_valid   (rxrsp1.valid),
      .out_flit    (rxrsp1_out),
      .out_ready   (rxrsp1.ready)
  );

  bh_link_rx #(
      .FLIT_W(DAT_FLIT_W),
      .DEPTH (RXDAT_DEPTH)
  ) u_rxdat (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_en    (rx_grant_en),
      .accept_en   (rx_accept_en),
      .credits_home(rxdat_home),
      .dropped     (rxdat_dropped),
      .flitv       (rxdat_flitv),
      .flit        (rxdat_flit),
      .flit_is_lcrd(rxdat_in.opcode == DAT_LCRD_RETURN),
      .lcrdv       (rxdat_lcrdv),
      .out_valid   (rxdat.valid),
      .out_flit    (rxdat_out),
      .out_ready   (rxdat.ready)
  );

  assign rxreq.flit = req_flit_t'(rxreq_out);
  assign rxrsp0.flit = rsp_flit_t'(rxrsp0_out);
  assign rxrsp1.flit = rsp_flit_t'(rxrsp1_out);
  assign rxdat.flit = dat_flit_t'(rxdat_out);

  // ===========================================================================
  // TX channels
  // ===========================================================================
  bh_link_tx #(
      .FLIT_W(RSP_FLIT_W)
  ) u_txrsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_en      (tx_take_en),
      .return_en    (tx_return_en),
      .pend_en      (tx_pend_en),
      .in_valid     (txrsp.valid),
      .in_flit      (txrsp.flit),
      .in_ready     (txrsp.ready),
      .flitpend     (txrsp_flitpend),
      .flitv        (txrsp_flitv),
      .flit         (txrsp_flit),
      .lcrdv        (txrsp_lcrdv),
      .excess_credit(txrsp_excess)
  );

  bh_link_tx #(
      .FLIT_W(DAT_FLIT_W)
  ) u_txdat (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_en      (tx_take_en),
      .return_en    (tx_return_en),
      .pend_en      (tx_pend_en),
      .in_valid     (txdat.valid),
      .in_flit      (txdat.flit),
      .in_ready     (txdat.ready),
      .flitpend     (txdat_flitpend),
      .flitv        (txdat_flitv),
      .flit         (txdat_flit),
      .lcrdv        (txdat_lcrdv),
      .excess_credit(txdat_excess)
  );

  bh_link_tx #(
      .FLIT_W(SNP_FLIT_W)
  ) u_txsnp (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_en      (tx_take_en),
      .return_en    (tx_return_en),
      .pend_en      (tx_pend_en),
      .in_valid     (txsnp.valid),
      .in_flit      (txsnp.flit),
      .in_ready     (txsnp.ready),
      .flitpend     (txsnp_flitpend),
      .flitv        (txsnp_flitv),
      .flit         (txsnp_flit),
      .lcrdv        (txsnp_lcrdv),
      .excess_credit(txsnp_excess)
  );

  // ===========================================================================
  // Protocol errors
  // ===========================================================================
  // Every dropped flit and every excess credit is one event. The source and
  // address logged are those of the first dropped flit in REQ, RSP0, RSP1,
  // DAT order, and zero for credits alone.
  logic [ERR_EVENTS_W-1:0] err_count_d;
  logic [ERR_EVENTS_W-1:0] err_count_q;

  assign err_count_d = ERR_EVENTS_W'(rxreq_dropped) + ERR_EVENTS_W'(rxrsp0_dropped)
                     + ERR_EVENTS_W'(rxrsp1_dropped) + ERR_EVENTS_W'(rxdat_dropped)
                     + ERR_EVENTS_W'(txrsp_excess) + ERR_EVENTS_W'(txdat_excess)
                     + ERR_EVENTS_W'(txsnp_excess);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_count_q <= '0;
    end else begin
      err_valid_q <= rxreq_dropped || rxrsp0_dropped || rxrsp1_dropped || rxdat_dropped
          || txrsp_excess || txdat_excess || txsnp_excess;
      err_count_q <= err_count_d;
    end
  end

  always_ff @(posedge clk) begin
    err_addr_q <= rxreq_dropped ? rxreq_in.addr : '0;
    if (rxreq_dropped) begin
      err_src_q <= rxreq_in.src_id;
    end else if (rxrsp0_dropped) begin
      err_src_q <= rxrsp0_in.src_id;
    end else if (rxrsp1_dropped) begin
      err_src_q <= rxrsp1_in.src_id;
    end else if (rxdat_dropped) begin
      err_src_q <= rxdat_in.src_id;
    end else begin
      err_src_q <= '0;
    end
  end

  assign err.valid     = err_valid_q;
  assign err.count     = err_count_q;
  assign err.err_type  = ERR_LINK_PROTOCOL;
  assign err.type_mask = err_type_bit(err_valid_q, ERR_LINK_PROTOCOL);
  assign err.src_id    = err_src_q;
  assign err.addr      = err_addr_q;

endmodule
