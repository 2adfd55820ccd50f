// =============================================================================
// bh_tb_link_ctl.svh : LINKACTIVE handshakes of one port, partner side
// =============================================================================

class bh_tb_link_ctl;
  virtual bh_tb_link_if vif;
  string       name;

  link_state_e out_state;    // testbench to slice
  link_state_e in_state;     // slice to testbench
  bit          want_down;    // take the outbound link down
  int          req_delay;
  int          ack_delay;
  int          run_age;
  int          out_deact_age;
  int          in_deact_age;
  int          out_stops;
  int          in_stops;
  bit          hold_stop;    // stay in STOP until released
  int          drop_after;   // leave RUN this many cycles after reaching it, when >= 0

  function new(string name, virtual bh_tb_link_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void reset();
    out_state = LINK_STOP;
    in_state  = LINK_STOP;
    want_down = 0;
    req_delay = $urandom_range(12, 1);
    ack_delay = 0;
    run_age   = 0;
    out_deact_age = 0;
    in_deact_age  = 0;
    drop_after    = -1;
    vif.rx_req      <= 1'b0;
    vif.tx_ack      <= 1'b0;
    vif.sactive_out <= 1'b1;
  endfunction

  // Raise LINKACTIVEREQ now, for the first cycle after reset
  function void activate_now();
    out_state  = LINK_ACTIVATE;
    req_delay  = 0;
    vif.rx_req <= 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Outbound link
  // ---------------------------------------------------------------------------
  function bit out_run();
    return out_state == LINK_RUN;
  endfunction

  function bit out_draining();
    return out_state == LINK_DEACTIVATE;
  endfunction

  // The slice sees the request drop one cycle late, so a credit in the first
  // DEACTIVATE cycle is still legal and is returned with the others
  function bit out_credit_ok();
    return (out_state == LINK_RUN) || (out_state == LINK_DEACTIVATE && out_deact_age <= 1);
  endfunction

  function bit out_first_deact();
    return out_state == LINK_DEACTIVATE && out_deact_age == 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Inbound link
  // ---------------------------------------------------------------------------
  // Credits start one cycle after LINKACTIVEACK rises
  function bit in_run();
    return (in_state == LINK_RUN) && (run_age > 0);
  endfunction

  function bit in_active();
    return in_state inside {LINK_RUN, LINK_DEACTIVATE};
  endfunction

  // Only LCrdReturn may follow the slice's request drop, after the flit that
  // was already in its output register
  function bit in_protocol_ok();
    return (in_state == LINK_RUN) || (in_state == LINK_DEACTIVATE && in_deact_age <= 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle update
  // ---------------------------------------------------------------------------
  // out_empty: the testbench holds no credit of the slice any more
  // in_back:   every credit granted to the slice has come back
  function void step(bit out_empty, bit in_back);
    bit rx_ack;
    bit tx_req;
    rx_ack = (vif.rx_ack === 1'b1);
    tx_req = (vif.tx_req === 1'b1);

    // Outbound: request, run, and on want_down return every credit
    case (out_state)
      LINK_STOP: begin
        if (rx_ack) tb_error($sformatf("%s: RX LINKACTIVEACK high in STOP", name));
        if (req_delay > 0) req_delay--;
        else if (!want_down && !hold_stop) out_state = LINK_ACTIVATE;
      end
      LINK_ACTIVATE: if (rx_ack) out_state = LINK_RUN;
      LINK_RUN: begin
        if (!rx_ack) tb_error($sformatf("%s: RX LINKACTIVEACK dropped in RUN", name));
        if (drop_after > 0) drop_after--;
        if (want_down || drop_after == 0) begin
          out_state     = LINK_DEACTIVATE;
          out_deact_age = 0;
          drop_after    = -1;
        end
      end
      default: begin
        out_deact_age++;
        if (!rx_ack) begin
          if (!out_empty) tb_error($sformatf("%s: RX LINKACTIVEACK dropped before every credit came back",
                                             name));
          out_state = LINK_STOP;
          req_delay = $urandom_range(12, 1);
          out_stops++;
        end
      end
    endcase

    // Inbound: answer the slice, drain credits on deactivation
    case (in_state)
      LINK_STOP: if (tx_req) begin
        in_state  = LINK_ACTIVATE;
        ack_delay = $urandom_range(8, 0);
        run_age   = 0;
      end
      LINK_ACTIVATE: begin
        if (!tx_req) in_state = LINK_STOP;
        else if (ack_delay > 0) ack_delay--;
        else in_state = LINK_RUN;
      end
      LINK_RUN: begin
        if (!tx_req) begin
          in_state     = LINK_DEACTIVATE;
          in_deact_age = 0;
        end else begin
          run_age++;
        end
      end
      default: begin
        in_deact_age++;
        if (in_back) begin
          in_state = LINK_STOP;
          in_stops++;
        end
      end
    endcase

    vif.rx_req <= (out_state inside {LINK_ACTIVATE, LINK_RUN});
    vif.tx_ack <= (in_state inside {LINK_RUN, LINK_DEACTIVATE});
  endfunction

endclass
