// Cover points of the frame and pilot unit
module scv_frame_pilot_cover (
    input logic clk,
    input logic rst_n,
    input logic locked,
    input logic slip_event,
    input logic lock_lost,
    input logic pilot_error,
    input logic suspect,
    input logic realign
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

  frame_lock_found: cover property (locked && !$past(locked));
  slip_confirmed: cover property (slip_event);
  slip_confirmed_in_lock_twice: cover property (slip_event ##[1:$] slip_event);
  lock_lost_on_pilots: cover property (lock_lost);
  pilot_error_seen: cover property (pilot_error && locked);
  interval_written_suspect: cover property (suspect && locked);
  swap_or_quadrant_realigned: cover property (realign);

endmodule
