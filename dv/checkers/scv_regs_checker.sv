// APB4 protocol and interrupt rules of the register block
module scv_regs_checker
  import scv_pkg::*;
(
    input logic clk,
    input logic preset_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [IRQ_W-1:0] irq_status,
    input logic [IRQ_W-1:0] irq_enable,
    input logic [IRQ_W-1:0] event_pulse,
    input logic window_req,
    input logic window_done,
    input logic commit,
    input logic hist_clear,
    input logic jones_capture
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!preset_n) armed <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  // Requester side
  setup_then_access :
  assert property (disable iff (!armed || !preset_n) psel && !penable |=> psel && penable);

  access_held :
  assert property (disable iff (!armed || !preset_n) psel && penable && !pready
      |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // Completer side
  ready_in_access :
  assert property (disable iff (!armed || !preset_n) pready |-> psel && penable);

  error_only_with_ready :
  assert property (disable iff (!armed || !preset_n) pslverr |-> pready);

  ready_one_cycle :
  assert property (disable iff (!armed || !preset_n) pready |=> !pready);

  nothing_in_reset :
  assert property (disable iff (!armed) !preset_n |=> !pready && !window_req && !commit);

  // Monitor requests are one-cycle pulses, each from one write
  requests_one_cycle :
  assert property (disable iff (!armed || !preset_n) (hist_clear |=> !hist_clear)
      and (jones_capture |=> !jones_capture));

  requests_need_write :
  assert property (disable iff (!armed || !preset_n) hist_clear || jones_capture |-> $past(
      psel && penable && pwrite
  ));

  no_request_in_reset :
  assert property (disable iff (!armed) !preset_n |=> !hist_clear && !jones_capture);

  window_request_one_cycle :
  assert property (disable iff (!armed || !preset_n) window_req |=> !window_req);

  // Completion marks only the pready of an answered window access
  window_done_with_ready :
  assert property (disable iff (!armed || !preset_n) window_done |-> pready && !pslverr);

  window_done_after_request :
  assert property (disable iff (!armed || !preset_n) window_done |-> $past(
      window_req, 2
  ));

  // Interrupt status: a cause always lands, even against its own clear
  cause_sets_status :
  assert property (disable iff (!armed || !preset_n) |event_pulse |=> (irq_status & $past(
      event_pulse
  )) == $past(
      event_pulse
  ));

  line_follows_mask :
  assert property (disable iff (!armed || !preset_n) $past(
      preset_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ));

endmodule
