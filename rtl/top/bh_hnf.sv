// =============================================================================
// bh_hnf.sv : HN-F slice top level
// =============================================================================

module bh_hnf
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
    input  logic                    clk,
    input  logic                    rst_n,

    // Straps
    input  logic [NODEID_W-1:0]     node_id,
    input  logic [NODEID_W-1:0]     snf_node_id,

    // -------------------------------------------------------------------------
    // Requester port
    // -------------------------------------------------------------------------
    input  logic                    rx_linkactivereq,
    output logic                    rx_linkactiveack,
    output logic                    tx_linkactivereq,
    input  logic                    tx_linkactiveack,
    output logic                    txsactive,
    input  logic                    rxsactive,

    input  logic                    rxreq_flitpend,
    input  logic                    rxreq_flitv,
    input  logic [REQ_FLIT_W-1:0]   rxreq_flit,
    output logic                    rxreq_lcrdv,

    input  logic                    rxrsp0_flitpend,
    input  logic                    rxrsp0_flitv,
    input  logic [RSP_FLIT_W-1:0]   rxrsp0_flit,
    output logic                    rxrsp0_lcrdv,

    input  logic                    rxrsp1_flitpend,
    input  logic                    rxrsp1_flitv,
    input  logic [RSP_FLIT_W-1:0]   rxrsp1_flit,
    output logic                    rxrsp1_lcrdv,

    input  logic                    rxdat_flitpend,
    input  logic                    rxdat_flitv,
    input  logic [DAT_FLIT_W-1:0]   rxdat_flit,
    output logic                    rxdat_lcrdv,

    output logic                    txrsp_flitpend,
    output logic                    txrsp_flitv,
    output logic [RSP_FLIT_W-1:0]   txrsp_flit,
    input  logic                    txrsp_lcrdv,

    output logic                    txdat_flitpend,
    output logic                    txdat_flitv,
    output logic [DAT_FLIT_W-1:0]   txdat_flit,
    input  logic                    txdat_lcrdv,

    output logic                    txsnp_flitpend,
    output logic                    txsnp_flitv,
    output logic [SNP_FLIT_W-1:0]   txsnp_flit,
    input  logic                    txsnp_lcrdv,

    // -------------------------------------------------------------------------
    // Memory port
    // -------------------------------------------------------------------------
    input  logic                    mem_rx_linkactivereq,
    output logic                    mem_rx_linkactiveack,
    output logic                    mem_tx_linkactivereq,
    input  logic                    mem_tx_linkactiveack,
    output logic                    mem_txsactive,
    input  logic                    mem_rxsactive,

    output logic                    mem_txreq_flitpend,
    output logic                    mem_txreq_flitv,
    output logic [REQ_FLIT_W-1:0]   mem_txreq_flit,
    input  logic                    mem_txreq_lcrdv,

    output logic                    mem_txdat_flitpend,
    output logic                    mem_txdat_flitv,
    output logic [DAT_FLIT_W-1:0]   mem_txdat_flit,
    input  logic                    mem_txdat_lcrdv,

    input  logic                    mem_rxrsp_flitpend,
    input  logic                    mem_rxrsp_flitv,
    input  logic [RSP_FLIT_W-1:0]   mem_rxrsp_flit,
    output logic                    mem_rxrsp_lcrdv,

    input  logic                    mem_rxdat_flitpend,
    input  logic                    mem_rxdat_flitv,
    input  logic [DAT_FLIT_W-1:0]   mem_rxdat_flit,
    output logic                    mem_rxdat_lcrdv,

    // -------------------------------------------------------------------------
    // APB and interrupt
    // -------------------------------------------------------------------------
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [APB_ADDR_W-1:0]   paddr,
    input  logic [APB_DATA_W-1:0]   pwdata,
    output logic [APB_DATA_W-1:0]   prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq
);

  localparam int ENTRIES = TRACKERS + BI_ENTRIES;
  localparam int IDX_W   = $clog2(ENTRIES);

  // ===========================================================================
  // Unit boundaries
  // ===========================================================================
  bh_req_chan_if rxreq ();
  bh_rsp_chan_if rxrsp0 ();
  bh_rsp_chan_if rxrsp1 ();
  bh_dat_chan_if rxdat ();
  bh_rsp_chan_if txrsp ();
  bh_rsp_chan_if txrsp_admit ();
  bh_rsp_chan_if txrsp_tracker ();
  bh_dat_chan_if txdat ();
  bh_snp_chan_if txsnp ();

  bh_req_chan_if mem_txreq ();
  bh_dat_chan_if mem_txdat ();
  bh_rsp_chan_if mem_rxrsp ();
  bh_dat_chan_if mem_rxdat ();

  bh_admit_if #(.IDX_W(IDX_W)) admit ();

  bh_sf_if #(
      .NUM_RNF(NUM_RNF),
      .SF_SETS(SF_SETS),
      .SF_WAYS(SF_WAYS),
      .IDX_W  (IDX_W)
  ) sf ();

  bh_snp_if #(
      .NUM_RNF(NUM_RNF),
      .IDX_W  (IDX_W)
  ) snp ();

  bh_mem_if #(.IDX_W(IDX_W)) mem ();
  bh_dat_if #(.IDX_W(IDX_W)) dat ();
  bh_excl_if #(.NUM_RNF(NUM_RNF)) excl ();
  bh_cfg_if cfg ();

  bh_err_if err_link_req ();
  bh_err_if err_link_mem ();
  bh_err_if err_admit ();
  bh_err_if err_tracker ();
  bh_err_if err_snp ();
  bh_err_if err_data ();

  // Snoop responses, CompAck and write data always sink
  assign rxrsp0.ready = 1'b1;
  assign rxrsp1.ready = 1'b1;
  assign rxdat.ready = 1'b1;

  // ===========================================================================
  // Link layer
  // ===========================================================================
  bh_link_req u_link_req (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_linkactivereq(rx_linkactivereq),
      .rx_linkactiveack(rx_linkactiveack),
      .tx_linkactivereq(tx_linkactivereq),
      .tx_linkactiveack(tx_linkactiveack),
      .txsactive       (txsactive),
      .rxsactive       (rxsactive),
      .rxreq_flitpend  (rxreq_flitpend),
      .rxreq_flitv     (rxreq_flitv),
      .rxreq_flit      (rxreq_flit),
      .rxreq_lcrdv     (rxreq_lcrdv),
      .rxrsp0_flitpend (rxrsp0_flitpend),
      .rxrsp0_flitv    (rxrsp0_flitv),
      .rxrsp0_flit     (rxrsp0_flit),
      .rxrsp0_lcrdv    (rxrsp0_lcrdv),
      .rxrsp1_flitpend (rxrsp1_flitpend),
      .rxrsp1_flitv    (rxrsp1_flitv),
      .rxrsp1_flit     (rxrsp1_flit),
      .rxrsp1_lcrdv    (rxrsp1_lcrdv),
      .rxdat_flitpend  (rxdat_flitpend),
      .rxdat_flitv     (rxdat_flitv),
      .rxdat_flit      (rxdat_flit),
      .rxdat_lcrdv     (rxdat_lcrdv),
      .txrsp_flitpend  (txrsp_flitpend),
      .txrsp_flitv     (txrsp_flitv),
      .txrsp_flit      (txrsp_flit),
      .txrsp_lcrdv     (txrsp_lcrdv),
      .txdat_flitpend  (txdat_flitpend),
      .txdat_flitv     (txdat_flitv),
      .txdat_flit      (txdat_flit),
      .txdat_lcrdv     (txdat_lcrdv),
      .txsnp_flitpend  (txsnp_flitpend),
      .txsnp_flitv     (txsnp_flitv),
      .txsnp_flit      (txsnp_flit),
      .txsnp_lcrdv     (txsnp_lcrdv),
      .rxreq_credit_en (sf.clear_done),
      .rxrsp1_en       (cfg.rxrsp1_en),
      .tx_deact        (cfg.req_tx_deact),
      .tx_state        (cfg.req_tx_state),
      .rx_state        (cfg.req_rx_state),
      .rxreq           (rxreq.src),
      .rxrsp0          (rxrsp0.src),
      .rxrsp1          (rxrsp1.src),
      .rxdat           (rxdat.src),
      .txrsp           (txrsp.dst),
      .txdat           (txdat.dst),
      .txsnp           (txsnp.dst),
      .err             (err_link_req.src)
  );

  bh_link_mem u_link_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_linkactivereq(mem_rx_linkactivereq),
      .rx_linkactiveack(mem_rx_linkactiveack),
      .tx_linkactivereq(mem_tx_linkactivereq),
      .tx_linkactiveack(mem_tx_linkactiveack),
      .txsactive       (mem_txsactive),
      .rxsactive       (mem_rxsactive),
      .txreq_flitpend  (mem_txreq_flitpend),
      .txreq_flitv     (mem_txreq_flitv),
      .txreq_flit      (mem_txreq_flit),
      .txreq_lcrdv     (mem_txreq_lcrdv),
      .txdat_flitpend  (mem_txdat_flitpend),
      .txdat_flitv     (mem_txdat_flitv),
      .txdat_flit      (mem_txdat_flit),
      .txdat_lcrdv     (mem_txdat_lcrdv),
      .rxrsp_flitpend  (mem_rxrsp_flitpend),
      .rxrsp_flitv     (mem_rxrsp_flitv),
      .rxrsp_flit      (mem_rxrsp_flit),
      .rxrsp_lcrdv     (mem_rxrsp_lcrdv),
      .rxdat_flitpend  (mem_rxdat_flitpend),
      .rxdat_flitv     (mem_rxdat_flitv),
      .rxdat_flit      (mem_rxdat_flit),
      .rxdat_lcrdv     (mem_rxdat_lcrdv),
      .tx_deact        (cfg.mem_tx_deact),
      .tx_state        (cfg.mem_tx_state),
      .rx_state        (cfg.mem_rx_state),
      .txreq           (mem_txreq.dst),
      .txdat           (mem_txdat.dst),
      .rxrsp           (mem_rxrsp.src),
      .rxdat           (mem_rxdat.src),
      .err             (err_link_mem.src)
  );

  // TXRSP from admission (RetryAck, PCrdGrant) and the tracker
  bh_rsp_arb u_rsp_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .in_a (txrsp_admit.dst),
      .in_b (txrsp_tracker.dst),
      .out  (txrsp.src)
  );

  // ===========================================================================
  // Admission and retry
  // ===========================================================================
  bh_admit #(
      .NUM_RNF (NUM_RNF),
      .TRACKERS(TRACKERS),
      .IDX_W   (IDX_W)
  ) u_admit (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(node_id),
      .rxreq  (rxreq.dst),
      .admit  (admit.admit),
      .txrsp  (txrsp_admit.src),
      .cfg    (cfg.user),
      .err    (err_admit.src)
  );

  // ===========================================================================
  // Transaction tracker
  // ===========================================================================
  bh_tracker #(
      .NUM_RNF   (NUM_RNF),
      .SF_SETS   (SF_SETS),
      .SF_WAYS   (SF_WAYS),
      .TRACKERS  (TRACKERS),
      .BI_ENTRIES(BI_ENTRIES),
      .IDX_W     (IDX_W)
  ) u_tracker (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (node_id),
      .snf_node_id(snf_node_id),
      .admit      (admit.tracker),
      .sf         (sf.tracker),
      .snp        (snp.tracker),
      .mem        (mem.tracker),
      .dat        (dat.tracker),
      .excl       (excl.tracker),
      .rxrsp0     (rxrsp0.mon),
      .rxrsp1     (rxrsp1.mon),
      .txrsp      (txrsp_tracker.src),
      .cfg        (cfg.user),
      .err        (err_tracker.src)
  );

  // ===========================================================================
  // Snoop filter
  // ===========================================================================
  bh_sf #(
      .NUM_RNF (NUM_RNF),
      .SF_SETS (SF_SETS),
      .SF_WAYS (SF_WAYS),
      .SF_BANKS(SF_BANKS),
      .IDX_W   (IDX_W)
  ) u_sf (
      .clk  (clk),
      .rst_n(rst_n),
      .sf   (sf.filter)
  );

  assign cfg.sf_clear_done = sf.clear_done;

  // ===========================================================================
  // Snoop engine
  // ===========================================================================
  bh_snp_engine #(
      .NUM_RNF(NUM_RNF),
      .ENTRIES(ENTRIES),
      .IDX_W  (IDX_W)
  ) u_snp (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(node_id),
      .snp    (snp.engine),
      .txsnp  (txsnp.src),
      .rxrsp0 (rxrsp0.mon),
      .rxrsp1 (rxrsp1.mon),
      .rxdat  (rxdat.mon),
      .err    (err_snp.src)
  );

  // ===========================================================================
  // Memory and data path
  // ===========================================================================
  bh_datapath #(
      .ENTRIES   (ENTRIES),
      .IDX_W     (IDX_W),
      .DATA_LINES(DATA_LINES)
  ) u_datapath (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (node_id),
      .snf_node_id(snf_node_id),
      .mem        (mem.memory),
      .dat        (dat.datapath),
      .rxdat      (rxdat.mon),
      .txdat      (txdat.src),
      .mem_txreq  (mem_txreq.src),
      .mem_txdat  (mem_txdat.src),
      .mem_rxrsp  (mem_rxrsp.dst),
      .mem_rxdat  (mem_rxdat.dst),
      .err        (err_data.src)
  );

  // ===========================================================================
  // Exclusive monitor
  // ===========================================================================
  bh_excl_monitor #(.NUM_RNF(NUM_RNF)) u_excl (
      .clk  (clk),
      .rst_n(rst_n),
      .excl (excl.monitor)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  bh_regs #(
      .NUM_RNF   (NUM_RNF),
      .SF_SETS   (SF_SETS),
      .SF_WAYS   (SF_WAYS),
      .SF_BANKS  (SF_BANKS),
      .TRACKERS  (TRACKERS),
      .BI_ENTRIES(BI_ENTRIES),
      .DATA_LINES(DATA_LINES)
  ) u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .node_id     (node_id),
      .snf_node_id (snf_node_id),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .cfg         (cfg.regs),
      .err_link_req(err_link_req.log),
      .err_link_mem(err_link_mem.log),
      .err_admit   (err_admit.log),
      .err_tracker (err_tracker.log),
      .err_snp     (err_snp.log),
      .err_data    (err_data.log)
  );

endmodule
