// Snapshot register and saved copy of a loop's state for warm starts, cleared by rst_n only. When
// snapshot and promote meet in one cycle the saved copy takes the older snapshot.
module scv_saved_state #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic clk,
    input logic rst_n,

    input logic snapshot,
    input logic promote,
    input logic [WIDTH-1:0] live,

    output logic [WIDTH-1:0] saved
);

  logic [WIDTH-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held  <= RESET_VALUE;
      saved <= RESET_VALUE;
    end else begin
      if (snapshot) begin
        held <= live;
      end
      if (promote) begin
        saved <= held;
      end
    end
  end

endmodule
