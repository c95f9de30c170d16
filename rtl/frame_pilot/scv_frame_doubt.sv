// Doubt table of the frame unit: per pilot slot and input polarization, whether the phase
// estimator flagged a symbol of that slot's interval, and the offsets of the first and the last
// flagged symbol. Excursion flags get an entry of their own with the offset of the first one, and
// step flags one bit for the interval and one for its pilot. Two more bits tell whether a flag lies
// within a jump's reach of the interval's end, and whether the flags fail to continue such a run from
// the interval before. A block that holds an interval's pilot starts the entry afresh, later blocks
// of the interval add to it. Each interval also gets a moved bit from the phase field at the grid
// symbols two apart around it, a shifted bit for the carried flags from the same grid symbols, and
// the quarter turns that the phase field took between the grid symbols that bound it, with a bit for
// a field that stayed within MOVED_LIMIT of a quarter turn.
module scv_frame_doubt
  import scv_pkg::*;
  import scv_frame_pilot_pkg::*;
#(
    parameter int LANES = 65,
    localparam int SLOTS_PER_BLOCK = (LANES + PILOT_SPACING - 1) / PILOT_SPACING
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_aligned,
    input logic [POS_W-1:0] in_pos,
    input logic [POLS-1:0][LANES-1:0] in_doubt,
    input logic [POLS-1:0][LANES-1:0] in_excursion,
    input logic [POLS-1:0][LANES-1:0] in_step,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] in_phase,
    input logic [REACH_W-1:0] reach,
    input logic bpsk,
    output logic [SLOTS-1:0][POLS-1:0] table_doubt,
    output logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_first,
    output logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_last,
    output logic [SLOTS-1:0][POLS-1:0] table_excursion,
    output logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_excursion_first,
    output logic [SLOTS-1:0][POLS-1:0] table_step,
    output logic [SLOTS-1:0][POLS-1:0] table_step_pilot,
    output logic [SLOTS-1:0][POLS-1:0] table_late,
    output logic [SLOTS-1:0][POLS-1:0] table_beyond,
    output logic [SLOTS-1:0][POLS-1:0] table_moved,
    output logic [SLOTS-1:0][POLS-1:0] table_shifted,
    output logic [SLOTS-1:0][POLS-1:0][1:0] table_turn,
    output logic [SLOTS-1:0][POLS-1:0] table_still
);

  // A block touches at most SLOTS_PER_BLOCK + 1 slots counted from the slot of its lane 0, the last
  // one only when it runs from the end of a frame across the training word.
  localparam int TOUCHED = SLOTS_PER_BLOCK + 1;
  localparam int TOUCHED_W = $clog2(TOUCHED);

  // Slot of every lane
  logic write_1;
  logic [SLOT_W-1:0] base_1;
  logic [LANES-1:0][TOUCHED_W-1:0] distance_1;
  logic [LANES-1:0] counted_1;
  logic [LANES-1:0] opens_1;
  logic [LANES-1:0][OFFSET_W-1:0] offset_1;
  logic [POLS-1:0][LANES-1:0] doubt_1;
  logic [POLS-1:0][LANES-1:0] excursion_1;
  logic [POLS-1:0][LANES-1:0] step_1;
  logic [LANES-1:0] word_1;
  logic [LANES-1:0] word_opens_1;
  logic [LANES-1:0] late_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_1 <= 1'b0;
    end else begin
      write_1 <= in_valid && in_aligned;
    end
  end

  always_ff @(posedge clk) begin
    base_1 <= index_slot(in_pos);
    doubt_1 <= in_doubt;
    excursion_1 <= in_excursion;
    step_1 <= in_step;
    for (int j = 0; j < LANES; j++) begin
      logic [POS_W-1:0] index;
      index = in_pos + POS_W'(j);
      distance_1[j] <= TOUCHED_W'(index_slot(index) - index_slot(in_pos));
      counted_1[j] <= index >= POS_W'(FIRST_PILOT);
      opens_1[j] <= index >= POS_W'(FIRST_PILOT) && index[4:0] == '0;
      offset_1[j] <= index[OFFSET_W-1:0];
      word_1[j] <= index < POS_W'(PILOT_SPACING);
      word_opens_1[j] <= index == '0;
    end
  end

  // Offsets within the excursion reach of the interval's end
  always_ff @(posedge clk) begin
    for (int j = 0; j < LANES; j++) begin
      logic [OFFSET_W:0] offset;
      offset = {1'b0, in_pos[OFFSET_W-1:0] + OFFSET_W'(j)};
      late_1[j] <= offset + {1'b0, reach} > (OFFSET_W + 1)'(PILOT_SPACING);
    end
  end

  // Flags, pilots and flagged span per touched slot. Lanes run in frame order, so the lowest
  // flagged lane gives the first offset and the highest the last.
  logic [TOUCHED-1:0][POLS-1:0] flagged;
  logic [TOUCHED-1:0][POLS-1:0][OFFSET_W-1:0] first;
  logic [TOUCHED-1:0][POLS-1:0][OFFSET_W-1:0] last;
  logic [TOUCHED-1:0][POLS-1:0] excursion;
  logic [TOUCHED-1:0][POLS-1:0][OFFSET_W-1:0] excursion_first;
  logic [TOUCHED-1:0][POLS-1:0][OFFSET_W-1:0] excursion_last;
  logic [TOUCHED-1:0][POLS-1:0] step;
  logic [TOUCHED-1:0][POLS-1:0] step_pilot;
  logic [TOUCHED-1:0][POLS-1:0] late;
  logic [TOUCHED-1:0] opened;

  always_comb begin
    flagged = '0;
    first = '0;
    last = '0;
    excursion = '0;
    excursion_first = '0;
    excursion_last = '0;
    step = '0;
    step_pilot = '0;
    late = '0;
    opened = '0;
    for (int r = 0; r < TOUCHED; r++) begin
      for (int j = LANES - 1; j >= 0; j--) begin
        if (counted_1[j] && distance_1[j] == TOUCHED_W'(r)) begin
          opened[r] = opened[r] || opens_1[j];
          for (int p = 0; p < POLS; p++) begin
            if (doubt_1[p][j]) begin
              flagged[r][p] = 1'b1;
              first[r][p]   = offset_1[j];
            end
            if (excursion_1[p][j]) begin
              excursion[r][p] = 1'b1;
              excursion_first[r][p] = offset_1[j];
            end
            if (step_1[p][j]) begin
              step[r][p] = 1'b1;
              step_pilot[r][p] = step_pilot[r][p] || opens_1[j];
            end
            late[r][p] = late[r][p] || (doubt_1[p][j] && late_1[j]);
          end
        end
      end
      for (int j = 0; j < LANES; j++) begin
        for (int p = 0; p < POLS; p++) begin
          if (counted_1[j] && distance_1[j] == TOUCHED_W'(r) && doubt_1[p][j]) begin
            last[r][p] = offset_1[j];
          end
          if (counted_1[j] && distance_1[j] == TOUCHED_W'(r) && excursion_1[p][j]) begin
            excursion_last[r][p] = offset_1[j];
          end
        end
      end
    end
  end

  // Flags that cannot be a jump's run carried on from the interval before: a first flag past offset
  // 1, or a last flag farther from the last flag of the interval before than a jump's flags reach
  // (EXCURSION_SPAN + N for excursion flags, LEAN_EXTRA more for the lean rule's step flags). When the
  // interval before has no flag within that reach of its end, the reach is counted from the pilot,
  // because a jump just before the pilot can leave all its flags after it. The interval before has
  // ended by the time a block holds this one, in this block or an earlier one.
  logic [TOUCHED-1:0][POLS-1:0] beyond;

  always_comb begin
    for (int r = 0; r < TOUCHED; r++) begin
      logic [SLOT_W-1:0] slot;
      slot = base_1 + SLOT_W'(r);
      for (int p = 0; p < POLS; p++) begin
        logic [OFFSET_W-1:0] previous;
        logic previous_late;
        logic [OFFSET_W+1:0] limit;
        logic gap;
        previous = table_last[slot-1'b1][p];
        previous_late = table_late[slot-1'b1][p];
        if (r > 0) begin
          if (flagged[(r+TOUCHED-1)%TOUCHED][p]) begin
            previous = last[(r+TOUCHED-1)%TOUCHED][p];
          end
          previous_late = late[(r+TOUCHED-1)%TOUCHED][p]
              || (!opened[(r+TOUCHED-1)%TOUCHED] && table_late[slot-1'b1][p]);
        end
        limit = (previous_late ? {2'b0, previous} : (OFFSET_W + 2)'(PILOT_SPACING)) + {2'b0, reach};
        gap = (opened[r] || !table_doubt[slot][p]) && first[r][p] > OFFSET_W'(1);
        beyond[r][p] = (flagged[r][p] && (gap || {2'b0, last[r][p]} + (OFFSET_W + 2)'(PILOT_SPACING)
            >= limit + (OFFSET_W + 2)'(LEAN_EXTRA)))
            || (excursion[r][p] && {2'b0, excursion_last[r][p]} + (OFFSET_W + 2)'(PILOT_SPACING) >= limit);
      end
    end
  end

  // The first 32 symbols of the training word take the excursion entry of slot 63, the interval
  // after pilot 126, so that an excursion flagged there also reaches into interval 125 before it.
  logic word_opened;
  logic [POLS-1:0] word_excursion;
  logic [POLS-1:0][OFFSET_W-1:0] word_excursion_first;

  always_comb begin
    word_opened = 1'b0;
    word_excursion = '0;
    word_excursion_first = '0;
    for (int j = LANES - 1; j >= 0; j--) begin
      if (word_1[j]) begin
        word_opened = word_opened || word_opens_1[j];
        for (int p = 0; p < POLS; p++) begin
          if (excursion_1[p][j]) begin
            word_excursion[p] = 1'b1;
            word_excursion_first[p] = offset_1[j];
          end
        end
      end
    end
  end

  // Table update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_doubt <= '0;
      table_first <= '0;
      table_last <= '0;
      table_excursion <= '0;
      table_excursion_first <= '0;
      table_step <= '0;
      table_step_pilot <= '0;
      table_late <= '0;
      table_beyond <= '0;
    end else if (write_1) begin
      for (int r = 0; r < TOUCHED; r++) begin
        logic [SLOT_W-1:0] slot;
        slot = base_1 + SLOT_W'(r);
        for (int p = 0; p < POLS; p++) begin
          if (opened[r] || !table_doubt[slot][p]) begin
            table_doubt[slot][p] <= flagged[r][p];
            table_first[slot][p] <= first[r][p];
          end
          if (flagged[r][p]) begin
            table_last[slot][p] <= last[r][p];
          end else if (opened[r]) begin
            table_last[slot][p] <= '0;
          end
          if (opened[r] || !table_excursion[slot][p]) begin
            table_excursion[slot][p] <= excursion[r][p];
            table_excursion_first[slot][p] <= excursion_first[r][p];
          end
          if (opened[r]) begin
            table_step[slot][p] <= step[r][p];
            table_step_pilot[slot][p] <= step_pilot[r][p];
          end else if (step[r][p]) begin
            table_step[slot][p] <= 1'b1;
          end
          if (opened[r]) begin
            table_late[slot][p]   <= late[r][p];
            table_beyond[slot][p] <= beyond[r][p];
          end else begin
            table_late[slot][p]   <= table_late[slot][p] || late[r][p];
            table_beyond[slot][p] <= table_beyond[slot][p] || beyond[r][p];
          end
        end
      end
      for (int p = 0; p < POLS; p++) begin
        if (word_opened || (|word_1 && !table_excursion[SLOTS-1][p])) begin
          table_excursion[SLOTS-1][p] <= word_excursion[p];
          table_excursion_first[SLOTS-1][p] <= word_excursion_first[p];
        end
      end
    end
  end

  // Grid symbols of the block (every 32nd frame index, training symbols 0 and 32 included)
  logic [4:0] grid_lane;
  logic [SLOTS_PER_BLOCK-1:0] grid_valid_1;
  logic [SLOTS_PER_BLOCK-1:0] grid_target_valid_1;
  logic [SLOTS_PER_BLOCK-1:0] grid_turn_valid_1;
  logic [SLOTS_PER_BLOCK-1:0][SLOT_W-1:0] grid_target_1;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][PHASE_W-1:0] grid_phase_1;

  assign grid_lane = 5'(-in_pos);

  always_ff @(posedge clk) begin
    for (int g = 0; g < SLOTS_PER_BLOCK; g++) begin
      int lane;
      logic [POS_W-1:0] index;
      lane  = int'(grid_lane) + PILOT_SPACING * g;
      index = in_pos + POS_W'(lane);
      grid_valid_1[g] <= lane < LANES;
      grid_target_valid_1[g] <= index >= POS_W'(FIRST_PILOT + PILOT_SPACING) || index == '0;
      grid_turn_valid_1[g] <= index >= POS_W'(FIRST_PILOT) || index == '0;
      grid_target_1[g] <= index == '0 ? SLOT_W'(PILOTS % SLOTS) : index_slot(index) - 1'b1;
      for (int p = 0; p < POLS; p++) begin
        grid_phase_1[p][g] <= '0;
        for (int j = 0; j < LANES; j++) begin
          if (j == lane) begin
            grid_phase_1[p][g] <= in_phase[p][j];
          end
        end
      end
    end
  end

  // Movement of the estimate over the interval that each grid symbol closes, against the grid
  // symbol two before it, folded to a quarter turn (a half turn in BPSK, whose estimate unwraps by
  // half turns only). A movement that the last interval took back by RETURN_LIMIT or more does not
  // count. The signs of that test are read before folding, because a jump folded to 45 degrees
  // moves the estimate by about 128, where the folded sign is noise. Moved takes a move from
  // MOVED_LIMIT. Shifted also takes a smaller one from SHIFT_LIMIT when the grid symbol between
  // already led the way, which is how a late jump shows. The turn is the change against the grid
  // symbol just before, rounded to quarter turns, and 0 unless it lies within MOVED_LIMIT of one.
  logic [POLS-1:0][1:0][PHASE_W-1:0] grid_history;
  logic [POLS-1:0][1:0][PHASE_W-1:0] next_history;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] moved;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] shifted;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][1:0] turn;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] still;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      logic [1:0][PHASE_W-1:0] history;
      history = grid_history[p];
      for (int g = 0; g < SLOTS_PER_BLOCK; g++) begin
        logic [PHASE_W-1:0] travel;
        logic [8:0] movement;
        logic [8:0] movement_size;
        logic [PHASE_W-1:0] change;
        logic [7:0] change_size;
        logic [PHASE_W-1:0] lead;
        logic change_back;
        logic lead_wide;
        logic lead_ahead;
        logic returned;
        travel = grid_phase_1[p][g] - history[0];
        movement = bpsk ? travel[8:0] : {travel[7], travel[7:0]};
        movement_size = movement[8] ? 9'(-movement) : movement;
        change = grid_phase_1[p][g] - history[1];
        change_size = change[7] ? 8'(-change[7:0]) : change[7:0];
        change_back = change[PHASE_W-1] ? change <= PHASE_W'(-RETURN_LIMIT)
            : change >= PHASE_W'(RETURN_LIMIT);
        returned = travel[PHASE_W-1] != change[PHASE_W-1] && change_back;
        lead = history[1] - history[0];
        lead_wide = lead[PHASE_W-1] ? lead <= PHASE_W'(-LEAD_LIMIT) : lead >= PHASE_W'(LEAD_LIMIT);
        lead_ahead = lead_wide && lead[PHASE_W-1] == travel[PHASE_W-1];
        moved[p][g] = !returned && movement_size >= 9'(MOVED_LIMIT);
        shifted[p][g] = !returned && (movement_size >= 9'(MOVED_LIMIT)
            || (movement_size >= 9'(SHIFT_LIMIT) && lead_ahead));
        turn[p][g] = change_size <= 8'(MOVED_LIMIT) ? change[PHASE_W-1:PHASE_W-2] + {1'b0, change[7]}
            : 2'd0;
        still[p][g] = change_size < 8'(MOVED_LIMIT);
        if (grid_valid_1[g]) begin
          history = {grid_phase_1[p][g], history[1]};
        end
      end
      next_history[p] = history;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grid_history  <= '0;
      table_moved   <= '0;
      table_shifted <= '0;
      table_turn    <= '0;
      table_still   <= '0;
    end else if (write_1) begin
      grid_history <= next_history;
      for (int g = 0; g < SLOTS_PER_BLOCK; g++) begin
        if (grid_valid_1[g] && grid_target_valid_1[g]) begin
          for (int p = 0; p < POLS; p++) begin
            table_moved[grid_target_1[g]][p]   <= moved[p][g];
            table_shifted[grid_target_1[g]][p] <= shifted[p][g];
          end
        end
        if (grid_valid_1[g] && grid_turn_valid_1[g]) begin
          for (int p = 0; p < POLS; p++) begin
            table_turn[grid_target_1[g]][p]  <= turn[p][g];
            table_still[grid_target_1[g]][p] <= still[p][g];
          end
        end
      end
    end
  end

endmodule
