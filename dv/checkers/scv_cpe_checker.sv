// Block timing, tags and error gating of the carrier-phase estimator
module scv_cpe_checker
  import scv_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic out_valid,
    input logic [TAG_W-1:0] out_tag,
    input scv_flags_t [POLS-1:0][LANES-1:0] out_flags,
    input logic err_block_valid,
    input logic [TAG_W-1:0] err_tag,
    input logic [POLS-1:0][LANES-1:0] err_valid
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam int ERR_AFTER_OUT = CPE_ERR_LAT - CPE_LAT;

  logic [POLS-1:0][LANES-1:0] out_skipped;
  logic out_seen;
  logic [TAG_W-1:0] last_out_tag;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        out_skipped[p][i] = out_flags[p][i].sat || out_flags[p][i].burst;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_seen <= 1'b0;
      last_out_tag <= '0;
    end else if (out_valid) begin
      out_seen <= 1'b1;
      last_out_tag <= out_tag;
    end
  end

  // Fixed latencies
  out_follows_in :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) in_valid |-> ##CPE_LAT out_valid);

  no_out_without_in :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !in_valid |-> ##CPE_LAT !out_valid);

  err_follows_in :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) in_valid |-> ##CPE_ERR_LAT err_block_valid);

  no_err_without_in :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      !in_valid |-> ##CPE_ERR_LAT !err_block_valid);

  // Tags
  property out_tag_kept_p;
    logic [TAG_W-1:0] tag;
    @(posedge clk) disable iff (!armed || !rst_n) (in_valid,
    tag = in_tag
    ) |-> ##CPE_LAT out_tag == tag;
  endproperty

  property err_tag_kept_p;
    logic [TAG_W-1:0] tag;
    @(posedge clk) disable iff (!armed || !rst_n) (in_valid,
    tag = in_tag
    ) |-> ##CPE_ERR_LAT err_tag == tag;
  endproperty

  out_tag_kept :
  assert property (out_tag_kept_p);

  err_tag_kept :
  assert property (err_tag_kept_p);

  out_tag_continues :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      out_valid && out_seen |-> out_tag == last_out_tag + 1'b1);

  // No error for a saturated or burst-flagged symbol
  err_gated_by_sat_or_burst :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) err_block_valid |-> (err_valid & $past(
      out_skipped, ERR_AFTER_OUT
  )) == '0);

endmodule
