// =============================================================================
// bh_ref_checker.sv : passive reference checker on the slice ports
// =============================================================================

// Every slice port is an input here so the testbench can connect with .*, and the
// parameter list matches the slice, so some of both go unused.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module bh_ref_checker
  import bh_pkg::*;
  import bh_ref_pkg::*;
#(
    parameter int NUM_RNF    = 64,
    parameter int SF_SETS    = 4096,
    parameter int SF_WAYS    = 16,
    parameter int SF_BANKS   = 4,
    parameter int TRACKERS   = 96,
    parameter int BI_ENTRIES = 24,
    parameter int DATA_LINES = 32
) (
    input logic clk,
    input logic rst_n,

    // Straps
    input logic [NODEID_W-1:0] node_id,
    input logic [NODEID_W-1:0] snf_node_id,

    // Requester port
    input logic rx_linkactivereq,
    input logic rx_linkactiveack,
    input logic tx_linkactivereq,
    input logic tx_linkactiveack,
    input logic txsactive,
    input logic rxsactive,

    input logic                  rxreq_flitpend,
    input logic                  rxreq_flitv,
    input logic [REQ_FLIT_W-1:0] rxreq_flit,
    input logic                  rxreq_lcrdv,

    input logic                  rxrsp0_flitpend,
    input logic                  rxrsp0_flitv,
    input logic [RSP_FLIT_W-1:0] rxrsp0_flit,
    input logic                  rxrsp0_lcrdv,

    input logic                  rxrsp1_flitpend,
    input logic                  rxrsp1_flitv,
    input logic [RSP_FLIT_W-1:0] rxrsp1_flit,
    input logic                  rxrsp1_lcrdv,

    input logic                  rxdat_flitpend,
    input logic                  rxdat_flitv,
    input logic [DAT_FLIT_W-1:0] rxdat_flit,
    input logic                  rxdat_lcrdv,

    input logic                  txrsp_flitpend,
    input logic                  txrsp_flitv,
    input logic [RSP_FLIT_W-1:0] txrsp_flit,
    input logic                  txrsp_lcrdv,

    input logic                  txdat_flitpend,
    input logic                  txdat_flitv,
    input logic [DAT_FLIT_W-1:0] txdat_flit,
    input logic                  txdat_lcrdv,

    input logic                  txsnp_flitpend,
    input logic                  txsnp_flitv,
    input logic [SNP_FLIT_W-1:0] txsnp_flit,
    input logic                  txsnp_lcrdv,

    // Memory port
    input logic mem_rx_linkactivereq,
    input logic mem_rx_linkactiveack,
    input logic mem_tx_linkactivereq,
    input logic mem_tx_linkactiveack,
    input logic mem_txsactive,
    input logic mem_rxsactive,

    input logic                  mem_txreq_flitpend,
    input logic                  mem_txreq_flitv,
    input logic [REQ_FLIT_W-1:0] mem_txreq_flit,
    input logic                  mem_txreq_lcrdv,

    input logic                  mem_txdat_flitpend,
    input logic                  mem_txdat_flitv,
    input logic [DAT_FLIT_W-1:0] mem_txdat_flit,
    input logic                  mem_txdat_lcrdv,

    input logic                  mem_rxrsp_flitpend,
    input logic                  mem_rxrsp_flitv,
    input logic [RSP_FLIT_W-1:0] mem_rxrsp_flit,
    input logic                  mem_rxrsp_lcrdv,

    input logic                  mem_rxdat_flitpend,
    input logic                  mem_rxdat_flitv,
    input logic [DAT_FLIT_W-1:0] mem_rxdat_flit,
    input logic                  mem_rxdat_lcrdv,

    // APB and interrupt
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq
);

  // ===========================================================================
  // Model and settings
  // ===========================================================================
  localparam int NUM_CHAN = 5;
  localparam int NUM_RX   = 6;
  localparam int RX_RSP1  = 5;
  localparam longint CLEAR_CYCLES = longint'(SF_SETS) / longint'(SF_BANKS);
  localparam longint FIRST_CREDIT = 16;
  // An LCRDV is legal in the partner's first cycle with LINKACTIVEREQ low,
  // because it leaves a flop loaded before the slice saw the drop, and in no
  // later cycle
  localparam int CREDIT_STOP = 0;

  bh_ref_home home = new(NUM_RNF, TRACKERS, BI_ENTRIES, SF_SETS);
  bit         drained;
  bit         rsp_fixed;
  int         n_rsp_both;
  int         n_rsp1_first;

  // Flits of one cycle, in the order the model takes them
  msg_queue_t events;

  initial begin
    string groups[G_NUM];
    groups[G_LINK]  = "REF_NO_LINK";
    groups[G_RESET] = "REF_NO_RESET";
    groups[G_ORDER] = "REF_NO_ORDER";
    groups[G_COH]   = "REF_NO_COH";
    groups[G_IDS]   = "REF_NO_IDS";
    groups[G_DATA]  = "REF_NO_DATA";
    groups[G_RETRY] = "REF_NO_RETRY";
    groups[G_DRAIN] = "REF_NO_DRAIN";
    for (int g = 0; g < G_NUM; g++) begin
      if ($test$plusargs(groups[g]) || $test$plusargs("REF_OFF")) home.enabled[g] = 0;
    end
    home.trace = $test$plusargs("REF_TRACE");
    rsp_fixed  = $test$plusargs("REF_RSP_FIXED");
  end

  // Called by the testbench at the end of a test
  function automatic int errors();
    if (!drained) begin
      drained = 1;
      home.drain_check();
    end
    return home.n_errors;
  endfunction

  // ===========================================================================
  // Link state
  // ===========================================================================
  // Channel order: TXRSP, TXDAT, TXSNP, memory TXREQ, memory TXDAT
  string  tx_name         [NUM_CHAN] = '{"TXRSP", "TXDAT", "TXSNP", "MEM_TXREQ", "MEM_TXDAT"};
  // Channel order: RXREQ, RXRSP0, RXDAT, memory RXRSP, memory RXDAT, RXRSP1
  string  rx_name         [NUM_RX] = '{"RXREQ", "RXRSP0", "RXDAT", "MEM_RXRSP", "MEM_RXDAT",
                                       "RXRSP1"};

  int     tx_credits      [NUM_CHAN];
  logic   tx_pend_prev    [NUM_CHAN];
  int     rx_credits      [NUM_RX];
  bit     rsp1_en = 1;
  logic   tx_req_prev     [       2];
  logic   tx_ack_prev     [       2];
  logic   rx_ack_prev     [       2];
  int     rx_req_low      [       2];
  longint cycle;
  longint since_reset;
  longint rx_run_start;
  bit     req_credit_seen;
  bit     in_reset;

  function automatic void link_error(check_group_e group, string where, string what,
                                     string expected, string seen);
    home.now = cycle;
    home.mismatch(group, where, what, expected, seen);
  endfunction

  function automatic ref_msg event_of(chan_e chan);
    ref_msg m = new(chan, cycle);
    return m;
  endfunction

  // ===========================================================================
  // Port sampling
  // ===========================================================================
  initial
    forever begin : sample
      logic      tx_v     [NUM_CHAN];
      logic      tx_p     [NUM_CHAN];
      logic      tx_c     [NUM_CHAN];
      logic      tx_lcrd  [NUM_CHAN];
      int        tx_port  [NUM_CHAN];
      logic      rx_v     [NUM_RX];
      logic      rx_c     [NUM_RX];
      logic      rx_lcrd  [NUM_RX];
      int        rx_port  [NUM_RX];
      logic      rx_ok    [NUM_RX];
      logic      tx_req   [       2];
      logic      tx_ack   [       2];
      logic      rx_req   [       2];
      logic      rx_ack   [       2];
      rsp_flit_t tx_rsp;
      dat_flit_t tx_dat;
      snp_flit_t tx_snp;
      req_flit_t tx_req_f;
      dat_flit_t tx_mdat;
      req_flit_t rx_req_f;
      rsp_flit_t rx_rsp;
      rsp_flit_t rx_rsp1;
      bit        rsp1_first;
      dat_flit_t rx_dat;
      rsp_flit_t rx_mrsp;
      dat_flit_t rx_mdat;
      ref_msg    m;

      @(posedge clk);
      cycle++;

      // Channel views
      tx_v = '{txrsp_flitv, txdat_flitv, txsnp_flitv, mem_txreq_flitv, mem_txdat_flitv};
      tx_p = '{
          txrsp_flitpend,
          txdat_flitpend,
          txsnp_flitpend,
          mem_txreq_flitpend,
          mem_txdat_flitpend
      };
      tx_c = '{txrsp_lcrdv, txdat_lcrdv, txsnp_lcrdv, mem_txreq_lcrdv, mem_txdat_lcrdv};
      tx_rsp = txrsp_flit;
      tx_dat = txdat_flit;
      tx_snp = txsnp_flit;
      tx_req_f = mem_txreq_flit;
      tx_mdat = mem_txdat_flit;
      tx_lcrd = '{
          tx_rsp.opcode == RSP_LCRD_RETURN,
          tx_dat.opcode == DAT_LCRD_RETURN,
          tx_snp.opcode == SNP_LCRD_RETURN,
          tx_req_f.opcode == REQ_LCRD_RETURN,
          tx_mdat.opcode == DAT_LCRD_RETURN
      };
      tx_port = '{0, 0, 0, 1, 1};
      rx_v = '{rxreq_flitv, rxrsp0_flitv, rxdat_flitv, mem_rxrsp_flitv, mem_rxdat_flitv,
               rxrsp1_flitv};
      rx_c = '{rxreq_lcrdv, rxrsp0_lcrdv, rxdat_lcrdv, mem_rxrsp_lcrdv, mem_rxdat_lcrdv,
               rxrsp1_lcrdv};
      rx_req_f = rxreq_flit;
      rx_rsp = rxrsp0_flit;
      rx_rsp1 = rxrsp1_flit;
      rx_dat = rxdat_flit;
      rx_mrsp = mem_rxrsp_flit;
      rx_mdat = mem_rxdat_flit;
      rx_lcrd = '{
          rx_req_f.opcode == REQ_LCRD_RETURN,
          rx_rsp.opcode == RSP_LCRD_RETURN,
          rx_dat.opcode == DAT_LCRD_RETURN,
          rx_mrsp.opcode == RSP_LCRD_RETURN,
          rx_mdat.opcode == DAT_LCRD_RETURN,
          rx_rsp1.opcode == RSP_LCRD_RETURN
      };
      rx_port = '{0, 0, 0, 1, 1, 0};
      tx_req = '{tx_linkactivereq, mem_tx_linkactivereq};
      tx_ack = '{tx_linkactiveack, mem_tx_linkactiveack};
      rx_req = '{rx_linkactivereq, mem_rx_linkactivereq};
      rx_ack = '{rx_linkactiveack, mem_rx_linkactiveack};

      // -------------------------------------------------------------------------
      // Reset: every output low, model state lost
      // -------------------------------------------------------------------------
      if (!rst_n) begin
        // Outputs are registered, so the first cycle of reset may still show the last values
        if (in_reset) begin
          if ({rxreq_lcrdv, rxrsp0_lcrdv, rxrsp1_lcrdv, rxdat_lcrdv, mem_rxrsp_lcrdv,
               mem_rxdat_lcrdv} != 0)
            link_error(G_RESET, "reset", "LCRDV during reset", "low", "high");
          if ({rx_linkactiveack, mem_rx_linkactiveack, tx_linkactivereq, mem_tx_linkactivereq} != 0)
            link_error(G_RESET, "reset", "LINKACTIVE output during reset", "low", "high");
          if ({txrsp_flitv, txdat_flitv, txsnp_flitv, mem_txreq_flitv, mem_txdat_flitv} != 0)
            link_error(G_RESET, "reset", "FLITV during reset", "low", "high");
          if ({txrsp_flitpend, txdat_flitpend, txsnp_flitpend, mem_txreq_flitpend,
             mem_txdat_flitpend} != 0)
            link_error(G_RESET, "reset", "FLITPEND during reset", "low", "high");
          if ({txsactive, mem_txsactive, pready, pslverr, irq} != 0)
            link_error(G_RESET, "reset", "TXSACTIVE, pready, pslverr or irq during reset", "low",
                       "high");
        end

        if (!in_reset) begin
          m = event_of(CH_RESET);
          events.push_back(m);
        end
        in_reset        = 1;
        since_reset     = 0;
        rx_run_start    = -1;
        req_credit_seen = 0;
        for (int c = 0; c < NUM_CHAN; c++) begin
          tx_credits[c]   = 0;
          tx_pend_prev[c] = 0;
        end
        for (int c = 0; c < NUM_RX; c++) rx_credits[c] = 0;
        rsp1_en = 1;
        for (int p = 0; p < 2; p++) begin
          tx_req_prev[p] = 0;
          tx_ack_prev[p] = 0;
          rx_ack_prev[p] = 0;
          rx_req_low[p]  = 0;
        end
      end else begin
        in_reset     = 0;
        home.home_id = node_id;
        home.snf_id  = snf_node_id;

        if (since_reset >= 2 && !(txsactive && mem_txsactive))
          link_error(G_LINK, "link", "TXSACTIVE out of reset", "high", "low");

        // -----------------------------------------------------------------------
        // TX channels: credits, FLITPEND, RUN
        // -----------------------------------------------------------------------
        for (int c = 0; c < NUM_CHAN; c++) begin
          if (tx_v[c]) begin
            if (!tx_pend_prev[c])
              link_error(G_LINK, tx_name[c], "FLITV without FLITPEND in the cycle before", "high",
                         "low");
            if (tx_credits[c] == 0)
              link_error(G_LINK, tx_name[c], "flit sent without a link credit", "a credit", "none");
            else tx_credits[c]--;
            if (!tx_lcrd[c] && !(tx_ack[tx_port[c]] &&
                               (tx_req[tx_port[c]] || tx_req_prev[tx_port[c]])))
              link_error(G_LINK, tx_name[c], "flit sent outside RUN", "TX link in RUN", $sformatf(
                         "req=%0d ack=%0d", tx_req[tx_port[c]], tx_ack[tx_port[c]]));
          end
          if (tx_c[c]) begin
            tx_credits[c]++;
            if (tx_credits[c] > MAX_LCRD)
              link_error(G_LINK, tx_name[c], "partner gave more credits than the slice may hold",
                         "at most 15", $sformatf("%0d", tx_credits[c]));
          end
          tx_pend_prev[c] = tx_p[c];
        end

        for (int p = 0; p < 2; p++) begin
          if (tx_ack_prev[p] && !tx_ack[p] && !tx_req[p]) begin
            for (int c = 0; c < NUM_CHAN; c++) begin
              if (tx_port[c] == p && tx_credits[c] != 0)
                link_error(G_LINK, tx_name[c], "TX link stopped with credits still held", "0",
                           $sformatf("%0d", tx_credits[c]));
            end
          end
        end

        // -----------------------------------------------------------------------
        // RX channels: credits granted by the slice
        // -----------------------------------------------------------------------
        for (int c = 0; c < NUM_RX; c++) begin
          rx_ok[c] = 0;
          if (rx_v[c]) begin
            if (rx_credits[c] == 0) begin
              home.now = cycle;
              home.note(rx_name[c], "flit without a credit, dropped by the slice");
            end else begin
              rx_credits[c]--;
              rx_ok[c] = !rx_lcrd[c];
            end
          end
          if (rx_c[c]) begin
            if (c == RX_RSP1 && !rsp1_en)
              link_error(G_LINK, rx_name[c], "credit while CTRL.RXRSP1_EN is 0", "no credit",
                         "LCRDV");
            if (!rx_ack[rx_port[c]])
              link_error(G_LINK, rx_name[c], "credit while LINKACTIVEACK is low", "no credit",
                         "LCRDV");
            else if (rx_req_low[rx_port[c]] > CREDIT_STOP)
              link_error(G_LINK, rx_name[c], "credit after the partner dropped LINKACTIVEREQ",
                         "no credit", "LCRDV");
            rx_credits[c]++;
            if (rx_credits[c] > MAX_LCRD)
              link_error(G_LINK, rx_name[c], "credits outstanding", "at most 15", $sformatf(
                         "%0d", rx_credits[c]));
          end
        end

        for (int p = 0; p < 2; p++) begin
          if (rx_ack_prev[p] && !rx_ack[p]) begin
            for (int c = 0; c < NUM_RX; c++) begin
              if (rx_port[c] == p && rx_credits[c] != 0)
                link_error(G_LINK, rx_name[c], "LINKACTIVEACK dropped with credits outstanding",
                           "0", $sformatf("%0d", rx_credits[c]));
            end
          end
        end

        // -----------------------------------------------------------------------
        // REQ credits wait for the filter clear
        // -----------------------------------------------------------------------
        if (rx_linkactiveack && rx_run_start < 0) rx_run_start = since_reset;
        if (rxreq_lcrdv) begin
          if (!req_credit_seen && since_reset < CLEAR_CYCLES)
            link_error(G_LINK, "RXREQ", "credit before the filter clear ends", $sformatf(
                       "cycle %0d or later after reset", CLEAR_CYCLES), $sformatf(
                       "cycle %0d", since_reset));
          req_credit_seen = 1;
        end
        if (!req_credit_seen && rx_run_start >= 0 && rx_linkactivereq &&
          since_reset == ((rx_run_start > CLEAR_CYCLES) ? rx_run_start : CLEAR_CYCLES + 1)
                         + FIRST_CREDIT + 1)
          link_error(G_LINK, "RXREQ", "first credit after the filter clear", $sformatf(
                     "within %0d cycles", FIRST_CREDIT), "none");

        // -----------------------------------------------------------------------
        // Flits to the model: slice outputs first, then inputs
        // -----------------------------------------------------------------------
        if (txsnp_flitv && !tx_lcrd[2]) begin
          m     = event_of(CH_TXSNP);
          m.snp = tx_snp;
          events.push_back(m);
        end
        if (mem_txreq_flitv && !tx_lcrd[3]) begin
          m     = event_of(CH_MEM_TXREQ);
          m.req = tx_req_f;
          events.push_back(m);
        end
        if (mem_txdat_flitv && !tx_lcrd[4]) begin
          m     = event_of(CH_MEM_TXDAT);
          m.dat = tx_mdat;
          events.push_back(m);
        end
        if (txrsp_flitv && !tx_lcrd[0]) begin
          m     = event_of(CH_TXRSP);
          m.rsp = tx_rsp;
          events.push_back(m);
        end
        if (txdat_flitv && !tx_lcrd[1]) begin
          m     = event_of(CH_TXDAT);
          m.dat = tx_dat;
          events.push_back(m);
        end
        if (psel && penable && pwrite && pready && paddr == REG_CTRL) begin
          m      = event_of(CH_CTRL);
          m.ctrl = pwdata;
          events.push_back(m);
          if (pwdata[CTRL_RXRSP1_EN] != rsp1_en && (rx_linkactivereq || rx_linkactiveack))
            link_error(G_LINK, "CTRL", "RXRSP1_EN changed while the requester RX link is not in STOP",
                       "STOP", $sformatf("req=%0d ack=%0d", rx_linkactivereq, rx_linkactiveack));
          rsp1_en = pwdata[CTRL_RXRSP1_EN];
        end
        if (rx_ok[3]) begin
          m     = event_of(CH_MEM_RXRSP);
          m.rsp = rx_mrsp;
          events.push_back(m);
        end
        if (rx_ok[4]) begin
          m     = event_of(CH_MEM_RXDAT);
          m.dat = rx_mdat;
          events.push_back(m);
        end
        // RSP channels in a drawn order, since none holds between them
        rsp1_first = !rsp_fixed && rx_ok[1] && rx_ok[RX_RSP1] && $urandom_range(1) == 1;
        if (rx_ok[1] && rx_ok[RX_RSP1]) n_rsp_both++;
        if (rsp1_first) n_rsp1_first++;
        for (int k = 0; k < 2; k++) begin
          if (((k == 0) != rsp1_first) ? rx_ok[1] : rx_ok[RX_RSP1]) begin
            m     = event_of(CH_RXRSP);
            m.rsp = ((k == 0) != rsp1_first) ? rx_rsp : rx_rsp1;
            events.push_back(m);
          end
        end
        if (rx_ok[2]) begin
          m     = event_of(CH_RXDAT);
          m.dat = rx_dat;
          events.push_back(m);
        end
        if (rx_ok[0]) begin
          m     = event_of(CH_RXREQ);
          m.req = rx_req_f;
          events.push_back(m);
        end

        for (int p = 0; p < 2; p++) begin
          rx_req_low[p]  = rx_req[p] ? 0 : rx_req_low[p] + 1;
          tx_req_prev[p] = tx_req[p];
          tx_ack_prev[p] = tx_ack[p];
          rx_ack_prev[p] = rx_ack[p];
        end
        since_reset++;
      end

      // Model
      while (events.size() > 0) home.handle(events.pop_front());
    end

  // ===========================================================================
  // Summary
  // ===========================================================================
  final begin
    string verdict;
    verdict = (home.n_errors == 0) ? "clean" : "MISMATCHES";
    for (int q = 0; q < 16; q++) begin
      if (home.retry_count[q] > 0) $display("RETRY_WORST_QOS%0d %0d", q, home.retry_worst[q]);
    end
    $display("%s %s", $sformatf("REF_CHECKER %s: requests %0d, accepted %0d, retried %0d,",
                                verdict, home.n_requests, home.n_accepted, home.n_retried),
             $sformatf(
                 "rejected %0d, completed %0d, back-invalidations %0d, notes %0d, errors %0d",
                 home.n_rejected, home.n_done, home.n_back_inval, home.n_notes, home.n_errors));
    $display("REF_CHECKER RSP order: RXRSP1 first in %0d of %0d cycles with a flit on both",
             n_rsp1_first, n_rsp_both);
    $display("%s %s", $sformatf("REF_CHECKER reads that allocate: DMT %0d, home-bound %0d,",
                                home.n_reads_dmt, home.n_reads_home), $sformatf(
             "early home-bound %0d (%0d beside their first snoop, largest gap %0d cycles)",
             home.n_reads_early, home.n_early_beside, home.early_gap_max));
  end

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
