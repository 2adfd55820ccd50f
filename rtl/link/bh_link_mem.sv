// =============================================================================
// bh_link_mem.sv : link layer of the memory port
// =============================================================================

module bh_link_mem
  import bh_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,

    // LINKACTIVE and SACTIVE
    input  logic                  rx_linkactivereq,
    output logic                  rx_linkactiveack,
    output logic                  tx_linkactivereq,
    input  logic                  tx_linkactiveack,
    output logic                  txsactive,
    // The slice keeps its receivers running whatever RXSACTIVE says
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  rxsactive,
    // verilator lint_on UNUSEDSIGNAL

    // TX channels
    output logic                  txreq_flitpend,
    output logic                  txreq_flitv,
    output logic [REQ_FLIT_W-1:0] txreq_flit,
    input  logic                  txreq_lcrdv,

    output logic                  txdat_flitpend,
    output logic                  txdat_flitv,
    output logic [DAT_FLIT_W-1:0] txdat_flit,
    input  logic                  txdat_lcrdv,

    // RX channels, FLITPEND unused because the buffers are never clock gated
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  rxrsp_flitpend,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  rxrsp_flitv,
    input  logic [RSP_FLIT_W-1:0] rxrsp_flit,
    output logic                  rxrsp_lcrdv,

    // verilator lint_off UNUSEDSIGNAL
    input  logic                  rxdat_flitpend,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  rxdat_flitv,
    input  logic [DAT_FLIT_W-1:0] rxdat_flit,
    output logic                  rxdat_lcrdv,

    // Control and status
    input  logic                  tx_deact,
    output link_state_e           tx_state,
    output link_state_e           rx_state,

    // Unit streams
    bh_req_chan_if.dst            txreq,
    bh_dat_chan_if.dst            txdat,
    bh_rsp_chan_if.src            rxrsp,
    bh_dat_chan_if.src            rxdat,

    bh_err_if.src                 err
);

  localparam int RXRSP_DEPTH = 8;
  localparam int RXDAT_DEPTH = 8;

  // Incoming flits are decoded only for opcode and source
  // verilator lint_off UNUSEDSIGNAL
  rsp_flit_t                  rxrsp_in;
  dat_flit_t                  rxdat_in;
  // verilator lint_on UNUSEDSIGNAL

  logic                       rx_grant_en;
  logic                       rx_accept_en;
  logic                       tx_take_en;
  logic                       tx_return_en;
  logic                       tx_pend_en;
  logic                       txsactive_q;

  logic                       rxrsp_home;
  logic                       rxdat_home;
  logic                       rxrsp_dropped;
  logic                       rxdat_dropped;

  logic      [RSP_FLIT_W-1:0] rxrsp_out;
  logic      [DAT_FLIT_W-1:0] rxdat_out;

  logic                       txreq_excess;
  logic                       txdat_excess;

  logic                       err_valid_q;
  logic      [  NODEID_W-1:0] err_src_q;

  assign rxrsp_in  = rsp_flit_t'(rxrsp_flit);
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
      .credits_home (rxrsp_home && rxdat_home),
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
  // TX channels
  // ===========================================================================
  bh_link_tx #(
      .FLIT_W(REQ_FLIT_W)
  ) u_txreq (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_en      (tx_take_en),
      .return_en    (tx_return_en),
      .pend_en      (tx_pend_en),
      .in_valid     (txreq.valid),
      .in_flit      (txreq.flit),
      .in_ready     (txreq.ready),
      .flitpend     (txreq_flitpend),
      .flitv        (txreq_flitv),
      .flit         (txreq_flit),
      .lcrdv        (txreq_lcrdv),
      .excess_credit(txreq_excess)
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

  // ===========================================================================
  // RX channels
  // ===========================================================================
  bh_link_rx #(
      .FLIT_W(RSP_FLIT_W),
      .DEPTH (RXRSP_DEPTH)
  ) u_rxrsp (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant_en    (rx_grant_en),
      .accept_en   (rx_accept_en),
      .credits_home(rxrsp_home),
      .dropped     (rxrsp_dropped),
      .flitv       (rxrsp_flitv),
      .flit        (rxrsp_flit),
      .flit_is_lcrd(rxrsp_in.opcode == RSP_LCRD_RETURN),
      .lcrdv       (rxrsp_lcrdv),
      .out_valid   (rxrsp.valid),
      .out_flit    (rxrsp_out),
      .out_ready   (rxrsp.ready)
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

  assign rxrsp.flit = rsp_flit_t'(rxrsp_out);
  assign rxdat.flit = dat_flit_t'(rxdat_out);

  // ===========================================================================
  // Protocol errors
  // ===========================================================================
  // Every dropped flit and every excess credit is one event. The source logged
  // is that of the first dropped flit in RSP, DAT order, and zero for credits
  // alone.
  logic [ERR_EVENTS_W-1:0] err_count_d;
  logic [ERR_EVENTS_W-1:0] err_count_q;

  assign err_count_d = ERR_EVENTS_W'(rxrsp_dropped) + ERR_EVENTS_W'(rxdat_dropped)
                     + ERR_EVENTS_W'(txreq_excess) + ERR_EVENTS_W'(txdat_excess);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_count_q <= '0;
    end else begin
      err_valid_q <= rxrsp_dropped || rxdat_dropped || txreq_excess || txdat_excess;
      err_count_q <= err_count_d;
    end
  end

  always_ff @(posedge clk) begin
    if (rxrsp_dropped) begin
      err_src_q <= rxrsp_in.src_id;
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
  assign err.addr      = '0;

endmodule
