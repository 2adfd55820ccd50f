// =============================================================================
// bh_link_tb_src.sv : partner transmitter driving a slice receive channel
// =============================================================================

module bh_link_tb_src #(
    parameter int FLIT_W = 64
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              run,
    input  logic              ret,
    input  logic              lcrdv,
    output logic              flitpend,
    output logic              flitv,
    output logic [FLIT_W-1:0] flit
);

  logic            [FLIT_W-1:0] queue      [$];
  longint unsigned              usable_at  [$];
  longint unsigned              cycle;
  int                           credits;
  int                           delay;
  int                           gap_pct;
  bit                           force_next;
  int                           sent;
  int                           granted;
  int                           returned;

  task automatic push(input logic [FLIT_W-1:0] value);
    queue.push_back(value);
  endtask

  // Sends the next queued flit at once, credit or not
  task automatic force_send();
    force_next = 1'b1;
  endtask

  initial begin
    delay      = 0;
    gap_pct    = 0;
    force_next = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      usable_at.delete();
      cycle   = 0;
      credits  = 0;
      sent     = 0;
      granted  = 0;
      returned = 0;
      flitv    <= 1'b0;
      flitpend <= 1'b0;
    end else begin
      cycle++;
      if (lcrdv) begin
        granted++;
        usable_at.push_back(cycle + longint'(delay));
      end
      while (usable_at.size() != 0 && usable_at[0] <= cycle) begin
        void'(usable_at.pop_front());
        credits++;
      end

      flitv <= 1'b0;
      if (force_next && queue.size() != 0) begin
        force_next = 1'b0;
        flitv <= 1'b1;
        flit  <= queue.pop_front();
      end else if (run && queue.size() != 0 && credits > 0 && $urandom_range(99) >= gap_pct) begin
        credits--;
        sent++;
        flitv <= 1'b1;
        flit  <= queue.pop_front();
      end else if (ret && credits > 0) begin
        credits--;
        returned++;
        flitv <= 1'b1;
        flit  <= '0;
      end
      flitpend <= (queue.size() != 0) || ret;
    end
  end

endmodule
