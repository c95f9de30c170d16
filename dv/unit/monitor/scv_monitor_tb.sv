// Flat-port wrapper of the monitor for cocotb
module scv_monitor_tb
  import scv_pkg::*;
#(
    parameter int LANES = 9,
    parameter int WINDOW_LOG2 = 8
) (
    input logic clk,
    input logic rst_n,

    input logic frame_valid,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] frame_data,
    input logic [POLS-1:0][LANES-1:0][FLAGS_W-1:0] frame_flags,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] frame_phase,

    input logic modulation,
    input logic [3:0] link_state,
    input logic fade,
    input logic [IRQ_W-1:0] sup_event,
    input logic [ADC_LANES-1:0][COUNT_W-1:0] clip_count,
    input logic clip_event,
    input logic [POWER_W-1:0] power,
    input logic [15:0] agc_gain,
    input logic [FREQ_W-1:0] freq_offset,
    input logic [FREQ_W-1:0] doppler_rate,
    input logic [FREQ_W-1:0] coarse_freq,
    input logic frame_locked,
    input logic slip_event,
    input logic [POLS-1:0] pilot_event,
    input logic [POLS-1:0] pilot_error,
    input logic [POLS-1:0][1:0] pilot_count,
    input logic [POLS-1:0][1:0] pilot_error_count,
    input logic [1:0] quadrant_x,
    input logic [1:0] quadrant_y,
    input logic pol_swap,
    input logic [POLS-1:0][POLS-1:0][IQ-1:0][JONES_W-1:0] eq_center_tap,
    input logic hist_pol,
    input logic hist_clear,
    input logic jones_capture,

    output logic [POLS-1:0][15:0] noise_var,
    output logic [POLS-1:0][7:0] llr_scale,
    output logic [$bits(scv_status_t)-1:0] status,
    output logic [IRQ_W-1:0] event_pulse,
    output logic datapath_ready,

    input logic window_req,
    input logic window_write,
    input logic [12:0] window_addr,
    input logic [31:0] window_wdata,
    output logic window_ack,
    output logic window_err,
    output logic [31:0] window_rdata,
    input logic window_done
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

  scv_monitor #(
      .LANES(LANES),
      .WINDOW_LOG2(WINDOW_LOG2)
  ) u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .cpe_tap(cpe_tap.monitor),
      .frame_tap(frame_tap.monitor),
      .control(control.monitor),
      .registers(registers.datapath)
  );

  assign cpe_tap.valid = 1'b0;
  assign cpe_tap.tag = '0;
  assign cpe_tap.data = '0;
  assign cpe_tap.flags = '0;
  assign cpe_tap.phase = '0;
  assign cpe_tap.decision = '0;

  assign frame_tap.valid = frame_valid;
  assign frame_tap.tag = '0;
  assign frame_tap.data = frame_data;
  assign frame_tap.flags = frame_flags;
  assign frame_tap.phase = frame_phase;
  assign frame_tap.decision = '0;

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.modulation = scv_mod_e'(modulation);
  end
  assign control.ctrl = '0;
  assign control.link_state = scv_link_e'(link_state);
  assign control.fade = fade;
  assign control.sup_event = sup_event;
  assign control.clip_count = clip_count;
  assign control.clip_event = clip_event;
  assign control.power_valid = 1'b1;
  assign control.power = power;
  assign control.agc_gain = agc_gain;
  assign control.freq_offset = freq_offset;
  assign control.doppler_rate = doppler_rate;
  assign control.coarse_freq = coarse_freq;
  assign control.frame_locked = frame_locked;
  assign control.slip_event = slip_event;
  assign control.pilot_event = pilot_event;
  assign control.pilot_error = pilot_error;
  assign control.pilot_count = pilot_count;
  assign control.pilot_error_count = pilot_error_count;
  assign control.quadrant_x = quadrant_x;
  assign control.quadrant_y = quadrant_y;
  assign control.pol_swap = pol_swap;
  assign control.eq_center_tap = eq_center_tap;
  assign registers.hist_pol = hist_pol;
  assign registers.hist_clear = hist_clear;
  assign registers.jones_capture = jones_capture;

  assign noise_var = control.noise_var;
  assign llr_scale = control.llr_scale;
  assign status = registers.status;
  assign event_pulse = registers.event_pulse;
  assign datapath_ready = registers.datapath_ready;
  assign registers.window_req = window_req;
  assign registers.window_write = window_write;
  assign registers.window_addr = window_addr;
  assign registers.window_wdata = window_wdata;
  assign window_ack = registers.window_ack;
  assign window_err = registers.window_err;
  assign window_rdata = registers.window_rdata;
  assign registers.window_done = window_done;

endmodule
