// Window answer, event merge, histogram, log and Jones rules of the monitor
module scv_monitor_checker
  import scv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic window_req,
    input logic window_ack,
    input logic window_err,
    input logic window_done,
    input logic datapath_ready,
    input logic [IRQ_W-1:0] sup_event,
    input logic slip_event,
    input logic clip_event,
    input logic [IRQ_W-1:0] event_pulse,
    input logic log_drop,
    input logic sweep_active,
    input logic hist_hold,
    input logic hist_taken,
    input logic jones_capture,
    input logic [POLS*POLS*IQ*JONES_W-1:0] jones,
    input logic [6:0] clip_fill,
    input logic [6:0] fade_fill,
    input logic clip_take,
    input logic fade_take,
    input logic clip_overflow,
    input logic clip_clear_overflow
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  // Every window request is answered in the next cycle, once
  answer_next_cycle :
  assert property (disable iff (!armed || !rst_n) window_req |=> window_ack || window_err);

  answer_needs_request :
  assert property (disable iff (!armed || !rst_n) window_ack || window_err |-> $past(window_req));

  one_answer :
  assert property (disable iff (!armed || !rst_n) !(window_ack && window_err));

  ready_stays :
  assert property (disable iff (!armed || !rst_n) datapath_ready |=> datapath_ready);

  not_ready_in_reset :
  assert property (disable iff (!armed) !rst_n |=> !datapath_ready);

  // Event merge, one cycle
  merged_events :
  assert property (disable iff (!armed || !rst_n) $past(
      rst_n
  ) |-> event_pulse == ($past(
      sup_event
  ) | (IRQ_W'($past(
      slip_event
  )) << IRQ_SLIP) | (IRQ_W'($past(
      clip_event
  )) << IRQ_CLIP) | (IRQ_W'($past(
      log_drop
  )) << IRQ_LOG_OVERFLOW)));

  // Histogram updates stay off the RAM while it is swept or read
  no_update_in_sweep_or_read :
  assert property (disable iff (!armed || !rst_n) hist_taken |-> !sweep_active && !hist_hold);

  // Logs
  clip_fill_bound :
  assert property (disable iff (!armed || !rst_n) clip_fill <= 7'd64);

  fade_fill_bound :
  assert property (disable iff (!armed || !rst_n) fade_fill <= 7'd64);

  no_pop_when_empty :
  assert property (disable iff (!armed || !rst_n) (clip_take |-> clip_fill != '0) and (fade_take |-> fade_fill != '0));

  // An entry leaves only with the pready of the read that returned it
  pop_on_done :
  assert property (disable iff (!armed || !rst_n) clip_take || fade_take |-> window_done);

  overflow_sticky :
  assert property (disable iff (!armed || !rst_n) clip_overflow && !clip_clear_overflow |=> clip_overflow);

  // The Jones snapshot changes only on a capture request
  jones_held :
  assert property (disable iff (!armed || !rst_n) !jones_capture |=> $stable(jones));

endmodule
