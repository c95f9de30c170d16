// Cover points of the demapper's output packing
module scv_demapper_cover (
    input logic clk,
    input logic rst_n,
    input logic word_valid,
    input logic padded
);

  // Armed by the first edge in reset, because $past reads random history before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!armed || !rst_n);

  last_word_padded: cover property (word_valid && padded);

endmodule
