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

  // The wrapper has no reset, so the checks start after the first clock edge, by which the owner's
  // enables and pointers have taken their reset values
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value

  always_ff @(posedge clk) begin
    armed <= 1'b1;
  end

  // The array is rounded up to a power of two, so an address past DEPTH would reach words that
  // the macro of the next size down does not have.
  write_in_range :
  assert property (disable iff (!armed) write |-> 32'(write_addr) < DEPTH);

  read_in_range :
  assert property (disable iff (!armed) read |-> 32'(read_addr) < DEPTH);

endmodule
