// The link supervisor owns the active configuration and runs cold and warm acquisition attempts.
// Each link state enables one more loop and has its own timeout in cycles, shorter in a warm
// attempt. A failed start matrix moves on to the next one and any other failure starts cold. While
// the pilots are good the loop units save their state, and a fade, a lost lock or a power rise
// restarts warm from that copy. Commits wait for a frame boundary, and a new rate or modulation
// lets the running frame drain in the old mode and then takes effect with a cold start.
module scv_supervisor #(
    parameter int TIMEOUT_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    scv_ctrl_if.supervisor control,
    scv_reg_if.supervisor  registers,


    output logic fade_detect
);

  import scv_pkg::*;

  // Timeouts and dwell times in cycles of the full build. A build with fewer lanes moves fewer
  // symbols per cycle, so its loops need proportionally more cycles and every limit is scaled
  // up by 2^TIMEOUT_SHIFT.
  localparam int AGC_TIMEOUT = 192;
  localparam int TIMING_TIMEOUT = 2048;
  localparam int CMA_TIMEOUT = 1024;
  localparam int FFT_TIMEOUT = 2048;
  localparam int FREQ_TIMEOUT = 896;
  localparam int DD_DWELL = 128;
  localparam int FRAME_TIMEOUT = 544;
  localparam int WARM_AGC_TIMEOUT = 128;
  localparam int WARM_TIMING_TIMEOUT = 384;
  localparam int WARM_FREQ_TIMEOUT = 256;
  localparam int WARM_FRAME_TIMEOUT = 272;
  localparam int FADE_TIMEOUT = 4000;
  localparam int TIMER_W = 12 + TIMEOUT_SHIFT;
  localparam int TRIES_W = 2;

  // Start matrices per attempt: a warm attempt begins on the held taps and may re-seed once
  localparam logic [TRIES_W-1:0] COLD_LAST_TRY = TRIES_W'(3);
  localparam logic [TRIES_W-1:0] WARM_LAST_TRY = TRIES_W'(1);

  // Drain of a frame after its boundary: the frame unit's delay line and the demapper, timed at
  // the slowest rate, where one valid ADC block of SYMBOLS symbols arrives every fourth cycle.
  // One block more covers a 50 ppm slow symbol clock. Frame unit output 4 cycles after its input
  // block, demapper 6 plus one for waiting words (none wait at the /4 rate), boundary pulse 2 after the input block.
  localparam int SYMBOLS = 64 >> TIMEOUT_SHIFT;
  localparam int FRAME_LANES = SYMBOLS + 1;
  localparam int FRAME_DELAY = frame_delay_blocks(FRAME_LANES);
  localparam int DRAIN_BLOCKS = (FRAME_DELAY * FRAME_LANES + SYMBOLS - 1) / SYMBOLS + 1;
  localparam int MODE_DRAIN = 4 * DRAIN_BLOCKS + 4 + 7 - 2;
  localparam int FRAME_CYCLES = FRAME_LEN / SYMBOLS;
  localparam int TAIL_W = $clog2(4 * FRAME_CYCLES + MODE_DRAIN + 1);

  scv_link_e state;
  scv_link_e held_from;
  logic [TIMER_W-1:0] timer;
  logic [SEED_W-1:0] seed;
  logic [TRIES_W-1:0] tries;
  logic warm;
  logic copy_failed;
  logic rise_armed;
  scv_cfg_t active;
  scv_cfg_t pending_cfg;
  logic pending;
  logic [TAIL_W-1:0] frame_tail;
  scv_ctrl_t ctrl;
  logic fade;
  logic [IRQ_W-1:0] sup_event;

  scv_link_e next_state;
  logic restart;
  logic reseed;
  logic warm_go;
  logic rise_restart;
  logic episode_start;
  logic warm_next;
  logic [SEED_W-1:0] seed_next;
  logic last_try;
  logic rise;
  logic watch_rise;
  logic in_lock;
  logic snapshot;
  logic promote;
  logic saved_valid;
  logic [AGE_W-1:0] age_next;
  logic age_frozen;
  logic slip_rate;
  logic stale;
  logic agc_settled;
  logic timing_locked;
  logic cma_converged;
  logic fft_done;
  logic freq_locked;
  logic warm_allowed;
  logic ready;
  logic new_mode;
  logic apply;
  logic mode_change;
  logic mode_now;
  logic [TIMER_W-1:0] timer_limit;
  logic timeout;
  logic holding;
  logic held_next;
  logic loss;
  logic back;
  logic fade_expired;
  logic [POWER_W-1:0] threshold;
  logic pol_failure;
  scv_ctrl_t ctrl_next;
  logic [IRQ_W-1:0] event_next;
  scv_cfg_t committed;

  assign committed = registers.committed;

  // Output frame still running: from a boundary, one frame plus its drain at the active rate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_tail <= '0;
    end else if (control.frame_boundary) begin
      frame_tail <= TAIL_W'((FRAME_CYCLES << active.rate) + MODE_DRAIN);
    end else if (frame_tail != '0) begin
      frame_tail <= frame_tail - 1'b1;
    end
  end

  // Commit and the active configuration. A new mode drains the frame that a boundary ended, starts
  // cold at once at an empty output, and waits for the end of a fade.
  assign ready = pending && !(state inside {LINK_RESET, LINK_MODE})
      && (control.frame_boundary || (!control.frame_locked && frame_tail == '0));
  assign new_mode = pending_cfg.rate != active.rate || pending_cfg.modulation != active.modulation;
  assign mode_change = ready && new_mode && state != LINK_FADE && control.frame_boundary;
  assign mode_now = ready && new_mode && state != LINK_FADE && !control.frame_boundary;
  assign apply = (ready && !new_mode) || mode_now || (state == LINK_MODE && timeout);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= CFG_DEFAULT;
      pending_cfg <= CFG_DEFAULT;
      pending <= 1'b0;
    end else begin
      if (state == LINK_RESET) begin
        active <= committed;
      end else if (apply) begin
        active <= pending_cfg;
      end

      // A commit in the cycle that applies the previous one stays pending.
      if (registers.commit) begin
        pending_cfg <= registers.shadow;
        pending <= 1'b1;
      end else if (apply) begin
        pending <= 1'b0;
      end
    end
  end

  // Loss of signal
  scv_supervisor_los u_los (
      .clk(clk),
      .rst_n(rst_n),
      .power_valid(control.power_valid),
      .power(control.power),
      .power_sat(control.power_sat),
      .los_drop(active.los_drop),
      .los_rise(active.los_rise),
      .los_return(active.los_return),
      .los_floor(active.los_floor),
      .los_blocks(active.los_blocks),
      .watch_loss(watch_loss(state)),
      .watch_return(state == LINK_FADE),
      .watch_rise(watch_rise),
      .episode_start(episode_start),
      .locked(state == LINK_LOCKED),
      .lock_entry(next_state == LINK_LOCKED && state != LINK_LOCKED),
      .fade_expired(fade_expired),
      .loss(loss),
      .back(back),
      .rise(rise),
      .threshold(threshold)
  );

  assign watch_rise = rise_armed && acquiring(state);

  // Link state sequence
  always_comb begin
    timer_limit = TIMER_W'((warm ? warm_limit(state) : state_limit(state)) << TIMEOUT_SHIFT);
    if (state == LINK_MODE) begin
      timer_limit = TIMER_W'(MODE_DRAIN);
    end
  end

  assign timeout = timer == timer_limit - 1'b1;
  // The units clear their flags on our start and re-seed pulses, so in the cycle that shows one of
  // them the flags still come from before it and are ignored.
  assign stale = ctrl.cold_start || ctrl.warm_start || ctrl.eq_reseed;
  assign agc_settled = control.agc_settled && !stale;
  assign timing_locked = control.timing_locked && !stale;
  assign cma_converged = control.cma_converged && !stale;
  assign fft_done = control.fft_done && !stale && !ctrl.fft_start;
  assign freq_locked = control.freq_locked && !stale;
  assign pol_failure = (control.eq_singular || control.eq_false_lock) && !stale;
  assign warm_allowed = saved_valid && !copy_failed;
  assign last_try = tries == (warm ? WARM_LAST_TRY : COLD_LAST_TRY);

  // A lost lock, a return and a power rise start warm when the saved copy is valid.
  always_comb begin
    next_state = state;
    restart = 1'b0;
    reseed = 1'b0;
    warm_go = 1'b0;
    rise_restart = 1'b0;
    fade_expired = 1'b0;
    if (state == LINK_RESET) begin
      restart = 1'b1;
    end else if (mode_change) begin
      next_state = LINK_MODE;
    end else if (mode_now) begin
      restart = 1'b1;
    end else if (loss) begin
      next_state = LINK_FADE;
    end else begin
      case (state)
        LINK_AGC: begin
          if (agc_settled) begin
            next_state = LINK_TIMING;
          end else if (timeout) begin
            restart = 1'b1;
          end
        end
        LINK_TIMING: begin
          if (timing_locked) begin
            next_state = LINK_CMA;
          end else if (timeout) begin
            restart = 1'b1;
          end
        end
        LINK_CMA: begin
          if (pol_failure || (timeout && !cma_converged)) begin
            reseed  = !last_try;
            restart = last_try;
          end else if (cma_converged) begin
            next_state = warm ? LINK_FREQ : LINK_FFT;
          end
        end
        LINK_FFT: begin
          if (pol_failure) begin
            reseed  = !last_try;
            restart = last_try;
          end else if (fft_done) begin
            next_state = LINK_FREQ;
          end else if (timeout) begin
            restart = 1'b1;
          end
        end
        LINK_FREQ: begin
          if (pol_failure) begin
            reseed  = !last_try;
            restart = last_try;
          end else if (freq_locked) begin
            next_state = LINK_DD;
          end else if (timeout) begin
            restart = 1'b1;
          end
        end
        LINK_DD: begin
          if (pol_failure) begin
            reseed  = !last_try;
            restart = last_try;
          end else if (timeout) begin
            next_state = LINK_FRAME;
          end
        end
        LINK_FRAME: begin
          // A frame search that times out is taken as a symmetric false lock.
          if (control.frame_locked) begin
            next_state = LINK_LOCKED;
          end else if (pol_failure || timeout) begin
            reseed  = !last_try;
            restart = last_try;
          end
        end
        LINK_LOCKED: begin
          // The held taps of a false lock are not reused, so the warm attempt re-seeds at once.
          if (control.eq_false_lock && !stale) begin
            warm_go = warm_allowed;
            restart = !warm_allowed;
            reseed  = warm_allowed;
          end else if (control.lock_lost || !control.frame_locked) begin
            warm_go = warm_allowed;
            restart = !warm_allowed;
          end
        end
        LINK_FADE: begin
          if (back) begin
            warm_go = warm_allowed;
            restart = !warm_allowed;
          end else if (timeout) begin
            // A return that the rule misses must not hold every loop for good. The cold start
            // drops the reference too, so a weaker signal is not taken for the fade again.
            restart = 1'b1;
            fade_expired = 1'b1;
          end
        end
        LINK_MODE: begin
          if (timeout) begin
            restart = 1'b1;
          end
        end
        default: begin
          restart = 1'b1;
        end
      endcase
    end

    // A rise that meets another transition waits, and its count goes on. It may use a failed copy,
    // because the attempt that failed ran on the faded signal.
    if (rise && next_state == state && !restart && !reseed && !warm_go) begin
      rise_restart = 1'b1;
      warm_go = saved_valid;
      restart = !saved_valid;
    end

    if (restart || warm_go) begin
      next_state = LINK_AGC;
    end else if (reseed) begin
      next_state = LINK_CMA;
    end
  end

  assign episode_start = ((restart || warm_go)
      && state inside {LINK_RESET, LINK_LOCKED, LINK_FADE, LINK_MODE}) || mode_now;
  assign warm_next = warm_go || (warm && !restart);
  assign seed_next = restart || reseed ? seed + 1'b1 : seed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LINK_RESET;
      held_from <= LINK_RESET;
      timer <= '0;
      // The first cold start after reset steps the entry on to 0.
      seed <= '1;
      tries <= '0;
      warm <= 1'b0;
      copy_failed <= 1'b0;
      rise_armed <= 1'b0;
    end else begin
      state <= next_state;
      if (held_next && !holding) begin
        held_from <= state;
      end
      if (next_state != state || restart || reseed || warm_go) begin
        timer <= '0;
      end else if (timer != '1) begin
        timer <= timer + 1'b1;
      end

      // Attempt, start matrix and the one rise restart of an episode
      seed <= seed_next;
      warm <= warm_next;
      if (restart || warm_go) begin
        tries <= TRIES_W'(reseed);
      end else if (reseed) begin
        tries <= tries + 1'b1;
      end
      if (promote) begin
        copy_failed <= 1'b0;
      end else if (restart && warm && acquiring(state)) begin
        copy_failed <= 1'b1;
      end
      if (episode_start) begin
        rise_armed <= 1'b1;
      end else if (rise_restart) begin
        rise_armed <= 1'b0;
      end
    end
  end

  // Saved loop state, taken only while the link stays locked
  assign in_lock = state == LINK_LOCKED && next_state == LINK_LOCKED;

  scv_supervisor_saved u_saved (
      .clk(clk),
      .rst_n(rst_n),
      .in_lock(in_lock),
      .pilot_block(|control.pilot_event),
      .pilot_bad(|control.pilot_error),
      .invalidate(mode_change || mode_now),
      .snapshot(snapshot),
      .promote(promote),
      .valid(saved_valid),
      .age_next(age_next)
  );

  // The age shown with a warm start stays for the whole warm attempt.
  assign age_frozen = warm_next && acquiring(next_state) && !warm_go;

  // Slip-rate interrupt
  scv_supervisor_slip_rate u_slip_rate (
      .clk(clk),
      .rst_n(rst_n),
      .frame_boundary(control.frame_boundary),
      .slip_event(control.slip_event),
      .window(active.slip_rate_window),
      .limit(active.slip_rate_limit),
      .rate_event(slip_rate)
  );

  // Loop control. A fade and a mode change freeze the loops of the state they interrupted, and
  // frame_run stays up in a mode change so that the frame unit completes the running frame.
  assign holding   = state inside {LINK_FADE, LINK_MODE};
  assign held_next = next_state inside {LINK_FADE, LINK_MODE};

  always_comb begin
    ctrl_next = loop_enables(held_next ? (holding ? held_from : state) : next_state);
    ctrl_next.hold = held_next;
    ctrl_next.cold_start = restart;
    ctrl_next.warm_start = warm_go;
    ctrl_next.eq_reseed = reseed;
    ctrl_next.eq_seed = seed_next;
    ctrl_next.snapshot = snapshot;
    ctrl_next.promote = promote;
    ctrl_next.saved_age = age_frozen ? ctrl.saved_age : age_next;
    ctrl_next.fft_start = next_state == LINK_FFT && state != LINK_FFT;
    ctrl_next.frame_warm = warm_next && next_state == LINK_FRAME;
    ctrl_next.los_threshold = threshold;
  end

  // Interrupt causes
  always_comb begin
    event_next = '0;
    event_next[IRQ_LOCK] = next_state == LINK_LOCKED && state != LINK_LOCKED;
    event_next[IRQ_LOCK_LOST] = state == LINK_LOCKED && next_state != LINK_LOCKED;
    event_next[IRQ_FADE] = next_state == LINK_FADE && state != LINK_FADE;
    event_next[IRQ_SIGNAL_BACK] = state == LINK_FADE && back;
    event_next[IRQ_RESEED] = reseed;
    event_next[IRQ_COLD_START] = restart;
    event_next[IRQ_COMMIT_DONE] = apply;
    event_next[IRQ_SLIP_RATE] = slip_rate;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl <= '0;
      fade <= 1'b0;
      sup_event <= '0;
    end else begin
      ctrl <= ctrl_next;
      fade <= next_state == LINK_FADE;
      sup_event <= event_next;
    end
  end

  assign control.cfg = active;
  assign control.ctrl = ctrl;
  assign control.link_state = state;
  assign control.fade = fade;
  assign control.sup_event = sup_event;
  assign registers.active = active;
  assign registers.commit_pending = pending;
  assign fade_detect = fade;

  function automatic int state_limit(input scv_link_e link);
    case (link)
      LINK_AGC: return AGC_TIMEOUT;
      LINK_TIMING: return TIMING_TIMEOUT;
      LINK_CMA: return CMA_TIMEOUT;
      LINK_FFT: return FFT_TIMEOUT;
      LINK_FREQ: return FREQ_TIMEOUT;
      LINK_DD: return DD_DWELL;
      LINK_FRAME: return FRAME_TIMEOUT;
      LINK_FADE: return FADE_TIMEOUT;
      default: return 0;
    endcase
  endfunction

  function automatic int warm_limit(input scv_link_e link);
    case (link)
      LINK_AGC: return WARM_AGC_TIMEOUT;
      LINK_TIMING: return WARM_TIMING_TIMEOUT;
      LINK_CMA: return CMA_TIMEOUT;
      LINK_FREQ: return WARM_FREQ_TIMEOUT;
      LINK_DD: return DD_DWELL;
      LINK_FRAME: return WARM_FRAME_TIMEOUT;
      LINK_FADE: return FADE_TIMEOUT;
      default: return 0;
    endcase
  endfunction

  function automatic logic acquiring(input scv_link_e link);
    return link inside {LINK_AGC, LINK_TIMING, LINK_CMA, LINK_FFT, LINK_FREQ, LINK_DD, LINK_FRAME};
  endfunction

  function automatic logic watch_loss(input scv_link_e link);
    return acquiring(link) || link == LINK_LOCKED;
  endfunction

  // Loops that run in each state
  function automatic scv_ctrl_t loop_enables(input scv_link_e link);
    loop_enables = '0;
    case (link)
      LINK_AGC: begin
        loop_enables.agc_run = 1'b1;
      end
      LINK_TIMING: begin
        loop_enables.agc_run = 1'b1;
        loop_enables.timing_run = 1'b1;
      end
      LINK_CMA, LINK_FFT: begin
        loop_enables.agc_run = 1'b1;
        loop_enables.timing_run = 1'b1;
        loop_enables.eq_run = 1'b1;
      end
      LINK_FREQ: begin
        loop_enables.agc_run = 1'b1;
        loop_enables.timing_run = 1'b1;
        loop_enables.eq_run = 1'b1;
        loop_enables.freq_run = 1'b1;
      end
      LINK_DD: begin
        loop_enables.agc_run = 1'b1;
        loop_enables.timing_run = 1'b1;
        loop_enables.eq_run = 1'b1;
        loop_enables.freq_run = 1'b1;
        loop_enables.eq_dd = 1'b1;
      end
      LINK_FRAME, LINK_LOCKED: begin
        loop_enables.agc_run = 1'b1;
        loop_enables.timing_run = 1'b1;
        loop_enables.eq_run = 1'b1;
        loop_enables.freq_run = 1'b1;
        loop_enables.eq_dd = 1'b1;
        loop_enables.frame_run = 1'b1;
      end
      default: ;
    endcase
  endfunction

endmodule
