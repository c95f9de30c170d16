// Cover points of the equalizer's detectors
module scv_pol_demux_cover (
    input logic clk,
    input logic rst_n,
    input logic verdict,
    input logic false_lock_window,
    input logic singular_window,
    input logic false_lock,
    input logic singular
);

  // Armed by the first edge in reset, because $past reads random history before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!armed || !rst_n);

  // A window whose averaged correlation lies near the identity while the decisions are poor
  false_lock_window_judged: cover property (verdict && false_lock_window);
  singular_window_judged: cover property (verdict && singular_window);
  false_lock_flagged: cover property (false_lock && !$past(false_lock));
  singular_flagged: cover property (singular && !$past(singular));

endmodule
