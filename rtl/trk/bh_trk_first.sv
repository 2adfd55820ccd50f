// =============================================================================
// bh_trk_first.sv : lowest set bit, searched as a tree
// =============================================================================

module bh_trk_first #(
    parameter int N     = 8,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] bits,
    output logic             valid,
    output logic [IDX_W-1:0] idx
);

  localparam int LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam int SLOTS = 2 ** LEVELS;

  logic [SLOTS-1:0] found[LEVELS+1];
  logic [IDX_W-1:0] at   [LEVELS+1][SLOTS];

  // Each level keeps the lower of two neighbours, so the depth is log2(N)
  always_comb begin
    for (int l = 0; l <= LEVELS; l++) begin
      found[l] = '0;
      for (int i = 0; i < SLOTS; i++) begin
        at[l][i] = '0;
      end
    end

    for (int i = 0; i < N; i++) begin
      found[0][i] = bits[i];
      at[0][i]    = IDX_W'(i);
    end

    for (int l = 0; l < LEVELS; l++) begin
      for (int i = 0; i < (SLOTS >> (l + 1)); i++) begin
        found[l+1][i] = found[l][2*i] || found[l][2*i+1];
        at[l+1][i]    = found[l][2*i] ? at[l][2*i] : at[l][2*i+1];
      end
    end
  end

  assign valid = found[LEVELS][0];
  assign idx   = at[LEVELS][0];

endmodule
