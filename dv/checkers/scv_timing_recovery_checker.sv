// Assertions on the timing recovery NCO, loop and elastic buffer
module scv_timing_recovery_checker
  import scv_pkg::*;
  import scv_timing_pkg::*;
#(
    parameter  int LANES   = 65,
    localparam int NOMINAL = LANES - 1,
    localparam int NUM_W   = $clog2(LANES + 1),
    localparam int FILL_W  = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic block_valid,
    input logic [NUM_W-1:0] block_count,
    input logic [FILL_W-1:0] fill,
    input logic out_valid,
    input logic [TAG_W-1:0] out_tag,
    input logic signed [STEP_W-1:0] step,
    input logic cold_start,
    input logic warm_start,
    input logic rate_change,
    input logic tracking,
    input logic timing_locked
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  logic [TAG_W-1:0] expected_tag;
  logic [31:0] symbols_in;
  logic [31:0] symbols_out;

  // Reference counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_tag <= '0;
      symbols_in   <= '0;
      symbols_out  <= '0;
    end else begin
      if (out_valid) begin
        expected_tag <= expected_tag + 1'b1;
      end
      symbols_in  <= symbols_in + (block_valid ? 32'(block_count) : 32'd0);
      symbols_out <= symbols_out + (out_valid ? 32'(LANES) : 32'd0);
    end
  end

  // Buffer fill bound, in the single-expression form that the formal flow reads
  fill_bound :
  assert property (@(posedge clk) disable iff (!armed) !rst_n || fill <= FILL_W'(LANES - 1));

  // Every symbol that entered has left or is carried
  symbols_conserved :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      symbols_in == symbols_out + (out_valid ? 32'(LANES) : 32'd0) + 32'(fill));

  tag_increments :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) out_valid |-> out_tag == expected_tag);

  valid_low_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !out_valid);

  count_in_range :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      block_valid |-> block_count >= NUM_W'(NOMINAL - 1) && block_count <= NUM_W'(NOMINAL + 1));

  step_in_range :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      step >= -STEP_W'(STEP_LIMIT) && step <= STEP_W'(STEP_LIMIT));

  // Interpolated blocks of the old rate never reach the buffer or the detector
  rate_change_drops :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) rate_change |-> !block_valid [* 10]);

  // The loop tracks only after a lock, and every start returns it to acquisition
  tracking_after_lock :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) $rose(tracking) |-> $past(timing_locked));

  acquiring_after_start :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) cold_start || warm_start |=> !tracking);

  unlocked_after_cold_start :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) cold_start |=> !timing_locked);

  unlocked_after_warm_start :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) warm_start |=> !timing_locked);

  unlocked_after_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |=> !timing_locked);

  // Coverage
  full_fill_emitted :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) block_valid && fill == FILL_W'(LANES - 1));
  short_block :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) block_valid && block_count == NUM_W'(NOMINAL - 1));
  long_block :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) block_valid && block_count == NUM_W'(NOMINAL + 1));
  bubble_on_valid :
  cover property (@(posedge clk) disable iff (!armed || !rst_n) block_valid ##1 !out_valid);

endmodule
