// Soft demapper. Each symbol is rotated by its phase field, which carries the carrier phase and the
// frame correction, and gets two LLRs scaled by the noise estimate of its polarization (one in BPSK).
// Training and pilot symbols are dropped and the payload is packed into OUT_LANES-symbol words.
module scv_demapper
  import scv_pkg::*;
#(
    parameter int LANES = 65,
    parameter int OUT_LANES = 64,
    localparam int RANK_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    scv_sym_if.sink in,
    scv_ctrl_if.demapper control,

    output logic out_x_valid,
    output logic out_x_frame_start,
    output logic [OUT_LANES-1:0] out_x_erasure,
    output logic [OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] out_x_llr,

    output logic out_y_valid,
    output logic out_y_frame_start,
    output logic [OUT_LANES-1:0] out_y_erasure,
    output logic [OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] out_y_llr
);

  logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        in_data[p][j] = in.data[p][j][0];
      end
    end
  end

  scv_flags_t [LANES-1:0] frame_flags;

  assign frame_flags = in.flags[POL_X];

  logic rank_valid;
  logic [LANES-1:0] rank_payload;
  logic [LANES-1:0] rank_first;
  logic [LANES-1:0] rank_last;
  logic [LANES-1:0][RANK_W-1:0] rank_lane;
  logic [RANK_W-1:0] rank_count;

  scv_demapper_rank #(
      .LANES(LANES)
  ) u_rank (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in.valid),
      .in_flags(frame_flags),
      .out_valid(rank_valid),
      .out_payload(rank_payload),
      .out_first(rank_first),
      .out_last(rank_last),
      .out_rank(rank_lane),
      .out_count(rank_count)
  );

  logic [POLS-1:0][LANES-1:0] llr_erasure;
  logic [POLS-1:0][LANES-1:0][LLRS-1:0][LLR_W-1:0] llr_value;

  scv_demapper_llr #(
      .LANES(LANES)
  ) u_llr (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in.valid),
      .bpsk(control.cfg.modulation == MOD_BPSK),
      .diff_decode(control.cfg.diff_decode),
      .llr_scale(control.llr_scale),
      .in_data(in_data),
      .in_phase(in.phase),
      .in_flags(in.flags),
      .out_erasure(llr_erasure),
      .out_llr(llr_value)
  );

  logic word_valid;
  logic word_frame_start;
  logic [POLS-1:0][OUT_LANES-1:0] word_erasure;
  logic [POLS-1:0][OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] word_llr;

  scv_demapper_pack #(
      .LANES(LANES),
      .OUT_LANES(OUT_LANES)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .rank_valid(rank_valid),
      .rank_payload(rank_payload),
      .rank_first(rank_first),
      .rank_last(rank_last),
      .rank_lane(rank_lane),
      .rank_count(rank_count),
      .in_erasure(llr_erasure),
      .in_llr(llr_value),
      .out_valid(word_valid),
      .out_frame_start(word_frame_start),
      .out_erasure(word_erasure),
      .out_llr(word_llr)
  );

  // Both polarizations carry the same frame, so they share the packing control
  assign out_x_valid = word_valid;
  assign out_x_frame_start = word_frame_start;
  assign out_x_erasure = word_erasure[POL_X];
  assign out_x_llr = word_llr[POL_X];
  assign out_y_valid = word_valid;
  assign out_y_frame_start = word_frame_start;
  assign out_y_erasure = word_erasure[POL_Y];
  assign out_y_llr = word_llr[POL_Y];

endmodule
