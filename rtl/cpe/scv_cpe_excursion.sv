// Excursion flags: the unwrapped estimate of each symbol is compared with the one CPE_SPAN symbols
// earlier, and a net movement of CPE_EXCURSION or more on the shorter arc of a turn is flagged.
// The earlier estimates of the first lanes come from the previous valid block. Windows of N = 2 and
// 3 follow a jump within a few symbols, so there the step rule alone is used.
module scv_cpe_excursion
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    localparam int POSITION_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input scv_mod_e in_modulation,
    input logic [3:0] in_window,
    input logic [POLS-1:0][LANES-1:0][POSITION_W-1:0] position,
    input logic [POLS-1:0][LANES-1:0] position_valid,
    output logic [POLS-1:0][LANES-1:0] excursion
);

  localparam int SPAN = 8;
  localparam int N_FIRST = 4;
  localparam int BPSK_W = POSITION_W - 1;
  localparam logic signed [POSITION_W-1:0] LIMIT = 224;
  localparam logic signed [BPSK_W-1:0] BPSK_LIMIT = 224;

  logic [POLS-1:0][SPAN-1:0][POSITION_W-1:0] history;
  logic [POLS-1:0][SPAN-1:0] history_valid;
  logic [POLS-1:0][LANES-1:0] moved;

  // Net movement against the symbol SPAN earlier
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int i = 0; i < LANES; i++) begin
        logic [POSITION_W-1:0] earlier;
        logic earlier_valid;
        logic signed [POSITION_W-1:0] movement;
        logic signed [BPSK_W-1:0] half_movement;
        if (i < SPAN) begin
          earlier = history[p][i];
          earlier_valid = history_valid[p][i];
        end else begin
          earlier = position[p][i-SPAN];
          earlier_valid = position_valid[p][i-SPAN];
        end
        movement = position[p][i] - earlier;
        half_movement = movement[BPSK_W-1:0];

        // A turn is 2048 in QPSK and 1024 in BPSK
        if (in_modulation == MOD_BPSK) begin
          moved[p][i] = half_movement >= BPSK_LIMIT || half_movement <= -BPSK_LIMIT;
        end else begin
          moved[p][i] = movement >= LIMIT || movement <= -LIMIT;
        end
        moved[p][i] = moved[p][i] && earlier_valid && position_valid[p][i] && in_window >= 4'(N_FIRST);
      end
    end
  end

  always_ff @(posedge clk) begin
    excursion <= moved;
  end

  // Last SPAN estimates of the previous valid block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid <= '0;
    end else if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        history_valid[p] <= position_valid[p][LANES-1-:SPAN];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int p = 0; p < POLS; p++) begin
        history[p] <= position[p][LANES-1-:SPAN];
      end
    end
  end

endmodule
