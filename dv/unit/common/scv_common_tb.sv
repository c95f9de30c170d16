// Unit bench of the shared modules of rtl/common
module scv_common_tb
  import scv_pkg::*;
#(
    parameter int FLUSH_CYCLES = 4,
    parameter int STATE_W = 8,
    parameter int SIGNED_N = 5,
    parameter int SIGNED_W = 6,
    parameter int SIGNED_LEVELS = 3,
    parameter int UNSIGNED_N = 16,
    parameter int UNSIGNED_W = 8,
    parameter int UNSIGNED_LEVELS = 5,
    parameter int RAM_DEPTH = 16,
    parameter int RAM_WIDTH = 12
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] rate,
    output logic flushing,

    input logic snapshot,
    input logic promote,
    input logic [STATE_W-1:0] live,
    output logic [STATE_W-1:0] saved,

    input logic tree_valid,
    input logic [SIGNED_N-1:0][SIGNED_W-1:0] signed_data,
    input logic [UNSIGNED_N-1:0][UNSIGNED_W-1:0] unsigned_data,
    output logic signed_valid,
    output logic [SIGNED_W+SIGNED_LEVELS-1:0] signed_sum,
    output logic unsigned_valid,
    output logic [UNSIGNED_W+UNSIGNED_LEVELS-1:0] unsigned_sum,

    input logic two_port_write,
    input logic [$clog2(RAM_DEPTH)-1:0] two_port_write_addr,
    input logic [RAM_WIDTH-1:0] two_port_wdata,
    input logic two_port_read,
    input logic [$clog2(RAM_DEPTH)-1:0] two_port_read_addr,
    output logic [RAM_WIDTH-1:0] two_port_rdata,

    input logic one_port_enable,
    input logic one_port_write,
    input logic [$clog2(RAM_DEPTH)-1:0] one_port_addr,
    input logic [RAM_WIDTH-1:0] one_port_wdata,
    output logic [RAM_WIDTH-1:0] one_port_rdata,

    input logic [1:0] label,
    output logic [1:0] quadrant_of_label,
    input logic [1:0] quadrant,
    output logic [1:0] label_of_quadrant,

    input logic [7:0] agc_target,
    output logic signed [GAIN_SHIFT_W-1:0] target_shift
);

  scv_rate_flush #(
      .CYCLES(FLUSH_CYCLES)
  ) u_rate_flush (
      .clk(clk),
      .rst_n(rst_n),
      .rate(scv_rate_e'(rate)),
      .flushing(flushing)
  );

  scv_saved_state #(
      .WIDTH(STATE_W),
      .RESET_VALUE(STATE_W'(8'h5A))
  ) u_saved_state (
      .clk(clk),
      .rst_n(rst_n),
      .snapshot(snapshot),
      .promote(promote),
      .live(live),
      .saved(saved)
  );

  // Two trees, one with combinational levels between the registers and one unsigned with three
  scv_sum_tree #(
      .N(SIGNED_N),
      .W(SIGNED_W),
      .LEVELS(SIGNED_LEVELS),
      .LEVELS_PER_STAGE(2),
      .SIGNED(1'b1)
  ) u_signed_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tree_valid),
      .in_data(signed_data),
      .out_valid(signed_valid),
      .out_sum(signed_sum)
  );

  scv_sum_tree #(
      .N(UNSIGNED_N),
      .W(UNSIGNED_W),
      .LEVELS(UNSIGNED_LEVELS),
      .LEVELS_PER_STAGE(3),
      .SIGNED(1'b0)
  ) u_unsigned_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tree_valid),
      .in_data(unsigned_data),
      .out_valid(unsigned_valid),
      .out_sum(unsigned_sum)
  );

  scv_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_two_port (
      .clk(clk),
      .write(two_port_write),
      .write_addr(two_port_write_addr),
      .wdata(two_port_wdata),
      .read(two_port_read),
      .read_addr(two_port_read_addr),
      .rdata(two_port_rdata)
  );

  scv_ram_1rw #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_one_port (
      .clk(clk),
      .enable(one_port_enable),
      .write(one_port_write),
      .addr(one_port_addr),
      .wdata(one_port_wdata),
      .rdata(one_port_rdata)
  );

  // Label and quadrant maps and gain shift of the package
  always_comb begin
    quadrant_of_label = gray_to_quadrant(label);
    label_of_quadrant = quadrant_to_gray(quadrant);
    target_shift = gain_shift(agc_target);
  end

endmodule
