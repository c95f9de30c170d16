// Random stimulus for the proof harnesses, so that the simulator runs the same properties
module scv_formal_sim_tb;
  import scv_pkg::*;
  import scv_timing_pkg::*;

  localparam int CELL_CYCLES = 65536;
  localparam int CYCLES = 80000;
  localparam int EB_SMALL = 3;
  localparam int EB_LANES = 9;
  localparam int FP_LANES = 9;
  localparam int CELL_WIDTHS = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Reset at the start and once under traffic
  always @(posedge clk) begin
    rst_n <= !(cycle < 4 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 3));
  end

  // Averaging cells: every pair of 8-bit angles, random pairs at the wider grids
  logic [15:0] pair = '0;
  logic [5:0] cell_flags = '0;
  logic [CELL_WIDTHS-1:0][11:0] cell_a = '0;
  logic [CELL_WIDTHS-1:0][11:0] cell_b = '0;

  always @(posedge clk) begin
    pair <= pair + 1'b1;
    cell_flags <= 6'($urandom);
    for (int w = 0; w < CELL_WIDTHS; w++) begin
      cell_a[w] <= 12'($urandom);
      cell_b[w] <= $urandom_range(0, 3) == 0 ? cell_a[w] : 12'($urandom);
    end
  end

  for (genvar w = 0; w < CELL_WIDTHS; w++) begin : g_cell
    localparam int WIDTH = 8 + w;
    logic [WIDTH-1:0] a;
    logic [WIDTH-1:0] b;

    assign a = w == 0 ? WIDTH'(pair[15:8]) : cell_a[w][WIDTH-1:0];
    assign b = w == 0 ? WIDTH'(pair[7:0]) : cell_b[w][WIDTH-1:0];

    scv_cpe_cell_harness #(
        .WIDTH(WIDTH)
    ) u_cell (
        .clk(clk),
        .a(a),
        .a_reliable(cell_flags[0]),
        .a_valid(cell_flags[1] || cell_flags[2]),
        .b(b),
        .b_reliable(cell_flags[3]),
        .b_valid(cell_flags[4] || cell_flags[5])
    );
  end

  // Elastic buffers, mostly the counts the NCO gives
  for (genvar size = 0; size < 2; size++) begin : g_buffer
    localparam int LANES = size == 0 ? EB_SMALL : EB_LANES;
    logic block_valid;
    logic [$clog2(LANES+1)-1:0] block_count;
    scv_timing_symbol_t payload[LANES];

    always @(posedge clk) begin
      block_valid <= $urandom_range(0, 9) != 0;
      block_count <= $urandom_range(0, 15) == 0 ? $urandom_range(0, LANES)
          : $urandom_range(LANES - 2, LANES);
      for (int lane = 0; lane < LANES; lane++) begin
        payload[lane] <= {$urandom, $urandom, $urandom};
      end
    end

    scv_elastic_buffer_harness #(
        .LANES(LANES)
    ) u_buffer (
        .clk(clk),
        .rst_n(rst_n),
        .block_valid(block_valid),
        .block_count(block_count),
        .payload(payload)
    );
  end

  // Supervisor with status inputs that let each step finish in time
  logic power_valid;
  logic [POWER_W-1:0] power;
  logic power_sat;
  logic agc_settled;
  logic timing_locked;
  logic cma_converged;
  logic eq_singular;
  logic eq_false_lock;
  logic freq_locked;
  logic fft_done;
  logic [POLS-1:0] pilot_event;
  logic [POLS-1:0] pilot_error;
  logic frame_locked;
  logic frame_boundary;
  logic lock_lost;
  logic commit;
  scv_cfg_t shadow;
  scv_link_e link_state;
  scv_ctrl_t ctrl;
  scv_cfg_t active;
  logic fade_detect;
  logic [11:0] dwell;
  logic [12:0] limit;
  logic [POWER_W-1:0] threshold;
  logic last_matrix;
  logic warm;
  scv_link_e last_state;
  int locks = 0;
  int warm_locks = 0;
  int promotions = 0;
  int warm_starts = 0;

  assign dwell = u_supervisor.u_supervisor.u_lock_checker.dwell;
  assign limit = u_supervisor.u_supervisor.u_lock_checker.limit;
  assign threshold = u_supervisor.u_supervisor.threshold;
  assign warm = u_supervisor.u_supervisor.warm;
  assign last_matrix = !warm && u_supervisor.u_supervisor.tries == 2'd3;
  assign last_state = u_supervisor.u_supervisor.u_lock_checker.last_state;

  always @(posedge clk) begin
    logic due;
    due = 1'b0;
    case (link_state)
      LINK_AGC, LINK_TIMING, LINK_FFT, LINK_FREQ: due = {1'b0, dwell} + 13'd2 == limit;
      LINK_CMA, LINK_FRAME: due = (last_matrix || warm) && {1'b0, dwell} + 13'd2 == limit;
      default: due = 1'b0;
    endcase
    power_valid <= $urandom_range(0, 3) != 0;
    power <= POWER_W'($urandom_range(496, 511));
    power_sat <= $urandom_range(0, 15) == 0;
    agc_settled <= due || $urandom_range(0, 63) == 0;
    timing_locked <= due || $urandom_range(0, 255) == 0;
    cma_converged <= due || $urandom_range(0, 511) == 0;
    fft_done <= due || $urandom_range(0, 255) == 0;
    freq_locked <= due || $urandom_range(0, 255) == 0;
    pilot_event <= 2'($urandom_range(0, 3));
    pilot_error <= $urandom_range(0, 511) == 0 ? 2'b01 : 2'b00;
    // Frame lock, once found, holds for about 4,096 cycles
    frame_locked <= frame_locked && link_state inside {LINK_FRAME, LINK_LOCKED}
        ? $urandom_range(0, 4095) != 0 : due || $urandom_range(0, 511) == 0;
    eq_singular <= !last_matrix && $urandom_range(0, 2047) == 0;
    eq_false_lock <= !last_matrix && $urandom_range(0, 2047) == 0;
    frame_boundary <= $urandom_range(0, 127) == 0;
    lock_lost <= link_state == LINK_LOCKED && $urandom_range(0, 2047) == 0;
    commit <= $urandom_range(0, 1023) == 0;
    shadow <= CFG_DEFAULT;
    shadow.cpe_n <= 4'($urandom_range(2, 8));
    shadow.los_blocks <= 8'($urandom_range(4, 32));
    if (link_state == LINK_LOCKED && last_state != LINK_LOCKED) begin
      locks <= locks + 1;
      warm_locks <= warm_locks + int'(warm);
    end
    promotions <= promotions + int'(ctrl.promote);
    warm_starts <= warm_starts + int'(ctrl.warm_start);
  end

  scv_supervisor_harness u_supervisor (
      .clk(clk),
      .rst_n(rst_n),
      .power_valid(power_valid),
      .power(power),
      .power_sat(power_sat),
      .agc_settled(agc_settled),
      .timing_locked(timing_locked),
      .cma_converged(cma_converged),
      .eq_singular(eq_singular),
      .eq_false_lock(eq_false_lock),
      .freq_locked(freq_locked),
      .fft_done(fft_done),
      .frame_locked(frame_locked),
      .frame_boundary(frame_boundary),
      .lock_lost(lock_lost),
      .slip_event(1'b0),
      .pilot_event(pilot_event),
      .pilot_error(pilot_error),
      .commit(commit),
      .shadow(shadow),
      .committed(CFG_DEFAULT),
      .link_state(link_state),
      .ctrl(ctrl),
      .active(active),
      .fade_detect(fade_detect)
  );

  // Frame unit with random decisions, control and bubbles
  logic frame_run;
  logic frame_warm;
  logic bpsk;
  logic in_valid;
  logic [TAG_W-1:0] in_tag;
  logic [POLS-1:0][FP_LANES-1:0][PHASE_W-1:0] in_phase;
  logic [POLS-1:0][FP_LANES-1:0][1:0] in_decision;
  scv_flags_t [POLS-1:0][FP_LANES-1:0] in_flags;
  logic [POLS-1:0][FP_LANES-1:0] in_doubt;

  always @(posedge clk) begin
    frame_run <= $urandom_range(0, 999) != 0;
    frame_warm <= $urandom_range(0, 1) == 0;
    bpsk <= 1'b0;
    in_valid <= $urandom_range(0, 8) != 0;
    in_tag <= TAG_W'($urandom);
    for (int p = 0; p < POLS; p++) begin
      for (int lane = 0; lane < FP_LANES; lane++) begin
        in_phase[p][lane] <= PHASE_W'($urandom);
        in_decision[p][lane] <= 2'($urandom);
        in_flags[p][lane] <= FLAGS_W'($urandom);
        in_doubt[p][lane] <= $urandom_range(0, 99) == 0;
      end
    end
  end

  scv_frame_pilot_harness #(
      .LANES(FP_LANES)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .frame_run(frame_run),
      .frame_warm(frame_warm),
      .bpsk(bpsk),
      .miss_limit(4'd3),
      .in_valid(in_valid),
      .in_tag(in_tag),
      .in_phase(in_phase),
      .in_decision(in_decision),
      .in_flags(in_flags),
      .in_doubt(in_doubt)
  );

  initial begin
    wait (cycle == CYCLES);
    if (locks < 2 || warm_locks < 1) begin
      $error("supervisor locked %0d times (%0d warm), expected at least 2 and 1 warm", locks,
             warm_locks);
    end
    $display("formal properties in simulation: %0d cycles, %0d locks, %0d warm (%0d warm starts, %0d promotions)",
             CYCLES, locks, warm_locks, warm_starts, promotions);
    $finish;
  end

endmodule
