// Two averaging cells with their inputs swapped, for the proof and the simulation
module scv_cpe_cell_harness #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic [WIDTH-1:0] a,
    input logic             a_reliable,
    input logic             a_valid,
    input logic [WIDTH-1:0] b,
    input logic             b_reliable,
    input logic             b_valid
);

  logic [WIDTH:0] mean;
  logic mean_reliable;
  logic mean_valid;
  logic [WIDTH:0] swapped_mean;
  logic swapped_reliable;
  logic swapped_valid;

  scv_cpe_cell #(
      .WIDTH(WIDTH)
  ) u_cell (
      .a(a),
      .a_reliable(a_reliable),
      .a_valid(a_valid),
      .b(b),
      .b_reliable(b_reliable),
      .b_valid(b_valid),
      .mean(mean),
      .mean_reliable(mean_reliable),
      .mean_valid(mean_valid)
  );

  scv_cpe_cell #(
      .WIDTH(WIDTH)
  ) u_swapped (
      .a(b),
      .a_reliable(b_reliable),
      .a_valid(b_valid),
      .b(a),
      .b_reliable(a_reliable),
      .b_valid(a_valid),
      .mean(swapped_mean),
      .mean_reliable(swapped_reliable),
      .mean_valid(swapped_valid)
  );

  scv_cpe_cell_checker #(
      .WIDTH(WIDTH)
  ) u_checker (
      .clk(clk),
      .a(a),
      .a_reliable(a_reliable),
      .a_valid(a_valid),
      .b(b),
      .b_reliable(b_reliable),
      .b_valid(b_valid),
      .mean(mean),
      .mean_reliable(mean_reliable),
      .mean_valid(mean_valid),
      .swapped_mean(swapped_mean),
      .swapped_reliable(swapped_reliable),
      .swapped_valid(swapped_valid)
  );

endmodule
