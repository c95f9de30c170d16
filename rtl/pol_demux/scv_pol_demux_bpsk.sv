// DP-BPSK acquisition term of the polarization demultiplexer. From every gradient lane and the
// symbol after it we form t = y(k+1) conj(y(k)) and add conj(m) y(k+1) t - h |y(k)|^2 y(k) to the X
// CMA error, which turns the matrix away from the quadrature mixes that CMA cannot tell from a
// separated state. The period sums of t^2 and |y|^4 give m and h through leaky averages, and the
// gate that holds cma_converged low in BPSK until both outputs look like BPSK.
module scv_pol_demux_bpsk
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
#(
    parameter int GRAD_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic period_end,
    input logic [7:0] bpsk_gate,

    // One group of output symbols and their successors, issued in cycle i
    input logic issue_valid,
    input logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] issue_y,
    input logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][SYM_W-1:0] issue_next_y,
    input logic [GRAD_LANES-1:0] issue_sat,
    input logic [GRAD_LANES-1:0] issue_next_sat,

    // CMA error of the group in cycle i + 5, BPSK error in cycle i + 7
    input  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] cma_err,
    output logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] bpsk_err,

    output logic gate_open
);

  localparam int SUM_W = SYM_W + 1;
  localparam int PROD_W = SYM_W + SUM_W;
  localparam int RH_W = BPSK_H_W + SYM_W + 1;
  localparam int RY_W = BPSK_T_W + 1;
  localparam int PK_W = BPSK_T_W + RY_W;
  localparam int SQ_W = 2 * SYM_W;
  localparam int ROUND = 1 << (BPSK_SCALE_SHIFT - 1);
  localparam int PERIOD_SHIFT = BPSK_SCALE_SHIFT + $clog2(PERIOD * GRAD_LANES);
  localparam int E_RAW_W = PK_W + 2;
  localparam int E_SUM_W = BPSK_E_W + 1;
  localparam int AVG_W = BPSK_M_SUM_W + 1;
  localparam logic signed [E_SUM_W-1:0] ERR_MAX = E_SUM_W'((1 << (ERR_W - 1)) - 1);
  localparam logic signed [E_SUM_W-1:0] ERR_MIN = -E_SUM_W'(1 << (ERR_W - 1));

  if ((GRAD_LANES & (GRAD_LANES - 1)) != 0) begin : g_power_check
    $error("GRAD_LANES must be a power of two");
  end

  // Period values shown to the lanes
  logic signed [SYM_W-1:0] m_re;
  logic signed [SUM_W-1:0] m_dmc;
  logic signed [SUM_W-1:0] m_cpd;
  logic [BPSK_H_W-1:0] h;

  logic [BPSK_STAT_LAT:1] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[BPSK_STAT_LAT-1:1], issue_valid};
    end
  end

  logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][BPSK_V_W-1:0] v_term;
  logic [GRAD_LANES-1:0][POLS-1:0][BPSK_Q_W-1:0] q_term;

  for (genvar k = 0; k < GRAD_LANES; k++) begin : g_lane
    logic [5:1] use_pipe;
    logic signed [POLS-1:0][IQ-1:0][SYM_W-1:0] y1;
    logic signed [POLS-1:0][IQ-1:0][SYM_W-1:0] next1;
    logic signed [POLS-1:0][SUM_W-1:0] next_sum1;
    logic signed [POLS-1:0][SUM_W-1:0] y_dmc1;
    logic signed [POLS-1:0][SUM_W-1:0] y_cpd1;
    logic signed [POLS-1:0][PROD_W-1:0] tk1;
    logic signed [POLS-1:0][PROD_W-1:0] tk2;
    logic signed [POLS-1:0][PROD_W-1:0] tk3;
    logic signed [PROD_W-1:0] sk1;
    logic signed [PROD_W-1:0] sk2;
    logic signed [PROD_W-1:0] sk3;
    logic signed [IQ-1:0][RH_W-1:0] rh2;
    logic [POLS-1:0][IQ-1:0][SQ_W-1:0] square2;
    logic signed [POLS-1:0][IQ-1:0][BPSK_T_W-1:0] t3;
    logic signed [IQ-1:0][BPSK_T_W-1:0] s3;
    logic signed [IQ-1:0][RY_W-1:0] ry3;
    logic [POLS-1:0][BPSK_P_W-1:0] p3;
    logic signed [BPSK_T_W:0] t_sum4;
    logic signed [BPSK_T_W:0] s_dmc4;
    logic signed [BPSK_T_W:0] s_cpd4;
    logic signed [BPSK_T_W-1:0] s_re4;
    logic signed [POLS-1:0][IQ-1:0][BPSK_T_W-1:0] t4;
    logic signed [POLS-1:0][BPSK_T_W:0] v_plus4;
    logic signed [POLS-1:0][BPSK_T_W:0] v_minus4;
    logic [POLS-1:0][BPSK_Q_W-1:0] q4;
    logic signed [IQ-1:0][RY_W-1:0] ry4;
    logic [BPSK_P_W-1:0] p_x4;
    logic signed [PK_W-1:0] pk1;
    logic signed [PK_W-1:0] pk2;
    logic signed [PK_W-1:0] pk3;
    logic signed [IQ-1:0][PK_W-1:0] r5;
    logic signed [POLS-1:0][BPSK_V_W-1:0] v_re5;
    logic signed [POLS-1:0][BPSK_V_W-2:0] v_half5;
    logic [POLS-1:0][BPSK_Q_W-1:0] q5;
    logic signed [IQ-1:0][BPSK_E_W-1:0] e6;
    logic signed [POLS-1:0][IQ-1:0][ERR_W-1:0] cma6;

    // Symbols and pre-adds for t = next conj(y)
    always_ff @(posedge clk) begin
      use_pipe[1] <= !(issue_sat[k] || issue_next_sat[k]);
      y1 <= issue_y[k];
      next1 <= issue_next_y[k];
      for (int p = 0; p < POLS; p++) begin
        next_sum1[p] <= $signed(issue_next_y[k][p][RE]) + $signed(issue_next_y[k][p][IM]);
        y_dmc1[p] <= -$signed(issue_y[k][p][IM]) - $signed(issue_y[k][p][RE]);
        y_cpd1[p] <= $signed(issue_y[k][p][RE]) - $signed(issue_y[k][p][IM]);
      end
    end

    // Products of t, of s = conj(m) next, of h y and of the powers
    always_ff @(posedge clk) begin
      use_pipe[2] <= use_pipe[1];
      for (int p = 0; p < POLS; p++) begin
        tk1[p] <= PROD_W'($signed(y1[p][RE])) * PROD_W'($signed(next_sum1[p]));
        tk2[p] <= PROD_W'($signed(next1[p][RE])) * PROD_W'($signed(y_dmc1[p]));
        tk3[p] <= PROD_W'($signed(next1[p][IM])) * PROD_W'($signed(y_cpd1[p]));
        for (int c = 0; c < IQ; c++) begin
          square2[p][c] <= SQ_W'($signed(y1[p][c]) * $signed(y1[p][c]));
        end
      end
      sk1 <= PROD_W'(m_re) * PROD_W'($signed(next_sum1[POL_X]));
      sk2 <= PROD_W'($signed(next1[POL_X][RE])) * PROD_W'(m_dmc);
      sk3 <= PROD_W'($signed(next1[POL_X][IM])) * PROD_W'(m_cpd);
      for (int c = 0; c < IQ; c++) begin
        rh2[c] <= RH_W'($signed({1'b0, h})) * RH_W'($signed(y1[POL_X][c]));
      end
    end

    // Post-adds with rounding
    always_ff @(posedge clk) begin
      use_pipe[3] <= use_pipe[2];
      for (int p = 0; p < POLS; p++) begin
        t3[p][RE] <= BPSK_T_W'(($signed(
            tk1[p]
        ) - $signed(
            tk3[p]
        ) + PROD_W'(ROUND)) >>> BPSK_SCALE_SHIFT);
        t3[p][IM] <= BPSK_T_W'(($signed(
            tk1[p]
        ) + $signed(
            tk2[p]
        ) + PROD_W'(ROUND)) >>> BPSK_SCALE_SHIFT);
        p3[p] <= BPSK_P_W'(((SQ_W + 1)'(square2[p][RE]) + (SQ_W + 1)'(square2[p][IM]) +
                            (SQ_W + 1)'(ROUND)) >> BPSK_SCALE_SHIFT);
      end
      s3[RE] <= BPSK_T_W'((sk1 - sk3 + PROD_W'(ROUND)) >>> BPSK_SCALE_SHIFT);
      s3[IM] <= BPSK_T_W'((sk1 + sk2 + PROD_W'(ROUND)) >>> BPSK_SCALE_SHIFT);
      for (int c = 0; c < IQ; c++) begin
        ry3[c] <= RY_W'(($signed(rh2[c]) + RH_W'(ROUND)) >>> BPSK_SCALE_SHIFT);
      end
    end

    // Pre-adds for s t and t^2, and the squared power
    always_ff @(posedge clk) begin
      use_pipe[4] <= use_pipe[3];
      t_sum4 <= (BPSK_T_W + 1)'($signed(t3[POL_X][RE])) + (BPSK_T_W + 1)'($signed(t3[POL_X][IM]));
      s_dmc4 <= (BPSK_T_W + 1)'($signed(s3[IM])) - (BPSK_T_W + 1)'($signed(s3[RE]));
      s_cpd4 <= (BPSK_T_W + 1)'($signed(s3[RE])) + (BPSK_T_W + 1)'($signed(s3[IM]));
      s_re4 <= $signed(s3[RE]);
      t4 <= t3;
      for (int p = 0; p < POLS; p++) begin
        v_plus4[p] <= (BPSK_T_W + 1)'($signed(t3[p][RE])) + (BPSK_T_W + 1)'($signed(t3[p][IM]));
        v_minus4[p] <= (BPSK_T_W + 1)'($signed(t3[p][RE])) - (BPSK_T_W + 1)'($signed(t3[p][IM]));
        q4[p] <= BPSK_Q_W'(p3[p] * p3[p]);
      end
      ry4  <= ry3;
      p_x4 <= p3[POL_X];
    end

    // Products of s t, h y |y|^2 and t^2
    always_ff @(posedge clk) begin
      use_pipe[5] <= use_pipe[4];
      pk1 <= PK_W'(s_re4) * PK_W'(t_sum4);
      pk2 <= PK_W'($signed(t4[POL_X][RE])) * PK_W'(s_dmc4);
      pk3 <= PK_W'($signed(t4[POL_X][IM])) * PK_W'(s_cpd4);
      for (int c = 0; c < IQ; c++) begin
        r5[c] <= PK_W'($signed(ry4[c])) * PK_W'($signed({1'b0, p_x4}));
      end
      for (int p = 0; p < POLS; p++) begin
        v_re5[p]   <= BPSK_V_W'($signed(v_plus4[p])) * BPSK_V_W'($signed(v_minus4[p]));
        v_half5[p] <= (BPSK_V_W - 1)'($signed(t4[p][RE])) * (BPSK_V_W - 1)'($signed(t4[p][IM]));
      end
      q5 <= q4;
    end

    // Square-law term and masked statistic terms
    always_ff @(posedge clk) begin
      cma6 <= cma_err[k];
      if (use_pipe[5]) begin
        e6[RE] <= BPSK_E_W'((E_RAW_W'(pk1) - E_RAW_W'(pk3) - E_RAW_W'($signed(
            r5[RE]
        )) + E_RAW_W'(1 << (BPSK_ERR_SHIFT - 1))) >>> BPSK_ERR_SHIFT);
        e6[IM] <= BPSK_E_W'((E_RAW_W'(pk1) + E_RAW_W'(pk2) - E_RAW_W'($signed(
            r5[IM]
        )) + E_RAW_W'(1 << (BPSK_ERR_SHIFT - 1))) >>> BPSK_ERR_SHIFT);
        for (int p = 0; p < POLS; p++) begin
          v_term[k][p][RE] <= $signed(v_re5[p]);
          v_term[k][p][IM] <= {$signed(v_half5[p]), 1'b0};
        end
        q_term[k] <= q5;
      end else begin
        e6 <= '0;
        v_term[k] <= '0;
        q_term[k] <= '0;
      end
    end

    // X error: CMA plus the square-law term, saturated; Y keeps the CMA error
    for (genvar c = 0; c < IQ; c++) begin : g_err
      logic signed [E_SUM_W-1:0] sum;
      assign sum = E_SUM_W'($signed(cma6[POL_X][c])) + E_SUM_W'($signed(e6[c]));
      always_ff @(posedge clk) begin
        bpsk_err[k][POL_X][c] <= (sum > ERR_MAX) ? ERR_W'(ERR_MAX) :
            (sum < ERR_MIN) ? ERR_W'(ERR_MIN) : ERR_W'(sum);
        bpsk_err[k][POL_Y][c] <= $signed(cma6[POL_Y][c]);
      end
    end
  end

  // Lane sums
  logic [POLS-1:0][IQ-1:0][BPSK_M_SUM_W-1:0] v_lanes;
  logic [POLS-1:0][BPSK_Q_SUM_W-1:0] q_lanes;

  for (genvar p = 0; p < POLS; p++) begin : g_pol_tree
    for (genvar c = 0; c < IQ; c++) begin : g_part
      logic [GRAD_LANES-1:0][BPSK_V_W-1:0] terms;
      for (genvar k = 0; k < GRAD_LANES; k++) begin : g_term
        assign terms[k] = v_term[k][p][c];
      end
      scv_pol_demux_adder_tree #(
          .TERMS (GRAD_LANES),
          .IN_W  (BPSK_V_W),
          .OUT_W (BPSK_M_SUM_W),
          .LEVELS(LANE_TREE_LEVELS)
      ) u_tree (
          .clk  (clk),
          .terms(terms),
          .sum  (v_lanes[p][c])
      );
    end

    logic [GRAD_LANES-1:0][BPSK_Q_W:0] q_terms;
    for (genvar k = 0; k < GRAD_LANES; k++) begin : g_q_term
      assign q_terms[k] = {1'b0, q_term[k][p]};
    end
    scv_pol_demux_adder_tree #(
        .TERMS (GRAD_LANES),
        .IN_W  (BPSK_Q_W + 1),
        .OUT_W (BPSK_Q_SUM_W),
        .LEVELS(LANE_TREE_LEVELS)
    ) u_q_tree (
        .clk  (clk),
        .terms(q_terms),
        .sum  (q_lanes[p])
    );
  end

  // Period sums
  logic [POLS-1:0][IQ-1:0][BPSK_M_SUM_W-1:0] m_acc;
  logic [POLS-1:0][BPSK_Q_SUM_W-1:0] q_acc;
  logic [POLS-1:0][IQ-1:0][BPSK_M_SUM_W-1:0] m_next;
  logic [POLS-1:0][BPSK_Q_SUM_W-1:0] q_next;
  logic [POLS-1:0][IQ-1:0][BPSK_M_SUM_W-1:0] m_sum;
  logic [POLS-1:0][BPSK_Q_SUM_W-1:0] q_sum;
  logic dump_valid;

  for (genvar p = 0; p < POLS; p++) begin : g_next
    for (genvar c = 0; c < IQ; c++) begin : g_part
      assign m_next[p][c] = m_acc[p][c] + (valid_pipe[BPSK_STAT_LAT] ? v_lanes[p][c] : '0);
    end
    assign q_next[p] = q_acc[p] + (valid_pipe[BPSK_STAT_LAT] ? q_lanes[p] : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      m_acc <= '0;
      q_acc <= '0;
      dump_valid <= 1'b0;
    end else if (period_end) begin
      m_acc <= '0;
      q_acc <= '0;
      dump_valid <= 1'b1;
    end else begin
      m_acc <= m_next;
      q_acc <= q_next;
      dump_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (period_end) begin
      m_sum <= m_next;
      q_sum <= q_next;
    end
  end

  // Period pipeline: the gate verdict in four stages, m and h in nine
  logic [9:2] stage_valid;
  logic [POLS-1:0][IQ-1:0][BPSK_M_SUM_W-1:0] abs_part;
  logic [7:0] gate_1;
  logic [POLS-1:0][BPSK_Q_SUM_W-1:0] q_1;
  logic [POLS-1:0][BPSK_GATE_W-16:0] gate_q_low;
  logic [POLS-1:0][BPSK_GATE_W-16:0] gate_q_high;
  logic [POLS-1:0] q_nonzero;
  logic [POLS-1:0][BPSK_M_SUM_W-1:0] larger;
  logic [POLS-1:0][BPSK_M_SUM_W-1:0] smaller;
  logic [POLS-1:0][BPSK_M_SUM_W:0] magnitude;
  logic [POLS-1:0][BPSK_GATE_W-1:0] gate_q3;
  logic [POLS-1:0] q_nonzero2;
  logic [POLS-1:0] q_nonzero3;
  logic gate_pass;
  logic [CONV_W-1:0] gate_count;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[8:2], dump_valid};
    end
  end

  function automatic logic [BPSK_M_SUM_W-1:0] absolute(input logic [BPSK_M_SUM_W-1:0] value);
    return value[BPSK_M_SUM_W-1] ? -value : value;
  endfunction

  // Gate: absolute parts, larger and smaller part, mag, compare. Beside it gate Q is formed from
  // registered inputs in two halves of 15 bits of Q that are then added, because one 30-bit
  // product straight from the configuration missed the clock.
  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      for (int c = 0; c < IQ; c++) begin
        abs_part[p][c] <= absolute(m_sum[p][c]);
      end
      q_nonzero[p] <= q_sum[p] != '0;
    end
    gate_1 <= bpsk_gate;
    q_1 <= q_sum;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      larger[p] <= (abs_part[p][RE] > abs_part[p][IM]) ? abs_part[p][RE] : abs_part[p][IM];
      smaller[p] <= (abs_part[p][RE] > abs_part[p][IM]) ? abs_part[p][IM] : abs_part[p][RE];
      gate_q_low[p] <= (BPSK_GATE_W - 15)'(gate_1) * (BPSK_GATE_W - 15)'(q_1[p][14:0]);
      gate_q_high[p] <= (BPSK_GATE_W - 15)'(gate_1) *
          (BPSK_GATE_W - 15)'(q_1[p][BPSK_Q_SUM_W-1:15]);
    end
    q_nonzero2 <= q_nonzero;
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < POLS; p++) begin
      magnitude[p] <= (BPSK_M_SUM_W + 1)'(larger[p]) + (BPSK_M_SUM_W + 1)'(smaller[p] >> 1);
      gate_q3[p]   <= BPSK_GATE_W'(gate_q_low[p]) + (BPSK_GATE_W'(gate_q_high[p]) << 15);
    end
    q_nonzero3 <= q_nonzero2;
  end

  always_ff @(posedge clk) begin
    gate_pass <= 1'b1;
    for (int p = 0; p < POLS; p++) begin
      if (!q_nonzero3[p] || (BPSK_GATE_W'(magnitude[p]) << 8) < gate_q3[p]) begin
        gate_pass <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      gate_count <= '0;
    end else if (stage_valid[5]) begin
      if (gate_pass) begin
        gate_count <= (gate_count == CONV_W'(CONV_PERIODS)) ? gate_count : gate_count + 1'b1;
      end else begin
        gate_count <= '0;
      end
    end
  end

  assign gate_open = gate_count == CONV_W'(CONV_PERIODS);

  // Leaky averages of M and Q of the X output
  logic [IQ-1:0][AVG_W-1:0] diff;
  logic [IQ-1:0][AVG_W-1:0] average;
  logic [AVG_W-1:0] diff_q;
  logic [AVG_W-1:0] average_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < IQ; c++) begin
      diff[c] <= AVG_W'($signed(m_sum[POL_X][c])) - average[c];
    end
    diff_q <= AVG_W'(q_sum[POL_X]) - average_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      average   <= '0;
      average_q <= '0;
    end else if (stage_valid[2]) begin
      for (int c = 0; c < IQ; c++) begin
        average[c] <= average[c] + AVG_W'($signed(diff[c]) >>> BPSK_LEAK_SHIFT);
      end
      average_q <= average_q + AVG_W'($signed(diff_q) >>> BPSK_LEAK_SHIFT);
    end
  end

  function automatic logic [AVG_W-1:0] scale_down(input logic [AVG_W-1:0] value);
    return AVG_W'(($signed(value) + AVG_W'(1 << (PERIOD_SHIFT - 1))) >>> PERIOD_SHIFT);
  endfunction

  function automatic logic signed [SYM_W-1:0] saturate_m(input logic [AVG_W-1:0] value);
    logic signed [AVG_W-1:0] rounded;
    rounded = $signed(scale_down(value));
    if (rounded > AVG_W'((1 << (SYM_W - 1)) - 1)) begin
      return SYM_W'((1 << (SYM_W - 1)) - 1);
    end else if (rounded < -AVG_W'(1 << (SYM_W - 1))) begin
      return SYM_W'(1 << (SYM_W - 1));
    end
    return SYM_W'(rounded);
  endfunction

  // Magnitude bits from bit 4 up, which decide the gain
  function automatic logic [SYM_W-1:4] magnitude_bits(input logic [SYM_W-1:0] value);
    return (SYM_W - 4)'((value[SYM_W-1] ? -value : value) >> 4);
  endfunction

  function automatic logic [4:0] leading_one(input logic [BPSK_Q_SUM_W-1:0] value);
    leading_one = '0;
    for (int b = 0; b < BPSK_Q_SUM_W; b++) begin
      if (value[b]) begin
        leading_one = 5'(b);
      end
    end
  endfunction

  // Reciprocal table over the mantissa bins of q, built at elaboration
  function automatic int reciprocal(input int index);
    return ((1 << 17) + (129 + 2 * index)) / (258 + 4 * index);
  endfunction

  logic [63:0][8:0] recip_table;

  for (genvar i = 0; i < 64; i++) begin : g_recip
    assign recip_table[i] = 9'(reciprocal(i));
  end

  // m, q and h = |m|^2 / q: round and saturate, size and leading one, table index, table, product,
  // shift, then publish scaled by 2^gain, so that a small m still turns the matrix at full rate
  logic signed [IQ-1:0][SYM_W-1:0] m3;
  logic [BPSK_Q_SUM_W-1:0] q3;
  logic signed [IQ-1:0][SYM_W-1:0] m4;
  logic [IQ-1:0][SQ_W-1:0] m_square4;
  logic [SYM_W-1:4] m_top4;
  logic [BPSK_Q_SUM_W-1:0] q4;
  logic [4:0] q_top4;
  logic signed [IQ-1:0][SYM_W-1:0] m5;
  logic [BPSK_H_W-1:0] square5;
  logic [2:0] gain5;
  logic [5:0] index5;
  logic [4:0] q_top5;
  logic q_zero5;
  logic signed [IQ-1:0][SYM_W-1:0] m6;
  logic [BPSK_H_W-1:0] square6;
  logic [2:0] gain6;
  logic [8:0] recip6;
  logic [4:0] q_top6;
  logic q_zero6;
  logic signed [IQ-1:0][SYM_W-1:0] m7;
  logic [2:0] gain7;
  logic [BPSK_H_W+8:0] product7;
  logic [4:0] q_top7;
  logic q_zero7;
  logic signed [IQ-1:0][SYM_W-1:0] m8;
  logic [2:0] gain8;
  logic [BPSK_H_W-1:0] h8;
  logic [5:0] mantissa_bin;
  logic [BPSK_H_W+9:0] rounded_product;
  logic [BPSK_H_W+1+BPSK_GAIN_MAX:0] h_scaled;
  logic signed [SYM_W-1:0] m_re_next;
  logic signed [SYM_W-1:0] m_im_next;

  always_ff @(posedge clk) begin
    for (int c = 0; c < IQ; c++) begin
      m3[c] <= saturate_m(average[c]);
    end
    q3 <= BPSK_Q_SUM_W'(scale_down(average_q));
  end

  always_ff @(posedge clk) begin
    m4 <= m3;
    for (int c = 0; c < IQ; c++) begin
      m_square4[c] <= SQ_W'($signed(m3[c]) * $signed(m3[c]));
    end
    m_top4 <= magnitude_bits(m3[RE]) | magnitude_bits(m3[IM]);
    q4 <= q3;
    q_top4 <= leading_one(q3);
  end

  assign mantissa_bin = 6'((((BPSK_Q_SUM_W + 9)'(q4) << BPSK_SCALE_SHIFT) >> q_top4) >> 2);

  always_ff @(posedge clk) begin
    m5 <= m4;
    square5 <= BPSK_H_W'(((SQ_W + 1)'(m_square4[RE]) + (SQ_W + 1)'(m_square4[IM]) +
                          (SQ_W + 1)'(ROUND)) >> BPSK_SCALE_SHIFT);
    if (m_top4[SYM_W-1:8] != '0) begin
      gain5 <= 3'd0;
    end else if (m_top4[7]) begin
      gain5 <= 3'd1;
    end else if (m_top4[6]) begin
      gain5 <= 3'd2;
    end else if (m_top4[5]) begin
      gain5 <= 3'd3;
    end else if (m_top4[4]) begin
      gain5 <= 3'd4;
    end else begin
      gain5 <= 3'(BPSK_GAIN_MAX);
    end
    index5  <= mantissa_bin;
    q_top5  <= q_top4;
    q_zero5 <= q4 == '0;
  end

  always_ff @(posedge clk) begin
    m6 <= m5;
    square6 <= square5;
    gain6 <= gain5;
    recip6 <= recip_table[index5];
    q_top6 <= q_top5;
    q_zero6 <= q_zero5;
  end

  always_ff @(posedge clk) begin
    m7 <= m6;
    gain7 <= gain6;
    product7 <= (BPSK_H_W + 9)'(square6) * (BPSK_H_W + 9)'(recip6);
    q_top7 <= q_top6;
    q_zero7 <= q_zero6;
  end

  assign rounded_product = ((BPSK_H_W + 10)'(product7) + ((BPSK_H_W + 10)'(1) << q_top7)) >>
      (q_top7 + 5'd1);

  always_ff @(posedge clk) begin
    m8 <= m7;
    gain8 <= gain7;
    if (q_zero7) begin
      h8 <= '0;
    end else if (rounded_product > (BPSK_H_W + 10)'((1 << BPSK_H_W) - 1)) begin
      h8 <= '1;
    end else begin
      h8 <= BPSK_H_W'(rounded_product);
    end
  end

  assign h_scaled  = (BPSK_H_W + 2 + BPSK_GAIN_MAX)'(h8) << gain8;
  assign m_re_next = $signed(m8[RE]) <<< gain8;
  assign m_im_next = $signed(m8[IM]) <<< gain8;

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      m_re <= '0;
      m_dmc <= '0;
      m_cpd <= '0;
      h <= '0;
    end else if (stage_valid[9]) begin
      m_re <= m_re_next;
      m_dmc <= -SUM_W'(m_im_next) - SUM_W'(m_re_next);
      m_cpd <= SUM_W'(m_re_next) - SUM_W'(m_im_next);
      h <= (h_scaled > (BPSK_H_W + 2 + BPSK_GAIN_MAX)'((1 << BPSK_H_W) - 1)) ? '1 :
          BPSK_H_W'(h_scaled);
    end
  end

endmodule
