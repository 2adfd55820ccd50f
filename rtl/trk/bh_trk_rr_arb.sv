// =============================================================================
// bh_trk_rr_arb.sv : round-robin pick over a request vector
// =============================================================================

module bh_trk_rr_arb #(
    parameter int N     = 8,
    parameter int IDX_W = $clog2(N)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             take,
    input  logic             hold,
    output logic             valid,
    output logic [IDX_W-1:0] idx
);

  localparam int SEL_W = (N > 1) ? $clog2(N) : 1;
  localparam int SLOTS = 2 ** SEL_W;

  logic [    N-1:0] mask;
  logic [SLOTS-1:0] req_slots;
  logic [    N-1:0] masked;
  logic             masked_any;
  logic [IDX_W-1:0] masked_idx;
  logic [IDX_W-1:0] plain_idx;
  // Same as valid, which is taken from the request vector directly
  /* verilator lint_off UNUSEDSIGNAL */
  logic             plain_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             held;
  logic [IDX_W-1:0] held_idx;

  assign masked = req & mask;
  assign valid  = |req;

  // Lowest set bit, above the last grant first
  bh_trk_first #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_masked (
      .bits (masked),
      .valid(masked_any),
      .idx  (masked_idx)
  );

  bh_trk_first #(
      .N    (N),
      .IDX_W(IDX_W)
  ) u_plain (
      .bits (req),
      .valid(plain_any),
      .idx  (plain_idx)
  );

  // A stalled pick stays presented while it still asks
  assign req_slots = SLOTS'(req);
  assign idx = (held && req_slots[SEL_W'(held_idx)]) ? held_idx
                                                       : (masked_any ? masked_idx : plain_idx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= 1'b0;
      held_idx <= '0;
    end else begin
      held     <= hold && valid && !take;
      held_idx <= idx;
    end
  end

  // Bits strictly above the granted one stay eligible first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (take && valid) begin
      for (int i = 0; i < N; i++) begin
        mask[i] <= (i > int'(idx));
      end
    end
  end

endmodule
