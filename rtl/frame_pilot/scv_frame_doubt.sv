// Doubt table of the frame unit: one bit per pilot slot and input polarization, set when the phase
// estimator flagged a symbol of that slot's interval. A block that holds an interval's pilot starts
// the bit afresh, later blocks of the interval add to it.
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
    output logic [SLOTS-1:0][POLS-1:0] table_doubt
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
  logic [POLS-1:0][LANES-1:0] doubt_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_1 <= 1'b0;
    end else begin
      write_1 <= in_valid && in_aligned;
    end
  end

  always_ff @(posedge clk) begin
    base_1  <= index_slot(in_pos);
    doubt_1 <= in_doubt;
    for (int j = 0; j < LANES; j++) begin
      logic [POS_W-1:0] index;
      index = in_pos + POS_W'(j);
      distance_1[j] <= TOUCHED_W'(index_slot(index) - index_slot(in_pos));
      counted_1[j] <= index >= POS_W'(FIRST_PILOT);
      opens_1[j] <= index >= POS_W'(FIRST_PILOT) && index[4:0] == '0;
    end
  end

  // Flags and pilots per touched slot
  logic [TOUCHED-1:0][POLS-1:0] flagged;
  logic [TOUCHED-1:0] opened;

  always_comb begin
    flagged = '0;
    opened  = '0;
    for (int r = 0; r < TOUCHED; r++) begin
      for (int j = 0; j < LANES; j++) begin
        if (counted_1[j] && distance_1[j] == TOUCHED_W'(r)) begin
          opened[r] = opened[r] || opens_1[j];
          for (int p = 0; p < POLS; p++) begin
            flagged[r][p] = flagged[r][p] || doubt_1[p][j];
          end
        end
      end
    end
  end

  // Table update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_doubt <= '0;
    end else if (write_1) begin
      for (int r = 0; r < TOUCHED; r++) begin
        logic [SLOT_W-1:0] slot;
        slot = base_1 + SLOT_W'(r);
        table_doubt[slot] <= opened[r] ? flagged[r] : table_doubt[slot] | flagged[r];
      end
    end
  end

endmodule
