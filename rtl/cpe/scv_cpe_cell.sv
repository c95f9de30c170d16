// Averaging cell for two angles given as fractions of one period. The mean keeps the extra bit of
// the sum, so the output is one bit wider than the inputs. A half period is added when the inputs
// lie more than half a period apart, so the mean is always taken along the shorter arc.
module scv_cpe_cell #(
    parameter int WIDTH = 8
) (
    input  logic [WIDTH-1:0] a,
    input  logic             a_reliable,
    input  logic             a_valid,
    input  logic [WIDTH-1:0] b,
    input  logic             b_reliable,
    input  logic             b_valid,
    output logic [  WIDTH:0] mean,
    output logic             mean_reliable,
    output logic             mean_valid
);

  localparam logic [WIDTH:0] HALF = (WIDTH + 1)'(1) << (WIDTH - 1);
  localparam logic [WIDTH:0] UNSURE_LOW = (WIDTH + 1)'(3) << (WIDTH - 3);
  localparam logic [WIDTH:0] UNSURE_HIGH = (WIDTH + 1)'(5) << (WIDTH - 3);

  logic [WIDTH:0] sum;
  logic [WIDTH:0] a_minus_b;
  logic [WIDTH:0] b_minus_a;
  logic [WIDTH:0] distance;
  logic           wrap;
  logic [WIDTH:0] average;
  logic           average_reliable;
  logic           pass_a;
  logic           pass_b;

  // Sum and distance
  assign sum = {1'b0, a} + {1'b0, b};
  assign a_minus_b = {1'b0, a} - {1'b0, b};
  assign b_minus_a = {1'b0, b} - {1'b0, a};
  assign distance = a_minus_b[WIDTH] ? b_minus_a : a_minus_b;

  // A tie at exactly half a period takes no correction, which keeps the cell commutative.
  assign wrap = distance > HALF;
  assign average = {sum[WIDTH] ^ wrap, sum[WIDTH-1:0]};
  assign average_reliable = !(distance >= UNSURE_LOW && distance <= UNSURE_HIGH);

  // Input selection
  assign pass_a = a_valid && (!b_valid || (a_reliable && !b_reliable));
  assign pass_b = b_valid && (!a_valid || (b_reliable && !a_reliable));

  always_comb begin
    if (pass_a) begin
      mean = {a, 1'b0};
      mean_reliable = a_reliable;
    end else if (pass_b) begin
      mean = {b, 1'b0};
      mean_reliable = b_reliable;
    end else begin
      mean = average;
      mean_reliable = average_reliable && a_valid && b_valid;
    end
  end

  assign mean_valid = a_valid || b_valid;

endmodule
