// Carrier-phase estimator. Symbol angles are averaged over a window of 2N+1 symbols by trees of
// angle cells in the fourth-power (QPSK) or squared (BPSK) domain, a window without a symbol free
// of saturation and burst keeps the last such estimate, and the result is unwrapped with jump
// numbers. The output block lags the input block by CPE_LAG symbols, taken from a 16-symbol history
// that spans as many earlier valid blocks as it needs. Doubt flags mark estimates that may have
// slipped or missed a carrier excursion, and the decision-directed error of every output symbol goes
// back to the equalizer.
module scv_cpe
  import scv_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,
    scv_sym_if.sink in,
    scv_sym_if.source out,
    scv_dd_err_if.source dd_err,
    scv_doubt_if.source doubt,
    scv_ctrl_if.cpe control
);

  localparam int LEAVES = LANES + CPE_HISTORY;
  localparam int PSI_W = 9;
  localparam int LEAF_W = 8;
  localparam int ESTIMATE_W = 13;
  localparam int FRACTION_W = 9;
  localparam int POSITION_W = 11;
  localparam int LEAF_STAGE = 3;
  localparam int A4_STAGE = 7;
  localparam int ESTIMATE_STAGE = 9;
  localparam int UNWRAP_STAGE = 13;
  localparam int DECISION_STAGE = 14;
  localparam int OUT_ALIGN = CPE_LAT - DECISION_STAGE;
  localparam int LEAN_AHEAD = 3;
  localparam int ERR_LATENCY = CPE_ERR_LAT - DECISION_STAGE;
  localparam scv_flags_t ABSENT_FLAGS = '{erased: 1'b1, default: 1'b0};

  typedef logic [IQ-1:0][SYM_W-1:0] symbol_t;

  typedef struct packed {
    logic [POLS-1:0][LANES-1:0] present;
    symbol_t [POLS-1:0][LANES-1:0] data;
    scv_flags_t [POLS-1:0][LANES-1:0] flags;
    logic [LANES-1:0][PHASE_W-1:0] nco;
    logic [POLS-1:0][LANES-1:0][PSI_W-1:0] psi;
  } lane_payload_t;

  // Block control
  logic [3:0] window_n;
  logic [DECISION_STAGE:1] stage_valid;
  logic [TAG_W-1:0] stage_tag[1:DECISION_STAGE];
  scv_mod_e stage_modulation[1:DECISION_STAGE];
  logic [3:0] stage_window[1:DECISION_STAGE];

  // Current block at the leaf stage
  symbol_t [POLS-1:0][LANES-1:0] in_symbol;
  symbol_t [POLS-1:0][LANES-1:0] current_data;
  scv_flags_t [POLS-1:0][LANES-1:0] current_flags;
  logic [LANES-1:0][PHASE_W-1:0] current_nco;
  logic [POLS-1:0][LANES-1:0][PSI_W-1:0] current_psi;

  // History of the last CPE_HISTORY symbols
  logic [CPE_HISTORY-1:0] history_present;
  symbol_t [POLS-1:0][CPE_HISTORY-1:0] history_data;
  scv_flags_t [POLS-1:0][CPE_HISTORY-1:0] history_flags;
  logic [CPE_HISTORY-1:0][PHASE_W-1:0] history_nco;
  logic [POLS-1:0][CPE_HISTORY-1:0][PSI_W-1:0] history_psi;
  logic [POLS-1:0][CPE_HISTORY-1:0][LEAF_W-1:0] history_leaf;
  logic [POLS-1:0][CPE_HISTORY-1:0] history_reliable;

  // History followed by the current block, absent symbols cleared
  logic [LEAVES-1:0] window_present;
  symbol_t [POLS-1:0][LEAVES-1:0] window_data;
  scv_flags_t [POLS-1:0][LEAVES-1:0] window_flags;
  logic [LEAVES-1:0][PHASE_W-1:0] window_nco;
  logic [POLS-1:0][LEAVES-1:0][PSI_W-1:0] window_psi;
  logic [POLS-1:0][LEAVES-1:0][LEAF_W-1:0] window_leaf;
  logic [POLS-1:0][LEAVES-1:0] window_reliable;

  // Estimates and unwrapping
  logic [POLS-1:0][LANES-1:0][ESTIMATE_W-1:0] estimate;
  logic [POLS-1:0][LANES-1:0] estimate_clean;
  logic [POLS-1:0][LANES-1:0][ESTIMATE_W-2:0] near_estimate;
  logic [POLS-1:0][LANES-1:0] near_clean;
  logic [POLS-1:0][LANES-1:0][FRACTION_W-1:0] near_rounded, near_fraction;
  logic [POLS-1:0][LANES-1:0] near_usable;
  logic [POLS-1:0][LANES-1:0] fraction_clean;
  logic [LANES-1:0] estimate_present;
  logic [POLS-1:0][LANES-1:0][ESTIMATE_W-1:0] held_estimate;
  logic [POLS-1:0][LANES-1:0] held_valid;
  logic [POLS-1:0][LANES-1:0][FRACTION_W-1:0] fraction;
  logic [POLS-1:0][LANES-1:0][1:0] reference;
  logic [POLS-1:0][LANES-1:0] large_step;
  logic [POLS-1:0][LANES-1:0] fraction_valid;
  lane_payload_t lane_payload, lane_payload_q;

  // Net movement of the estimate
  logic [POLS-1:0][LANES-1:0][POSITION_W-1:0] position_q;
  logic [POLS-1:0][LANES-1:0] position_valid_q;
  logic [POLS-1:0][LANES-1:0][FRACTION_W-1:0] near_position_q;
  logic [POLS-1:0][LANES-1:0] near_valid_q;
  logic [POLS-1:0] quiet, quiet_q;
  logic setting_changed, setting_unsettled;

  // Residuals of the lean rule, with the symbols that follow the block
  logic [POLS-1:0][LEAN_AHEAD-1:0][PSI_W-1:0] ahead_psi, ahead_psi_q;
  logic [POLS-1:0][LEAN_AHEAD-1:0] ahead_clean, ahead_clean_q;
  logic [POLS-1:0][LANES+LEAN_AHEAD-1:0][PSI_W-1:0] lean_psi;
  logic [POLS-1:0][LANES+LEAN_AHEAD-1:0] lean_clean;

  // Phase and decision
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] gamma, gamma_q;
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] phase, phase_q;
  logic [POLS-1:0][LANES-1:0][1:0] decision, decision_q;
  logic [POLS-1:0][LANES-1:0] doubt_q;
  logic [POLS-1:0][LANES-1:0] usable_q;
  symbol_t [POLS-1:0][LANES-1:0] data_q;
  scv_flags_t [POLS-1:0][LANES-1:0] flags_q;
  logic [LANES-1:0][PHASE_W-1:0] nco_q;
  symbol_t [POLS-1:0][LANES-1:0] out_symbol;

  // Window size, clamped
  always_comb begin
    if (control.cfg.cpe_n < 4'(CPE_N_MIN)) window_n = 4'(CPE_N_MIN);
    else if (control.cfg.cpe_n > 4'(CPE_N_MAX)) window_n = 4'(CPE_N_MAX);
    else window_n = control.cfg.cpe_n;
  end

  // Block valid, tag and setting per stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[DECISION_STAGE-1:1], in.valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[1] <= in.tag;
    stage_modulation[1] <= control.cfg.modulation;
    stage_window[1] <= window_n;
    for (int s = 2; s <= DECISION_STAGE; s++) begin
      stage_tag[s] <= stage_tag[s-1];
      stage_modulation[s] <= stage_modulation[s-1];
    end
    for (int s = 2; s <= DECISION_STAGE; s++) begin
      stage_window[s] <= stage_window[s-1];
    end
  end

  // Symbol angles
  for (genvar p = 0; p < POLS; p++) begin : g_angle_pol
    for (genvar i = 0; i < LANES; i++) begin : g_angle
      assign in_symbol[p][i] = in.data[p][i][0];

      scv_cpe_angle u_angle (
          .clk(clk),
          .re (in.data[p][i][0][RE]),
          .im (in.data[p][i][0][IM]),
          .psi(current_psi[p][i])
      );
    end
  end

  scv_cpe_delay #(
      .WIDTH($bits(in_symbol) + $bits(current_flags) + $bits(current_nco)),
      .DEPTH(LEAF_STAGE)
  ) u_input_delay (
      .clk(clk),
      .in ({in_symbol, in.flags, in.phase[POL_X]}),
      .out({current_data, current_flags, current_nco})
  );

  // Window of history and current block
  always_comb begin
    for (int x = 0; x < LEAVES; x++) begin
      if (x < CPE_HISTORY) begin
        window_present[x] = history_present[x];
        window_nco[x] = history_present[x] ? history_nco[x] : '0;
        for (int p = 0; p < POLS; p++) begin
          window_data[p][x] = history_present[x] ? history_data[p][x] : '0;
          window_flags[p][x] = history_present[x] ? history_flags[p][x] : ABSENT_FLAGS;
          window_psi[p][x] = history_present[x] ? history_psi[p][x] : '0;
          window_leaf[p][x] = history_present[x] ? history_leaf[p][x] : '0;
          window_reliable[p][x] = history_present[x] && history_reliable[p][x];
        end
      end else begin
        window_present[x] = 1'b1;
        window_nco[x] = current_nco[x-CPE_HISTORY];
        for (int p = 0; p < POLS; p++) begin
          window_data[p][x] = current_data[p][x-CPE_HISTORY];
          window_flags[p][x] = current_flags[p][x-CPE_HISTORY];
          window_psi[p][x] = current_psi[p][x-CPE_HISTORY];
          window_reliable[p][x] = !current_flags[p][x-CPE_HISTORY].sat
              && !current_flags[p][x-CPE_HISTORY].burst;
          // Fourth power or square of the symbol, as a fraction of one period
          if (stage_modulation[LEAF_STAGE] == MOD_BPSK) begin
            window_leaf[p][x] = current_psi[p][x-CPE_HISTORY][LEAF_W-1:0];
          end else begin
            window_leaf[p][x] = {current_psi[p][x-CPE_HISTORY][LEAF_W-2:0], 1'b0};
          end
        end
      end
    end
  end

  // History update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_present <= '0;
    end else if (stage_valid[LEAF_STAGE]) begin
      history_present <= window_present[LEAVES-1-:CPE_HISTORY];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[LEAF_STAGE]) begin
      history_nco <= window_nco[LEAVES-1-:CPE_HISTORY];
      for (int p = 0; p < POLS; p++) begin
        history_data[p] <= window_data[p][LEAVES-1-:CPE_HISTORY];
        history_flags[p] <= window_flags[p][LEAVES-1-:CPE_HISTORY];
        history_psi[p] <= window_psi[p][LEAVES-1-:CPE_HISTORY];
        history_leaf[p] <= window_leaf[p][LEAVES-1-:CPE_HISTORY];
        history_reliable[p] <= window_reliable[p][LEAVES-1-:CPE_HISTORY];
      end
    end
  end

  // Trees
  for (genvar p = 0; p < POLS; p++) begin : g_tree
    scv_cpe_tree #(
        .LANES(LANES)
    ) u_tree (
        .clk(clk),
        .leaf(window_leaf[p]),
        .leaf_reliable(window_reliable[p]),
        .leaf_valid(window_present),
        .window_n(stage_window[A4_STAGE]),
        .estimate(estimate[p]),
        .estimate_clean(estimate_clean[p]),
        .near_estimate(near_estimate[p]),
        .near_clean(near_clean[p])
    );
  end

  // The estimate that N = 4 gives, rounded like f, for the excursion rule of N = 2 and 3
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        if (stage_modulation[ESTIMATE_STAGE] == MOD_BPSK) begin
          near_rounded[p][i] = FRACTION_W'((near_estimate[p][i] + (ESTIMATE_W - 1)'(4)) >> 3);
        end else begin
          near_rounded[p][i] = {8'((near_estimate[p][i] + (ESTIMATE_W - 1)'(8)) >> 4), 1'b0};
        end
      end
    end
  end

  scv_cpe_delay #(
      .WIDTH($bits(near_rounded) + $bits(near_clean) + $bits(estimate_clean)),
      .DEPTH(UNWRAP_STAGE - ESTIMATE_STAGE)
  ) u_near_delay (
      .clk(clk),
      .in ({near_rounded, near_clean, estimate_clean}),
      .out({near_fraction, near_usable, fraction_clean})
  );

  scv_cpe_delay #(
      .WIDTH(LANES),
      .DEPTH(ESTIMATE_STAGE - LEAF_STAGE)
  ) u_present_delay (
      .clk(clk),
      .in (window_present[CPE_LAG+:LANES]),
      .out(estimate_present)
  );

  // Hold of the last clean estimate
  scv_cpe_hold #(
      .LANES(LANES)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[ESTIMATE_STAGE]),
      .symbol_present(estimate_present),
      .estimate(estimate),
      .estimate_clean(estimate_clean),
      .held_estimate(held_estimate),
      .held_valid(held_valid)
  );

  // Output lanes wait for their estimates
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lane_payload.nco[i] = window_nco[i+CPE_LAG];
      for (int p = 0; p < POLS; p++) begin
        lane_payload.present[p][i] = window_present[i+CPE_LAG];
        lane_payload.data[p][i] = window_data[p][i+CPE_LAG];
        lane_payload.flags[p][i] = window_flags[p][i+CPE_LAG];
        lane_payload.psi[p][i] = window_psi[p][i+CPE_LAG];
      end
    end
  end

  scv_cpe_delay #(
      .WIDTH($bits(lane_payload_t)),
      .DEPTH(UNWRAP_STAGE - LEAF_STAGE)
  ) u_lane_delay (
      .clk(clk),
      .in (lane_payload),
      .out(lane_payload_q)
  );

  // The lean rule also needs the symbols that follow the output block
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LEAN_AHEAD; j++) begin
        ahead_psi[p][j] = window_psi[p][LANES+CPE_LAG+j];
        ahead_clean[p][j] = !window_flags[p][LANES+CPE_LAG+j].sat && !window_flags[p][LANES+CPE_LAG+j].burst;
      end
    end
  end

  scv_cpe_delay #(
      .WIDTH($bits(ahead_psi) + $bits(ahead_clean)),
      .DEPTH(UNWRAP_STAGE - LEAF_STAGE)
  ) u_ahead_delay (
      .clk(clk),
      .in ({ahead_psi, ahead_clean}),
      .out({ahead_psi_q, ahead_clean_q})
  );

  // Unwrapping
  scv_cpe_unwrap #(
      .LANES(LANES)
  ) u_unwrap (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[ESTIMATE_STAGE]),
      .in_modulation(stage_modulation[ESTIMATE_STAGE]),
      .in_window(stage_window[ESTIMATE_STAGE]),
      .estimate(held_estimate),
      .estimate_valid(held_valid),
      .estimate_clean(estimate_clean),
      .fraction(fraction),
      .reference(reference),
      .doubt(large_step)
  );

  scv_cpe_delay #(
      .WIDTH($bits(held_valid)),
      .DEPTH(UNWRAP_STAGE - ESTIMATE_STAGE)
  ) u_estimate_valid_delay (
      .clk(clk),
      .in (held_valid),
      .out(fraction_valid)
  );

  // Carrier phase and decision
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        logic [PHASE_W-1:0] distance;
        if (stage_modulation[UNWRAP_STAGE] == MOD_BPSK) begin
          gamma[p][i] = {reference[p][i][0], fraction[p][i]};
          phase[p][i] = gamma[p][i];
          distance = {lane_payload_q.psi[p][i], 1'b0} - gamma[p][i] + PHASE_W'(256);
          decision[p][i] = {distance[PHASE_W-1], 1'b0};
        end else begin
          gamma[p][i] = {reference[p][i], fraction[p][i][FRACTION_W-1:1]};
          phase[p][i] = gamma[p][i] - PHASE_W'(128);
          distance = {lane_payload_q.psi[p][i], 1'b0} - gamma[p][i] + PHASE_W'(128);
          decision[p][i] = distance[PHASE_W-1-:2];
        end
      end
    end
  end

  // A block with low-power symbols in the lanes that feed the excursion level leaves it alone
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      quiet[p] = 1'b0;
      for (int i = 0; i < CPE_LAG; i++) begin
        quiet[p] |= lane_payload_q.flags[p][i].low_power;
      end
    end
  end

  always_ff @(posedge clk) begin
    gamma_q <= gamma;
    phase_q <= phase;
    decision_q <= decision;
    doubt_q <= large_step;
    position_valid_q <= fraction_valid & fraction_clean;
    near_position_q <= near_fraction;
    near_valid_q <= near_usable;
    quiet_q <= quiet;
    data_q <= lane_payload_q.data;
    flags_q <= lane_payload_q.flags;
    nco_q <= lane_payload_q.nco;
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        position_q[p][i] <= {reference[p][i], fraction[p][i]};
        usable_q[p][i]   <= lane_payload_q.present[p][i] && !lane_payload_q.flags[p][i].sat
            && !lane_payload_q.flags[p][i].burst;
      end
    end
  end

  // Doubt flags, the two cycles of output alignment spent on the excursion rule
  scv_cpe_excursion #(
      .LANES(LANES)
  ) u_excursion (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[DECISION_STAGE]),
      .in_modulation(stage_modulation[DECISION_STAGE]),
      .in_window(stage_window[DECISION_STAGE]),
      .position(position_q),
      .position_valid(position_valid_q),
      .near_position(near_position_q),
      .near_valid(near_valid_q),
      .quiet(quiet_q),
      .excursion(doubt.excursion),
      .setting_changed(setting_changed),
      .setting_unsettled(setting_unsettled)
  );

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        lean_psi[p][i] = lane_payload_q.psi[p][i];
        lean_clean[p][i] = lane_payload_q.present[p][i] && !lane_payload_q.flags[p][i].sat
            && !lane_payload_q.flags[p][i].burst;
      end
      for (int j = 0; j < LEAN_AHEAD; j++) begin
        lean_psi[p][LANES+j] = ahead_psi_q[p][j];
        lean_clean[p][LANES+j] = ahead_clean_q[p][j];
      end
    end
  end

  scv_cpe_lean #(
      .LANES(LANES)
  ) u_lean (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[UNWRAP_STAGE]),
      .in_modulation(stage_modulation[UNWRAP_STAGE]),
      .fraction(fraction),
      .fraction_usable(fraction_valid & fraction_clean),
      .psi(lean_psi),
      .psi_clean(lean_clean),
      .quiet(quiet),
      .step(doubt_q),
      .setting_changed(setting_changed),
      .setting_unsettled(setting_unsettled),
      .step_out(doubt.step)
  );

  // Output alignment
  scv_cpe_valid_delay #(
      .DEPTH(OUT_ALIGN)
  ) u_out_valid (
      .clk(clk),
      .rst_n(rst_n),
      .in(stage_valid[DECISION_STAGE]),
      .out(out.valid)
  );

  scv_cpe_delay #(
      .WIDTH(TAG_W + $bits(data_q) + $bits(flags_q) + $bits(phase_q) + $bits(decision_q)),
      .DEPTH(OUT_ALIGN)
  ) u_out_delay (
      .clk(clk),
      .in ({stage_tag[DECISION_STAGE], data_q, flags_q, phase_q, decision_q}),
      .out({out.tag, out_symbol, out.flags, out.phase, out.decision})
  );

  for (genvar p = 0; p < POLS; p++) begin : g_out_pol
    for (genvar i = 0; i < LANES; i++) begin : g_out
      assign out.data[p][i][0] = out_symbol[p][i];
    end
  end

  // Error return
  scv_cpe_dd_err #(
      .LANES  (LANES),
      .LATENCY(ERR_LATENCY)
  ) u_dd_err (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_valid[DECISION_STAGE]),
      .in_tag(stage_tag[DECISION_STAGE]),
      .gamma(gamma_q),
      .decision(decision_q),
      .symbol(data_q),
      .nco_phase(nco_q),
      .usable(usable_q),
      .out_valid(dd_err.valid),
      .out_tag(dd_err.tag),
      .err(dd_err.err),
      .err_valid(dd_err.err_valid)
  );

endmodule
