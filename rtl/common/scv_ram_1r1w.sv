// Two-port RAM wrapper, one write and one read port, read data one cycle after the address
module scv_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int WORDS  = 1 << ADDR_W
) (
    input logic clk,
    input logic write,
    input logic [ADDR_W-1:0] write_addr,
    input logic [WIDTH-1:0] wdata,
    input logic read,
    input logic [ADDR_W-1:0] read_addr,
    output logic [WIDTH-1:0] rdata
);

  // Whole address range, as the macro has it, so no address can pass the end of the array
  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if (write) begin
      mem[write_addr] <= wdata;
    end
  end

  // Read during a write to the same address returns the old word
  always_ff @(posedge clk) begin
    if (read) begin
      rdata <= mem[read_addr];
    end
  end

endmodule
