// Frame and pilot unit. Training words are searched on the hard decisions of every lane, and once the
// frame is locked each pilot is judged against the correction in force. Symbols wait in a delay line
// of DELAY valid blocks so that every pilot that decides the correction or erasure of an interval has
// been judged before the interval leaves, then get their frame role, swap, correction and erasure.
module scv_frame_pilot
  import scv_pkg::*;
  import scv_frame_pilot_pkg::*;
#(
    parameter int LANES = 65,
    localparam int LANE_W = $clog2(LANES),
    localparam int SLOTS_PER_BLOCK = (LANES + PILOT_SPACING - 1) / PILOT_SPACING,
    localparam int DELAY = frame_delay_blocks(LANES)
) (
    input logic clk,
    input logic rst_n,
    scv_sym_if.sink in,
    scv_doubt_if.sink doubt,
    scv_sym_if.source out,
    scv_ctrl_if.frame_pilot control
);

  localparam int SYMBOL_W = IQ * SYM_W + PHASE_W + 2 + 4;
  localparam int WORD_W = POLS * LANES * SYMBOL_W + BLK_W;
  localparam int DEPTH = DELAY + 1;
  localparam int ADDR_W = $clog2(DEPTH);

  // Configuration registered on entry, because it fans out to every lane and slot. Below N = 4 the
  // excursion reach stays at 8 + 4, which also covers an excursion rule run on the N = 4 estimate.
  logic bpsk;
  logic diff_decode;
  logic [REACH_W-1:0] reach;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bpsk <= 1'b0;
      diff_decode <= 1'b0;
      reach <= REACH_W'(EXCURSION_SPAN + 4);
    end else begin
      bpsk <= control.cfg.modulation == MOD_BPSK;
      diff_decode <= control.cfg.diff_decode;
      reach <= REACH_W'(EXCURSION_SPAN)
          + (control.cfg.cpe_n < 4'd4 ? REACH_W'(4) : REACH_W'(control.cfg.cpe_n));
    end
  end

  // Input register and input-side frame position
  logic realign;
  logic [POS_W-1:0] realign_delta;
  logic realign_swap;
  logic [POS_W-1:0] input_pos;
  logic [BLK_W-1:0] input_block;
  logic input_aligned;
  logic input_swap;

  logic valid_0;
  logic [TAG_W-1:0] tag_0;
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] data_0;
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] phase_0;
  logic [POLS-1:0][LANES-1:0][1:0] decision_0;
  logic [POLS-1:0][LANES-1:0] sat_0;
  logic [POLS-1:0][LANES-1:0] burst_0;
  logic [POLS-1:0][LANES-1:0] low_power_0;
  logic [POLS-1:0][LANES-1:0] doubt_0;
  logic [POLS-1:0][LANES-1:0] excursion_0;
  logic [POLS-1:0][LANES-1:0] step_0;
  logic [POS_W-1:0] pos_0;
  logic [BLK_W-1:0] block_0;
  logic aligned_0;
  logic swap_0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
      aligned_0 <= 1'b0;
      input_pos <= '0;
      input_block <= '0;
      input_aligned <= 1'b0;
      input_swap <= 1'b0;
    end else begin
      valid_0   <= in.valid;
      aligned_0 <= input_aligned && !realign;
      if (realign) begin
        input_aligned <= 1'b1;
        input_swap <= realign_swap;
      end
      input_pos <= input_pos + (realign ? realign_delta : '0) + (in.valid ? POS_W'(LANES) : '0);
      if (in.valid) begin
        input_block <= input_block + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_0 <= in.tag;
    data_0 <= in.data;
    phase_0 <= in.phase;
    decision_0 <= in.decision;
    doubt_0 <= doubt.step | doubt.excursion;
    excursion_0 <= doubt.excursion;
    step_0 <= doubt.step;
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        sat_0[p][j] <= in.flags[p][j].sat;
        burst_0[p][j] <= in.flags[p][j].burst;
        low_power_0[p][j] <= in.flags[p][j].low_power;
      end
    end
    pos_0   <= input_pos;
    block_0 <= input_block;
    swap_0  <= input_swap;
  end

  // Frame boundary at the input
  logic locked;
  logic [POS_W-1:0] first_lane;

  assign first_lane = -pos_0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control.frame_boundary <= 1'b0;
    end else begin
      control.frame_boundary <= valid_0 && aligned_0 && locked && first_lane < POS_W'(LANES);
    end
  end

  // Training-word search
  logic detect;
  logic detect_warm;
  logic [LANE_W-1:0] detect_lane;
  logic detect_swap;
  logic [POLS-1:0][1:0] detect_offset;
  logic expect_here;
  logic [1:0][SCORE_W-1:0] expect_score;
  logic [1:0][POLS-1:0][1:0] expect_offset;

  scv_frame_correlator #(
      .LANES(LANES)
  ) u_correlator (
      .clk(clk),
      .rst_n(rst_n),
      .bpsk(bpsk),
      .in_valid(valid_0),
      .in_decision(decision_0),
      .in_pos(pos_0),
      .detect(detect),
      .detect_warm(detect_warm),
      .detect_lane(detect_lane),
      .detect_swap(detect_swap),
      .detect_offset(detect_offset),
      .expect_here(expect_here),
      .expect_score(expect_score),
      .expect_offset(expect_offset)
  );

  // Correlator result, position and block number brought to the chain stage
  typedef struct packed {
    logic detect;
    logic detect_warm;
    logic [LANE_W-1:0] detect_lane;
    logic detect_swap;
    logic [POLS-1:0][1:0] detect_offset;
    logic expect_here;
    logic [1:0] expect_hit;
    logic [1:0][POLS-1:0][1:0] expect_offset;
  } search_t;

  search_t search[CHAIN_STAGE:CORR_STAGE];
  logic [POS_W-1:0] pos_pipe[CHAIN_STAGE:1];
  logic [BLK_W-1:0] block_pipe[CHAIN_STAGE:1];
  logic [CHAIN_STAGE:1] low_power_pipe;

  assign search[CORR_STAGE] = '{
          detect: detect,
          detect_warm: detect_warm,
          detect_lane: detect_lane,
          detect_swap: detect_swap,
          detect_offset: detect_offset,
          expect_here: expect_here,
          expect_hit: {expect_score[1] >= SCORE_W'(TH_COLD), expect_score[0] >= SCORE_W'(TH_COLD)},
          expect_offset: expect_offset
      };

  for (genvar k = CORR_STAGE + 1; k < CHAIN_STAGE - 1; k++) begin : g_search
    always_ff @(posedge clk) begin
      search[k] <= search[k-1];
    end
  end

  always_ff @(posedge clk) begin
    pos_pipe[1]   <= pos_0;
    block_pipe[1] <= block_0;
    for (int k = 2; k < CHAIN_STAGE; k++) begin
      pos_pipe[k]   <= pos_pipe[k-1];
      block_pipe[k] <= block_pipe[k-1];
    end
  end

  // The registers that the chain reads are reset, although they hold data. Synthesis keeps what the
  // chain's logic makes of a register that leaves reset unknown, and with these left unreset it
  // built the chain about 500 ps slower at full size.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search[CHAIN_STAGE-1] <= '0;
      search[CHAIN_STAGE] <= '0;
      low_power_pipe <= '0;
      pos_pipe[CHAIN_STAGE] <= '0;
      block_pipe[CHAIN_STAGE] <= '0;
    end else begin
      search[CHAIN_STAGE-1] <= search[CHAIN_STAGE-2];
      search[CHAIN_STAGE] <= search[CHAIN_STAGE-1];
      low_power_pipe <= {low_power_pipe[CHAIN_STAGE-1:1], |low_power_0};
      pos_pipe[CHAIN_STAGE] <= pos_pipe[CHAIN_STAGE-1];
      block_pipe[CHAIN_STAGE] <= block_pipe[CHAIN_STAGE-1];
    end
  end

  // Pilot angles and slip tests
  logic check_valid;
  logic check_aligned;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][1:0] slot_offset;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][1:0] slot_slip;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0] slot_confirm;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0] slot_strong;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0][3:0][1:0] slot_lean;
  logic [SLOTS_PER_BLOCK-1:0][3:0][3:0][1:0] slot_pair;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] slot_mixed;
  logic [SLOTS_PER_BLOCK-1:0] slot_valid;
  logic [SLOTS_PER_BLOCK-1:0][POS_W-1:0] slot_index;

  scv_frame_pilot_check #(
      .LANES(LANES)
  ) u_pilot_check (
      .clk(clk),
      .rst_n(rst_n),
      .bpsk(bpsk),
      .realign(realign),
      .in_valid(valid_0),
      .in_aligned(aligned_0),
      .in_swap(swap_0),
      .in_pos(pos_0),
      .in_data(data_0),
      .in_phase(phase_0),
      .in_decision(decision_0),
      .out_valid(check_valid),
      .out_aligned(check_aligned),
      .out_offset(slot_offset),
      .out_slip(slot_slip),
      .out_confirm(slot_confirm),
      .out_strong(slot_strong),
      .out_lean(slot_lean),
      .out_pair(slot_pair),
      .out_mixed(slot_mixed),
      .out_slot_valid(slot_valid),
      .out_index(slot_index)
  );

  // The control inputs reach every slot of the slip table through the chain, so they are registered
  // here to keep the port's input delay off that path.
  logic frame_run;
  logic frame_warm;
  logic hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_run  <= 1'b0;
      frame_warm <= 1'b0;
      hold       <= 1'b0;
    end else begin
      frame_run  <= control.ctrl.frame_run;
      frame_warm <= control.ctrl.frame_warm;
      hold       <= control.ctrl.hold;
    end
  end

  // Lock and slip chain
  logic swap;
  logic [POS_W-1:0] next_pos;
  logic [BLK_W-1:0] next_block;
  logic [SLOTS-1:0][POLS-1:0][1:0] table_correction;
  logic [SLOTS-1:0][POLS-1:0] table_disagree;
  logic [SLOTS-1:0][POLS-1:0] table_weak;
  logic [SLOTS-1:0][POLS-1:0] table_suspect;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOTS-1:0][POLS-1:0][1:0] table_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POLS-1:0][1:0] correction;

  scv_frame_sync #(
      .LANES(LANES)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .frame_run(frame_run),
      .frame_warm(frame_warm),
      .hold(hold),
      .miss_limit(control.cfg.frame_miss_limit),
      .in_valid(check_valid),
      .in_aligned(check_aligned),
      .in_pos(pos_pipe[CHAIN_STAGE]),
      .in_block(block_pipe[CHAIN_STAGE]),
      .in_low_power(low_power_pipe[CHAIN_STAGE]),
      .detect(search[CHAIN_STAGE].detect),
      .detect_warm(search[CHAIN_STAGE].detect_warm),
      .detect_lane(search[CHAIN_STAGE].detect_lane),
      .detect_swap(search[CHAIN_STAGE].detect_swap),
      .detect_offset(search[CHAIN_STAGE].detect_offset),
      .expect_here(search[CHAIN_STAGE].expect_here),
      .ahead_hit(search[CHAIN_STAGE-1].expect_hit),
      .ahead_offset(search[CHAIN_STAGE-1].expect_offset),
      .slot_offset(slot_offset),
      .bpsk(bpsk),
      .slot_slip(slot_slip),
      .slot_confirm(slot_confirm),
      .slot_strong(slot_strong),
      .slot_lean(slot_lean),
      .slot_pair(slot_pair),
      .realign(realign),
      .realign_delta(realign_delta),
      .realign_swap(realign_swap),
      .locked(locked),
      .swap(swap),
      .next_pos(next_pos),
      .next_block(next_block),
      .table_correction(table_correction),
      .table_disagree(table_disagree),
      .table_weak(table_weak),
      .table_suspect(table_suspect),
      .table_offset(table_offset),
      .correction(correction),
      .lock_lost(control.lock_lost),
      .slip_event(control.slip_event),
      .pilot_event(control.pilot_event),
      .pilot_error(control.pilot_error),
      .pilot_count(control.pilot_count),
      .pilot_error_count(control.pilot_error_count)
  );

  assign control.frame_locked = locked;
  assign control.quadrant_x = correction[POL_X];
  assign control.quadrant_y = correction[POL_Y];
  assign control.pol_swap = swap;

  // Doubt flags of the estimator, kept per interval
  logic [SLOTS-1:0][POLS-1:0] table_doubt;
  logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_first;
  logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_last;
  logic [SLOTS-1:0][POLS-1:0] table_excursion;
  logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_excursion_first;
  logic [SLOTS-1:0][POLS-1:0] table_step;
  logic [SLOTS-1:0][POLS-1:0] table_step_pilot;
  logic [SLOTS-1:0][POLS-1:0] table_late;
  logic [SLOTS-1:0][POLS-1:0] table_beyond;
  logic [SLOTS-1:0][POLS-1:0] table_moved;
  logic [SLOTS-1:0][POLS-1:0] table_shifted;
  logic [SLOTS-1:0][POLS-1:0][1:0] table_turn;
  logic [SLOTS-1:0][POLS-1:0] table_still;

  scv_frame_doubt #(
      .LANES(LANES)
  ) u_doubt (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_0),
      .in_aligned(aligned_0),
      .in_pos(pos_0),
      .in_doubt(doubt_0),
      .in_excursion(excursion_0),
      .in_step(step_0),
      .in_phase(phase_0),
      .reach(reach),
      .bpsk(bpsk),
      .table_doubt(table_doubt),
      .table_first(table_first),
      .table_last(table_last),
      .table_excursion(table_excursion),
      .table_excursion_first(table_excursion_first),
      .table_step(table_step),
      .table_step_pilot(table_step_pilot),
      .table_late(table_late),
      .table_beyond(table_beyond),
      .table_moved(table_moved),
      .table_shifted(table_shifted),
      .table_turn(table_turn),
      .table_still(table_still)
  );

  // Pilots that read far from every quarter turn, per slot and output polarization. The write waits
  // a cycle so that the chain's realign reaches only a register here, not 128 enables.
  logic mixed_write;
  logic [SLOTS_PER_BLOCK-1:0] mixed_valid;
  logic [SLOTS_PER_BLOCK-1:0][POS_W-1:0] mixed_index;
  logic [POLS-1:0][SLOTS_PER_BLOCK-1:0] mixed_pilot;
  logic [SLOTS-1:0][POLS-1:0] table_mixed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mixed_write <= 1'b0;
    end else begin
      mixed_write <= check_valid && check_aligned && !realign;
    end
  end

  always_ff @(posedge clk) begin
    mixed_valid <= slot_valid;
    mixed_index <= slot_index;
    mixed_pilot <= slot_mixed;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_mixed <= '0;
    end else if (mixed_write) begin
      for (int s = 0; s < SLOTS_PER_BLOCK; s++) begin
        if (mixed_valid[s] && mixed_index[s] >= POS_W'(FIRST_PILOT)) begin
          for (int p = 0; p < POLS; p++) begin
            table_mixed[index_slot(mixed_index[s])][p] <= mixed_pilot[p][s];
          end
        end
      end
    end
  end

  // Delay line, DELAY valid blocks
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] read_word;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [$clog2(DELAY+1)-1:0] fill;
  logic filled;

  always_comb begin
    write_word = '0;
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        write_word[(p*LANES+j)*SYMBOL_W+:SYMBOL_W] = {
          data_0[p][j], phase_0[p][j], decision_0[p][j], sat_0[p][j], burst_0[p][j], low_power_0[p][j],
          doubt_0[p][j]
        };
      end
    end
    write_word[WORD_W-1-:BLK_W] = block_0;
  end

  assign filled = fill == ($clog2(DELAY + 1))'(DELAY);
  assign read_addr = (write_addr == ADDR_W'(DEPTH - 1)) ? '0 : write_addr + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr <= '0;
      fill <= '0;
    end else if (valid_0) begin
      write_addr <= read_addr;
      if (!filled) begin
        fill <= fill + 1'b1;
      end
    end
  end

  scv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_delay (
      .clk(clk),
      .write(valid_0),
      .write_addr(write_addr),
      .wdata(write_word),
      .read(valid_0),
      .read_addr(read_addr),
      .rdata(read_word)
  );

  logic read_valid;
  logic [TAG_W-1:0] read_tag;
  logic [BLK_W-1:0] read_block;
  logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] read_data;
  logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] read_phase;
  logic [POLS-1:0][LANES-1:0][1:0] read_decision;
  logic [POLS-1:0][LANES-1:0] read_sat;
  logic [POLS-1:0][LANES-1:0] read_burst;
  logic [POLS-1:0][LANES-1:0] read_low_power;
  logic [POLS-1:0][LANES-1:0] read_doubt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= valid_0 && filled;
    end
  end

  always_ff @(posedge clk) begin
    read_tag <= tag_0;
  end

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        {read_data[p][j], read_phase[p][j], read_decision[p][j], read_sat[p][j], read_burst[p][j],
         read_low_power[p][j], read_doubt[p][j]} = read_word[(p*LANES+j)*SYMBOL_W+:SYMBOL_W];
      end
    end
    read_block = read_word[WORD_W-1-:BLK_W];
  end

  // Marking and correction
  scv_frame_mark #(
      .LANES(LANES)
  ) u_mark (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_valid),
      .in_tag(read_tag),
      .in_block(read_block),
      .in_data(read_data),
      .in_phase(read_phase),
      .in_decision(read_decision),
      .in_sat(read_sat),
      .in_burst(read_burst),
      .in_low_power(read_low_power),
      .in_doubt(read_doubt),
      .diff_decode(diff_decode),
      .bpsk(bpsk),
      .hold(hold),
      .reach(reach),
      .locked(locked),
      .swap(swap),
      .next_pos(next_pos),
      .next_block(next_block),
      .table_correction(table_correction),
      .table_disagree(table_disagree),
      .table_weak(table_weak),
      .table_suspect(table_suspect),
      .table_offset(table_offset),
      .table_doubt(table_doubt),
      .table_first(table_first),
      .table_last(table_last),
      .table_excursion(table_excursion),
      .table_excursion_first(table_excursion_first),
      .table_step(table_step),
      .table_step_pilot(table_step_pilot),
      .table_late(table_late),
      .table_beyond(table_beyond),
      .table_moved(table_moved),
      .table_shifted(table_shifted),
      .table_turn(table_turn),
      .table_still(table_still),
      .table_mixed(table_mixed),
      .out_valid(out.valid),
      .out_tag(out.tag),
      .out_data(out.data),
      .out_phase(out.phase),
      .out_decision(out.decision),
      .out_flags(out.flags)
  );

endmodule
