// Frame unit constants, thresholds and table helpers
package scv_frame_pilot_pkg;
  import scv_pkg::*;

  localparam int POS_W = 12;
  localparam int BLK_W = 8;
  localparam int COUNT7_W = 7;
  localparam int SCORE_W = 8;
  localparam int ABS_W = 10;
  localparam int QUAD_W = 12;
  localparam int SUM_W = 13;
  localparam int SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int MISS_W = 4;
  localparam int HIST = 16;
  localparam int SLIP_WINDOW = FRAME_SLIP_WINDOW;

  // Detection thresholds on the summed match count of both polarizations (128 at most)
  localparam int TH_COLD = 96;
  localparam int TH_WARM = 120;

  // Window sum limits in phase units (1024 a turn): pi for a quarter turn, 2 pi for a half turn
  localparam int QUARTER_LIMIT = 512;
  localparam int HALF_LIMIT = 1024;

  // A pilot whose error against the correction passes 3/16 of a turn (67.5 degrees) is strong
  // evidence of a rotation. Noise reaches it about 37 times less often than the 45-degree
  // decision boundary at the SNR of BER 1e-3.
  localparam int STRONG_LIMIT = 192;

  // A pilot whose signed error leans 1/16 of a turn (22.5 degrees) or more toward a slip confirmed
  // from the pilot after it is taken as the first sign of that slip
  localparam int LEAN_LIMIT = 64;
  localparam int LEAN_UP = 0;
  localparam int LEAN_DOWN = 1;

  // Symbols erased on each side of the flagged span of an interval
  localparam int DOUBT_GUARD = 2;
  localparam int OFFSET_W = 5;

  // The estimator can have turned symbols up to its excursion span plus N before its first excursion
  // flag
  localparam int EXCURSION_SPAN = 8;
  localparam int REACH_W = 5;

  // The lean rule compares each symbol with the estimate LEAN_BACK symbols before it and flags runs of
  // up to LEAN_RUN symbols, so its flags can follow a jump by less than LEAN_BACK + N + LEAN_RUN - 1
  // symbols, LEAN_EXTRA more than the excursion rule's EXCURSION_SPAN + N
  localparam int LEAN_BACK = 9;
  localparam int LEAN_RUN = 4;
  localparam int LEAN_EXTRA = LEAN_BACK + LEAN_RUN - 1 - EXCURSION_SPAN;

  // An estimate that ends 25.3 degrees or more from where it stood two grid points before, folded to
  // a quarter turn (a half turn in BPSK), has moved for good rather than returned. This is the floor of the estimator's own
  // excursion limit, and a jump of 30 degrees moves it by 85.
  localparam int MOVED_LIMIT = 72;

  // A move that the last of its two intervals took back by 18 degrees or more is an excursion on its
  // way back, not a one-way jump that the estimate is still catching up with
  localparam int RETURN_LIMIT = 51;

  // Flags carried across the pilot between the two intervals also take a one-way move from 12.7
  // degrees, below the smallest fold (15 degrees) whose flags reach past a pilot, when 6.3 degrees of
  // it came before that pilot. A carrier walk after the pilot moves only the second half.
  localparam int SHIFT_LIMIT = 36;
  localparam int LEAD_LIMIT = 18;

  // A pilot 3/32 of a turn (33.75 degrees) or more from every quarter turn reads a mixed output
  localparam int MIXED_LIMIT = 96;

  // Lock quality over the last 4 and the last 16 decided pilots
  localparam int SUSPECT_COUNT = 2;
  localparam int CLEAR_COUNT = 1;
  localparam int LOST_COUNT = 8;

  // Agreeing pilots in a row that end the fade hold
  localparam int FADE_CLEAR = 16;

  // Pipeline stages counted from the registered input: the chain works on stage CHAIN_STAGE
  localparam int CORR_STAGE = 4;
  localparam int CHAIN_STAGE = FRAME_CHAIN_STAGE;

  // Pilot and training positions inside the frame
  localparam int FIRST_PILOT = TRAIN_LEN;
  localparam int LAST_INDEX = FRAME_LEN - 1;
  localparam int TW_LAST = TRAIN_LEN - 1;

  // Expected quadrant of a table label, QPSK or BPSK
  function automatic logic [1:0] label_quadrant(input logic [1:0] label, input logic bpsk);
    if (bpsk) begin
      return {label[1], 1'b0};
    end
    return gray_to_quadrant(label);
  endfunction

  function automatic logic [1:0] training_label(input logic pol, input int index);
    logic [2*TRAIN_LEN-1:0] word;
    word = pol ? scv_frame_pkg::TRAINING_Y : scv_frame_pkg::TRAINING_X;
    return word[2*index+:2];
  endfunction

  // Pilot numbers past the last pilot read label 0 from the padding
  function automatic logic [1:0] pilot_label(input logic pol, input logic [6:0] index);
    logic [2*128-1:0] word;
    word = {{(2 * (128 - PILOTS)) {1'b0}}, pol ? scv_frame_pkg::PILOT_Y : scv_frame_pkg::PILOT_X};
    return word[2*index+:2];
  endfunction

  // Table slot of a frame index: 0 for the training word, k + 1 for pilot k and its interval
  function automatic logic [SLOT_W-1:0] index_slot(input logic [POS_W-1:0] index);
    if (index < POS_W'(FIRST_PILOT)) begin
      return '0;
    end
    return SLOT_W'(((index - POS_W'(FIRST_PILOT)) >> 5) + 1'b1);
  endfunction

  function automatic logic [6:0] pilot_number(input logic [POS_W-1:0] index);
    return 7'((index - POS_W'(FIRST_PILOT)) >> 5);
  endfunction

endpackage
