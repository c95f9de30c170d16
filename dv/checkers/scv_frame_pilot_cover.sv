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

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  frame_lock_found: cover property (locked && !$past(locked));
  slip_confirmed: cover property (slip_event);
  slip_confirmed_in_lock_twice: cover property (slip_event ##[1:$] slip_event);
  lock_lost_on_pilots: cover property (lock_lost);
  pilot_error_seen: cover property (pilot_error && locked);
  interval_written_suspect: cover property (suspect && locked);
  swap_or_quadrant_realigned: cover property (realign);

endmodule
