// Register block and monitor joined by the register interface, with flat APB and datapath ports
module scv_monitor_apb_tb
  import scv_pkg::*;
#(
    parameter int LANES = 9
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
    input logic [2:0] pprot,
    output logic pready,
    output logic [31:0] prdata,
    output logic pslverr,
    output logic irq,

    input logic frame_valid,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] frame_data,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] frame_phase,
    input logic clip_event,
    input logic fade,
    input logic [POLS-1:0][POLS-1:0][IQ-1:0][JONES_W-1:0] eq_center_tap
);

  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) cpe_tap ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) frame_tap ();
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
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .registers(registers.regs)
  );

  scv_monitor #(
      .LANES(LANES)
  ) u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .cpe_tap(cpe_tap.monitor),
      .frame_tap(frame_tap.monitor),
      .control(control.monitor),
      .registers(registers.datapath)
  );

  // Supervisor side of the register interface
  assign registers.active = CFG_DEFAULT;
  assign registers.commit_pending = 1'b0;

  assign cpe_tap.valid = 1'b0;
  assign cpe_tap.tag = '0;
  assign cpe_tap.data = '0;
  assign cpe_tap.flags = '0;
  assign cpe_tap.phase = '0;
  assign cpe_tap.decision = '0;

  assign frame_tap.valid = frame_valid;
  assign frame_tap.tag = '0;
  assign frame_tap.data = frame_data;
  assign frame_tap.flags = '0;
  assign frame_tap.phase = frame_phase;
  assign frame_tap.decision = '0;

  assign control.cfg = CFG_DEFAULT;
  assign control.ctrl = '0;
  assign control.link_state = LINK_RESET;
  assign control.fade = fade;
  assign control.sup_event = '0;
  assign control.clip_count = '0;
  assign control.clip_event = clip_event;
  assign control.power_valid = 1'b0;
  assign control.power = '0;
  assign control.agc_gain = '0;
  assign control.freq_offset = '0;
  assign control.doppler_rate = '0;
  assign control.coarse_freq = '0;
  assign control.frame_locked = 1'b0;
  assign control.slip_event = 1'b0;
  assign control.pilot_event = '0;
  assign control.pilot_error = '0;
  assign control.pilot_count = '0;
  assign control.pilot_error_count = '0;
  assign control.quadrant_x = '0;
  assign control.quadrant_y = '0;
  assign control.pol_swap = 1'b0;
  assign control.eq_center_tap = eq_center_tap;

endmodule
