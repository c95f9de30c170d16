// Output side of the frame unit. Blocks leave the delay line here and get their frame position,
// role, swap, quadrant correction and erasure from the slip table. A frame starts only while the
// lock holds and no mode change or fade holds the link, and then runs to its last symbol on its own
// counter, erased from the point where the lock was lost or moved.
module scv_frame_mark
  import scv_pkg::*;
  import scv_frame_pilot_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,

    // Block from the delay line
    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [BLK_W-1:0] in_block,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] in_phase,
    input logic [POLS-1:0][LANES-1:0][1:0] in_decision,
    input logic [POLS-1:0][LANES-1:0] in_sat,
    input logic [POLS-1:0][LANES-1:0] in_burst,
    input logic [POLS-1:0][LANES-1:0] in_low_power,
    input logic [POLS-1:0][LANES-1:0] in_doubt,
    input logic diff_decode,
    input logic bpsk,
    input logic hold,
    input logic [REACH_W-1:0] reach,

    // Lock and slip table
    input logic locked,
    input logic swap,
    input logic [POS_W-1:0] next_pos,
    input logic [BLK_W-1:0] next_block,
    input logic [SLOTS-1:0][POLS-1:0][1:0] table_correction,
    input logic [SLOTS-1:0][POLS-1:0] table_disagree,
    input logic [SLOTS-1:0][POLS-1:0] table_weak,
    input logic [SLOTS-1:0][POLS-1:0] table_suspect,
    input logic [SLOTS-1:0][POLS-1:0][1:0] table_offset,
    input logic [SLOTS-1:0][POLS-1:0] table_doubt,
    input logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_first,
    input logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_last,
    input logic [SLOTS-1:0][POLS-1:0] table_excursion,
    input logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_excursion_first,
    input logic [SLOTS-1:0][POLS-1:0] table_step,
    input logic [SLOTS-1:0][POLS-1:0] table_step_pilot,
    input logic [SLOTS-1:0][POLS-1:0] table_late,
    input logic [SLOTS-1:0][POLS-1:0] table_beyond,
    input logic [SLOTS-1:0][POLS-1:0] table_moved,
    input logic [SLOTS-1:0][POLS-1:0] table_shifted,
    input logic [SLOTS-1:0][POLS-1:0][1:0] table_turn,
    input logic [SLOTS-1:0][POLS-1:0] table_still,
    input logic [SLOTS-1:0][POLS-1:0] table_mixed,

    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] out_data,
    output logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] out_phase,
    output logic [POLS-1:0][LANES-1:0][1:0] out_decision,
    output scv_flags_t [POLS-1:0][LANES-1:0] out_flags
);

  // Slots read around a block, rounded up to a power of two so that every value of a lane's slot
  // distance names an entry
  localparam int NEAR_W = $clog2((LANES + PILOT_SPACING - 2) / PILOT_SPACING + 2);
  localparam int READS = 1 << NEAR_W;

  // Frame state of the output side
  logic active;
  logic [POS_W-1:0] position;
  logic erase_rest;
  logic frame_swap;
  logic frame_diff;

  // Where the lock puts this block
  logic [BLK_W-1:0] distance;
  logic [POS_W-1:0] lock_pos;
  logic [POS_W-1:0] end_lane;
  logic [POS_W-1:0] start_lane;
  logic ends_here;
  logic starts_here;
  logic erase_now;

  assign distance = next_block - in_block;
  assign lock_pos = next_pos - POS_W'(distance) * POS_W'(LANES);
  assign end_lane = POS_W'(LAST_INDEX) - position;
  assign ends_here = active && end_lane < POS_W'(LANES);
  assign start_lane = -lock_pos;
  assign starts_here = locked && !hold && start_lane < POS_W'(LANES)
      && (!active || (ends_here && start_lane > end_lane));
  assign erase_now = erase_rest || (active && (!locked || lock_pos != position));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      position <= '0;
      erase_rest <= 1'b0;
      frame_swap <= 1'b0;
      frame_diff <= 1'b0;
    end else if (in_valid) begin
      if (starts_here) begin
        active <= 1'b1;
        position <= POS_W'(LANES) - start_lane;
        erase_rest <= 1'b0;
        frame_swap <= swap;
        frame_diff <= diff_decode;
      end else if (ends_here) begin
        active <= 1'b0;
        erase_rest <= 1'b0;
      end else if (active) begin
        position   <= position + POS_W'(LANES);
        erase_rest <= erase_now;
      end
    end
  end

  // A carrier jump turns both polarizations, but one estimate can take it without a change of
  // correction, or the two outputs can confirm it up to two pilots apart. Interval k is therefore
  // erased on both when either output changes its correction at pilot k + 1, or when the two change at
  // pilots k and k + 2. The training word holds slots 63 and 0, which never differ, so interval 125
  // takes the next frame's pilot 0 as pilot k + 2.
  localparam int END_SLOT = PILOTS % SLOTS;

  logic [SLOTS-1:0][POLS-1:0] slot_changed;
  logic [SLOTS-1:0] slot_erase;
  logic end_erase;

  always_comb begin
    // Neighbours wrap as constants, because a size cast of a negative index keeps its sign and
    // names no slot in synthesis, where simulation takes it as slot 63
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < POLS; p++) begin
        slot_changed[s][p] = table_correction[s][p] != table_correction[(s + 1) % SLOTS][p];
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_erase[s] = |slot_changed[s]
          || (slot_changed[(s + SLOTS - 1) % SLOTS][POL_X] && slot_changed[(s + 1) % SLOTS][POL_Y])
          || (slot_changed[(s + SLOTS - 1) % SLOTS][POL_Y] && slot_changed[(s + 1) % SLOTS][POL_X]);
    end
    end_erase = |slot_changed[END_SLOT]
        || (slot_changed[END_SLOT-1][POL_X] && slot_changed[0][POL_Y])
        || (slot_changed[END_SLOT-1][POL_Y] && slot_changed[0][POL_X]);
  end

  // In a differential frame only a change that an estimator slip of its own output explains erases.
  // A change by m at pilot s is explained by a step flag in the interval before it or on the pilot
  // itself, when the phase field also turned across that interval by the quarter turns that the
  // change takes back (turn + m = 0) and the other input's field stayed put, as a carrier jump would
  // have moved both. Pilot 0 has the training word before it, and the word has no step entry, so at
  // the frame edges each takes its other side only.
  logic [SLOTS-1:0][POLS-1:0] step_out;
  logic [SLOTS-1:0][POLS-1:0] step_pilot_out;
  logic [SLOTS-1:0][POLS-1:0][1:0] turn_out;
  logic [SLOTS-1:0][POLS-1:0] still_out;
  logic [SLOTS-1:0][POLS-1:0] slot_turned;
  logic [SLOTS-1:0][POLS-1:0] slot_jumped;
  logic [POLS-1:0] pilot0_jumped;
  logic [POLS-1:0] word_jumped;
  logic [SLOTS-1:0] slot_erase_diff;
  logic start_erase_diff;
  logic before_end_erase_diff;
  logic end_erase_diff;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      step_out[s] = frame_swap ? {table_step[s][POL_X], table_step[s][POL_Y]} : table_step[s];
      step_pilot_out[s] = frame_swap ? {table_step_pilot[s][POL_X], table_step_pilot[s][POL_Y]}
          : table_step_pilot[s];
      turn_out[s] = frame_swap ? {table_turn[s][POL_X], table_turn[s][POL_Y]} : table_turn[s];
      still_out[s] = frame_swap ? {table_still[s][POL_X], table_still[s][POL_Y]} : table_still[s];
    end
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < POLS; p++) begin
        slot_turned[s][p] = table_correction[(s+1)%SLOTS][p] + turn_out[s][p] == table_correction[s][p]
            && still_out[s][p^1];
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_jumped[s] = slot_changed[s]
          & ~((step_out[s] | step_pilot_out[(s+1)%SLOTS]) & slot_turned[s]);
    end
    pilot0_jumped = slot_changed[0] & ~(step_pilot_out[1] & slot_turned[0]);
    word_jumped   = slot_changed[END_SLOT] & ~(step_out[END_SLOT] & slot_turned[END_SLOT]);

    // A pilot that disagrees on an output whose correction then changes at the next pilot, with
    // nothing to explain it, is a read-back pilot after a carrier jump, which may lie in the interval
    // before that pilot. Interval 124 takes the word's change, whose slot holds no step entry.
    for (int s = 0; s < SLOTS; s++) begin
      slot_erase_diff[s] = |slot_jumped[s]
          || (slot_jumped[(s+SLOTS-1)%SLOTS][POL_X] && slot_jumped[(s+1)%SLOTS][POL_Y])
          || (slot_jumped[(s+SLOTS-1)%SLOTS][POL_Y] && slot_jumped[(s+1)%SLOTS][POL_X])
          || |(table_disagree[(s+1)%SLOTS] & slot_jumped[(s+1)%SLOTS]);
    end
    start_erase_diff = |slot_jumped[1]
        || (pilot0_jumped[POL_X] && slot_jumped[2][POL_Y])
        || (pilot0_jumped[POL_Y] && slot_jumped[2][POL_X])
        || |(table_disagree[2] & slot_jumped[2]);
    before_end_erase_diff = |slot_jumped[END_SLOT-1]
        || (slot_jumped[END_SLOT-2][POL_X] && word_jumped[POL_Y])
        || (slot_jumped[END_SLOT-2][POL_Y] && word_jumped[POL_X])
        || |(table_disagree[END_SLOT] & word_jumped);
    end_erase_diff = |word_jumped
        || (slot_jumped[END_SLOT-1][POL_X] && pilot0_jumped[POL_Y])
        || (slot_jumped[END_SLOT-1][POL_Y] && pilot0_jumped[POL_X]);
  end

  // A pilot can read between two corrections when the carrier turns right at it. When both outputs
  // confirm the same quarter turn from that pilot and read it at offset 0 or at the slip, its
  // disagreement is not kept against the interval after it, which the new correction already puts
  // right. Any other offset means the carrier turned again after the pilot, as two quarter turns in
  // consecutive intervals do, so the interval after it stays erased. A half turn in QPSK never
  // counts, because two quarter turns with noise on the middle pilot read the same way. A doubt flag
  // on such a pilot alone marks the mixed pilot symbol, so in the absolute mode it erases no span
  // after the pilot, whether or not the pilot disagrees. Differential frames keep the span, because
  // the difference at offset 1 takes that pilot as its reference.
  logic [SLOTS-1:0][POLS-1:0][1:0] slot_turn;
  logic [SLOTS-1:0][POLS-1:0] slot_between;
  logic [SLOTS-1:0] slot_first_joint;
  logic [SLOTS-1:0] slot_turned_on_pilot;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int p = 0; p < POLS; p++) begin
        slot_turn[s][p] = table_correction[s][p] - table_correction[(s+SLOTS-1)%SLOTS][p];
        slot_between[s][p] = table_offset[s][p] == 2'd0 || table_offset[s][p] == slot_turn[s][p];
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_turned_on_pilot[s] = slot_turn[s][POL_X] == slot_turn[s][POL_Y]
          && (bpsk ? slot_turn[s][POL_X] == 2'd2 : slot_turn[s][POL_X][0]) && &slot_between[s]
          && slot_turn[(s+1)%SLOTS] == '0;
      slot_first_joint[s] = |table_disagree[s] && slot_turned_on_pilot[s];
    end
  end

  // Flags that a one-way jump late in the interval before ran on across the pilot erase nothing in
  // their own interval: the estimate shifted for good, the interval before holds a flag within the
  // jump's reach of its end, and this interval's flags continue that run within the reach. A jump just
  // before the pilot can leave every flag after it, and then both outputs changing their correction at
  // the pilot by the same quarter turns stands for the flag before it, but only in an interval before
  // that holds no flag at all, since a jump flagged earlier in it has no run to continue. A carrier
  // jump moves both estimates, so both shifted bits are needed. An equalizer that walks by a symbol on one
  // polarization can move that estimate alone, and its span must stay erased. In a differential frame
  // the common change counts only when both outputs decided the pilot in the new quadrant, because the
  // difference at offset 1 takes the pilot as its reference, and a jump at the pilot's centre can leave
  // one output's pilot decision in the old quadrant after a split resolved new.
  logic [SLOTS-1:0] slot_joint_change;
  logic [SLOTS-1:0][POLS-1:0] slot_carried;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_joint_change[s] = slot_turn[s][POL_X] == slot_turn[s][POL_Y] && slot_turn[s][POL_X] != 2'd0
          && (!frame_diff || table_offset[s] == slot_turn[s]);
      slot_carried[s] = {POLS{&table_shifted[s]}} & ~table_beyond[s] & (table_late[(s+SLOTS-1)%SLOTS]
          | ({POLS{slot_joint_change[s]}} & ~table_doubt[(s+SLOTS-1)%SLOTS]));
    end
  end

  // Table entries around this block
  logic [SLOT_W-1:0] base_slot;
  logic [READS-1:0][POLS-1:0][1:0] near_correction;
  logic [READS-1:0] near_change;
  logic [READS-1:0][POLS-1:0] near_disagree;
  logic [READS-1:0][POLS-1:0] near_weak;
  logic [READS-1:0][POLS-1:0] near_suspect;
  logic [READS-1:0][POLS-1:0] near_doubt;
  logic [READS-1:0][POLS-1:0] near_doubt_before;
  logic [READS-1:0][POLS-1:0][OFFSET_W-1:0] near_first;
  logic [READS-1:0][POLS-1:0][OFFSET_W-1:0] near_last;
  logic [READS-1:0][POLS-1:0] near_excursion;
  logic [READS-1:0][POLS-1:0][OFFSET_W-1:0] near_excursion_first;
  logic [READS-1:0] near_change_diff;
  logic [READS-1:0] near_first_joint;
  logic [READS-1:0] near_turned_on_pilot;
  logic [READS-1:0][POLS-1:0] near_moved;
  logic [READS-1:0][POLS-1:0] near_carried;
  logic [READS-1:0][POLS-1:0] near_mixed;
  logic [READS-1:0][POLS-1:0] near_mixed_next;

  assign base_slot = index_slot(position);

  always_comb begin
    for (int r = 0; r < READS; r++) begin
      logic [SLOT_W-1:0] slot;
      slot = base_slot + SLOT_W'(r);
      near_correction[r] = table_correction[slot];
      near_disagree[r] = table_disagree[slot];
      near_weak[r] = table_weak[slot];
      near_suspect[r] = table_suspect[slot];
      near_doubt[r] = table_doubt[slot];
      near_doubt_before[r] = table_doubt[slot-1'b1];
      near_first[r] = table_first[slot];
      near_last[r] = table_last[slot];
      near_excursion[r] = table_excursion[slot];
      near_excursion_first[r] = table_excursion_first[slot];
      near_change[r] = slot_erase[slot];
      near_change_diff[r] = slot_erase_diff[slot];
      near_first_joint[r] = slot_first_joint[slot];
      near_turned_on_pilot[r] = slot_turned_on_pilot[slot];
      near_moved[r] = table_moved[slot];
      near_carried[r] = slot_carried[slot];
      near_mixed[r] = table_mixed[slot];
      near_mixed_next[r] = table_mixed[slot+1'b1];
    end
  end

  // Role, correction and erasure per lane
  logic valid_1;
  logic [TAG_W-1:0] tag_1;
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] data_1;
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] phase_1;
  logic [POLS-1:0][LANES-1:0][1:0] decision_1;
  logic [POLS-1:0][LANES-1:0] sat_1;
  logic [POLS-1:0][LANES-1:0] burst_1;
  logic [POLS-1:0][LANES-1:0] low_power_1;
  logic [LANES-1:0] swap_1;
  scv_flags_t [LANES-1:0] role_1;
  logic [LANES-1:0][POLS-1:0] erased_1;
  logic [LANES-1:0][POLS-1:0][1:0] correction_1;

  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      logic in_old;
      logic in_new;
      logic [POS_W-1:0] index;
      logic [NEAR_W-1:0] near;
      logic [NEAR_W-1:0] after;
      logic [POLS-1:0] doubt;
      logic [POLS-1:0] doubt_before;
      logic [POLS-1:0] doubt_after;
      logic [POLS-1:0] doubt_here;
      logic [POLS-1:0] in_span;
      logic [POLS-1:0] on_turned_pilot;
      logic [POLS-1:0] excursion;
      logic [POLS-1:0] excursion_before;
      logic [POLS-1:0] carried;
      logic [POLS-1:0] kept;
      logic [POLS-1:0] supported;
      logic mixed_step;
      logic last_interval;
      logic before_last;
      logic changed;
      logic changed_diff;
      logic suspect;
      logic disagree;
      logic opening;
      in_old = active && POS_W'(j) <= end_lane;
      in_new = starts_here && POS_W'(j) >= start_lane;
      index = in_old ? position + POS_W'(j) : POS_W'(j) - start_lane;
      near = NEAR_W'(index_slot(index) - base_slot);
      after = near + 1'b1;
      doubt = frame_swap ? {near_doubt[near][POL_X], near_doubt[near][POL_Y]} : near_doubt[near];
      doubt_before = frame_swap ? {near_doubt_before[near][POL_X], near_doubt_before[near][POL_Y]}
          : near_doubt_before[near];
      doubt_after = frame_swap ? {near_doubt[after][POL_X], near_doubt[after][POL_Y]}
          : near_doubt[after];
      doubt_here = frame_swap ? {in_doubt[POL_X][j], in_doubt[POL_Y][j]}
          : {in_doubt[POL_Y][j], in_doubt[POL_X][j]};
      opening = index >= POS_W'(FIRST_PILOT) && index < POS_W'(FIRST_PILOT + PILOT_SPACING);

      // Slot 0 before the first interval still holds an interval of the previous frame. The slot
      // index wraps, so interval 64 reads slot 1 too and is told apart by its frame index.
      if (opening) begin
        doubt_before = '0;
      end
      // An excursion first flagged within the estimator's reach of the next interval's start can have
      // begun anywhere in this interval, since only its return may have been flagged. Interval 125
      // takes any flag of the training word after it, because frame index 0 is not judged as a pilot
      // and an excursion can cross it unseen. An estimate that stays moved marks a one-way jump,
      // whose leading edge is the flag itself, so the interval before is kept then.
      last_interval = index >= POS_W'(FIRST_PILOT + PILOT_SPACING * (PILOTS - 1));
      before_last   = index < POS_W'(FIRST_PILOT + PILOT_SPACING * (PILOTS - 2));
      for (int p = 0; p < POLS; p++) begin
        int source;
        logic [OFFSET_W:0] offset;
        source = p ^ int'(frame_swap);
        offset = {1'b0, index[OFFSET_W-1:0]};
        in_span[p] = offset + (OFFSET_W + 1)'(DOUBT_GUARD) >= {1'b0, near_first[near][source]}
            && offset <= {1'b0, near_last[near][source]} + (OFFSET_W + 1)'(DOUBT_GUARD);
        on_turned_pilot[p] = near_turned_on_pilot[near] && near_first[near][source] == '0
            && near_last[near][source] == '0;
        carried[p] = near_carried[near][source] && !opening;
        kept[p] = doubt[p] && !carried[p];
        excursion[p] = near_excursion[near][source] && !carried[p];
        excursion_before[p] = near_excursion[after][source]
            && (near_excursion_first[after][source] < reach || last_interval)
            && (!(&near_moved[after]) || last_interval);
        supported[p] = near_mixed[after][p] || doubt_after[p]
            || (before_last && near_mixed_next[after][p]);
      end
      mixed_step = !last_interval && ((kept[POL_X] && supported[POL_Y])
          || (kept[POL_Y] && supported[POL_X]));

      // A polarization step turns both outputs, so a suspect flag or a disagreeing pilot on either
      // polarization erases the interval on both. The disagreeing pilot is often the earlier sign,
      // because the other output can read its pilots right by chance until its suspect state starts.
      // A doubt flag of one output also erases both where the other output supports it, with a
      // mixed pilot after it or a flag in its next interval.
      changed = last_interval ? end_erase : near_change[near];
      changed_diff = last_interval ? end_erase_diff : !before_last ? before_end_erase_diff
          : opening ? start_erase_diff : near_change_diff[near];
      suspect = |near_suspect[near] || |near_suspect[after];
      disagree = (|near_disagree[near] && !near_first_joint[near]) || |near_disagree[after];

      role_1[j] <= '0;
      erased_1[j] <= '0;
      correction_1[j] <= '0;
      swap_1[j] <= 1'b0;
      if (in_old || in_new) begin
        role_1[j].training <= index < POS_W'(TRAIN_LEN);
        role_1[j].pilot <= index >= POS_W'(FIRST_PILOT) && index[4:0] == '0;
        role_1[j].payload <= index >= POS_W'(FIRST_PILOT) && index[4:0] != '0;
        role_1[j].frame_first <= index == '0;
        role_1[j].frame_last <= index == POS_W'(LAST_INDEX);
        swap_1[j] <= in_old ? frame_swap : swap;
      end
      // A differential frame takes no correction and erases only for lock, suspect, doubt and an
      // unexplained change of correction. A missed training word also erases the first interval of
      // the frame it opens, which no pilot before it bounds. A weak pilot erases an interval only
      // when a doubt flag lies on either side of it, which is how an estimator slip across that
      // pilot shows.
      if (in_new) begin
        correction_1[j] <= diff_decode ? '0 : table_correction[0];
      end else if (in_old) begin
        correction_1[j] <= frame_diff ? '0 : near_correction[near];
        for (int p = 0; p < POLS; p++) begin
          erased_1[j][p] <= erase_now;
          if (index >= POS_W'(FIRST_PILOT) && index[4:0] != '0) begin
            if (frame_diff) begin
              erased_1[j][p] <= erase_now || suspect || (doubt_here[p] && !carried[p])
                  || (kept[p] && in_span[p]) || changed_diff || mixed_step;
            end else begin
              erased_1[j][p] <= erase_now || disagree || suspect || changed
                  || (kept[p] && in_span[p] && !on_turned_pilot[p])
                  || excursion[p]
                  || excursion_before[p]
                  || mixed_step
                  || (near_weak[near][p] && (doubt[p] || doubt_before[p]))
                  || (near_weak[after][p] && (doubt[p] || doubt_after[p]))
                  || (opening && table_disagree[0][p]);
            end
          end
        end
      end
    end
    tag_1 <= in_tag;
    data_1 <= in_data;
    phase_1 <= in_phase;
    decision_1 <= in_decision;
    sat_1 <= in_sat;
    burst_1 <= in_burst;
    low_power_1 <= in_low_power;
  end

  // Swap, then correction of decision and phase
  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      for (int p = 0; p < POLS; p++) begin
        int source;
        source = p ^ int'(swap_1[j]);
        out_data[p][j] <= data_1[source][j];
        out_phase[p][j] <= phase_1[source][j] + {correction_1[j][p], 8'd0};
        out_decision[p][j] <= decision_1[source][j] - correction_1[j][p];
        out_flags[p][j] <= role_1[j];
        out_flags[p][j].erased <= erased_1[j][p];
        out_flags[p][j].sat <= sat_1[source][j];
        out_flags[p][j].burst <= burst_1[source][j];
        out_flags[p][j].low_power <= low_power_1[source][j];
      end
    end
    out_tag <= tag_1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_1   <= in_valid;
      out_valid <= valid_1;
    end
  end

endmodule
