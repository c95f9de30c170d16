// One-port RAM wrapper, read data one cycle after the address
module scv_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int WORDS  = 1 << ADDR_W
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Whole address range, as the macro has it, so no address can pass the end of the array
  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
