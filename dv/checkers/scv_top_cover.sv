// Cover points seen at the ports of the top
module scv_top_cover #(
    parameter int COLD_BOUND = 32768
) (
    input logic clk,
    input logic rst_n,
    input logic preset_n,
    input logic adc_valid,
    input logic out_valid,
    input logic frame_start_x,
    input logic frame_start_y,
    input logic psel,
    input logic fade_detect
);

  // Armed once an edge has seen each reset, because $past reads random history before it
  /* verilator lint_off PROCASSINIT */
  logic datapath_armed = 1'b0;  // testbench code, so these may rely on their initial values
  logic register_armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) datapath_armed <= 1'b1;
    if (!preset_n) register_armed <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!datapath_armed || !register_armed);

  // Each reset alone in traffic, and an access in the first cycle after it
  datapath_reset_alone_in_traffic: cover property ($past(rst_n && out_valid) && !rst_n && preset_n && adc_valid);
  register_reset_alone_in_traffic: cover property ($past(preset_n && out_valid) && !preset_n && rst_n && out_valid);
  access_after_datapath_reset: cover property (rst_n && !$past(rst_n) && preset_n && psel);
  access_after_register_reset: cover property (preset_n && !$past(preset_n) && rst_n && psel);

  // Frames on both outputs since the last datapath reset
  logic seen_x;
  logic seen_y;
  logic [31:0] cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_x <= 1'b0;
      seen_y <= 1'b0;
      cycles <= '0;
    end else begin
      seen_x <= seen_x || frame_start_x;
      seen_y <= seen_y || frame_start_y;
      if (!(seen_x && seen_y) && cycles != '1) begin
        cycles <= cycles + 1'b1;
      end
    end
  end

  frame_start_both_outputs: cover property (disable iff (!datapath_armed || !rst_n) seen_x && seen_y);
  cold_start_within_bound: cover property (disable iff (!datapath_armed || !rst_n) seen_x && seen_y && cycles <= 32'(COLD_BOUND));
  fade_detect_raised: cover property (disable iff (!datapath_armed || !rst_n) fade_detect && !$past(fade_detect));

endmodule
