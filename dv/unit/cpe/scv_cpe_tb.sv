// Flat-port wrapper of scv_cpe for cocotb, with the unwrap state brought out
module scv_cpe_tb
  import scv_pkg::*;
#(
    parameter int LANES = 9
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [TAG_W-1:0] in_tag,
    input logic [POLS*LANES*IQ*SYM_W-1:0] in_data,
    input logic [POLS*LANES*FLAGS_W-1:0] in_flags,
    input logic [LANES*PHASE_W-1:0] in_phase,
    input logic cfg_modulation,
    input logic [3:0] cfg_cpe_n,
    output logic out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [POLS*LANES*IQ*SYM_W-1:0] out_data,
    output logic [POLS*LANES*FLAGS_W-1:0] out_flags,
    output logic [POLS*LANES*PHASE_W-1:0] out_phase,
    output logic [POLS*LANES*2-1:0] out_decision,
    output logic [POLS*LANES-1:0] out_step,
    output logic [POLS*LANES-1:0] out_excursion,
    output logic err_block_valid,
    output logic [TAG_W-1:0] err_tag,
    output logic [POLS*LANES*IQ*ERR_W-1:0] err_data,
    output logic [POLS*LANES-1:0] err_valid,
    output logic rounded_valid,
    output logic [POLS*LANES*9-1:0] rounded,
    output logic jump_valid,
    output logic [POLS*LANES*2-1:0] jump,
    output logic quadrant_reference_valid,
    output logic [POLS*LANES*2-1:0] quadrant_reference
);

  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) in_if ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) out_if ();
  scv_dd_err_if #(
      .LANES(LANES),
      .W(ERR_W)
  ) err_if ();
  scv_doubt_if #(
      .LANES(LANES)
  ) doubt_if ();
  scv_ctrl_if control ();

  // Stimulus
  assign in_if.valid = in_valid;
  assign in_if.tag = in_tag;
  assign in_if.data = in_data;
  assign in_if.flags = in_flags;
  assign in_if.phase = {in_phase, in_phase};
  assign in_if.decision = '0;

  always_comb begin
    control.cfg = CFG_DEFAULT;
    control.cfg.modulation = scv_mod_e'(cfg_modulation);
    control.cfg.cpe_n = cfg_cpe_n;
  end

  assign control.ctrl = '0;

  scv_cpe #(
      .LANES(LANES)
  ) u_cpe (
      .clk(clk),
      .rst_n(rst_n),
      .in(in_if.sink),
      .out(out_if.source),
      .dd_err(err_if.source),
      .doubt(doubt_if.source),
      .control(control.cpe)
  );

  // Results
  assign out_valid = out_if.valid;
  assign out_tag = out_if.tag;
  assign out_data = out_if.data;
  assign out_flags = out_if.flags;
  assign out_phase = out_if.phase;
  assign out_decision = out_if.decision;
  assign out_step = doubt_if.step;
  assign out_excursion = doubt_if.excursion;
  assign err_block_valid = err_if.valid;
  assign err_tag = err_if.tag;
  assign err_data = err_if.err;
  assign err_valid = err_if.err_valid;

  // Unwrap state
  assign rounded_valid = u_cpe.u_unwrap.stage_valid[0];
  assign rounded = u_cpe.u_unwrap.rounded_q;
  assign jump_valid = u_cpe.u_unwrap.stage_valid[1];
  assign jump = u_cpe.u_unwrap.jump_q;
  assign quadrant_reference_valid = u_cpe.stage_valid[13];
  assign quadrant_reference = u_cpe.u_unwrap.reference;

endmodule
