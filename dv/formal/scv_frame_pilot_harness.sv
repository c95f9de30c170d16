// Frame unit with free decisions, phases, flags and control, and numbered symbol data
module scv_frame_pilot_harness
  import scv_pkg::*;
#(
    parameter int LANES = 9
) (
    input logic clk,
    input logic rst_n,
    input logic frame_run,
    input logic frame_warm,
    input logic bpsk,
    input logic [3:0] miss_limit,
    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [POLS-1:0][LANES-1:0][PHASE_W-1:0] in_phase,
    input logic [POLS-1:0][LANES-1:0][1:0] in_decision,
    input scv_flags_t [POLS-1:0][LANES-1:0] in_flags,
    input logic [POLS-1:0][LANES-1:0] in_doubt
);

  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) sym_in ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) sym_out ();
  scv_doubt_if #(
      .LANES(LANES)
  ) doubt ();
  scv_ctrl_if control ();

  logic [SYM_W-1:0] blocks;
  logic started = 1'b0;

  // Every run starts in reset
  always_ff @(posedge clk) started <= 1'b1;

  reset_first :
  assume property (@(posedge clk) started || !rst_n);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks <= '0;
    end else if (in_valid) begin
      blocks <= blocks + 1'b1;
    end
  end

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.modulation = bpsk ? MOD_BPSK : MOD_QPSK;
    control.cfg.frame_miss_limit = miss_limit;
    control.ctrl = '0;
    control.ctrl.frame_run = frame_run;
    control.ctrl.frame_warm = frame_warm;
  end

  // Real part numbers the block, imaginary part names the polarization and lane
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sym_in.data[p][lane][0][RE] = blocks;
        sym_in.data[p][lane][0][IM] = SYM_W'(p * 2 ** (SYM_W - 1) + lane);
      end
    end
  end

  assign sym_in.valid = in_valid;
  assign sym_in.tag = in_tag;
  assign sym_in.phase = in_phase;
  assign sym_in.decision = in_decision;
  assign sym_in.flags = in_flags;
  assign doubt.step = in_doubt;
  assign doubt.excursion = '0;

  scv_frame_pilot #(
      .LANES(LANES)
  ) u_frame_pilot (
      .clk(clk),
      .rst_n(rst_n),
      .in(sym_in.sink),
      .doubt(doubt.sink),
      .out(sym_out.source),
      .control(control.frame_pilot)
  );

endmodule
