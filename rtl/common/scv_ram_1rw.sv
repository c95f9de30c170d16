// One-port RAM wrapper, read data one cycle after the address
module scv_ram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

`ifdef SCV_RAM_MACROS
  // Arrays over 4,096 bits tile a one-port macro, the 256-word one when it is deep enough and the
  // 2,048-word one otherwise. Smaller arrays stay in flip-flops.
  localparam int FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT;
  localparam bit DEEP = DEPTH > 256;
  localparam int MACRO_DEPTH = DEEP ? 2048 : 256;
  localparam int MACRO_WIDTH = DEEP ? 39 : 32;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  if (USE_MACRO) begin : g_macro
    if (DEPTH > 2048) begin : g_too_deep
      $error("scv_ram_1rw: %0d words do not fit the 2,048-word macro", DEPTH);
    end

    // The padding of the last tile is written as zeros and never read
    logic [COLUMNS*MACRO_WIDTH-1:0] wide_wdata;
    // verilator lint_off UNUSEDSIGNAL
    logic [COLUMNS*MACRO_WIDTH-1:0] wide_rdata;
    // verilator lint_on UNUSEDSIGNAL

    assign wide_wdata = (COLUMNS * MACRO_WIDTH)'(wdata);
    assign rdata = wide_rdata[WIDTH-1:0];

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (DEEP) begin : g_deep
        fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(enable),
            .we_in(write),
            .addr_in(MACRO_ADDR_W'(addr)),
            .wd_in(wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(wide_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_shallow
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(enable),
            .we_in(write),
            .addr_in(MACRO_ADDR_W'(addr)),
            .wd_in(wide_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out(wide_rdata[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[2**ADDR_W];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
