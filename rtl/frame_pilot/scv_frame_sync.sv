// Frame lock and slip chain. The lock state machine works on the correlator result of each block:
// a cold lock needs a second detection one frame after the first, a warm one a single strong
// detection. In lock, every pilot steps a per-polarization chain that opens a four-pilot window at
// an offset pilot and confirms or slides it, and the training word decides a window left open at
// the frame end. The chain writes the correction and disagreement of every pilot into a small table
// for the output side and keeps the lock-quality history.
module scv_frame_sync
  import scv_pkg::*;
  import scv_frame_pilot_pkg::*;
#(
    parameter int LANES = 65,
    localparam int LANE_W = $clog2(LANES),
    localparam int SLOTS_PER_BLOCK = (LANES + PILOT_SPACING - 1) / PILOT_SPACING
) (
    input logic clk,
    input logic rst_n,
    input logic frame_run,
    input logic frame_warm,
    input logic hold,
    input logic [MISS_W-1:0] miss_limit,

    // Block at the chain stage
    input logic in_valid,
    input logic in_aligned,
    input logic [POS_W-1:0] in_pos,
    input logic [BLK_W-1:0] in_block,
    input logic in_low_power,
    input logic detect,
    input logic detect_warm,
    input logic [LANE_W-1:0] detect_lane,
    input logic detect_swap,
    input logic [POLS-1:0][1:0] detect_offset,
    input logic expect_here,
    input logic [1:0] ahead_hit,
    input logic [1:0][POLS-1:0][1:0] ahead_offset,
    input logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][1:0] slot_offset,
    input logic bpsk,
    input logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][1:0] slot_slip,
    input logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0] slot_confirm,
    input logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0] slot_strong,
    input logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][1:0] slot_lean,
    input logic [SLOTS_PER_BLOCK-1:0][3:0][3:0][1:0] slot_pair,

    // Alignment back to the input side
    output logic realign,
    output logic [POS_W-1:0] realign_delta,
    output logic realign_swap,

    // State for the output side
    output logic locked,
    output logic swap,
    output logic [POS_W-1:0] next_pos,
    output logic [BLK_W-1:0] next_block,
    output logic [SLOTS-1:0][POLS-1:0][1:0] table_correction,
    output logic [SLOTS-1:0][POLS-1:0] table_disagree,
    output logic [SLOTS-1:0][POLS-1:0] table_weak,
    output logic [SLOTS-1:0][POLS-1:0] table_suspect,
    output logic [SLOTS-1:0][POLS-1:0][1:0] table_offset,

    // Status
    output logic [POLS-1:0][1:0] correction,
    output logic lock_lost,
    output logic slip_event,
    output logic [POLS-1:0] pilot_event,
    output logic [POLS-1:0] pilot_error,
    output logic [POLS-1:0][1:0] pilot_count,
    output logic [POLS-1:0][1:0] pilot_error_count
);

  typedef enum logic [1:0] {
    FRAME_SEARCH,
    FRAME_CONFIRM,
    FRAME_LOCKED
  } frame_state_e;

  typedef struct packed {
    logic [1:0] correction;
    logic [1:0] pending;
    logic [SLIP_WINDOW-2:0][1:0] offsets;
    logic [SLIP_WINDOW-2:0] strong_error;
    logic [SLIP_WINDOW-2:0][1:0] lean;
    logic [1:0] before_lean;
    logic [SLIP_WINDOW-2:0] excused;
    logic [HIST-1:0] history;
    logic [SLIP_WINDOW-1:0] recent_disagree;
    logic [HIST-1:0] unexplained;
    logic suspect;
    logic lost;
    logic fade;
    logic [FADE_CLEAR-1:0] since;
  } chain_t;

  frame_state_e state;
  frame_state_e state_d;
  logic [MISS_W-1:0] misses;
  logic [MISS_W-1:0] misses_d;
  logic last_miss;
  logic here_next;
  logic here_q;
  logic hit_ahead;
  logic [POLS-1:0][1:0] offset_ahead;
  logic swap_d;
  logic [POS_W-1:0] next_pos_d;
  logic [BLK_W-1:0] next_block_d;
  chain_t [POLS-1:0] chain;
  chain_t [POLS-1:0] chain_d;
  logic [SLOTS-1:0][POLS-1:0][1:0] correction_d;
  logic [SLOTS-1:0][POLS-1:0] disagree_d;
  logic [SLOTS-1:0][POLS-1:0] weak_d;
  logic [SLOTS-1:0][POLS-1:0] suspect_d;
  logic [SLOTS-1:0][POLS-1:0][1:0] offset_d;
  logic [SLOTS-1:0][1:0] pair_table;
  logic [SLOTS-1:0][1:0] pair_d;
  logic lost_now;
  logic aligned_once;
  logic aligned_once_d;
  logic slip_d;
  logic [POLS-1:0][1:0] count_d;
  logic [POLS-1:0][1:0] error_count_d;
  logic after_low;
  logic after_low_d;

  assign lost_now = (state == FRAME_LOCKED) && (chain[POL_X].lost || chain[POL_Y].lost);

  // One decided pilot into the lock-quality history. The suspect and lost tests run after every
  // pilot, not once per block, because a single step can decide up to four pilots. A weak pilot
  // counts toward lost but not toward suspect, where noise pairs would erase whole runs of
  // intervals. An excused pilot, taken in a hold or next to a low-power symbol, leaves the history
  // as it is.
  //
  // The unexplained count and the pilots since the fade are thermometer codes (bit k set for a
  // count above k), so that a push shifts them by one place instead of adding. A block's logic
  // holds 15 pushes one behind the other, and 15 adders in a row did not fit the clock.
  function automatic chain_t push(input chain_t value, input logic unexplained,
                                  input logic weak_pilot, input logic excused_pilot);
    chain_t result;
    logic [2:0] recent;
    result = value;
    if (excused_pilot) begin
      return result;
    end
    result.since = {result.since[FADE_CLEAR-2:0], 1'b1};
    if (unexplained && !result.history[HIST-1]) begin
      result.unexplained = {result.unexplained[HIST-2:0], 1'b1};
    end else if (!unexplained && result.history[HIST-1]) begin
      result.unexplained = {1'b0, result.unexplained[HIST-1:1]};
    end
    result.history = {result.history[HIST-2:0], unexplained};
    result.recent_disagree = {result.recent_disagree[SLIP_WINDOW-2:0], unexplained && !weak_pilot};
    recent = 3'(result.recent_disagree[0]) + 3'(result.recent_disagree[1])
        + 3'(result.recent_disagree[2]) + 3'(result.recent_disagree[3]);
    if (recent >= 3'(SUSPECT_COUNT)) begin
      result.suspect = 1'b1;
    end else if (!result.unexplained[CLEAR_COUNT]) begin
      result.suspect = 1'b0;
    end
    if (result.unexplained[LOST_COUNT-1]) begin
      result.lost = 1'b1;
    end
    return result;
  endfunction

  // Whether a pilot's lean points toward slip m: either way for a half turn
  function automatic logic toward(input logic [1:0] lean, input logic [1:0] m);
    case (m)
      2'd1: return lean[LEAN_UP];
      2'd3: return lean[LEAN_DOWN];
      2'd2: return |lean;
      default: return 1'b0;
    endcase
  endfunction

  // A quarter turn of the modulation: 1 or 3 in QPSK, 2 in BPSK
  function automatic logic quarter(input logic [1:0] m, input logic bpsk_mode);
    return bpsk_mode ? m == 2'd2 : m[0];
  endfunction

  // Which side of 45 degrees the mean of both outputs' errors of a pilot lies toward quarter turn m
  function automatic logic pair_new(input logic [1:0] pair, input logic [1:0] m);
    return m == 2'd3 ? pair[LEAN_DOWN] : pair[LEAN_UP];
  endfunction

  // Training word and pilot steps of one block
  always_comb begin
    logic here;
    logic hit;
    logic [POLS-1:0][1:0] word_offset;
    logic start;
    logic stop;
    logic word_step;
    logic word_missed;
    logic judged;
    logic [POS_W-1:0] block_pos;
    logic [4:0] block_lane;
    logic [4:0] first_lane;
    logic detect_start;
    logic excused_now;
    logic [POLS-1:0] word_leaning;
    logic [POLS-1:0][1:0] word_slip;
    logic [POLS-1:0][1:0] word_pending;
    logic [POLS-1:0] word_first_weak;
    logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] pilot_leaning;
    logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] pilot_confirmed;
    logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] pilot_first_weak;
    logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][1:0] pilot_slip;
    logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][1:0] pilot_correction;

    state_d = state;
    misses_d = misses;
    swap_d = swap;
    next_pos_d = next_pos;
    next_block_d = next_block;
    chain_d = chain;
    correction_d = table_correction;
    disagree_d = table_disagree;
    weak_d = table_weak;
    suspect_d = table_suspect;
    offset_d = table_offset;
    pair_d = pair_table;
    slip_d = 1'b0;
    count_d = '0;
    error_count_d = '0;
    realign = 1'b0;
    realign_delta = '0;
    realign_swap = swap;
    aligned_once_d = aligned_once;
    block_pos = next_pos;
    detect_start = 1'b0;
    start = 1'b0;
    stop = 1'b0;
    word_step = 1'b0;
    word_missed = 1'b0;
    word_leaning = '0;
    word_slip = '0;
    word_pending = '0;
    word_first_weak = '0;
    pilot_leaning = '0;
    pilot_confirmed = '0;
    pilot_first_weak = '0;
    pilot_slip = '0;
    pilot_correction = '0;

    here = here_q;
    hit = in_aligned && expect_here && hit_ahead;
    excused_now = hold || in_low_power || after_low;
    after_low_d = after_low;
    word_offset = offset_ahead;

    if (in_valid) begin
      next_pos_d   = next_pos + POS_W'(LANES);
      next_block_d = in_block + 1'b1;
    end

    // Lock state machine
    if (!frame_run || lost_now) begin
      state_d = FRAME_SEARCH;
    end else if (in_valid) begin
      case (state)
        FRAME_SEARCH: begin
          if (detect) begin
            realign = 1'b1;
            realign_delta = POS_W'(TW_LAST) - POS_W'(detect_lane) - in_pos;
            realign_swap = detect_swap;
            swap_d = detect_swap;
            block_pos = POS_W'(TW_LAST) - POS_W'(detect_lane);
            next_pos_d = block_pos + POS_W'(LANES);
            word_offset = detect_offset;
            if (frame_warm && detect_warm) begin
              state_d = FRAME_LOCKED;
              start = 1'b1;
              detect_start = 1'b1;
            end else begin
              state_d = FRAME_CONFIRM;
            end
          end
        end
        FRAME_CONFIRM: begin
          if (here) begin
            if (hit) begin
              state_d = FRAME_LOCKED;
              start   = 1'b1;
            end else begin
              state_d = FRAME_SEARCH;
            end
          end
        end
        FRAME_LOCKED: begin
          if (here) begin
            if (hit) begin
              misses_d  = '0;
              word_step = 1'b1;
            end else if (last_miss) begin
              state_d = FRAME_SEARCH;
              stop = 1'b1;
            end else begin
              misses_d = misses + 1'b1;
              word_step = 1'b1;
              word_missed = 1'b1;
            end
          end
        end
        default: state_d = FRAME_SEARCH;
      endcase
    end

    // A realign that keeps the position and swap leaves the blocks in flight valid
    if (realign && aligned_once && realign_delta == '0 && realign_swap == swap) begin
      realign = 1'b0;
    end
    if (realign) begin
      aligned_once_d = 1'b1;
    end

    // Pilot lanes follow the chain's own position, so a block picked on an old grid still finds its
    // table slots. The slot writes take the carried position even in a block that realigns, which
    // keeps the detect lane off the path into the table. Such a block is not judged, so its slots on
    // the new grid are written apart below.
    block_lane = 5'(-block_pos);
    first_lane = 5'(-next_pos);

    // Pilots picked on the old grid are not judged
    judged = in_aligned && !realign;

    // The first pilot after a low-power block is excused too, since its interval held the dip
    if (in_valid) begin
      if (in_low_power) begin
        after_low_d = 1'b1;
      end else begin
        for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
          if (int'(block_lane) + PILOT_SPACING * s < LANES
              && block_pos + POS_W'(block_lane) + POS_W'(PILOT_SPACING * s) >= POS_W'(FIRST_PILOT)) begin
            after_low_d = 1'b0;
          end
        end
      end
    end

    for (int p = 0; p < POLS; p++) begin
      if (start) begin
        misses_d = '0;
        chain_d[p] = '{
            correction: word_offset[p],
            pending: 2'd0,
            offsets: '0,
            strong_error: '0,
            lean: '0,
            before_lean: '0,
            excused: '0,
            history: '0,
            recent_disagree: '0,
            unexplained: '0,
            suspect: 1'b0,
            lost: 1'b0,
            fade: 1'b0,
            since: '0
        };
        correction_d[0][p] = word_offset[p];
        disagree_d[0][p] = 1'b0;
        weak_d[0][p] = 1'b0;
        suspect_d[0][p] = 1'b0;
        correction_d[SLOTS-1][p] = word_offset[p];
        disagree_d[SLOTS-1][p] = 1'b0;
        weak_d[SLOTS-1][p] = 1'b0;
        suspect_d[SLOTS-1][p] = 1'b0;
      end

      // A low-power block starts the fade hold before its training word and pilots are taken
      if (in_valid && in_low_power && frame_run && !lost_now && !stop
          && (state == FRAME_LOCKED || start)) begin
        chain_d[p].fade  = 1'b1;
        chain_d[p].since = '0;
      end

      // Training word closes the last interval and decides an open window
      if (word_step) begin
        logic [1:0] c;
        logic [1:0] m;
        logic [1:0] pending;
        logic [SLIP_WINDOW-2:0] word_weak;
        c = chain_d[p].correction;
        m = word_missed ? 2'd0 : word_offset[p] - c;
        pending = chain_d[p].pending;

        // A hit that confirms no slip keeps a lone weak pilot from erasing, unless the same pilot
        // on the other polarization shows the same offset, as a carrier excursion does
        word_weak = '0;
        for (int k = 0; k < SLIP_WINDOW - 1; k++) begin
          if (k < int'(pending)) begin
            logic [SLOT_W-1:0] slot;
            logic repeated;
            slot = SLOT_W'(SLOTS - 1) - SLOT_W'(pending) + SLOT_W'(k);
            repeated = 1'b0;
            for (int j = 0; j < SLIP_WINDOW - 1; j++) begin
              if (j != k && j < int'(pending) && chain_d[p].offsets[j] == chain_d[p].offsets[k]) begin
                repeated = 1'b1;
              end
            end
            word_weak[k] = !word_missed && m == 2'd0 && chain_d[p].offsets[k] != 2'd0
                && !chain_d[p].strong_error[k] && !repeated
                && table_offset[slot][p ^ 1] != chain_d[p].offsets[k];
          end
        end

        for (int k = 0; k < SLIP_WINDOW - 1; k++) begin
          if (k < int'(pending)) begin
            chain_d[p] = push(chain_d[p], chain_d[p].offsets[k] != m, word_weak[k],
                              chain_d[p].excused[k]);
          end
        end
        if (m != 2'd0) begin
          slip_d = 1'b1;
        end

        // The last pilot before the first pending one, or pilot 125 when none is pending
        word_leaning[p] = toward(chain_d[p].before_lean, m);
        word_slip[p] = m;
        word_pending[p] = pending;
        word_first_weak[p] = m != 2'd0 && pending != 2'd0 && !chain_d[p].strong_error[0];

        chain_d[p].before_lean = '0;
        chain_d[p].correction = word_missed ? c : word_offset[p];
        chain_d[p].pending = 2'd0;
        for (int k = 0; k < SLIP_WINDOW - 1; k++) begin
          if (k < int'(pending)) begin
            logic [SLOT_W-1:0] slot;
            slot = SLOT_W'(SLOTS - 1) - SLOT_W'(pending) + SLOT_W'(k);
            correction_d[slot][p] = c + m;
            disagree_d[slot][p] = (chain_d[p].offsets[k] != m && !word_weak[k])
                || (k == 0 && m != 2'd0 && !chain_d[p].strong_error[0]);
            weak_d[slot][p] = word_weak[k];
            suspect_d[slot][p] = chain_d[p].suspect || chain_d[p].fade;
          end
        end
        correction_d[SLOTS-1][p] = c + m;
        disagree_d[SLOTS-1][p] = word_missed;
        weak_d[SLOTS-1][p] = 1'b0;
        suspect_d[SLOTS-1][p] = chain_d[p].suspect || chain_d[p].fade;
        correction_d[0][p] = c + m;
        disagree_d[0][p] = word_missed;
        weak_d[0][p] = 1'b0;
        suspect_d[0][p] = chain_d[p].suspect || chain_d[p].fade;

        // A leaning pilot is rewritten once both polarizations have taken the word. It stays
        // agreeing when both confirm the same quarter turn from the same pilot and it reads offset 0
        // on both, because a carrier that turns on that pilot's own symbol reads the same, and then
        // the interval before it is right. Outputs that split on that pilot are settled first. This
        // comes after the pending slots of this polarization are written, since a split can rewrite
        // one of them. The early output's slot holds h = m, so it disagrees only when its pilot was
        // not strong. A split is also settled then, when the late output does not lean, and the sum
        // of both reads stays below 45 degrees, so such a pilot is always taken as old.
        if (p == POLS - 1) begin
          logic joint;
          logic [POLS-1:0] split_old;
          joint = quarter(word_slip[POL_X], bpsk) && word_slip[POL_X] == word_slip[POL_Y]
              && word_pending[POL_X] == word_pending[POL_Y]
              && table_offset[SLOT_W'(SLOTS-2)-SLOT_W'(word_pending[POL_X])] == '0;
          split_old = '0;
          for (int q = 0; q < POLS; q++) begin
            logic [SLOT_W-1:0] split_slot;
            logic early;
            logic both_by_word;
            logic early_weak;
            split_slot = SLOT_W'(SLOTS - 2) - SLOT_W'(word_pending[q]);
            both_by_word = word_slip[q^1] == word_slip[q]
                && {1'b0, word_pending[q^1]} == {1'b0, word_pending[q]} + 3'd1;
            early = table_correction[split_slot][q^1] - table_correction[split_slot-1'b1][q^1]
                == word_slip[q] || both_by_word;
            early_weak = both_by_word ? word_first_weak[q^1] : table_disagree[split_slot][q^1];
            if (!bpsk && word_slip[q][0] && early && (word_leaning[q] || early_weak)
                && table_offset[split_slot][q] == 2'd0
                && table_offset[split_slot][q^1] == word_slip[q]) begin
              if (pair_new(pair_table[split_slot], word_slip[q])) begin
                correction_d[split_slot][q] = word_offset[q];
              end else begin
                split_old[q] = 1'b1;
                correction_d[split_slot][q^1] = table_correction[split_slot-1'b1][q^1];
                disagree_d[split_slot][q^1] = 1'b0;
                weak_d[split_slot][q^1] = 1'b0;
              end
            end
          end
          for (int q = 0; q < POLS; q++) begin
            if (word_leaning[q] && !joint && !split_old[q]) begin
              disagree_d[SLOT_W'(SLOTS-2)-SLOT_W'(word_pending[q])][q] = 1'b1;
              weak_d[SLOT_W'(SLOTS-2)-SLOT_W'(word_pending[q])][q] = 1'b0;
            end
          end
        end
      end

      // Pilots in lane order
      if (in_valid && frame_run && !lost_now && !stop && (state == FRAME_LOCKED || start)) begin
        for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
          logic [POS_W-1:0] index;
          logic [SLOT_W-1:0] slot;
          logic [1:0] c;
          logic [1:0] h;
          logic [1:0] m;
          logic [SLIP_WINDOW-1:0][1:0] window;
          logic [SLIP_WINDOW-1:0] window_strong;
          logic [SLIP_WINDOW-1:0][1:0] window_lean;
          logic [SLIP_WINDOW-1:0] window_excused;
          logic [SLIP_WINDOW-1:0] write;
          logic [SLIP_WINDOW-1:0] write_disagree;
          logic [SLIP_WINDOW-1:0] write_weak;
          logic write_before;
          logic confirm;
          logic first_weak;
          logic [2:0] opening;
          index = next_pos + POS_W'(first_lane) + POS_W'(PILOT_SPACING * s);
          slot = index_slot(index);
          c = chain_d[p].correction;
          h = slot_offset[p][s] - c;
          m = 2'd0;
          window = {h, chain_d[p].offsets};
          window_strong = {slot_strong[p][s][c], chain_d[p].strong_error};
          window_lean = {slot_lean[p][s][c], chain_d[p].lean};
          window_excused = {excused_now, chain_d[p].excused};
          write = '0;
          write_before = 1'b0;
          write_disagree = '0;
          write_weak = '0;
          confirm = 1'b0;
          first_weak = 1'b0;
          opening = 3'(SLIP_WINDOW);
          pilot_correction[p][s] = c;
          if (int'(first_lane) + PILOT_SPACING * s < LANES && index >= POS_W'(FIRST_PILOT)) begin
            write[0] = 1'b1;
            write_disagree[0] = 1'b1;
            offset_d[slot][p] = 2'd0;
            if (p == POLS - 1) begin
              pair_d[slot] = judged ? slot_pair[s][pilot_correction[POL_X][s]][c] : '0;
            end
            if (!judged && chain_d[p].pending == 2'd0) begin
              chain_d[p].before_lean = '0;
            end
            if (judged) begin
              count_d[p] = count_d[p] + 1'b1;
              error_count_d[p] = error_count_d[p] + 2'(h != 2'd0);
              write_disagree[0] = h != 2'd0;
              offset_d[slot][p] = h;
              if (chain_d[p].pending != 2'(SLIP_WINDOW - 1)) begin
                // An offset pilot opens a window, later ones join it
                if (chain_d[p].pending == 2'd0 && h == 2'd0) begin
                  chain_d[p] = push(chain_d[p], 1'b0, 1'b0, excused_now);
                  chain_d[p].before_lean = slot_lean[p][s][c];
                end else begin
                  chain_d[p].offsets[chain_d[p].pending] = h;
                  chain_d[p].strong_error[chain_d[p].pending] = slot_strong[p][s][c];
                  chain_d[p].lean[chain_d[p].pending] = slot_lean[p][s][c];
                  chain_d[p].excused[chain_d[p].pending] = excused_now;
                  chain_d[p].pending = chain_d[p].pending + 1'b1;
                end
              end else begin
                // Fourth pilot: confirm the window or slide it to the next offset pilot
                confirm = slot_confirm[p][s][c] && (!bpsk || window == {SLIP_WINDOW{2'd2}});
                chain_d[p].pending = 2'd0;

                // The first pilot of a sliding window erases only on strong or repeated evidence,
                // or when the other polarization shows the same offset on that pilot
                first_weak = !confirm && !window_strong[0] && window[1] != window[0]
                    && window[2] != window[0] && window[3] != window[0]
                    && table_offset[slot-SLOT_W'(SLIP_WINDOW-1)][p ^ 1] != window[0];

                if (confirm) begin
                  m = slot_slip[p][s][c];
                  slip_d = 1'b1;
                  write_before = toward(chain_d[p].before_lean, m);
                  pilot_confirmed[p][s] = 1'b1;
                  pilot_first_weak[p][s] = !window_strong[0];
                  pilot_slip[p][s] = m;
                  for (int k = 0; k < SLIP_WINDOW; k++) begin
                    chain_d[p] = push(chain_d[p], window[k] != m, 1'b0, window_excused[k]);
                  end
                  chain_d[p].before_lean = slot_lean[p][s][2'(c + m)];
                end else begin
                  // The agreeing pilots up to the next offset one are decided, and that one opens
                  // the new window with the pilots behind it
                  for (int k = SLIP_WINDOW - 1; k > 0; k--) begin
                    if (window[k] != 2'd0) begin
                      opening = 3'(k);
                    end
                  end
                  chain_d[p] = push(chain_d[p], 1'b1, first_weak, window_excused[0]);
                  chain_d[p].before_lean = window_lean[0];
                  for (int k = 1; k < SLIP_WINDOW; k++) begin
                    if (k < int'(opening)) begin
                      chain_d[p] = push(chain_d[p], 1'b0, 1'b0, window_excused[k]);
                      chain_d[p].before_lean = window_lean[k];
                    end
                    for (int j = 0; j < SLIP_WINDOW - 1; j++) begin
                      if (j + int'(opening) == k) begin
                        chain_d[p].offsets[j] = window[k];
                        chain_d[p].strong_error[j] = window_strong[k];
                        chain_d[p].lean[j] = window_lean[k];
                        chain_d[p].excused[j] = window_excused[k];
                      end
                    end
                  end
                  chain_d[p].pending = 2'(SLIP_WINDOW - int'(opening));
                end
                chain_d[p].correction = c + m;
                for (int k = 0; k < SLIP_WINDOW; k++) begin
                  write[k] = 1'b1;
                  write_disagree[k] = window[SLIP_WINDOW-1-k] != m;
                end

                // A first pilot that confirms the slip from less than 67.5 degrees may still have been
                // taken before the slip, so it vouches for neither of its intervals
                if (confirm && !window_strong[0]) begin
                  write_disagree[SLIP_WINDOW-1] = 1'b1;
                end
                if (first_weak) begin
                  write_disagree[SLIP_WINDOW-1] = 1'b0;
                  write_weak[SLIP_WINDOW-1] = 1'b1;
                end
              end
            end
          end
          for (int k = 0; k < SLIP_WINDOW; k++) begin
            if (write[k]) begin
              correction_d[slot-SLOT_W'(k)][p] = c + m;
              disagree_d[slot-SLOT_W'(k)][p] = write_disagree[k];
              weak_d[slot-SLOT_W'(k)][p] = write_weak[k];
              suspect_d[slot-SLOT_W'(k)][p] = chain_d[p].suspect || chain_d[p].fade;
            end
          end

          // A pilot before the window that leans toward the confirmed slip disagrees after all, with
          // the same exceptions as at the training word once both polarizations have taken the
          // pilot. The other output's decision from the pilot before comes from the table, or from
          // the previous pilot of this block, which the table does not hold yet.
          pilot_leaning[p][s] = write_before;
          if (p == POLS - 1) begin
            logic joint;
            logic [POLS-1:0] split_old;
            joint = pilot_confirmed[POL_X][s] && pilot_confirmed[POL_Y][s]
                && pilot_slip[POL_X][s] == pilot_slip[POL_Y][s]
                && quarter(pilot_slip[POL_X][s], bpsk)
                && table_offset[slot-SLOT_W'(SLIP_WINDOW)] == '0;
            split_old = '0;
            for (int q = 0; q < POLS; q++) begin
              logic [SLOT_W-1:0] split_slot;
              logic [1:0] turn;
              logic early;
              logic early_weak;
              split_slot = slot - SLOT_W'(SLIP_WINDOW);
              turn = pilot_slip[q][s];
              early = table_correction[split_slot][q^1] - table_correction[split_slot-1'b1][q^1]
                  == turn;
              early_weak = table_disagree[split_slot][q^1];
              for (int r = 0; r < SLOTS_PER_BLOCK; r++) begin
                if (r + 1 == s && pilot_confirmed[q^1][r] && pilot_slip[q^1][r] == turn) begin
                  early = 1'b1;
                  early_weak = pilot_first_weak[q^1][r];
                end
              end
              if (pilot_confirmed[q][s] && !bpsk && turn[0] && early
                  && (pilot_leaning[q][s] || early_weak)
                  && table_offset[split_slot][q] == 2'd0
                  && table_offset[split_slot][q^1] == turn) begin
                if (pair_new(pair_table[split_slot], turn)) begin
                  correction_d[split_slot][q] = pilot_correction[q][s] + turn;
                end else begin
                  split_old[q] = 1'b1;
                  correction_d[split_slot][q^1] = table_correction[split_slot-1'b1][q^1];
                  disagree_d[split_slot][q^1] = 1'b0;
                  weak_d[split_slot][q^1] = 1'b0;
                end
              end
            end
            for (int q = 0; q < POLS; q++) begin
              if (pilot_leaning[q][s] && !joint && !split_old[q]) begin
                disagree_d[slot-SLOT_W'(SLIP_WINDOW)][q] = 1'b1;
                weak_d[slot-SLOT_W'(SLIP_WINDOW)][q] = 1'b0;
              end
            end
          end
        end
      end

      // A warm lock that moves the grid leaves the first pilots of its frame not judged. The
      // detecting lane holds frame index 63, so those pilots own slots 1 and up.
      if (detect_start && !judged) begin
        for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
          if (int'(detect_lane) + 1 + PILOT_SPACING * s < LANES) begin
            correction_d[s+1][p] = chain_d[p].correction;
            disagree_d[s+1][p] = 1'b1;
            weak_d[s+1][p] = 1'b0;
            suspect_d[s+1][p] = chain_d[p].suspect || chain_d[p].fade;
            offset_d[s+1][p] = 2'd0;
          end
        end
      end

      // The hold ends after the step in which the last 16 decided pilots all agree and all came
      // after the fade started. Testing once a step keeps it off the path of the slot writes.
      if (in_valid && frame_run && !lost_now && !stop && (state == FRAME_LOCKED || start)
          && chain_d[p].fade && chain_d[p].since[FADE_CLEAR-1]
          && !chain_d[p].unexplained[0]) begin
        chain_d[p].fade = 1'b0;
      end
    end
  end

  // The training-word position and the last allowed miss are known a cycle ahead, which keeps two
  // compares off the chain's path into the slot table.
  assign here_next = POS_W'(TW_LAST) - next_pos_d < POS_W'(LANES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      here_q <= POS_W'(TW_LAST) < POS_W'(LANES);
      last_miss <= 1'b1;
    end else begin
      here_q <= here_next;
      last_miss <= misses_d + 1'b1 >= miss_limit;
    end
  end

  // The training-word result of the next block, one stage before the chain, is picked here with
  // the swap that the chain will hold, so the swap register does not start the chain's path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_ahead <= 1'b0;
      offset_ahead <= '0;
    end else begin
      hit_ahead <= ahead_hit[swap_d];
      offset_ahead <= ahead_offset[swap_d];
    end
  end

  // State registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FRAME_SEARCH;
      aligned_once <= 1'b0;
      after_low <= 1'b0;
      misses <= '0;
      swap <= 1'b0;
      next_pos <= '0;
      next_block <= '0;
      chain <= '0;
      table_correction <= '0;
      table_disagree <= '0;
      table_weak <= '0;
      table_suspect <= '0;
      table_offset <= '0;
      pair_table <= '0;
      locked <= 1'b0;
      lock_lost <= 1'b0;
      slip_event <= 1'b0;
      pilot_count <= '0;
      pilot_error_count <= '0;
      pilot_event <= '0;
      pilot_error <= '0;
    end else begin
      state <= state_d;
      aligned_once <= aligned_once_d;
      after_low <= after_low_d;
      misses <= misses_d;
      swap <= swap_d;
      next_pos <= next_pos_d;
      next_block <= next_block_d;
      chain <= chain_d;
      table_correction <= correction_d;
      table_disagree <= disagree_d;
      table_weak <= weak_d;
      table_suspect <= suspect_d;
      table_offset <= offset_d;
      pair_table <= pair_d;
      locked <= state_d == FRAME_LOCKED;
      lock_lost <= lost_now;
      slip_event <= slip_d;
      pilot_count <= count_d;
      pilot_error_count <= error_count_d;
      for (int p = 0; p < POLS; p++) begin
        pilot_event[p] <= count_d[p] != 2'd0;
        pilot_error[p] <= error_count_d[p] != 2'd0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      correction[p] = chain[p].correction;
    end
  end

endmodule
