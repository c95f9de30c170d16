// APB4 register block: shadow configuration, committed set, status readouts, interrupt and the
// datapath window. Every access is decoded in its first access cycle and completes one cycle later
// with a registered pready. Status is read from the monitor's snapshot and from our own copy of the
// supervisor's outputs, both one cycle behind their sources, so that one read never mixes two
// cycles. Accesses to the upper half of the map go to the datapath as one window request, whose
// answer comes back in the following cycle. The block runs on preset_n, and rst_n closes the
// window, refuses commits and clears the status copy.
module scv_regs #(
    parameter int APB_ADDR_W = 16
) (
    input logic clk,
    input logic preset_n,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    // Protection type is not checked, every access is served alike.
    // verilator lint_off UNUSEDSIGNAL
    input logic [2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic pready,
    output logic [31:0] prdata,
    output logic pslverr,

    output logic irq,

    scv_reg_if.regs registers
);

  import scv_pkg::*;

  localparam int WINDOW_W = APB_ADDR_W - 3;

  // Register offsets
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_CONTROL = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] ADDR_CFG_MODE = 16'h0020;
  localparam logic [15:0] ADDR_CFG_SKEW = 16'h0024;
  localparam logic [15:0] ADDR_CFG_LOOP = 16'h0028;
  localparam logic [15:0] ADDR_CFG_LOS = 16'h002C;
  localparam logic [15:0] ADDR_CFG_LOS_FLOOR = 16'h0030;
  localparam logic [15:0] ADDR_CFG_SLIP_RATE = 16'h0034;
  localparam logic [15:0] ADDR_CFG_DOPPLER = 16'h0038;
  localparam logic [15:0] ADDR_ACTIVE_MODE = 16'h0040;
  localparam logic [15:0] ADDR_ACTIVE_SKEW = 16'h0044;
  localparam logic [15:0] ADDR_ACTIVE_LOOP = 16'h0048;
  localparam logic [15:0] ADDR_ACTIVE_LOS = 16'h004C;
  localparam logic [15:0] ADDR_ACTIVE_LOS_FLOOR = 16'h0050;
  localparam logic [15:0] ADDR_ACTIVE_SLIP_RATE = 16'h0054;
  localparam logic [15:0] ADDR_ACTIVE_DOPPLER = 16'h0058;
  localparam logic [15:0] ADDR_CLIP_COUNT_X = 16'h0080;
  localparam logic [15:0] ADDR_CLIP_COUNT_Y = 16'h0084;
  localparam logic [15:0] ADDR_POWER = 16'h0088;
  localparam logic [15:0] ADDR_AGC_GAIN = 16'h008C;
  localparam logic [15:0] ADDR_FREQ_OFFSET = 16'h0090;
  localparam logic [15:0] ADDR_DOPPLER_RATE = 16'h0094;
  localparam logic [15:0] ADDR_COARSE_FREQ = 16'h0098;
  localparam logic [15:0] ADDR_NOISE_VAR = 16'h009C;
  localparam logic [15:0] ADDR_PILOT_ERRORS = 16'h00A0;
  localparam logic [15:0] ADDR_FRAME_COUNTS = 16'h00A4;
  localparam logic [15:0] ADDR_FRAME_ALIGN = 16'h00A8;
  localparam logic [15:0] ADDR_PILOT_COUNTS = 16'h00AC;
  localparam logic [15:0] ADDR_SIGNAL_AMPLITUDE = 16'h00B0;
  localparam logic [15:0] ADDR_SNR = 16'h00B4;
  localparam logic [15:0] ADDR_PILOT_BER = 16'h00B8;
  localparam logic [15:0] ADDR_TIME = 16'h00BC;
  localparam logic [15:0] ADDR_JONES_CONTROL = 16'h0100;
  localparam logic [15:0] ADDR_JONES_STATUS = 16'h0104;
  localparam logic [15:0] ADDR_JONES_XX = 16'h0110;
  localparam logic [15:0] ADDR_JONES_XY = 16'h0114;
  localparam logic [15:0] ADDR_JONES_YX = 16'h0118;
  localparam logic [15:0] ADDR_JONES_YY = 16'h011C;
  localparam logic [15:0] ADDR_HIST_COMMAND = 16'h01C0;
  localparam logic [15:0] ADDR_HIST_CONTROL = 16'h01C4;

  // Offsets of this range without a register read zero, ignore writes and give no error
  localparam logic [15:0] RESERVED_BASE = 16'h0100;
  localparam logic [15:0] RESERVED_END = 16'h0200;

  localparam logic [31:0] ID_VALUE = 32'h5343_5644;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

  // Doppler-rate window exponents that the frequency estimator supports
  localparam logic [4:0] DOPPLER_WINDOW_MIN = 5'd13;
  localparam logic [4:0] DOPPLER_WINDOW_MAX = 5'd26;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_REQUEST,
    APB_WAIT,
    APB_DONE
  } apb_state_e;

  apb_state_e state;
  scv_cfg_t shadow;
  scv_cfg_t committed;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic commit;
  logic hist_pol;
  logic hist_clear;
  logic jones_capture;
  logic window_req;
  logic window_write;
  logic [WINDOW_W-1:0] window_addr;
  logic [31:0] window_wdata;
  logic window_done;
  scv_cfg_t active_snapshot;
  logic pending_snapshot;

  logic access;
  logic [15:0] offset;
  logic in_window;
  logic window_open;
  logic write_now;
  logic commit_write;
  logic commit_refused;
  logic [IRQ_W-1:0] irq_bit_enable;
  logic [POWER_W-1:0] floor_bit_enable;
  logic mapped;
  logic [31:0] read_value;
  logic [IRQ_W-1:0] irq_clear;

  // Decode
  assign access = psel && penable && state == APB_IDLE;
  assign in_window = paddr[APB_ADDR_W-1];
  assign offset = 16'({paddr[APB_ADDR_W-2:2], 2'b00});
  assign window_open = rst_n && registers.datapath_ready && !(pwrite && pstrb != 4'hF);
  assign write_now = access && pwrite && !in_window;
  assign commit_write = write_now && offset == ADDR_CONTROL && pstrb[0] && pwdata[0];
  assign commit_refused = commit_write && !rst_n;

  always_comb begin
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      irq_bit_enable[bit_index] = pstrb[bit_index/8];
    end
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      floor_bit_enable[bit_index] = pstrb[bit_index/8];
    end
  end

  // Field packing, one layout for shadow (view 0) and active (view 1)
  scv_cfg_t [1:0] view;
  logic [1:0][31:0] mode_word;
  logic [1:0][31:0] skew_word;
  logic [1:0][31:0] loop_word;
  logic [1:0][31:0] los_word;
  logic [1:0][31:0] floor_word;
  logic [1:0][31:0] slip_word;
  logic [1:0][31:0] doppler_word;

  assign view = {active_snapshot, shadow};

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      mode_word[index] = '0;
      mode_word[index][1:0] = view[index].rate;
      mode_word[index][4] = view[index].modulation;
      mode_word[index][5] = view[index].diff_decode;
      mode_word[index][11:8] = view[index].cpe_n;
      mode_word[index][15:12] = view[index].frame_miss_limit;

      skew_word[index] = '0;
      for (int lane = 0; lane < ADC_LANES; lane++) begin
        skew_word[index][4*lane+:4] = view[index].skew_int[lane];
        skew_word[index][16+2*lane+:2] = view[index].skew_frac[lane];
      end

      loop_word[index] = '0;
      loop_word[index][7:0] = view[index].agc_target;
      loop_word[index][11:8] = view[index].timing_gain;
      loop_word[index][15:12] = view[index].cma_step;
      loop_word[index][19:16] = view[index].dd_step;
      loop_word[index][23:20] = view[index].freq_gain;
      loop_word[index][31:24] = view[index].bpsk_gate;

      los_word[index] = '0;
      los_word[index][5:0] = view[index].los_drop;
      los_word[index][13:8] = view[index].los_rise;
      los_word[index][23:16] = view[index].los_blocks;
      los_word[index][29:24] = view[index].los_return;

      floor_word[index] = '0;
      floor_word[index][POWER_W-1:0] = view[index].los_floor;

      slip_word[index] = '0;
      slip_word[index][3:0] = view[index].slip_rate_window;
      slip_word[index][15:8] = view[index].slip_rate_limit;

      doppler_word[index] = '0;
      doppler_word[index][4:0] = view[index].doppler_window;
    end
  end

  // Read mux, also gives the mapped flag
  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    case (offset)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_VERSION: read_value = VERSION_VALUE;
      ADDR_CONTROL: read_value = '0;
      ADDR_STATUS: begin
        read_value[3:0] = registers.status.link_state;
        read_value[4]   = registers.status.frame_locked;
        read_value[5]   = registers.status.fade;
        read_value[8]   = pending_snapshot;
        read_value[9]   = registers.datapath_ready;
      end
      ADDR_IRQ_STATUS: read_value[IRQ_W-1:0] = irq_status;
      ADDR_IRQ_ENABLE: read_value[IRQ_W-1:0] = irq_enable;
      ADDR_CFG_MODE: read_value = mode_word[0];
      ADDR_CFG_SKEW: read_value = skew_word[0];
      ADDR_CFG_LOOP: read_value = loop_word[0];
      ADDR_CFG_LOS: read_value = los_word[0];
      ADDR_CFG_LOS_FLOOR: read_value = floor_word[0];
      ADDR_CFG_SLIP_RATE: read_value = slip_word[0];
      ADDR_CFG_DOPPLER: read_value = doppler_word[0];
      ADDR_ACTIVE_MODE: read_value = mode_word[1];
      ADDR_ACTIVE_SKEW: read_value = skew_word[1];
      ADDR_ACTIVE_LOOP: read_value = loop_word[1];
      ADDR_ACTIVE_LOS: read_value = los_word[1];
      ADDR_ACTIVE_LOS_FLOOR: read_value = floor_word[1];
      ADDR_ACTIVE_SLIP_RATE: read_value = slip_word[1];
      ADDR_ACTIVE_DOPPLER: read_value = doppler_word[1];
      ADDR_CLIP_COUNT_X:
      read_value = {registers.status.clip_count[LANE_XQ], registers.status.clip_count[LANE_XI]};
      ADDR_CLIP_COUNT_Y:
      read_value = {registers.status.clip_count[LANE_YQ], registers.status.clip_count[LANE_YI]};
      ADDR_POWER: read_value[POWER_W-1:0] = registers.status.power;
      ADDR_AGC_GAIN: read_value[15:0] = registers.status.agc_gain;
      ADDR_FREQ_OFFSET: read_value = 32'($signed(registers.status.freq_offset));
      ADDR_DOPPLER_RATE: read_value = 32'($signed(registers.status.doppler_rate));
      ADDR_COARSE_FREQ: read_value = 32'($signed(registers.status.coarse_freq));
      ADDR_NOISE_VAR:
      read_value = {registers.status.noise_var[POL_Y], registers.status.noise_var[POL_X]};
      ADDR_PILOT_ERRORS:
      read_value = {registers.status.pilot_errors[POL_Y], registers.status.pilot_errors[POL_X]};
      ADDR_FRAME_COUNTS: read_value = {registers.status.frame_count, registers.status.slip_count};
      ADDR_FRAME_ALIGN: begin
        read_value[1:0] = registers.status.quadrant_x;
        read_value[3:2] = registers.status.quadrant_y;
        read_value[4]   = registers.status.pol_swap;
      end
      ADDR_PILOT_COUNTS:
      read_value = {registers.status.pilot_count[POL_Y], registers.status.pilot_count[POL_X]};
      ADDR_SIGNAL_AMPLITUDE:
      read_value = {
        registers.status.signal_amplitude[POL_Y], registers.status.signal_amplitude[POL_X]
      };
      ADDR_SNR: read_value = {registers.status.snr[POL_Y], registers.status.snr[POL_X]};
      ADDR_PILOT_BER:
      read_value = {registers.status.pilot_ber[POL_Y], registers.status.pilot_ber[POL_X]};
      ADDR_TIME: read_value = registers.status.timestamp;
      ADDR_JONES_CONTROL: read_value = '0;
      ADDR_JONES_STATUS: begin
        read_value[0] = registers.status.jones_valid;
        read_value[15:8] = registers.status.jones_count;
      end
      ADDR_JONES_XX: read_value = jones_word(registers.status.jones[POL_X][POL_X]);
      ADDR_JONES_XY: read_value = jones_word(registers.status.jones[POL_X][POL_Y]);
      ADDR_JONES_YX: read_value = jones_word(registers.status.jones[POL_Y][POL_X]);
      ADDR_JONES_YY: read_value = jones_word(registers.status.jones[POL_Y][POL_Y]);
      ADDR_HIST_COMMAND: read_value = '0;
      ADDR_HIST_CONTROL: read_value[0] = hist_pol;
      default: mapped = offset >= RESERVED_BASE && offset < RESERVED_END;
    endcase
  end

  // APB handshake
  always_ff @(posedge clk) begin
    if (!preset_n) begin
      state <= APB_IDLE;
      pready <= 1'b0;
      pslverr <= 1'b0;
      prdata <= '0;
      window_req <= 1'b0;
      window_write <= 1'b0;
      window_addr <= '0;
      window_wdata <= '0;
      window_done <= 1'b0;
    end else begin
      pready <= 1'b0;
      pslverr <= 1'b0;
      prdata <= '0;
      window_req <= 1'b0;
      window_done <= 1'b0;
      case (state)
        APB_IDLE: begin
          if (access && in_window && window_open) begin
            state <= APB_REQUEST;
            window_req <= 1'b1;
            window_write <= pwrite;
            window_addr <= paddr[APB_ADDR_W-2:2];
            window_wdata <= pwdata;
          end else if (access) begin
            state   <= APB_DONE;
            pready  <= 1'b1;
            pslverr <= in_window || !mapped || commit_refused;
            prdata  <= (pwrite || in_window) ? '0 : read_value;
          end
        end
        APB_REQUEST: begin
          state <= APB_WAIT;
        end
        APB_WAIT: begin
          // A missing answer, or a datapath reset in flight, ends the access with an error.
          state   <= APB_DONE;
          pready  <= 1'b1;
          pslverr <= registers.window_err || !registers.window_ack || !rst_n;
          prdata  <= (window_write || !registers.window_ack) ? '0 : registers.window_rdata;
          window_done <= registers.window_ack && rst_n;
        end
        default: begin
          state <= APB_IDLE;
        end
      endcase
    end
  end

  // Status copy of the supervisor. It belongs with the datapath's status, so rst_n clears it in
  // step with the monitor's snapshot and preset_n leaves it running.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_snapshot  <= CFG_DEFAULT;
      pending_snapshot <= 1'b0;
    end else begin
      active_snapshot  <= registers.active;
      pending_snapshot <= registers.commit_pending;
    end
  end

  // Shadow configuration
  always_ff @(posedge clk) begin
    if (!preset_n) begin
      shadow <= CFG_DEFAULT;
    end else if (write_now) begin
      case (offset)
        ADDR_CFG_MODE: begin
          if (pstrb[0] && pwdata[1:0] != 2'd3) begin
            shadow.rate <= scv_rate_e'(pwdata[1:0]);
          end
          if (pstrb[0]) begin
            shadow.modulation  <= scv_mod_e'(pwdata[4]);
            shadow.diff_decode <= pwdata[5];
          end
          if (pstrb[1] && pwdata[11:8] >= 4'(CPE_N_MIN) && pwdata[11:8] <= 4'(CPE_N_MAX)) begin
            shadow.cpe_n <= pwdata[11:8];
          end
          if (pstrb[1]) begin
            shadow.frame_miss_limit <= pwdata[15:12];
          end
        end
        ADDR_CFG_SKEW: begin
          for (int lane = 0; lane < ADC_LANES; lane++) begin
            if (pstrb[lane/2]) begin
              shadow.skew_int[lane] <= pwdata[4*lane+:4];
            end
            if (pstrb[2]) begin
              shadow.skew_frac[lane] <= pwdata[16+2*lane+:2];
            end
          end
        end
        ADDR_CFG_LOOP: begin
          if (pstrb[0] && pwdata[7:0] >= 8'(AGC_TARGET_MIN) && pwdata[7:0] <= 8'(AGC_TARGET_MAX)) begin
            shadow.agc_target <= pwdata[7:0];
          end
          if (pstrb[1] && pwdata[11:8] >= 4'(TIMING_GAIN_MIN) && pwdata[11:8] <= 4'(TIMING_GAIN_MAX)) begin
            shadow.timing_gain <= pwdata[11:8];
          end
          if (pstrb[1] && pwdata[15:12] >= 4'(CMA_STEP_MIN) && pwdata[15:12] <= 4'(CMA_STEP_MAX)) begin
            shadow.cma_step <= pwdata[15:12];
          end
          if (pstrb[2] && pwdata[19:16] >= 4'(DD_STEP_MIN) && pwdata[19:16] <= 4'(DD_STEP_MAX)) begin
            shadow.dd_step <= pwdata[19:16];
          end
          if (pstrb[2] && pwdata[23:20] >= 4'(FREQ_GAIN_MIN) && pwdata[23:20] <= 4'(FREQ_GAIN_MAX)) begin
            shadow.freq_gain <= pwdata[23:20];
          end
          if (pstrb[3] && pwdata[31:24] >= 8'(BPSK_GATE_MIN) && pwdata[31:24] <= 8'(BPSK_GATE_MAX)) begin
            shadow.bpsk_gate <= pwdata[31:24];
          end
        end
        ADDR_CFG_LOS: begin
          if (pstrb[0]) begin
            shadow.los_drop <= pwdata[5:0];
          end
          if (pstrb[1]) begin
            shadow.los_rise <= pwdata[13:8];
          end
          if (pstrb[2]) begin
            shadow.los_blocks <= pwdata[23:16];
          end
          if (pstrb[3]) begin
            shadow.los_return <= pwdata[29:24];
          end
        end
        ADDR_CFG_LOS_FLOOR: begin
          shadow.los_floor <= (shadow.los_floor & ~floor_bit_enable)
              | (pwdata[POWER_W-1:0] & floor_bit_enable);
        end
        ADDR_CFG_SLIP_RATE: begin
          if (pstrb[0]) begin
            shadow.slip_rate_window <= pwdata[3:0];
          end
          if (pstrb[1]) begin
            shadow.slip_rate_limit <= pwdata[15:8];
          end
        end
        ADDR_CFG_DOPPLER: begin
          if (pstrb[0] && pwdata[4:0] >= DOPPLER_WINDOW_MIN && pwdata[4:0] <= DOPPLER_WINDOW_MAX) begin
            shadow.doppler_window <= pwdata[4:0];
          end
        end
        default: ;
      endcase
    end
  end

  // Commit request and the committed set
  always_ff @(posedge clk) begin
    if (!preset_n) begin
      commit <= 1'b0;
      committed <= CFG_DEFAULT;
    end else begin
      commit <= commit_write && rst_n;
      if (commit_write && rst_n) begin
        committed <= shadow;
      end
    end
  end

  // Monitor controls and requests
  always_ff @(posedge clk) begin
    if (!preset_n) begin
      hist_pol <= 1'b0;
      hist_clear <= 1'b0;
      jones_capture <= 1'b0;
    end else begin
      hist_clear <= write_now && offset == ADDR_HIST_COMMAND && pstrb[0] && pwdata[0];
      jones_capture <= write_now && offset == ADDR_JONES_CONTROL && pstrb[0] && pwdata[0];
      if (write_now && offset == ADDR_HIST_CONTROL && pstrb[0]) begin
        hist_pol <= pwdata[0];
      end
    end
  end

  // Interrupt status, mask and line
  assign irq_clear = (write_now && offset == ADDR_IRQ_STATUS)
      ? pwdata[IRQ_W-1:0] & irq_bit_enable : '0;

  always_ff @(posedge clk) begin
    if (!preset_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq <= 1'b0;
    end else begin
      // A cause that arrives with its own clear stays set.
      irq_status <= (irq_status & ~irq_clear) | registers.event_pulse;
      if (write_now && offset == ADDR_IRQ_ENABLE) begin
        irq_enable <= (irq_enable & ~irq_bit_enable) | (pwdata[IRQ_W-1:0] & irq_bit_enable);
      end
      irq <= |(irq_status & irq_enable);
    end
  end

  assign registers.shadow = shadow;
  assign registers.committed = committed;
  assign registers.commit = commit;
  assign registers.hist_pol = hist_pol;
  assign registers.hist_clear = hist_clear;
  assign registers.jones_capture = jones_capture;
  assign registers.window_req = window_req;
  assign registers.window_write = window_write;
  assign registers.window_addr = window_addr;
  assign registers.window_wdata = window_wdata;
  assign registers.window_done = window_done;

  // One Jones coefficient, real part in the low half and imaginary in the high, sign-extended
  function automatic logic [31:0] jones_word(input logic [IQ-1:0][JONES_W-1:0] coefficient);
    return {16'($signed(coefficient[IM])), 16'($signed(coefficient[RE]))};
  endfunction

endmodule
