// Polarization demultiplexer: a 2x2 butterfly of complex 9-tap T/2 filters that separates the
// polarizations and equalizes them. The taps adapt by CMA (with a square-law term in BPSK) during
// acquisition and by the DD error of the cpe during tracking, from gradients of a few lanes per
// cycle averaged over 8-cycle periods.
// DD errors come back much later and are paired with the stored tap-input windows by tag and lane.
module scv_pol_demux
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
#(
    parameter int LANES = 65,
    parameter int GRAD_LANES = (LANES >= 33) ? 8 : 2
) (
    input logic clk,
    input logic rst_n,
    scv_sym_if.sink in,
    scv_sym_if.source out,
    scv_dd_err_if.sink dd_err,
    scv_ctrl_if.pol_demux control
);

  localparam int EXT = HIST_SAMPLES + 2 * LANES;
  localparam int EXT_SYMBOLS = HIST_SYMBOLS + LANES;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORD_W = META_W + GRAD_LANES * (1 + WINDOW_W);
  localparam int YWORD_W = GRAD_LANES * SYMBOL_W;

  if (MAX_FACTOR * GRAD_LANES > LANES) begin : g_lanes_check
    $error("4 * GRAD_LANES must not exceed LANES");
  end

  // Mode and control
  logic [1:0] factor_code;
  logic bpsk;
  logic seed;
  logic restart;

  assign factor_code = rate_code(control.cfg.rate);
  assign bpsk = control.cfg.modulation == MOD_BPSK;
  assign seed = control.ctrl.cold_start || control.ctrl.eq_reseed;
  assign restart = seed || control.ctrl.warm_start;

  // Input capture and symbol history
  logic capture_valid;
  logic [TAG_W-1:0] block_tag;
  logic [POLS-1:0][2*LANES-1:0][IQ-1:0][SAMPLE_W-1:0] block_z;
  logic [POLS-1:0][2*LANES-1:0][DATA_SUM_W-1:0] block_sum;
  logic [POLS-1:0][LANES-1:0][1:0] block_flags;
  logic [POLS-1:0][HIST_SAMPLES-1:0][IQ-1:0][SAMPLE_W-1:0] hist_z;
  logic [POLS-1:0][HIST_SAMPLES-1:0][DATA_SUM_W-1:0] hist_sum;
  logic [POLS-1:0][HIST_SYMBOLS-1:0][1:0] hist_flags;
  logic [POLS-1:0][OLDER_SYMBOLS-1:0] older_sat;
  logic [POLS-1:0][EXT-1:0][IQ-1:0][SAMPLE_W-1:0] ext_z;
  logic [POLS-1:0][EXT-1:0][DATA_SUM_W-1:0] ext_sum;
  logic [POLS-1:0][EXT_SYMBOLS-1:0][1:0] ext_flags;
  scv_flags_t [POLS-1:0][LANES-1:0] capture_flags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else begin
      capture_valid <= in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_tag <= '0;
      block_z <= '0;
      block_sum <= '0;
      block_flags <= '0;
      hist_z <= '0;
      hist_sum <= '0;
      hist_flags <= '0;
      older_sat <= '0;
    end else if (in.valid) begin
      block_tag <= in.tag;
      for (int p = 0; p < POLS; p++) begin
        hist_z[p] <= block_z[p][2*LANES-1-:HIST_SAMPLES];
        hist_sum[p] <= block_sum[p][2*LANES-1-:HIST_SAMPLES];
        hist_flags[p] <= block_flags[p][LANES-1-:HIST_SYMBOLS];
        for (int s = 0; s < OLDER_SYMBOLS; s++) begin
          older_sat[p][s] <= block_flags[p][LANES-HIST_SYMBOLS-OLDER_SYMBOLS+s][0];
        end
        block_z[p] <= in.data[p];
        for (int s = 0; s < 2 * LANES; s++) begin
          block_sum[p][s] <= $signed(in.data[p][s/2][s%2][RE]) + $signed(in.data[p][s/2][s%2][IM]);
        end
        for (int j = 0; j < LANES; j++) begin
          block_flags[p][j] <= {in.flags[p][j].low_power, in.flags[p][j].sat};
        end
      end
    end
  end

  for (genvar p = 0; p < POLS; p++) begin : g_ext
    assign ext_z[p] = {block_z[p], hist_z[p]};
    assign ext_sum[p] = {block_sum[p], hist_sum[p]};
    assign ext_flags[p] = {block_flags[p], hist_flags[p]};
  end

  // Burst symbols
  // A clip on both polarizations of one symbol or of two neighbours marks a dense burst, because
  // isolated clips come lane by lane. The neighbours catch the edges of a burst, where one
  // polarization often clips a symbol before the other. Such a symbol sets burst on every output
  // within the filter's reach, and sat comes from the main taps alone, so the cpe can still trust
  // the outputs next to a burst. The gradients skip both.
  // The reach runs three symbols back and two ahead. The samples just after a burst's last clip
  // still carry its edge through the front-end filter, and they reach one output further than the
  // taps alone would, because a symbol's flag already looks one sample ahead.
  localparam int LINE_SYMBOLS = OLDER_SYMBOLS + EXT_SYMBOLS;
  localparam int REACH_FIRST = OLDER_SYMBOLS + LOOK_AHEAD - REACH_BACK;

  logic [POLS-1:0][LINE_SYMBOLS-1:0] line_sat;
  logic [LINE_SYMBOLS-1:1] burst;
  logic [POLS-1:0][EXT_SYMBOLS-1:0] ext_sat;
  logic [LANES-1:0] lane_sat;
  logic [LANES-1:0] lane_burst;
  logic [LANES-1:0] lane_skip;
  logic [LANES-1:0] lane_low_power;

  for (genvar p = 0; p < POLS; p++) begin : g_sat_pol
    for (genvar s = 0; s < EXT_SYMBOLS; s++) begin : g_sat_symbol
      assign ext_sat[p][s] = ext_flags[p][s][0];
    end
    assign line_sat[p] = {ext_sat[p], older_sat[p]};
  end

  // The newest symbol has no later neighbour yet, so it counts as clipped next to the other
  // polarization. Only the last output lanes reach it before the next block arrives. The oldest
  // symbol of the line serves only as a neighbour.
  for (genvar s = 1; s < LINE_SYMBOLS; s++) begin : g_burst_symbol
    logic [POLS-1:0] near;

    for (genvar p = 0; p < POLS; p++) begin : g_near
      if (s == LINE_SYMBOLS - 1) begin : g_last
        assign near[p] = 1'b1;
      end else begin : g_inner
        assign near[p] = line_sat[p][s-1] || line_sat[p][s] || line_sat[p][s+1];
      end
    end

    assign burst[s] = (line_sat[POL_X][s] && near[POL_Y]) || (line_sat[POL_Y][s] && near[POL_X]);
  end

  // Flags from the main taps and from bursts in reach
  for (genvar j = 0; j < LANES; j++) begin : g_flags_lane
    logic [1:0] main;
    assign main = ext_flags[POL_X][j+1] | ext_flags[POL_X][j+2] |
        ext_flags[POL_Y][j+1] | ext_flags[POL_Y][j+2];
    assign lane_sat[j] = main[0];
    assign lane_burst[j] = |burst[j+REACH_FIRST+:REACH_SYMBOLS];
    assign lane_skip[j] = lane_sat[j] || lane_burst[j];
    assign lane_low_power[j] = main[1];
  end

  for (genvar p = 0; p < POLS; p++) begin : g_flags_pol
    for (genvar j = 0; j < LANES; j++) begin : g_flags_out
      always_comb begin
        capture_flags[p][j] = '0;
        capture_flags[p][j].sat = lane_sat[j];
        capture_flags[p][j].burst = lane_burst[j];
        capture_flags[p][j].low_power = lane_low_power[j];
      end
    end
  end

  // Filter
  logic fir_valid;
  logic [TAG_W-1:0] fir_tag;
  scv_flags_t [POLS-1:0][LANES-1:0] fir_flags;
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] fir_data;
  logic [FILTERS-1:0][TAPS-1:0][SHORT_W-1:0] tap_re;
  logic [FILTERS-1:0][TAPS-1:0][COEF_SUM_W-1:0] tap_dmc;
  logic [FILTERS-1:0][TAPS-1:0][COEF_SUM_W-1:0] tap_cpd;

  scv_pol_demux_fir #(
      .LANES(LANES)
  ) u_fir (
      .clk(clk),
      .rst_n(rst_n),
      .capture_valid(capture_valid),
      .capture_tag(block_tag),
      .capture_flags(capture_flags),
      .ext_z(ext_z),
      .ext_sum(ext_sum),
      .tap_re(tap_re),
      .tap_dmc(tap_dmc),
      .tap_cpd(tap_cpd),
      .out_valid(fir_valid),
      .out_tag(fir_tag),
      .out_flags(fir_flags),
      .out_data(fir_data)
  );

  assign out.valid = fir_valid;
  assign out.tag = fir_tag;
  assign out.flags = fir_flags;
  assign out.phase = '0;
  assign out.decision = '0;
  for (genvar p = 0; p < POLS; p++) begin : g_out_pol
    for (genvar j = 0; j < LANES; j++) begin : g_out_lane
      assign out.data[p][j][0] = fir_data[p][j];
    end
  end

  // Window buffer write, one group per cycle after the block
  logic write_active;
  logic [1:0] write_group;
  logic [2:0] write_combo;
  scv_pd_meta_t write_meta;
  logic [GRAD_LANES-1:0][POLS-1:0][TAPS-1:0][IQ-1:0][SAMPLE_W-1:0] write_window;
  logic [GRAD_LANES-1:0] write_sat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_active <= 1'b0;
      write_group  <= '0;
    end else if (in.valid) begin
      write_active <= 1'b1;
      write_group  <= '0;
    end else if (write_active) begin
      if (write_group == last_group(factor_code)) begin
        write_active <= 1'b0;
      end else begin
        write_group <= write_group + 1'b1;
      end
    end
  end

  assign write_combo = combo_index(factor_code, write_group);
  assign write_meta  = '{tag: block_tag, factor_code: factor_code, group: write_group};

  for (genvar k = 0; k < GRAD_LANES; k++) begin : g_write_slot
    logic [COMBOS-1:0][POLS-1:0][TAPS-1:0][IQ-1:0][SAMPLE_W-1:0] window;
    logic [COMBOS-1:0] sat;
    for (genvar c = 0; c < COMBOS; c++) begin : g_combo
      localparam int LANE = gradient_lane(
          LANES, GRAD_LANES, combo_factor(c), combo_group(c) * GRAD_LANES + k
      );
      for (genvar p = 0; p < POLS; p++) begin : g_pol
        assign window[c][p] = ext_z[p][2*LANE+:TAPS];
      end
      assign sat[c] = lane_skip[LANE];
    end
    always_comb begin
      write_window[k] = window[0];
      write_sat[k] = sat[0];
      for (int c = 1; c < COMBOS; c++) begin
        if (write_combo == 3'(c)) begin
          write_window[k] = window[c];
          write_sat[k] = sat[c];
        end
      end
    end
  end

  // Output side: one group of output symbols per cycle from the output register
  logic out_active;
  logic [1:0] out_group;
  logic out_issue;
  logic [1:0] out_issue_group;
  logic [2:0] out_combo;
  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] out_y;
  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] out_next_y;
  logic [GRAD_LANES-1:0] out_sat;
  logic [GRAD_LANES-1:0] out_next_sat;
  logic [BUF_ADDR_W-1:0] out_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_active <= 1'b0;
      out_group  <= '0;
    end else if (fir_valid) begin
      out_active <= (factor_code != 2'd0);
      out_group  <= 2'd1;
    end else if (out_active) begin
      if (out_group == last_group(factor_code)) begin
        out_active <= 1'b0;
      end else begin
        out_group <= out_group + 1'b1;
      end
    end
  end

  assign out_issue = fir_valid || out_active;
  assign out_issue_group = fir_valid ? 2'd0 : out_group;
  assign out_combo = combo_index(factor_code, out_issue_group);
  assign out_address = buffer_address(fir_tag, factor_code, out_issue_group);

  for (genvar k = 0; k < GRAD_LANES; k++) begin : g_out_slot
    logic [COMBOS-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] y;
    logic [COMBOS-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] next_y;
    logic [COMBOS-1:0] sat;
    logic [COMBOS-1:0] next_sat;
    for (genvar c = 0; c < COMBOS; c++) begin : g_combo
      localparam int LANE = gradient_lane(
          LANES, GRAD_LANES, combo_factor(c), combo_group(c) * GRAD_LANES + k
      );
      assign y[c] = {fir_data[POL_Y][LANE], fir_data[POL_X][LANE]};
      assign next_y[c] = {fir_data[POL_Y][LANE+1], fir_data[POL_X][LANE+1]};
      assign sat[c] = fir_flags[POL_X][LANE].sat || fir_flags[POL_X][LANE].burst;
      assign next_sat[c] = fir_flags[POL_X][LANE+1].sat || fir_flags[POL_X][LANE+1].burst;
    end
    always_comb begin
      out_y[k] = y[0];
      out_next_y[k] = next_y[0];
      out_sat[k] = sat[0];
      out_next_sat[k] = next_sat[0];
      for (int c = 1; c < COMBOS; c++) begin
        if (out_combo == 3'(c)) begin
          out_y[k] = y[c];
          out_next_y[k] = next_y[c];
          out_sat[k] = sat[c];
          out_next_sat[k] = next_sat[c];
        end
      end
    end
  end

  // Decision-directed errors
  logic dd_issue;
  logic [1:0] dd_group;
  logic [TAG_W-1:0] dd_block_tag;
  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] dd_issue_err;
  logic [GRAD_LANES-1:0][POLS-1:0] dd_issue_mask;
  logic [GRAD_LANES-1:0][TAG_W-1:0] dd_src_tag;
  logic [GRAD_LANES-1:0][LANE_W-1:0] dd_src_lane;

  scv_pol_demux_pairing #(
      .LANES(LANES),
      .GRAD_LANES(GRAD_LANES)
  ) u_pairing (
      .clk(clk),
      .rst_n(rst_n),
      .factor_code(factor_code),
      .dd_valid(dd_err.valid),
      .dd_tag(dd_err.tag),
      .dd_err(dd_err.err),
      .dd_err_valid(dd_err.err_valid),
      .issue_valid(dd_issue),
      .issue_group(dd_group),
      .issue_tag(dd_block_tag),
      .issue_err(dd_issue_err),
      .issue_mask(dd_issue_mask),
      .issue_src_tag(dd_src_tag),
      .issue_src_lane(dd_src_lane)
  );

  // Issue: the mode picks the slot that owns the buffer read. A CMA slot in BPSK reads
  // BPSK_DELAY cycles later, because its square-law term takes that much longer than the CMA error.
  logic issue_dd;
  logic issue_valid;
  logic issue_late;
  logic [ISSUE_TO_READ+BPSK_DELAY:1] late_valid;
  logic [ISSUE_TO_READ+BPSK_DELAY:1][BUF_ADDR_W-1:0] late_address;
  logic read_early;
  logic read_late;
  logic read_valid;
  logic [BUF_ADDR_W-1:0] read_address;
  logic pair_late;
  logic [BUF_ADDR_W-1:0] issue_address;
  logic [ISSUE_TO_READ:1] slot_valid;
  logic [ISSUE_TO_READ:1] slot_dd;
  logic [ISSUE_TO_READ:1][BUF_ADDR_W-1:0] slot_address;
  logic [ISSUE_TO_READ:1][GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] slot_err;
  logic [ISSUE_TO_READ:1][GRAD_LANES-1:0][POLS-1:0] slot_mask;
  logic [ISSUE_TO_READ:1][GRAD_LANES-1:0][TAG_W-1:0] slot_src_tag;
  logic [ISSUE_TO_READ:1][GRAD_LANES-1:0][LANE_W-1:0] slot_src_lane;
  logic pair_valid;
  logic pair_dd;
  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] pair_dd_err;
  logic [GRAD_LANES-1:0][POLS-1:0] pair_dd_mask;
  // The source tag and lane of each DD pair are read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic [GRAD_LANES-1:0][TAG_W-1:0] pair_src_tag;
  logic [GRAD_LANES-1:0][LANE_W-1:0] pair_src_lane;
  // verilator lint_on UNUSEDSIGNAL

  assign issue_dd = control.ctrl.eq_dd;
  assign issue_valid = issue_dd ? dd_issue : out_issue && !bpsk;
  assign issue_late = !issue_dd && out_issue && bpsk;
  assign issue_address = issue_dd ? buffer_address(
      dd_block_tag, factor_code, dd_group
  ) : out_address;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      slot_valid <= '0;
      slot_dd <= '0;
      late_valid <= '0;
      pair_valid <= 1'b0;
      pair_dd <= 1'b0;
      pair_late <= 1'b0;
    end else begin
      slot_valid <= {slot_valid[ISSUE_TO_READ-1:1], issue_valid};
      slot_dd <= {slot_dd[ISSUE_TO_READ-1:1], issue_dd && dd_issue};
      late_valid <= {late_valid[ISSUE_TO_READ+BPSK_DELAY-1:1], issue_late};
      pair_valid <= read_valid;
      pair_dd <= slot_dd[ISSUE_TO_READ];
      pair_late <= read_late;
    end
  end

  always_ff @(posedge clk) begin
    late_address <= {late_address[ISSUE_TO_READ+BPSK_DELAY-1:1], out_address};
  end

  // A late read that meets an early one is dropped. Only a switch of eq_dd can cause it.
  assign read_early = slot_valid[ISSUE_TO_READ];
  assign read_late = late_valid[ISSUE_TO_READ+BPSK_DELAY] && !read_early;
  assign read_valid = read_early || read_late;
  assign read_address = read_early ? slot_address[ISSUE_TO_READ] :
      late_address[ISSUE_TO_READ+BPSK_DELAY];

  always_ff @(posedge clk) begin
    slot_address <= {slot_address[ISSUE_TO_READ-1:1], issue_address};
    slot_err <= {slot_err[ISSUE_TO_READ-1:1], dd_issue_err};
    slot_mask <= {slot_mask[ISSUE_TO_READ-1:1], dd_issue_mask};
    slot_src_tag <= {slot_src_tag[ISSUE_TO_READ-1:1], dd_src_tag};
    slot_src_lane <= {slot_src_lane[ISSUE_TO_READ-1:1], dd_src_lane};
    pair_dd_err <= slot_err[ISSUE_TO_READ];
    pair_dd_mask <= slot_mask[ISSUE_TO_READ];
    pair_src_tag <= slot_src_tag[ISSUE_TO_READ];
    pair_src_lane <= slot_src_lane[ISSUE_TO_READ];
  end

  // Window and symbol buffers
  logic [WORD_W-1:0] window_rdata;
  logic [YWORD_W-1:0] symbol_rdata;
  // The word's tag and group are read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  scv_pd_meta_t pair_meta;
  // verilator lint_on UNUSEDSIGNAL
  logic [GRAD_LANES-1:0] pair_sat;
  logic [GRAD_LANES-1:0][POLS-1:0][TAPS-1:0][IQ-1:0][SAMPLE_W-1:0] pair_window;
  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] pair_y;

  scv_ram_1r1w #(
      .DEPTH(BUF_WORDS),
      .WIDTH(WORD_W)
  ) u_window_buffer (
      .clk(clk),
      .write(write_active),
      .write_addr(buffer_address(block_tag, factor_code, write_group)),
      .wdata({write_meta, write_sat, write_window}),
      .read(read_valid),
      .read_addr(read_address),
      .rdata(window_rdata)
  );

  scv_ram_1r1w #(
      .DEPTH(BUF_WORDS),
      .WIDTH(YWORD_W)
  ) u_symbol_buffer (
      .clk(clk),
      .write(out_issue),
      .write_addr(out_address),
      .wdata(out_y),
      .read(read_valid),
      .read_addr(read_address),
      .rdata(symbol_rdata)
  );

  assign {pair_meta, pair_sat, pair_window} = window_rdata;
  assign pair_y = symbol_rdata;

  // Output-side statistics and CMA error
  logic period_end;
  logic converged;
  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] cma_err;

  // The dispersion sums drive only the convergence rule inside the statistics
  // verilator lint_off UNUSEDSIGNAL
  logic [ACC_W-1:0] disp_sum;
  logic [7:0] disp_count;
  // verilator lint_on UNUSEDSIGNAL

  // Period sums and center taps for the detectors
  logic [POLS-1:0][ACC_W-1:0] power_sum;
  logic [IQ-1:0][ACC_W-1:0] xcorr_sum;
  logic [POLS-1:0][POLS-1:0][IQ-1:0][ACC_W-1:0] kcorr_sum;
  logic [ACC_W-1:0] error_power_sum;
  logic [IQ-1:0][DET_W-1:0] center_det;
  logic [NORM_W-1:0] center_norm;

  scv_pol_demux_stats #(
      .GRAD_LANES(GRAD_LANES)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .seed(restart),
      .period_end(period_end),
      .issue_valid(out_issue),
      .issue_y(out_y),
      .issue_sat(out_sat),
      .cma_err(cma_err),
      .disp_sum(disp_sum),
      .disp_count(disp_count),
      .power_sum(power_sum),
      .xcorr_sum(xcorr_sum),
      .cma_converged(converged)
  );

  // Square-law term and gate of DP-BPSK
  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] bpsk_err;
  logic gate_open;

  scv_pol_demux_bpsk #(
      .GRAD_LANES(GRAD_LANES)
  ) u_bpsk (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .period_end(period_end),
      .bpsk_gate(control.cfg.bpsk_gate),
      .issue_valid(out_issue),
      .issue_y(out_y),
      .issue_next_y(out_next_y),
      .issue_sat(out_sat),
      .issue_next_sat(out_next_sat),
      .cma_err(cma_err),
      .bpsk_err(bpsk_err),
      .gate_open(gate_open)
  );

  // Gradient and correlator
  logic grad_valid;
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][ACC_W-1:0] grad_term;

  scv_pol_demux_grad #(
      .GRAD_LANES(GRAD_LANES)
  ) u_grad (
      .clk(clk),
      .rst_n(rst_n),
      .seed(restart),
      .period_end(period_end),
      .pair_valid(pair_valid),
      .pair_dd(pair_dd),
      .pair_window(pair_window),
      .pair_sat(pair_sat),
      .pair_y(pair_y),
      .pair_err(pair_dd ? pair_dd_err : pair_late ? bpsk_err : cma_err),
      .pair_mask(pair_dd ? pair_dd_mask : '1),
      .grad_valid(grad_valid),
      .grad_term(grad_term),
      .kcorr_sum(kcorr_sum),
      .error_power_sum(error_power_sum)
  );

  // Taps, observed by the checker and the testbench
  // verilator lint_off UNUSEDSIGNAL
  logic tap_update;
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][LONG_W-1:0] long_taps;
  logic [FILTERS-1:0][TAPS-1:0][IQ-1:0][SHORT_W-1:0] short_taps;
  // verilator lint_on UNUSEDSIGNAL

  // The CMA and DD errors are at the output scale and the tap inputs at the gain target, so both
  // loop gains go with the target squared. The shifts come from configuration registers only,
  // outside the gradient path.
  logic [STEP_W-1:0] cma_shift;
  logic [STEP_W-1:0] dd_shift;

  assign cma_shift = update_shift_of(control.cfg.cma_step, control.cfg.agc_target);
  assign dd_shift  = update_shift_of(control.cfg.dd_step, control.cfg.agc_target);

  scv_pol_demux_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .seed(seed),
      .seed_index(control.ctrl.eq_seed),
      .warm_start(control.ctrl.warm_start),
      .snapshot(control.ctrl.snapshot),
      .promote(control.ctrl.promote),
      .eq_run(control.ctrl.eq_run),
      .hold(control.ctrl.hold),
      .eq_dd(control.ctrl.eq_dd),
      .cma_step(cma_shift),
      .dd_step(dd_shift),
      .grad_valid(grad_valid),
      .grad_term(grad_term),
      .period_end(period_end),
      .tap_update(tap_update),
      .long_taps(long_taps),
      .short_taps(short_taps),
      .tap_re(tap_re),
      .tap_dmc(tap_dmc),
      .tap_cpd(tap_cpd),
      .center_det(center_det),
      .center_norm(center_norm)
  );

  // Center taps for the Jones readout, w_pq with p the output and q the input polarization
  for (genvar p = 0; p < POLS; p++) begin : g_jones_out
    for (genvar q = 0; q < POLS; q++) begin : g_jones_in
      assign control.eq_center_tap[p][q] = short_taps[p*POLS+q][CENTER];
    end
  end

  // Singularity and false-lock detectors
  logic singular;
  logic false_lock;

  scv_pol_demux_detect u_detect (
      .clk(clk),
      .rst_n(rst_n),
      .restart(restart),
      .hold(control.ctrl.hold),
      .bpsk(bpsk),
      .period_end(period_end),
      .power_sum(power_sum),
      .xcorr_sum(xcorr_sum),
      .kcorr_sum(kcorr_sum),
      .error_power_sum(error_power_sum),
      .center_det(center_det),
      .center_norm(center_norm),
      .frame_locked(control.frame_locked),
      .pilot_event(control.pilot_event),
      .pilot_error(control.pilot_error),
      .singular(singular),
      .false_lock(false_lock)
  );

  // Status straight from registers, low from the cycle after a restart pulse like the detector
  // flags. The supervisor ignores the old values still shown in the pulse cycle.
  logic converged_status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      converged_status <= 1'b0;
    end else begin
      converged_status <= converged && (gate_open || !bpsk) && !restart;
    end
  end

  assign control.cma_converged = converged_status;
  assign control.eq_singular   = singular;
  assign control.eq_false_lock = false_lock;

endmodule
