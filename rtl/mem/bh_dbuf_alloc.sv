// =============================================================================
// bh_dbuf_alloc.sv : data line free list and entry-to-line table
// =============================================================================

module bh_dbuf_alloc
  import bh_pkg::*;
#(
    parameter  int IDX_W      = 7,
    parameter  int DATA_LINES = 32,
    parameter  int RESERVED   = 2,
    parameter  int LOOKUPS    = 4,
    localparam int LINE_W     = $clog2(DATA_LINES)
) (
    input logic clk,
    input logic rst_n,

    // Allocate and free
    input  logic             la_valid,
    output logic             la_ready,
    input  logic [IDX_W-1:0] la_idx,
    input  logic             la_reserved,
    input  logic             la_pair,
    input  logic             la_second_valid,
    output logic             la_second_ready,
    input  logic [IDX_W-1:0] la_second_idx,
    output logic             lines_spare,
    input  logic             lf_valid,
    input  logic [IDX_W-1:0] lf_idx,
    input  logic             lf_second_valid,
    input  logic [IDX_W-1:0] lf_second_idx,

    // Line taken by an allocation, for the per-line state owners
    output logic              clear_valid,
    output logic [LINE_W-1:0] clear_line,
    output logic              clear_operand_valid,
    output logic [LINE_W-1:0] clear_operand_line,

    // Lookups by TxnID
    input  logic [TXNID_W-1:0] lookup_txn_id       [LOOKUPS],
    output logic               lookup_hit          [LOOKUPS],
    output logic [ LINE_W-1:0] lookup_line         [LOOKUPS],
    output logic               lookup_operand_valid[LOOKUPS],
    output logic [ LINE_W-1:0] lookup_operand_line [LOOKUPS]
);

  localparam int COUNT_W = $clog2(DATA_LINES + 1);
  localparam int SLOTS = 1 << IDX_W;

  logic [DATA_LINES-1:0] free_map;
  logic [   COUNT_W-1:0] free_count;
  // Indexed by every IDX_W value so that no read passes the end. Slots
  // above the last tracker entry are never allocated.
  logic                  owned           [SLOTS];
  logic [    LINE_W-1:0] line_of         [SLOTS];
  logic                  paired          [SLOTS];
  logic [    LINE_W-1:0] operand_of      [SLOTS];
  logic [    LINE_W-1:0] first_free;
  logic [    LINE_W-1:0] last_free;
  logic                  la_fire;
  logic                  la_pair_fire;
  logic                  la_second_fire;
  logic                  top_fire;
  logic                  lf_fire;
  logic                  lf_pair_fire;
  logic [    LINE_W-1:0] lf_line;
  logic [    LINE_W-1:0] lf_operand_line;
  logic                  lf_second_fire;
  logic                  lf_second_pair_fire;
  logic [    LINE_W-1:0] lf_second_line;
  logic [    LINE_W-1:0] lf_second_operand_line;

  // ===========================================================================
  // Allocation
  // ===========================================================================
  // Ordinary allocations leave RESERVED lines for back-invalidations. An
  // atomic takes a pair, its line from the bottom of the free map and its
  // operand line from the top, so both searches run in parallel.
  always_comb begin
    if (la_reserved) begin
      la_ready = (free_count != '0);
    end else if (la_pair) begin
      la_ready = (free_count > COUNT_W'(RESERVED + 1));
    end else begin
      la_ready = (free_count > COUNT_W'(RESERVED));
    end
  end

  assign la_fire      = la_valid && la_ready;
  assign la_pair_fire = la_fire && la_pair;

  // The second allocation takes the top free line, as a pair does, so the
  // tracker never offers both. It counts the first as taken, which keeps its
  // ready off the first allocation's handshake.
  assign la_second_ready = (free_count > COUNT_W'(RESERVED + 1));
  assign la_second_fire  = la_second_valid && la_second_ready;
  assign top_fire        = la_pair_fire || la_second_fire;

  always_comb begin
    first_free = '0;
    for (int line = DATA_LINES - 1; line >= 0; line--) begin
      if (free_map[line]) begin
        first_free = LINE_W'(line);
      end
    end
  end

  always_comb begin
    last_free = '0;
    for (int line = 0; line < DATA_LINES; line++) begin
      if (free_map[line]) begin
        last_free = LINE_W'(line);
      end
    end
  end

  assign lf_fire             = lf_valid && owned[lf_idx];
  assign lf_pair_fire        = lf_fire && paired[lf_idx];
  assign lf_line             = line_of[lf_idx];
  assign lf_operand_line     = operand_of[lf_idx];

  assign lf_second_fire         = lf_second_valid && owned[lf_second_idx];
  assign lf_second_pair_fire    = lf_second_fire && paired[lf_second_idx];
  assign lf_second_line         = line_of[lf_second_idx];
  assign lf_second_operand_line = operand_of[lf_second_idx];
  assign clear_valid         = la_fire;
  assign clear_line          = first_free;
  assign clear_operand_valid = top_fire;
  assign clear_operand_line  = last_free;

  // ===========================================================================
  // Free map and count
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_map   <= '1;
      free_count <= COUNT_W'(DATA_LINES);
    end else begin
      if (la_fire) begin
        free_map[first_free] <= 1'b0;
      end
      if (top_fire) begin
        free_map[last_free] <= 1'b0;
      end
      if (lf_fire) begin
        free_map[lf_line] <= 1'b1;
      end
      if (lf_pair_fire) begin
        free_map[lf_operand_line] <= 1'b1;
      end
      if (lf_second_fire) begin
        free_map[lf_second_line] <= 1'b1;
      end
      if (lf_second_pair_fire) begin
        free_map[lf_second_operand_line] <= 1'b1;
      end
      free_count <= free_count - COUNT_W'(la_fire) - COUNT_W'(top_fire) + COUNT_W'(lf_fire)
          + COUNT_W'(lf_pair_fire) + COUNT_W'(lf_second_fire) + COUNT_W'(lf_second_pair_fire);
    end
  end

  // Half the buffer free, for the tracker's early reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_spare <= 1'b0;
    end else begin
      lines_spare <= (free_count >= COUNT_W'(DATA_LINES / 2));
    end
  end

  // ===========================================================================
  // Entry to line table
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < SLOTS; entry++) begin
        owned[entry]  <= 1'b0;
        paired[entry] <= 1'b0;
      end
    end else begin
      if (lf_fire) begin
        owned[lf_idx]  <= 1'b0;
        paired[lf_idx] <= 1'b0;
      end
      if (lf_second_fire) begin
        owned[lf_second_idx]  <= 1'b0;
        paired[lf_second_idx] <= 1'b0;
      end
      if (la_fire) begin
        owned[la_idx]  <= 1'b1;
        paired[la_idx] <= la_pair;
      end
      if (la_second_fire) begin
        owned[la_second_idx]  <= 1'b1;
        paired[la_second_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (la_fire) begin
      line_of[la_idx]    <= first_free;
      operand_of[la_idx] <= last_free;
    end
    if (la_second_fire) begin
      line_of[la_second_idx] <= last_free;
    end
  end

  // ===========================================================================
  // Lookups
  // ===========================================================================
  for (genvar port = 0; port < LOOKUPS; port++) begin : g_lookup
    logic             in_range;
    logic [IDX_W-1:0] entry;

    assign in_range                   = (lookup_txn_id[port][TXNID_W-1:IDX_W] == '0);
    assign entry                      = lookup_txn_id[port][IDX_W-1:0];
    assign lookup_hit[port]           = in_range && owned[entry];
    assign lookup_line[port]          = line_of[entry];
    assign lookup_operand_valid[port] = in_range && paired[entry];
    assign lookup_operand_line[port]  = operand_of[entry];
  end

endmodule
