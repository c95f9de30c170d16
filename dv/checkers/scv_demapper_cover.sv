// Cover points of the demapper's output packing
module scv_demapper_cover (
    input logic clk,
    input logic rst_n,
    input logic word_valid,
    input logic padded
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  last_word_padded: cover property (word_valid && padded);

endmodule
