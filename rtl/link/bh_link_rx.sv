// =============================================================================
// bh_link_rx.sv : receive channel with flit buffer and L-credits
// =============================================================================

module bh_link_rx
  import bh_pkg::*;
#(
    parameter int FLIT_W = 64,
    parameter int DEPTH  = 8
) (
    input  logic              clk,
    input  logic              rst_n,

    // Link control
    input  logic              grant_en,
    input  logic              accept_en,
    output logic              credits_home,
    output logic              dropped,

    // Pins
    input  logic              flitv,
    input  logic [FLIT_W-1:0] flit,
    input  logic              flit_is_lcrd,
    output logic              lcrdv,

    // Stream to the unit
    output logic              out_valid,
    output logic [FLIT_W-1:0] out_flit,
    input  logic              out_ready
);

  // The head register holds one flit, the FIFO behind it the rest
  localparam int FIFO_DEPTH = DEPTH - 1;
  localparam int PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
  localparam int COUNT_W = LCRD_W + 1;

  if (DEPTH < 2 || DEPTH > MAX_LCRD) begin : g_bad_depth
    $error("bh_link_rx DEPTH must be 2 to %0d", MAX_LCRD);
  end

  logic [ LCRD_W-1:0] outstanding;
  logic               lcrdv_q;
  logic [COUNT_W-1:0] reserved_next;
  logic               grant;

  logic               has_credit;
  logic               take;
  logic               lcrd_returned;
  logic               store;
  logic               pop;

  logic               head_valid;
  logic [ FLIT_W-1:0] head_flit;
  logic               head_free;
  logic               fifo_to_head;
  logic               in_to_head;
  logic               in_to_fifo;

  logic [ FLIT_W-1:0] fifo_mem      [FIFO_DEPTH];
  logic [ FLIT_W-1:0] fifo_head;
  logic [  PTR_W-1:0] wr_ptr;
  logic [  PTR_W-1:0] rd_ptr;
  logic [ LCRD_W-1:0] fifo_count;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(FIFO_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Incoming flit
  // ---------------------------------------------------------------------------
  // The credit pulsed on LCRDV in this cycle cannot be used before the next
  // one, so it is not counted as held by the partner.
  assign has_credit = (outstanding > LCRD_W'(lcrdv_q));
  assign take = flitv && accept_en && has_credit;
  assign store = take && !flit_is_lcrd;
  assign lcrd_returned = take && flit_is_lcrd;
  assign dropped = flitv && !take;
  assign pop = head_valid && out_ready;

  // ---------------------------------------------------------------------------
  // Credit grant
  // ---------------------------------------------------------------------------
  // Every outstanding credit reserves one buffer entry. The entry freed by
  // this cycle's pop is granted again at once, so one flit per cycle keeps
  // flowing while FLITV follows its LCRDV by no more than DEPTH-2 cycles.
  assign reserved_next = COUNT_W'(outstanding) + COUNT_W'(head_valid) + COUNT_W'(fifo_count)
                       - COUNT_W'(lcrd_returned) - COUNT_W'(pop);
  assign grant = grant_en && (reserved_next < COUNT_W'(DEPTH));

  // LCRDV comes straight from its flop. A credit decided in the last cycle of
  // RUN is therefore seen in the partner's first DEACTIVATE cycle, and the
  // partner counts it and returns it with the others.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      lcrdv_q     <= 1'b0;
    end else begin
      outstanding <= outstanding + LCRD_W'(grant) - LCRD_W'(take);
      lcrdv_q     <= grant;
    end
  end

  assign lcrdv        = lcrdv_q;
  assign credits_home = (outstanding == '0);

  // ---------------------------------------------------------------------------
  // Head register and FIFO
  // ---------------------------------------------------------------------------
  assign head_free    = !head_valid || pop;
  assign fifo_to_head = head_free && (fifo_count != '0);
  assign in_to_head   = head_free && (fifo_count == '0) && store;
  assign in_to_fifo   = store && !in_to_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      fifo_count <= '0;
    end else begin
      head_valid <= (head_valid && !pop) || fifo_to_head || in_to_head;
      if (in_to_fifo) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (fifo_to_head) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      fifo_count <= fifo_count + LCRD_W'(in_to_fifo) - LCRD_W'(fifo_to_head);
    end
  end

  // The FIFO need not have 2^n entries, so its read mux is spelled out to
  // keep pointer values past the end from reading an undefined entry.
  always_comb begin
    fifo_head = fifo_mem[0];
    for (int entry = 1; entry < FIFO_DEPTH; entry++) begin
      if (rd_ptr == PTR_W'(entry)) begin
        fifo_head = fifo_mem[entry];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_to_head) begin
      head_flit <= fifo_head;
    end else if (in_to_head) begin
      head_flit <= flit;
    end
    if (in_to_fifo) begin
      fifo_mem[wr_ptr] <= flit;
    end
  end

  assign out_valid = head_valid;
  assign out_flit  = head_flit;

endmodule
