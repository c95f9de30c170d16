// Window answer and event merge rules of the monitor
module scv_monitor_checker
  import scv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic window_req,
    input logic window_ack,
    input logic window_err,
    input logic datapath_ready,
    input logic [IRQ_W-1:0] sup_event,
    input logic slip_event,
    input logic clip_event,
    input logic [IRQ_W-1:0] event_pulse
);

  default clocking cb @(posedge clk);
  endclocking

  // Every window request is answered in the next cycle, once
  answer_next_cycle :
  assert property (disable iff (!rst_n) window_req |=> window_ack || window_err);

  answer_needs_request :
  assert property (disable iff (!rst_n) window_ack || window_err |-> $past(window_req));

  one_answer :
  assert property (disable iff (!rst_n) !(window_ack && window_err));

  ready_stays :
  assert property (disable iff (!rst_n) datapath_ready |=> datapath_ready);

  not_ready_in_reset :
  assert property (!rst_n |=> !datapath_ready);

  // Event merge, one cycle
  merged_events :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) |-> event_pulse == ($past(
      sup_event
  ) | (IRQ_W'($past(
      slip_event
  )) << IRQ_SLIP) | (IRQ_W'($past(
      clip_event
  )) << IRQ_CLIP)));

endmodule
