// Averaging cell rules, checked on one cell and on a second copy with the inputs swapped
module scv_cpe_cell_checker #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic [WIDTH-1:0] a,
    input logic             a_reliable,
    input logic             a_valid,
    input logic [WIDTH-1:0] b,
    input logic             b_reliable,
    input logic             b_valid,
    input logic [  WIDTH:0] mean,
    input logic             mean_reliable,
    input logic             mean_valid,
    input logic [  WIDTH:0] swapped_mean,
    input logic             swapped_reliable,
    input logic             swapped_valid
);

  // Angles on the output grid, where one period is 2^(WIDTH+1)
  localparam logic [WIDTH:0] QUARTER = (WIDTH + 1)'(1) << (WIDTH - 1);
  localparam logic [WIDTH-1:0] UNSURE_LOW = WIDTH'(3) << (WIDTH - 3);
  localparam logic [WIDTH-1:0] UNSURE_HIGH = WIDTH'(5) << (WIDTH - 3);

  function automatic logic [WIDTH:0] arc(input logic [WIDTH:0] from, input logic [WIDTH:0] to);
    logic [WIDTH:0] difference;
    difference = to - from;
    return difference[WIDTH] ? -difference : difference;
  endfunction

  function automatic logic [WIDTH-1:0] input_arc(input logic [WIDTH-1:0] from,
                                                 input logic [WIDTH-1:0] to);
    logic [WIDTH-1:0] difference;
    difference = to - from;
    return difference[WIDTH-1] ? -difference : difference;
  endfunction

  logic [WIDTH:0] a_wide;
  logic [WIDTH:0] b_wide;
  logic [WIDTH:0] to_a;
  logic [WIDTH:0] to_b;
  logic [WIDTH:0] a_to_b;
  logic averaged;
  logic both_valid;
  logic unsure;

  assign a_wide = {a, 1'b0};
  assign b_wide = {b, 1'b0};
  assign to_a = arc(mean, a_wide);
  assign to_b = arc(mean, b_wide);
  assign a_to_b = arc(a_wide, b_wide);
  assign both_valid = a_valid && b_valid;
  assign averaged = (both_valid && a_reliable == b_reliable) || (!a_valid && !b_valid);
  assign unsure = input_arc(a, b) >= UNSURE_LOW && input_arc(a, b) <= UNSURE_HIGH;

  // Shorter arc and midpoint
  short_arc :
  assert property (@(posedge clk) !averaged || {1'b0, to_a} + {1'b0, to_b} == {1'b0, a_to_b});

  midpoint :
  assert property (@(posedge clk) !averaged || to_a == to_b);

  quarter_period :
  assert property (@(posedge clk) !averaged || (to_a <= QUARTER && to_b <= QUARTER));

  // Equal inputs come back unchanged and reliable
  equal_inputs :
  assert property (@(posedge clk) !(both_valid && a == b) || (mean == a_wide && mean_reliable));

  // Reliability from the input distance, 3/8 to 5/8 of a period
  reliability :
  assert property (@(posedge clk)
      !(both_valid && a_reliable == b_reliable) || mean_reliable == !unsure);

  // Input selection
  reliable_passed :
  assert property (@(posedge clk) !(both_valid && a_reliable != b_reliable)
      || (mean == (a_reliable ? a_wide : b_wide) && mean_reliable));

  single_passed :
  assert property (@(posedge clk) !(a_valid != b_valid)
      || (mean == (a_valid ? a_wide : b_wide)
      && mean_reliable == (a_valid ? a_reliable : b_reliable)));

  valid_out :
  assert property (@(posedge clk)
      mean_valid == (a_valid || b_valid) && (mean_valid || !mean_reliable));

  // Commutative in every output
  commutative :
  assert property (@(posedge clk)
      swapped_mean == mean && swapped_reliable == mean_reliable && swapped_valid == mean_valid);

endmodule
