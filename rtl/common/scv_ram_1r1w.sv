// Two-port RAM wrapper, one write and one read port, read data one cycle after the address
module scv_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic write,
    input logic [ADDR_W-1:0] write_addr,
    input logic [WIDTH-1:0] wdata,
    input logic read,
    input logic [ADDR_W-1:0] read_addr,
    output logic [WIDTH-1:0] rdata
);

`ifdef SCV_RAM_MACROS
  // Arrays over 4,096 bits tile the 64-word register file, smaller ones stay in flip-flops
  localparam int FLOP_LIMIT = 4096;
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT;

  if (USE_MACRO) begin : g_macro
    if (ROWS > 1 && ROWS != 1 << ROW_W) begin : g_rows
      $error("scv_ram_1r1w: %0d words are not a power-of-two number of register files", DEPTH);
    end

    // Width tiles. The padding of the last tile is written as zeros and never read
    logic [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
    // verilator lint_off UNUSEDSIGNAL
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] wide_rdata;
    // verilator lint_on UNUSEDSIGNAL
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] rdata_row;

    assign wide_wdata = (COLUMNS * MACRO_WIDTH)'(wdata);

    // Depth tiles: the upper address bits pick the register file, and the read side keeps them
    // for the cycle in which the data comes out
    if (ROWS > 1) begin : g_row_select
      assign write_row = ROW_W'(write_addr >> MACRO_ADDR_W);
      assign read_row  = ROW_W'(read_addr >> MACRO_ADDR_W);

      always_ff @(posedge clk) begin
        if (read) begin
          rdata_row <= read_row;
        end
      end
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
      assign rdata_row = '0;
    end

    assign rdata = wide_rdata[rdata_row][WIDTH-1:0];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(read && read_row == ROW_W'(row)),
            .raddr_in(MACRO_ADDR_W'(read_addr)),
            .rdata_out(wide_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in(write && write_row == ROW_W'(row)),
            .waddr_in(MACRO_ADDR_W'(write_addr)),
            .wdata_in(wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in({MACRO_WIDTH{1'b1}})
        );
      end
    end
  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    // Every address value has a word, so no read can pass the end
    logic [WIDTH-1:0] mem[2**ADDR_W];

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
  end

endmodule
