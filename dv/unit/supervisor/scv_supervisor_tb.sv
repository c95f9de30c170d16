// Register block and supervisor together, flat ports for cocotb
module scv_supervisor_tb
  import scv_pkg::*;
#(
    parameter int TIMEOUT_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic preset_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic pready,
    output logic [31:0] prdata,
    output logic pslverr,
    output logic irq,
    output logic fade_detect,

    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic power_sat,
    input logic agc_settled,
    input logic timing_locked,
    input logic cma_converged,
    input logic eq_singular,
    input logic eq_false_lock,
    input logic freq_locked,
    input logic fft_done,
    input logic frame_locked,
    input logic frame_boundary,
    input logic lock_lost,
    input logic slip_event,
    input logic [POLS-1:0] pilot_event,
    input logic [POLS-1:0] pilot_error,

    output logic [$bits(scv_cfg_t)-1:0] cfg,
    output logic [$bits(scv_ctrl_t)-1:0] ctrl,
    output logic [3:0] link_state,
    output logic fade,
    output logic [IRQ_W-1:0] sup_event,
    output logic commit_pending,
    output logic [3:0] timeout_shift
);

  scv_ctrl_if control ();
  scv_reg_if registers ();

  scv_regs #(
      .APB_ADDR_W(16)
  ) u_regs (
      .clk(clk),
      .preset_n(preset_n),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(3'b000),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .registers(registers.regs)
  );

  scv_supervisor #(
      .TIMEOUT_SHIFT(TIMEOUT_SHIFT)
  ) u_supervisor (
      .clk(clk),
      .rst_n(rst_n),
      .control(control.supervisor),
      .registers(registers.supervisor),
      .fade_detect(fade_detect)
  );

  assign control.power_sat = power_sat;

  // Datapath side of the register interface stands in for the monitor
  assign registers.status = '0;
  assign registers.event_pulse = control.sup_event;
  assign registers.datapath_ready = rst_n;
  assign registers.window_ack = 1'b0;
  assign registers.window_err = 1'b1;
  assign registers.window_rdata = '0;

  assign control.power_valid = power_valid;
  assign control.power = power;
  assign control.agc_settled = agc_settled;
  assign control.timing_locked = timing_locked;
  assign control.cma_converged = cma_converged;
  assign control.eq_singular = eq_singular;
  assign control.eq_false_lock = eq_false_lock;
  assign control.freq_locked = freq_locked;
  assign control.fft_done = fft_done;
  assign control.frame_locked = frame_locked;
  assign control.frame_boundary = frame_boundary;
  assign control.lock_lost = lock_lost;
  assign control.slip_event = slip_event;
  assign control.pilot_event = pilot_event;
  assign control.pilot_error = pilot_error;

  assign cfg = control.cfg;
  assign ctrl = control.ctrl;
  assign link_state = control.link_state;
  assign fade = control.fade;
  assign sup_event = control.sup_event;
  assign commit_pending = registers.commit_pending;
  assign timeout_shift = 4'(TIMEOUT_SHIFT);

endmodule
