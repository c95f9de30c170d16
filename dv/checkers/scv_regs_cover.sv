// Cover points of the register block
module scv_regs_cover (
    input logic clk,
    input logic preset_n,
    input logic error_unmapped,
    input logic error_window_in_reset,
    input logic error_window_not_ready,
    input logic error_window_strobes,
    input logic error_commit_in_reset,
    input logic error_window_refused,
    input logic error_no_answer,
    input logic error_reset_in_flight,
    input logic reserved_access,
    input logic cause_masked,
    input logic irq,
    input logic status_clear
);

  // Armed by the first edge in reset, because $past reads random history before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!preset_n) armed <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!armed || !preset_n);

  // pslverr, one cause each
  pslverr_unmapped: cover property (error_unmapped);
  pslverr_window_in_reset: cover property (error_window_in_reset);
  pslverr_window_not_ready: cover property (error_window_not_ready);
  pslverr_window_strobes: cover property (error_window_strobes);
  pslverr_commit_in_reset: cover property (error_commit_in_reset);
  pslverr_window_refused: cover property (error_window_refused);
  pslverr_no_answer: cover property (error_no_answer);
  pslverr_reset_in_flight: cover property (error_reset_in_flight);

  // Quiet space and interrupt
  reserved_offset_access: cover property (reserved_access);
  interrupt_cause_masked: cover property (cause_masked);
  interrupt_raised: cover property (irq && !$past(irq));
  interrupt_cause_cleared: cover property (status_clear);

endmodule
