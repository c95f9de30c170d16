// Cover points of the monitor
module scv_monitor_cover (
    input logic clk,
    input logic rst_n,
    input logic update,
    input logic hist_read,
    input logic sweep,
    input logic window_refused,
    input logic clip_overflow,
    input logic fade_overflow,
    input logic jones_capture,
    input logic fade_entry,
    input logic clip_entry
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

  // Histogram update against a window read and the clear sweep
  hist_update_meets_read: cover property (update && hist_read && !sweep);
  hist_update_meets_sweep: cover property (update && sweep);
  hist_read_during_sweep: cover property (hist_read && sweep);
  clear_sweep_done: cover property (sweep ##1 !sweep);
  window_access_refused: cover property (window_refused);

  // Logs and snapshot
  clip_log_overflow: cover property (clip_overflow && !$past(clip_overflow));
  fade_log_overflow: cover property (fade_overflow && !$past(fade_overflow));
  clip_logged: cover property (clip_entry);
  fade_logged: cover property (fade_entry);
  jones_snapshot: cover property (jones_capture);

endmodule
