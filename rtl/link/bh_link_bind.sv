// =============================================================================
// bh_link_bind.sv : link checkers on the slice's link units
// =============================================================================

bind bh_link_req bh_link_chk #(
    .FLIT_W(bh_pkg::REQ_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxreq (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxreq_flitpend),
    .flitv        (rxreq_flitv),
    .lcrdv        (rxreq_lcrdv),
    .stream_valid (rxreq.valid),
    .stream_ready (rxreq.ready),
    .stream_flit  (rxreq.flit),
    .chan_on      (1'b1),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);

bind bh_link_req bh_link_chk #(
    .FLIT_W(bh_pkg::RSP_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxrsp0 (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxrsp0_flitpend),
    .flitv        (rxrsp0_flitv),
    .lcrdv        (rxrsp0_lcrdv),
    .stream_valid (rxrsp0.valid),
    .stream_ready (rxrsp0.ready),
    .stream_flit  (rxrsp0.flit),
    .chan_on      (1'b1),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);

bind bh_link_req bh_link_chk #(
    .FLIT_W(bh_pkg::RSP_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxrsp1 (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxrsp1_flitpend),
    .flitv        (rxrsp1_flitv),
    .lcrdv        (rxrsp1_lcrdv),
    .stream_valid (rxrsp1.valid),
    .stream_ready (rxrsp1.ready),
    .stream_flit  (rxrsp1.flit),
    .chan_on      (rxrsp1_on_q),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);

bind bh_link_req bh_link_chk #(
    .FLIT_W(bh_pkg::DAT_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxdat (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxdat_flitpend),
    .flitv        (rxdat_flitv),
    .lcrdv        (rxdat_lcrdv),
    .stream_valid (rxdat.valid),
    .stream_ready (rxdat.ready),
    .stream_flit  (rxdat.flit),
    .chan_on      (1'b1),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);

bind bh_link_req bh_link_chk #(
    .FLIT_W(bh_pkg::RSP_FLIT_W),
    .IS_TX (1'b1)
) u_chk_txrsp (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(tx_linkactivereq),
    .linkactiveack(tx_linkactiveack),
    .flitpend     (txrsp_flitpend),
    .flitv        (txrsp_flitv),
    .lcrdv        (txrsp_lcrdv),
    .stream_valid (txrsp.valid),
    .stream_ready (txrsp.ready),
    .stream_flit  (txrsp.flit),
    .chan_on      (1'b1),
    .link_stop    (1'b0)
);

bind bh_link_req bh_link_chk #(
    .FLIT_W(bh_pkg::DAT_FLIT_W),
    .IS_TX (1'b1)
) u_chk_txdat (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(tx_linkactivereq),
    .linkactiveack(tx_linkactiveack),
    .flitpend     (txdat_flitpend),
    .flitv        (txdat_flitv),
    .lcrdv        (txdat_lcrdv),
    .stream_valid (txdat.valid),
    .stream_ready (txdat.ready),
    .stream_flit  (txdat.flit),
    .chan_on      (1'b1),
    .link_stop    (1'b0)
);

bind bh_link_req bh_link_chk #(
    .FLIT_W(bh_pkg::SNP_FLIT_W),
    .IS_TX (1'b1)
) u_chk_txsnp (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(tx_linkactivereq),
    .linkactiveack(tx_linkactiveack),
    .flitpend     (txsnp_flitpend),
    .flitv        (txsnp_flitv),
    .lcrdv        (txsnp_lcrdv),
    .stream_valid (txsnp.valid),
    .stream_ready (txsnp.ready),
    .stream_flit  (txsnp.flit),
    .chan_on      (1'b1),
    .link_stop    (1'b0)
);

bind bh_link_mem bh_link_chk #(
    .FLIT_W(bh_pkg::REQ_FLIT_W),
    .IS_TX (1'b1)
) u_chk_txreq (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(tx_linkactivereq),
    .linkactiveack(tx_linkactiveack),
    .flitpend     (txreq_flitpend),
    .flitv        (txreq_flitv),
    .lcrdv        (txreq_lcrdv),
    .stream_valid (txreq.valid),
    .stream_ready (txreq.ready),
    .stream_flit  (txreq.flit),
    .chan_on      (1'b1),
    .link_stop    (1'b0)
);

bind bh_link_mem bh_link_chk #(
    .FLIT_W(bh_pkg::DAT_FLIT_W),
    .IS_TX (1'b1)
) u_chk_txdat (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(tx_linkactivereq),
    .linkactiveack(tx_linkactiveack),
    .flitpend     (txdat_flitpend),
    .flitv        (txdat_flitv),
    .lcrdv        (txdat_lcrdv),
    .stream_valid (txdat.valid),
    .stream_ready (txdat.ready),
    .stream_flit  (txdat.flit),
    .chan_on      (1'b1),
    .link_stop    (1'b0)
);

bind bh_link_mem bh_link_chk #(
    .FLIT_W(bh_pkg::RSP_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxrsp (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxrsp_flitpend),
    .flitv        (rxrsp_flitv),
    .lcrdv        (rxrsp_lcrdv),
    .stream_valid (rxrsp.valid),
    .stream_ready (rxrsp.ready),
    .stream_flit  (rxrsp.flit),
    .chan_on      (1'b1),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);

bind bh_link_mem bh_link_chk #(
    .FLIT_W(bh_pkg::DAT_FLIT_W),
    .IS_TX (1'b0)
) u_chk_rxdat (
    .clk          (clk),
    .rst_n        (rst_n),
    .linkactivereq(rx_linkactivereq),
    .linkactiveack(rx_linkactiveack),
    .flitpend     (rxdat_flitpend),
    .flitv        (rxdat_flitv),
    .lcrdv        (rxdat_lcrdv),
    .stream_valid (rxdat.valid),
    .stream_ready (rxdat.ready),
    .stream_flit  (rxdat.flit),
    .chan_on      (1'b1),
    .link_stop    (rx_state == bh_pkg::LINK_STOP)
);
