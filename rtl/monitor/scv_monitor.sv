// The monitor gathers status for the register block, counts pilots, pilot errors, slips and frames,
// merges interrupt causes, and estimates the noise, SNR and LLR scale of each polarization from the
// symbols leaving the frame unit. It keeps the Jones-matrix snapshot, the constellation and
// correlation histograms and the clip and fade logs, and answers the datapath window for them.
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

  localparam int CONST_BINS = 1024;
  localparam int CORR_BINS = 256;
  localparam int BIN_COUNT_W = 32;
  localparam int SWEEP_W = 10;
  localparam int LOG_DEPTH = 64;
  localparam int LOG_FILL_W = $clog2(LOG_DEPTH) + 1;
  localparam int TIME_W = 32;
  localparam int PILOT_WINDOW = 4096;
  localparam int PILOT_SUM_W = 14;
  localparam int ROT_W = SYM_W + 2;

  // Window word addresses
  localparam logic [12:0] ADDR_HIST_SAMPLES = 13'h0500;
  localparam logic [12:0] ADDR_CLIP_STATUS = 13'h1000;
  localparam logic [12:0] ADDR_CLIP_TIME = 13'h1001;
  localparam logic [12:0] ADDR_CLIP_LENGTH = 13'h1002;
  localparam logic [12:0] ADDR_FADE_STATUS = 13'h1040;
  localparam logic [12:0] ADDR_FADE_TIME = 13'h1041;
  localparam logic [12:0] ADDR_FADE_LENGTH = 13'h1042;
  localparam int OVERFLOW_BIT = 8;

  typedef enum logic [2:0] {
    SOURCE_WORD,
    SOURCE_CONST,
    SOURCE_CORR,
    SOURCE_CLIP_TIME,
    SOURCE_CLIP_LENGTH,
    SOURCE_FADE_TIME,
    SOURCE_FADE_LENGTH
  } source_e;

  scv_status_t status;
  logic [IRQ_W-1:0] event_pulse;
  logic datapath_ready;
  logic [POLS-1:0][COUNT_W-1:0] pilot_errors;
  logic [POLS-1:0][COUNT_W-1:0] pilot_count;
  logic [COUNT_W-1:0] slip_count;
  logic [COUNT_W-1:0] frame_count;
  logic [POLS-1:0][15:0] noise_var;
  logic [POLS-1:0][15:0] signal_amplitude;
  logic [POLS-1:0][7:0] llr_scale;
  logic [POLS-1:0][15:0] snr;
  logic [POLS-1:0] sample_valid;
  logic [POLS-1:0][IQ-1:0][ROT_W-1:0] sample;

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

  // Pilot errors per window of at least PILOT_WINDOW judged pilots
  logic [POLS-1:0][PILOT_SUM_W-1:0] window_pilots;
  logic [POLS-1:0][PILOT_SUM_W-1:0] window_errors;
  logic [POLS-1:0][15:0] pilot_ber;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_pilots <= '0;
      window_errors <= '0;
      pilot_ber <= '0;
    end else begin
      for (int pol = 0; pol < POLS; pol++) begin
        logic [PILOT_SUM_W-1:0] pilots;
        logic [PILOT_SUM_W-1:0] errors;
        pilots = window_pilots[pol] + PILOT_SUM_W'(control.pilot_count[pol]);
        errors = window_errors[pol] + PILOT_SUM_W'(control.pilot_error_count[pol]);
        if (pilots >= PILOT_SUM_W'(PILOT_WINDOW)) begin
          window_pilots[pol] <= '0;
          window_errors[pol] <= '0;
          pilot_ber[pol] <= 16'(errors);
        end else begin
          window_pilots[pol] <= pilots;
          window_errors[pol] <= errors;
        end
      end
    end
  end

  // Status snapshot, one cycle behind its sources; the Jones matrix is taken on request only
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
      status.snr <= snr;
      status.pilot_ber <= pilot_ber;
      status.timestamp <= status.timestamp + 1'b1;
      if (registers.jones_capture) begin
        status.jones_valid <= 1'b1;
        status.jones_count <= status.jones_count + 1'b1;
        status.jones <= control.eq_center_tap;
      end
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
        skip |= frame_tap.flags[pol][lane].sat || frame_tap.flags[pol][lane].burst
            || frame_tap.flags[pol][lane].erased || frame_tap.flags[pol][lane].low_power;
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
        .llr_scale(llr_scale[pol]),
        .sample_valid(sample_valid[pol]),
        .sample(sample[pol])
    );

    scv_monitor_snr u_snr (
        .clk(clk),
        .rst_n(rst_n),
        .amplitude(signal_amplitude[pol]),
        .noise_var(noise_var[pol]),
        .snr(snr[pol])
    );
  end

  // Clear sweep, after rst_n and on request; the window opens when the first one ends
  logic sweep_active;
  logic [SWEEP_W-1:0] sweep_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active <= 1'b1;
      sweep_addr <= '0;
      datapath_ready <= 1'b0;
    end else if (registers.hist_clear) begin
      sweep_active <= 1'b1;
      sweep_addr   <= '0;
    end else if (sweep_active) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == '1) begin
        sweep_active   <= 1'b0;
        datapath_ready <= 1'b1;
      end
    end
  end

  // Histogram samples: lane 0 of the selected polarization after the phase is taken off
  logic bin_valid;
  logic bin_bpsk;
  logic [ROT_W-1:0] bin_abs_re;
  logic [ROT_W-1:0] bin_abs_im;
  logic [$clog2(CONST_BINS)-1:0] bin_const;
  logic update_valid;
  logic [$clog2(CONST_BINS)-1:0] update_const;
  logic [$clog2(CORR_BINS)-1:0] update_corr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bin_valid <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      bin_valid <= sample_valid[registers.hist_pol];
      update_valid <= bin_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [ROT_W-1:0] re;
    logic signed [ROT_W-1:0] im;
    logic [ROT_W:0] correlation;
    re = $signed(sample[registers.hist_pol][RE]);
    im = $signed(sample[registers.hist_pol][IM]);
    bin_bpsk   <= control.cfg.modulation == MOD_BPSK;
    bin_abs_re <= re < 0 ? -re : re;
    bin_abs_im <= im < 0 ? -im : im;
    bin_const  <= {constellation_index(im), constellation_index(re)};

    correlation = {1'b0, bin_abs_re} + {1'b0, bin_bpsk ? bin_abs_re : bin_abs_im};
    update_const <= bin_const;
    update_corr <= (correlation >> 2) > (ROT_W + 1)'(CORR_BINS - 1) ? 8'(CORR_BINS - 1)
        : 8'(correlation >> 2);
  end

  // Window decode
  logic request;
  logic request_read;
  logic [12:0] address;
  logic hist_area;
  logic const_read;
  logic corr_read;
  logic samples_read;
  logic clip_status_access;
  logic fade_status_access;
  logic clip_entry_read;
  logic fade_entry_read;
  logic clip_length_read;
  logic fade_length_read;
  logic request_ok;
  logic [LOG_FILL_W-1:0] clip_fill;
  logic [LOG_FILL_W-1:0] fade_fill;
  logic clip_overflow;
  logic fade_overflow;
  logic clip_drop;
  logic fade_drop;
  logic [2*TIME_W-1:0] clip_entry;
  logic [2*TIME_W-1:0] fade_entry;

  assign request = registers.window_req;
  assign request_read = request && !registers.window_write;
  assign address = registers.window_addr;
  assign hist_area = !address[12];
  assign const_read = request_read && !sweep_active && address[12:10] == 3'b000;
  assign corr_read = request_read && !sweep_active && address[12:8] == 5'b00100;
  assign samples_read = request_read && !sweep_active && address == ADDR_HIST_SAMPLES;
  assign clip_status_access = request && address == ADDR_CLIP_STATUS;
  assign fade_status_access = request && address == ADDR_FADE_STATUS;
  assign clip_entry_read = request_read && clip_fill != '0
      && (address == ADDR_CLIP_TIME || address == ADDR_CLIP_LENGTH);
  assign fade_entry_read = request_read && fade_fill != '0
      && (address == ADDR_FADE_TIME || address == ADDR_FADE_LENGTH);
  assign clip_length_read = clip_entry_read && address == ADDR_CLIP_LENGTH;
  assign fade_length_read = fade_entry_read && address == ADDR_FADE_LENGTH;
  assign request_ok = const_read || corr_read || samples_read || clip_status_access
      || fade_status_access || clip_entry_read || fade_entry_read;

  // A sample that meets a histogram read is taken in the next cycle instead, unless that cycle
  // brings its own sample or read. At the /2 and /4 cadences the cycle after a sample is always
  // free, so reads polled at the block period cannot starve the histograms.
  logic hist_hold;
  logic deferred;
  logic [$clog2(CONST_BINS)-1:0] deferred_const;
  logic [$clog2(CORR_BINS)-1:0] deferred_corr;
  logic hist_update;
  logic [$clog2(CONST_BINS)-1:0] hist_const;
  logic [$clog2(CORR_BINS)-1:0] hist_corr;

  assign hist_hold = request_read && hist_area;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deferred <= 1'b0;
    end else begin
      deferred <= update_valid && hist_hold && !sweep_active;
    end
  end

  always_ff @(posedge clk) begin
    deferred_const <= update_const;
    deferred_corr  <= update_corr;
  end

  assign hist_update = update_valid || deferred;
  assign hist_const  = update_valid ? update_const : deferred_const;
  assign hist_corr   = update_valid ? update_corr : deferred_corr;

  // Histograms
  logic [BIN_COUNT_W-1:0] const_data;
  logic [BIN_COUNT_W-1:0] corr_data;
  logic const_taken;
  logic [BIN_COUNT_W-1:0] hist_samples;

  scv_monitor_histogram #(
      .BINS(CONST_BINS),
      .COUNT_W(BIN_COUNT_W),
      .SWEEP_W(SWEEP_W)
  ) u_constellation (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep_active),
      .sweep_addr(sweep_addr),
      .update(hist_update),
      .hold(hist_hold),
      .update_bin(hist_const),
      .taken(const_taken),
      .read(const_read),
      .read_bin(address[9:0]),
      .read_data(const_data)
  );

  // The correlation histogram takes exactly the samples that the constellation takes.
  // verilator lint_off PINCONNECTEMPTY
  scv_monitor_histogram #(
      .BINS(CORR_BINS),
      .COUNT_W(BIN_COUNT_W),
      .SWEEP_W(SWEEP_W)
  ) u_correlation (
      .clk(clk),
      .rst_n(rst_n),
      .sweep(sweep_active),
      .sweep_addr(sweep_addr),
      .update(hist_update),
      .hold(hist_hold),
      .update_bin(hist_corr),
      .taken(),
      .read(corr_read),
      .read_bin(address[7:0]),
      .read_data(corr_data)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_ff @(posedge clk) begin
    if (!rst_n || registers.hist_clear) begin
      hist_samples <= '0;
    end else if (const_taken && hist_samples != '1) begin
      hist_samples <= hist_samples + 1'b1;
    end
  end

  // A length read takes its entry only in the cycle the register block ends the access with pready,
  // two cycles after the request. An access that preset_n cuts short never gets there, so the entry
  // stays for the read that is served after the reset.
  logic [1:0] clip_pop_wait;
  logic [1:0] fade_pop_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_pop_wait <= '0;
      fade_pop_wait <= '0;
    end else begin
      clip_pop_wait <= {clip_pop_wait[0], clip_length_read};
      fade_pop_wait <= {fade_pop_wait[0], fade_length_read};
    end
  end

  // Clip and fade logs
  scv_monitor_log #(
      .DEPTH (LOG_DEPTH),
      .TIME_W(TIME_W)
  ) u_clip_log (
      .clk(clk),
      .rst_n(rst_n),
      .active(control.clip_event),
      .time_now(status.timestamp),
      .read(clip_entry_read),
      .pop(registers.window_done && clip_pop_wait[1]),
      .clear_overflow(clip_status_access && registers.window_write
          && registers.window_wdata[OVERFLOW_BIT]),
      .fill(clip_fill),
      .overflow(clip_overflow),
      .overflow_event(clip_drop),
      .head_entry(clip_entry)
  );

  scv_monitor_log #(
      .DEPTH (LOG_DEPTH),
      .TIME_W(TIME_W)
  ) u_fade_log (
      .clk(clk),
      .rst_n(rst_n),
      .active(control.fade),
      .time_now(status.timestamp),
      .read(fade_entry_read),
      .pop(registers.window_done && fade_pop_wait[1]),
      .clear_overflow(fade_status_access && registers.window_write
          && registers.window_wdata[OVERFLOW_BIT]),
      .fill(fade_fill),
      .overflow(fade_overflow),
      .overflow_event(fade_drop),
      .head_entry(fade_entry)
  );

  // Window answer, one cycle after the request
  logic answer_ack;
  logic answer_err;
  source_e answer_source;
  logic [31:0] answer_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_ack <= 1'b0;
      answer_err <= 1'b0;
    end else begin
      answer_ack <= request && request_ok;
      answer_err <= request && !request_ok;
    end
  end

  always_ff @(posedge clk) begin
    answer_word <= '0;
    if (samples_read) begin
      answer_word <= hist_samples;
    end else if (clip_status_access && request_read) begin
      answer_word[LOG_FILL_W-1:0] <= clip_fill;
      answer_word[OVERFLOW_BIT]   <= clip_overflow;
    end else if (fade_status_access && request_read) begin
      answer_word[LOG_FILL_W-1:0] <= fade_fill;
      answer_word[OVERFLOW_BIT]   <= fade_overflow;
    end

    if (const_read) begin
      answer_source <= SOURCE_CONST;
    end else if (corr_read) begin
      answer_source <= SOURCE_CORR;
    end else if (clip_entry_read) begin
      answer_source <= address == ADDR_CLIP_TIME ? SOURCE_CLIP_TIME : SOURCE_CLIP_LENGTH;
    end else if (fade_entry_read) begin
      answer_source <= address == ADDR_FADE_TIME ? SOURCE_FADE_TIME : SOURCE_FADE_LENGTH;
    end else begin
      answer_source <= SOURCE_WORD;
    end
  end

  always_comb begin
    case (answer_source)
      SOURCE_CONST: registers.window_rdata = const_data;
      SOURCE_CORR: registers.window_rdata = corr_data;
      SOURCE_CLIP_TIME: registers.window_rdata = clip_entry[2*TIME_W-1:TIME_W];
      SOURCE_CLIP_LENGTH: registers.window_rdata = clip_entry[TIME_W-1:0];
      SOURCE_FADE_TIME: registers.window_rdata = fade_entry[2*TIME_W-1:TIME_W];
      SOURCE_FADE_LENGTH: registers.window_rdata = fade_entry[TIME_W-1:0];
      default: registers.window_rdata = answer_word;
    endcase
    if (!answer_ack) begin
      registers.window_rdata = '0;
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
      event_pulse[IRQ_LOG_OVERFLOW] <= control.sup_event[IRQ_LOG_OVERFLOW] || clip_drop
          || fade_drop;
    end
  end

  assign control.noise_var = noise_var;
  assign control.llr_scale = llr_scale;
  assign registers.status = status;
  assign registers.event_pulse = event_pulse;
  assign registers.datapath_ready = datapath_ready;
  assign registers.window_ack = answer_ack;
  assign registers.window_err = answer_err;

  // Constellation bin of one component: 16 LSB wide, 32 bins centred on zero, clamped at the edges
  function automatic logic [4:0] constellation_index(input logic signed [ROT_W-1:0] value);
    logic signed [ROT_W-5:0] coarse;
    coarse = (ROT_W - 4)'(value >>> 4);
    if (coarse < -16) begin
      return 5'd0;
    end
    if (coarse > 15) begin
      return 5'd31;
    end
    return 5'(coarse + 16);
  endfunction

endmodule
