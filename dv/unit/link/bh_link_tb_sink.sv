// =============================================================================
// bh_link_tb_sink.sv : partner receiver checking a slice transmit channel
// =============================================================================

module bh_link_tb_sink #(
    parameter int FLIT_W = 64,
    parameter int LIMIT  = 15
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              grant,
    input  logic              flitv,
    input  logic [FLIT_W-1:0] flit,
    input  logic              is_lcrd,
    output logic              lcrdv
);

  logic            [FLIT_W-1:0] expected    [$];
  int                           outstanding;
  int                           received;
  int                           returned;
  int                           grant_pct;
  int                           echoed;
  longint unsigned              cycle;
  longint unsigned              first_cycle;
  longint unsigned              last_cycle;

  int                           errors = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%m: %s", message);
  endfunction

  bit force_next = 1'b0;

  // While echo is set, the credit of every flit is given back in the cycle of
  // that flit. The test changes it at the falling edge.
  bit   echo = 1'b0;
  logic lcrdv_q;

  assign lcrdv = lcrdv_q || (echo && flitv);

  // Pulses one credit beyond the limit, which the slice must ignore
  task automatic force_credit();
    force_next = 1'b1;
  endtask

  task automatic expect_flit(input logic [FLIT_W-1:0] value);
    expected.push_back(value);
  endtask

  initial begin
    grant_pct = 100;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      outstanding = 0;
      received    = 0;
      returned    = 0;
      echoed      = 0;
      cycle       = 0;
      lcrdv_q <= 1'b0;
    end else begin
      cycle++;
      if (flitv) begin
        if (outstanding == 0) begin
          fail("flit with no credit outstanding");
        end
        outstanding--;
        if (is_lcrd) begin
          returned++;
        end else if (expected.size() == 0) begin
          fail($sformatf("unexpected flit %h", flit));
        end else begin
          if (flit !== expected[0]) begin
            fail($sformatf("flit %h, expected %h", flit, expected[0]));
          end
          void'(expected.pop_front());
          if (received == 0) begin
            first_cycle = cycle;
          end
          last_cycle = cycle;
          received++;
        end
        if (echo) begin
          outstanding++;
          echoed++;
        end
      end

      lcrdv_q <= 1'b0;
      if (force_next) begin
        force_next = 1'b0;
        lcrdv_q <= 1'b1;
      end else if (grant && outstanding < LIMIT && $urandom_range(99) < grant_pct) begin
        outstanding++;
        lcrdv_q <= 1'b1;
      end
    end
  end

endmodule
