// Drop window for blocks in flight across a change of the symbol rate. The held rate is loaded by
// reset, so that a reset alone starts no drop. flushing is high in the cycle of the change and the
// CYCLES - 1 cycles after it.
module scv_rate_flush
  import scv_pkg::*;
#(
    parameter int CYCLES = 1
) (
    input logic clk,
    input logic rst_n,

    input scv_rate_e rate,

    output logic flushing
);

  localparam int REMAINING_W = $clog2(CYCLES + 1);

  scv_rate_e rate_held;
  logic rate_change;
  logic [REMAINING_W-1:0] remaining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rate_held <= rate;
      remaining <= '0;
    end else begin
      rate_held <= rate;
      if (rate_change) begin
        remaining <= REMAINING_W'(CYCLES - 1);
      end else if (remaining != '0) begin
        remaining <= remaining - 1'b1;
      end
    end
  end

  assign rate_change = rate != rate_held;
  assign flushing = rate_change || remaining != '0;

endmodule
