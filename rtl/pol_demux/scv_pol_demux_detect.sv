// Singularity and symmetric false-lock detectors of the equalizer. Both sum the period statistics
// over windows of 16 periods and judge each window in a short pipeline after it closes. A flag rises
// after two faulty windows in a row and stays up until the next seeding, warm start or reset, which
// is when the supervisor has acted on it.
module scv_pol_demux_detect
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic hold,
    input logic bpsk,
    input logic period_end,

    // Period sums, steady from the cycle after period_end
    input logic [POLS-1:0][ACC_W-1:0] power_sum,
    input logic [IQ-1:0][ACC_W-1:0] xcorr_sum,
    input logic [POLS-1:0][POLS-1:0][IQ-1:0][ACC_W-1:0] kcorr_sum,
    input logic [ACC_W-1:0] error_power_sum,

    // Center-tap determinant and norm, every cycle
    input logic [IQ-1:0][DET_W-1:0] center_det,
    input logic [NORM_W-1:0] center_norm,

    input logic frame_locked,
    input logic [POLS-1:0] pilot_event,
    input logic [POLS-1:0] pilot_error,

    output logic singular,
    output logic false_lock
);

  localparam int XX = POL_X;
  localparam int YY = POL_Y;
  localparam int MAG_W = DET_W;
  localparam int JUDGE_LAT = 7;

  typedef logic signed [VERDICT_W-1:0] wide_t;

  function automatic wide_t widen(input logic signed [WIN_W-1:0] value);
    return VERDICT_W'(value);
  endfunction

  function automatic wide_t magnitude(input wide_t value);
    return value[VERDICT_W-1] ? -value : value;
  endfunction

  // Windows are cleared by reset, seeding, a warm start and every hold cycle
  logic wipe;

  assign wipe = !rst_n || restart || hold;

  // Normalized determinant test, 8 mag(D) < S, three stages
  logic [IQ-1:0][MAG_W-1:0] det_abs;
  logic [NORM_W-1:0] norm_1;
  logic [MAG_W-1:0] det_mag;
  logic [NORM_W-1:0] norm_2;
  logic det_small;

  always_ff @(posedge clk) begin
    for (int c = 0; c < IQ; c++) begin
      det_abs[c] <= center_det[c][DET_W-1] ? MAG_W'(-$signed(center_det[c])) : center_det[c];
    end
    norm_1 <= center_norm;
    if (det_abs[RE] > det_abs[IM]) begin
      det_mag <= det_abs[RE] + (det_abs[IM] >> 1);
    end else begin
      det_mag <= det_abs[IM] + (det_abs[RE] >> 1);
    end
    norm_2 <= norm_1;
    det_small <= {det_mag, 3'b000} < (MAG_W + 3)'(norm_2);
  end

  // Window position: one sample in the cycle after each period dump
  logic sample;
  logic [WINDOW_COUNT_W-1:0] window_count;
  logic close;

  always_ff @(posedge clk) begin
    if (wipe) begin
      sample <= 1'b0;
    end else begin
      sample <= period_end;
    end
  end

  assign close = sample && (window_count == WINDOW_COUNT_W'(WINDOW_PERIODS - 1));

  always_ff @(posedge clk) begin
    if (wipe) begin
      window_count <= '0;
    end else if (sample) begin
      window_count <= close ? '0 : window_count + 1'b1;
    end
  end

  // Window sums
  logic [POLS-1:0][WIN_W-1:0] power_acc;
  logic [IQ-1:0][WIN_W-1:0] xcorr_acc;
  logic [POLS-1:0][POLS-1:0][IQ-1:0][WIN_W-1:0] kcorr_acc;
  logic [WIN_W-1:0] error_acc;
  logic det_all;
  logic [POLS-1:0][WIN_W-1:0] power_next;
  logic [IQ-1:0][WIN_W-1:0] xcorr_next;
  logic [POLS-1:0][POLS-1:0][IQ-1:0][WIN_W-1:0] kcorr_next;
  logic [WIN_W-1:0] error_next;
  logic det_next;

  for (genvar p = 0; p < POLS; p++) begin : g_power
    assign power_next[p] = power_acc[p] + WIN_W'(power_sum[p]);
  end
  for (genvar c = 0; c < IQ; c++) begin : g_xcorr
    assign xcorr_next[c] = xcorr_acc[c] + WIN_W'($signed(xcorr_sum[c]));
  end
  for (genvar p = 0; p < POLS; p++) begin : g_kp
    for (genvar q = 0; q < POLS; q++) begin : g_kq
      for (genvar c = 0; c < IQ; c++) begin : g_kc
        assign kcorr_next[p][q][c] = kcorr_acc[p][q][c] + WIN_W'($signed(kcorr_sum[p][q][c]));
      end
    end
  end
  assign error_next = error_acc + WIN_W'(error_power_sum);
  assign det_next   = (det_all || window_count == '0) && det_small;

  always_ff @(posedge clk) begin
    if (wipe || close) begin
      power_acc <= '0;
      xcorr_acc <= '0;
      kcorr_acc <= '0;
      error_acc <= '0;
      det_all   <= 1'b0;
    end else if (sample) begin
      power_acc <= power_next;
      xcorr_acc <= xcorr_next;
      kcorr_acc <= kcorr_next;
      error_acc <= error_next;
      det_all   <= det_next;
    end
  end

  // Pilot events and errors of the window, counted only in frame lock
  logic [PILOT_COUNT_W-1:0] event_count;
  logic [PILOT_COUNT_W-1:0] error_count;
  logic [PILOT_COUNT_W-1:0] event_next;
  logic [PILOT_COUNT_W-1:0] error_count_next;
  logic [1:0] event_add;
  logic [1:0] error_add;

  assign event_add = frame_locked ? 2'(pilot_event[POL_X]) + 2'(pilot_event[POL_Y]) : 2'd0;
  assign error_add = frame_locked ? 2'(pilot_error[POL_X]) + 2'(pilot_error[POL_Y]) : 2'd0;
  assign event_next = event_count + PILOT_COUNT_W'(event_add);
  assign error_count_next = error_count + PILOT_COUNT_W'(error_add);

  always_ff @(posedge clk) begin
    if (wipe || close) begin
      event_count <= '0;
      error_count <= '0;
    end else begin
      event_count <= event_next;
      error_count <= error_count_next;
    end
  end

  // Window totals
  logic [JUDGE_LAT:1] judge;
  logic [POLS-1:0][WIN_W-1:0] power_total;
  logic [IQ-1:0][WIN_W-1:0] xcorr_total;
  logic [POLS-1:0][POLS-1:0][IQ-1:0][WIN_W-1:0] kcorr_total;
  logic [WIN_W-1:0] error_total;
  logic det_total;
  logic [PILOT_COUNT_W-1:0] event_total;
  logic [PILOT_COUNT_W-1:0] error_count_total;

  always_ff @(posedge clk) begin
    if (wipe) begin
      judge <= '0;
    end else begin
      judge <= {judge[JUDGE_LAT-1:1], close};
    end
  end

  always_ff @(posedge clk) begin
    if (close) begin
      power_total <= power_next;
      xcorr_total <= xcorr_next;
      kcorr_total <= kcorr_next;
      error_total <= error_next;
      det_total <= det_next;
      event_total <= event_next;
      error_count_total <= error_count_next;
    end
  end

  // Stage 1: trace, diagonal difference, total power
  wide_t trace_1;
  wide_t diagonal_1;
  wide_t power_1;
  wide_t error_1;
  wide_t [7:0] part_1;
  logic det_1;
  logic pilot_1;

  always_ff @(posedge clk) begin
    trace_1 <= widen(kcorr_total[XX][XX][RE]) + widen(kcorr_total[YY][YY][RE]);
    diagonal_1 <= widen(kcorr_total[XX][XX][RE]) - widen(kcorr_total[YY][YY][RE]);
    power_1 <= VERDICT_W'(power_total[POL_X]) + VERDICT_W'(power_total[POL_Y]);
    error_1 <= VERDICT_W'(error_total) <<< (bpsk ? 1 : 2);
    part_1[0] <= widen(kcorr_total[XX][YY][RE]);
    part_1[1] <= widen(kcorr_total[XX][YY][IM]);
    part_1[2] <= widen(kcorr_total[YY][XX][RE]);
    part_1[3] <= widen(kcorr_total[YY][XX][IM]);
    part_1[4] <= widen(kcorr_total[XX][XX][IM]);
    part_1[5] <= widen(kcorr_total[YY][YY][IM]);
    part_1[6] <= widen(xcorr_total[RE]);
    part_1[7] <= widen(xcorr_total[IM]);
    det_1 <= det_total;
    pilot_1 <= event_total >= PILOT_COUNT_W'(PILOT_MIN_EVENTS) &&
        {error_count_total, 2'b00} > (PILOT_COUNT_W + 2)'(event_total);
  end

  // Stage 2: magnitudes, error test
  wide_t trace_2;
  wide_t power_2;
  wide_t [5:0] abs_2;
  wide_t diagonal_2;
  wide_t [IQ-1:0] xcorr_2;
  logic error_high_2;
  logic det_2;
  logic pilot_2;

  always_ff @(posedge clk) begin
    trace_2 <= trace_1;
    power_2 <= power_1;
    for (int n = 0; n < 6; n++) begin
      abs_2[n] <= magnitude(part_1[n]);
    end
    diagonal_2 <= magnitude(diagonal_1);
    xcorr_2[RE] <= magnitude(part_1[6]);
    xcorr_2[IM] <= magnitude(part_1[7]);
    error_high_2 <= error_1 > trace_1;
    det_2 <= det_1;
    pilot_2 <= pilot_1;
  end

  // Stage 3: first sums, larger and smaller cross-correlation part
  wide_t trace_3;
  wide_t power_3;
  wide_t [3:0] sum_3;
  wide_t xcorr_max_3;
  wide_t xcorr_min_3;
  logic error_high_3;
  logic det_3;
  logic pilot_3;

  always_ff @(posedge clk) begin
    trace_3 <= trace_2;
    power_3 <= power_2;
    sum_3[0] <= abs_2[0] + abs_2[1];
    sum_3[1] <= abs_2[2] + abs_2[3];
    sum_3[2] <= abs_2[4] + abs_2[5];
    sum_3[3] <= diagonal_2;
    xcorr_max_3 <= (xcorr_2[RE] > xcorr_2[IM]) ? xcorr_2[RE] : xcorr_2[IM];
    xcorr_min_3 <= (xcorr_2[RE] > xcorr_2[IM]) ? xcorr_2[IM] : xcorr_2[RE];
    error_high_3 <= error_high_2;
    det_3 <= det_2;
    pilot_3 <= pilot_2;
  end

  // Stage 4: second sums, cross-correlation magnitude
  wide_t trace_4;
  wide_t power_4;
  wide_t [1:0] sum_4;
  wide_t xcorr_mag_4;
  logic error_high_4;
  logic det_4;
  logic pilot_4;

  always_ff @(posedge clk) begin
    trace_4 <= trace_3;
    power_4 <= power_3;
    sum_4[0] <= sum_3[0] + sum_3[1];
    sum_4[1] <= sum_3[2] + sum_3[3];
    xcorr_mag_4 <= xcorr_max_3 + (xcorr_min_3 >>> 1);
    error_high_4 <= error_high_3;
    det_4 <= det_3;
    pilot_4 <= pilot_3;
  end

  // Stage 5: off-identity total, cross-correlation test
  wide_t trace_5;
  wide_t off_identity_5;
  logic  xcorr_high_5;
  logic  error_high_5;
  logic  det_5;
  logic  pilot_5;

  always_ff @(posedge clk) begin
    trace_5 <= trace_4;
    off_identity_5 <= sum_4[0] + sum_4[1];
    xcorr_high_5 <= (xcorr_mag_4 <<< 2) > power_4;
    error_high_5 <= error_high_4;
    det_5 <= det_4;
    pilot_5 <= pilot_4;
  end

  // Stage 6: verdicts
  logic singular_window;
  logic false_lock_window;

  always_ff @(posedge clk) begin
    singular_window   <= det_5 || xcorr_high_5;
    false_lock_window <= ((off_identity_5 <<< 2) < trace_5) && (error_high_5 || pilot_5);
  end

  // Two faulty windows in a row raise the flag
  logic verdict;
  logic singular_run;
  logic false_lock_run;

  assign verdict = judge[JUDGE_LAT];

  always_ff @(posedge clk) begin
    if (wipe) begin
      singular_run   <= 1'b0;
      false_lock_run <= 1'b0;
    end else if (verdict) begin
      singular_run   <= singular_window;
      false_lock_run <= false_lock_window;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      singular   <= 1'b0;
      false_lock <= 1'b0;
    end else if (!hold && verdict) begin
      singular   <= singular || (singular_run && singular_window);
      false_lock <= false_lock || (false_lock_run && false_lock_window);
    end
  end

endmodule
