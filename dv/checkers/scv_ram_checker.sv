// Address range of the RAM wrappers
module scv_ram_checker #(
    parameter int DEPTH  = 64,
    parameter int ADDR_W = 6
) (
    input logic clk,
    input logic write,
    input logic [ADDR_W-1:0] write_addr,
    input logic read,
    input logic [ADDR_W-1:0] read_addr
);

  default clocking cb @(posedge clk);
  endclocking

  // The wrapper has no reset, so the checks wait two edges: one that the simulator can give a module
  // at time 0 from its random start values, and the first edge in the owner's reset
  logic [1:0] edges = '0;  // testbench code, so it may rely on its initial value
  logic armed;

  always_ff @(posedge clk) begin
    edges <= {edges[0], 1'b1};
  end

  assign armed = edges[1];

  // The array is rounded up to a power of two, so an address past DEPTH would reach words that
  // the macro of the next size down does not have.
  write_in_range :
  assert property (disable iff (!armed) write |-> 32'(write_addr) < DEPTH);

  read_in_range :
  assert property (disable iff (!armed) read |-> 32'(read_addr) < DEPTH);

endmodule
