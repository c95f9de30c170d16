// Delay line for a block valid bit, cleared by reset
module scv_cpe_valid_delay #(
    parameter int DEPTH = 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in,
    output logic out
);

  logic [DEPTH-1:0] stage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= (stage << 1) | DEPTH'(in);
    end
  end

  assign out = stage[DEPTH-1];

endmodule
