// Flat-port wrapper of the demapper for the unit testbench
module scv_demapper_tb
  import scv_pkg::*;
#(
    parameter int LANES = 9,
    parameter int OUT_LANES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic bpsk,
    input logic diff_decode,
    input logic [POLS-1:0][7:0] llr_scale,

    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] in_data,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] in_phase,
    input logic [POLS-1:0][LANES-1:0][1:0] in_decision,
    input logic [POLS-1:0][LANES-1:0][FLAGS_W-1:0] in_flags,

    output logic out_x_valid,
    output logic out_x_frame_start,
    output logic [OUT_LANES-1:0] out_x_erasure,
    output logic [OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] out_x_llr,
    output logic out_y_valid,
    output logic out_y_frame_start,
    output logic [OUT_LANES-1:0] out_y_erasure,
    output logic [OUT_LANES-1:0][LLRS-1:0][LLR_W-1:0] out_y_llr
);

  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) sym_in ();
  scv_ctrl_if control ();

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.modulation = bpsk ? MOD_BPSK : MOD_QPSK;
    control.cfg.diff_decode = diff_decode;
    control.ctrl = '0;
    control.llr_scale = llr_scale;
  end

  assign sym_in.valid = in_valid;
  assign sym_in.tag = in_tag;
  assign sym_in.phase = in_phase;
  assign sym_in.decision = in_decision;

  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < LANES; j++) begin
        sym_in.data[p][j][0] = in_data[p][j];
        sym_in.flags[p][j]   = in_flags[p][j];
      end
    end
  end

  scv_demapper #(
      .LANES(LANES),
      .OUT_LANES(OUT_LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in(sym_in.sink),
      .control(control.demapper),
      .out_x_valid(out_x_valid),
      .out_x_frame_start(out_x_frame_start),
      .out_x_erasure(out_x_erasure),
      .out_x_llr(out_x_llr),
      .out_y_valid(out_y_valid),
      .out_y_frame_start(out_y_frame_start),
      .out_y_erasure(out_y_erasure),
      .out_y_llr(out_y_llr)
  );

endmodule
