// The monitor gathers status for the register block, counts pilots, pilot errors, slips and frames,
// merges interrupt causes, and estimates the noise variance, signal amplitude and LLR scale of each
// polarization from the symbols leaving the frame unit. It also answers the datapath window, where
// nothing is mapped yet.
module scv_monitor
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    parameter int MON_LANES = 4,
    parameter int WINDOW_LOG2 = 8
) (
    input logic clk,
    input logic rst_n,

    scv_sym_if.monitor  cpe_tap,
    scv_sym_if.monitor  frame_tap,
    scv_ctrl_if.monitor control,
    scv_reg_if.datapath registers
);

  scv_status_t status;
  logic [IRQ_W-1:0] event_pulse;
  logic datapath_ready;
  logic window_err;
  logic [POLS-1:0][COUNT_W-1:0] pilot_errors;
  logic [POLS-1:0][COUNT_W-1:0] pilot_count;
  logic [COUNT_W-1:0] slip_count;
  logic [COUNT_W-1:0] frame_count;
  logic [POLS-1:0][15:0] noise_var;
  logic [POLS-1:0][15:0] signal_amplitude;
  logic [POLS-1:0][7:0] llr_scale;

  logic frame_start;

  // Frame start seen on the X polarization of the frame unit's output
  always_comb begin
    frame_start = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      frame_start |= frame_tap.flags[POL_X][lane].frame_first;
    end
    frame_start &= frame_tap.valid;
  end

  // Counters, cleared by rst_n only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_errors <= '0;
      pilot_count  <= '0;
      slip_count   <= '0;
      frame_count  <= '0;
    end else begin
      // A block can hold up to three pilots, so pilots and errors are added as counts
      for (int pol = 0; pol < POLS; pol++) begin
        pilot_errors[pol] <= pilot_errors[pol] + COUNT_W'(control.pilot_error_count[pol]);
        pilot_count[pol]  <= pilot_count[pol] + COUNT_W'(control.pilot_count[pol]);
      end
      if (control.slip_event) begin
        slip_count <= slip_count + 1'b1;
      end
      if (frame_start) begin
        frame_count <= frame_count + 1'b1;
      end
    end
  end

  // Status snapshot, one cycle behind its sources
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status.link_state <= control.link_state;
      status.frame_locked <= control.frame_locked;
      status.fade <= control.fade;
      status.clip_count <= control.clip_count;
      status.power <= control.power;
      status.agc_gain <= control.agc_gain;
      status.freq_offset <= control.freq_offset;
      status.doppler_rate <= control.doppler_rate;
      status.coarse_freq <= control.coarse_freq;
      status.noise_var <= control.noise_var;
      status.pilot_errors <= pilot_errors;
      status.pilot_count <= pilot_count;
      status.signal_amplitude <= signal_amplitude;
      status.slip_count <= slip_count;
      status.frame_count <= frame_count;
      status.quadrant_x <= control.quadrant_x;
      status.quadrant_y <= control.quadrant_y;
      status.pol_swap <= control.pol_swap;
    end
  end

  // Interrupt causes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_pulse <= '0;
    end else begin
      event_pulse <= control.sup_event;
      event_pulse[IRQ_SLIP] <= control.sup_event[IRQ_SLIP] || control.slip_event;
      event_pulse[IRQ_CLIP] <= control.sup_event[IRQ_CLIP] || control.clip_event;
    end
  end

  // Histogram clear sweep has length zero until the histograms exist
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      datapath_ready <= 1'b0;
      window_err <= 1'b0;
    end else begin
      datapath_ready <= 1'b1;
      window_err <= registers.window_req;
    end
  end

  // Noise variance per polarization
  for (genvar pol = 0; pol < POLS; pol++) begin : gen_noise
    logic [MON_LANES-1:0][IQ-1:0][SYM_W-1:0] data;
    logic [MON_LANES-1:0][PHASE_W-1:0] phase;
    logic skip;

    always_comb begin
      skip = 1'b0;
      for (int lane = 0; lane < MON_LANES; lane++) begin
        data[lane]  = frame_tap.data[pol][lane][0];
        phase[lane] = frame_tap.phase[pol][lane];
        skip |= frame_tap.flags[pol][lane].sat || frame_tap.flags[pol][lane].erased
            || frame_tap.flags[pol][lane].low_power;
      end
    end

    scv_monitor_noise #(
        .MON_LANES  (MON_LANES),
        .WINDOW_LOG2(WINDOW_LOG2)
    ) u_noise (
        .clk(clk),
        .rst_n(rst_n),
        .valid(frame_tap.valid),
        .skip(skip),
        .bpsk(control.cfg.modulation == MOD_BPSK),
        .data(data),
        .phase(phase),
        .noise_var(noise_var[pol]),
        .signal_amplitude(signal_amplitude[pol]),
        .llr_scale(llr_scale[pol])
    );
  end

  assign control.noise_var = noise_var;
  assign control.llr_scale = llr_scale;
  assign registers.status = status;
  assign registers.event_pulse = event_pulse;
  assign registers.datapath_ready = datapath_ready;
  assign registers.window_ack = 1'b0;
  assign registers.window_err = window_err;
  assign registers.window_rdata = '0;

endmodule
