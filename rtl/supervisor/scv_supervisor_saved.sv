// Snapshot, promotion and age of the saved loop state
module scv_supervisor_saved
  import scv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_lock,
    input logic pilot_block,
    input logic pilot_bad,
    input logic invalidate,

    output logic snapshot,
    output logic promote,
    output logic valid,
    output logic [AGE_W-1:0] age_next
);

  // Good pilot blocks before a snapshot, cycles from a loop to the pilot outputs, and good pilot
  // blocks judged after that lag before a promotion
  localparam int GOOD_BLOCKS = 4;
  localparam int JUDGE_LAG = 128;
  localparam int COVER_BLOCKS = 4;
  localparam int RUN_W = 3;

  logic [RUN_W-1:0] good_run;
  logic pending;
  logic [AGE_W-1:0] pending_age;
  logic [RUN_W-1:0] late_blocks;
  logic [AGE_W-1:0] age;

  logic [RUN_W-1:0] good_run_next;
  logic late;

  // Good run of pilot blocks
  always_comb begin
    good_run_next = good_run;
    if (!in_lock || pilot_bad) begin
      good_run_next = '0;
    end else if (pilot_block && good_run != RUN_W'(GOOD_BLOCKS)) begin
      good_run_next = good_run + 1'b1;
    end
  end

  // Promotion once the pilots behind the snapshot are judged, and the next snapshot with it
  assign late = pending && pending_age >= AGE_W'(JUDGE_LAG);
  assign promote = in_lock && late && pilot_block && !pilot_bad
      && late_blocks + 1'b1 >= RUN_W'(COVER_BLOCKS);
  assign snapshot = in_lock && (!pending || promote) && good_run_next == RUN_W'(GOOD_BLOCKS);

  // Age of the saved copy, taken over from the snapshot at a promotion
  assign age_next = promote ? saturated_increment(pending_age) : saturated_increment(age);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      good_run <= '0;
      pending <= 1'b0;
      pending_age <= '0;
      late_blocks <= '0;
      age <= '0;
      valid <= 1'b0;
    end else begin
      good_run <= good_run_next;
      age <= age_next;

      if (snapshot) begin
        pending <= 1'b1;
        pending_age <= '0;
        late_blocks <= '0;
      end else begin
        if (promote || pilot_bad || !in_lock) begin
          pending <= 1'b0;
        end else if (late && pilot_block) begin
          late_blocks <= late_blocks + 1'b1;
        end
        pending_age <= saturated_increment(pending_age);
      end

      if (promote) begin
        valid <= 1'b1;
      end else if (invalidate) begin
        valid <= 1'b0;
      end
    end
  end

  function automatic logic [AGE_W-1:0] saturated_increment(input logic [AGE_W-1:0] value);
    return value == '1 ? value : value + 1'b1;
  endfunction

endmodule
