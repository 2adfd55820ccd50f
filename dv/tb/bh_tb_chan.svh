// =============================================================================
// bh_tb_chan.svh : credited channel drivers for both directions
// =============================================================================

// -----------------------------------------------------------------------------
// Testbench to slice: holds the slice's credits
// -----------------------------------------------------------------------------
class bh_tb_chan_tx #(
    int W = 8
);
  virtual bh_tb_chan_if #(W) vif;
  string        name;
  logic [W-1:0] queue[$];
  int           credits;
  bit           staged;
  logic [W-1:0] staged_flit;
  int unsigned  gap_pct;
  longint       sent;
  longint       returned;
  int           starve_limit;
  int           starved;
  bit           enabled = 1;
  int unsigned  first_deact_credits;

  function new(string name, virtual bh_tb_chan_if #(W) vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void reset();
    queue.delete();
    credits = 0;
    staged  = 0;
    starved = 0;
    vif.flitpend <= 1'b0;
    vif.flitv    <= 1'b0;
    vif.flit     <= '0;
  endfunction

  function void push(logic [W-1:0] flit);
    queue.push_back(flit);
  endfunction

  function bit idle();
    return (queue.size() == 0) && !staged;
  endfunction

  // first_deact: the partner's first DEACTIVATE cycle, whose credit is
  // still legal and goes back with the others
  function void sample(bit run, bit first_deact = 0);
    if (vif.lcrdv === 1'b1) begin
      if (!enabled) tb_error($sformatf("%s: L-credit on a channel that is turned off", name));
      else if (!run) tb_error($sformatf("%s: L-credit given outside RUN", name));
      if (first_deact) first_deact_credits++;
      credits++;
      if (credits > MAX_LCRD) tb_error($sformatf("%s: %0d L-credits held", name, credits));
    end else if (vif.lcrdv !== 1'b0) begin
      tb_error($sformatf("%s: LCRDV is %b", name, vif.lcrdv));
    end

    // Channels that must always drain
    if (starve_limit > 0 && run && queue.size() > 0 && credits == 0 && !staged) begin
      starved++;
      if (starved == starve_limit)
        tb_error($sformatf("%s: no L-credit for %0d cycles with flits waiting", name, starved));
    end else begin
      starved = 0;
    end
  endfunction

  // FLITPEND rises in the cycle that stages a flit, FLITV follows one cycle
  // later. While the link drains, every credit held goes back in an
  // LCrdReturn flit, which is all zeros on every channel.
  function void drive(bit run, bit draining);
    vif.flitv <= staged;
    vif.flit  <= staged ? staged_flit : '0;
    if (staged) sent++;
    staged = 0;

    if (draining && credits > 0) begin
      staged_flit = '0;
      staged      = 1;
      credits--;
      returned++;
    end else if (run && queue.size() > 0 && credits > 0 && $urandom_range(99) >= gap_pct) begin
      staged_flit = queue.pop_front();
      staged      = 1;
      credits--;
    end
    vif.flitpend <= staged;
  endfunction

endclass

// -----------------------------------------------------------------------------
// Slice to testbench: grants credits, checks FLITPEND and credit use
// -----------------------------------------------------------------------------
class bh_tb_chan_rx #(
    int W = 8
);
  virtual bh_tb_chan_if #(W) vif;
  string           name;
  int              depth = MAX_LCRD;
  int              granted;
  bit              pend_seen;
  int unsigned     hold_pct;
  int unsigned     stall_pct;
  int              stall_left;
  int              return_limit = 6;
  bit              withhold;
  longint unsigned due[$];
  logic [W-1:0]    got[$];
  longint          received;

  function new(string name, virtual bh_tb_chan_if #(W) vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void reset();
    granted    = 0;
    pend_seen  = 0;
    stall_left = 0;
    due.delete();
    got.delete();
    vif.lcrdv <= 1'b0;
  endfunction

  function void sample(bit active);
    if (vif.flitv === 1'b1) begin
      if (!active) tb_error($sformatf("%s: flit while the link is stopped", name));
      if (!pend_seen) tb_error($sformatf("%s: FLITV without FLITPEND in the cycle before", name));
      if (granted == 0) tb_error($sformatf("%s: flit sent without an L-credit", name));
      else granted--;
      got.push_back(vif.flit);
      due.push_back(cycle + longint'(return_limit));
      received++;
    end else if (vif.flitv !== 1'b0) begin
      tb_error($sformatf("%s: FLITV is %b", name, vif.flitv));
    end
    pend_seen = (vif.flitpend === 1'b1);
  endfunction

  // A credit used by a flit comes back within return_limit cycles, as the
  // partner contract asks. Backpressure comes from a shallow buffer (depth)
  // and from random holds inside that limit. Stalls break the contract and
  // stay off unless a test asks for them.
  function void drive(bit run);
    bit give;
    bit must;
    if (stall_left > 0) stall_left--;
    else if (stall_pct > 0 && $urandom_range(999) < stall_pct * 10)
      stall_left = $urandom_range(64, 4);
    must = (due.size() > 0) && (due[0] <= cycle);
    give = run && !withhold && (granted < depth) && (stall_left == 0) &&
           (must || $urandom_range(99) >= hold_pct);
    if (give) begin
      granted++;
      if (due.size() > 0) void'(due.pop_front());
    end
    vif.lcrdv <= give;
  endfunction

endclass
