`ifndef SCV_ADC_PAR
`define SCV_ADC_PAR 128
`endif

// Receive DSP of a dual-polarization coherent modem: ADC sample blocks in, LLR words to the FEC out.
// Units talk through the interfaces of rtl/common. The datapath runs on rst_n, the register block
// on preset_n, and both share clk.
module scv_top #(
    parameter int ADC_PAR = `SCV_ADC_PAR,
    localparam int LANES = ADC_PAR / 2 + 1,
    localparam int OUT_LANES = ADC_PAR / 2,
    localparam int APB_ADDR_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic preset_n,

    // ADC sample bus
    input logic adc_valid,
    input logic [scv_pkg::ADC_LANES-1:0][ADC_PAR-1:0][scv_pkg::ADC_W-1:0] adc_data,

    // Soft-bit stream, X polarization
    output logic out_x_valid,
    output logic out_x_frame_start,
    output logic [OUT_LANES-1:0] out_x_erasure,
    output logic [OUT_LANES-1:0][scv_pkg::LLRS-1:0][scv_pkg::LLR_W-1:0] out_x_llr,

    // Soft-bit stream, Y polarization
    output logic out_y_valid,
    output logic out_y_frame_start,
    output logic [OUT_LANES-1:0] out_y_erasure,
    output logic [OUT_LANES-1:0][scv_pkg::LLRS-1:0][scv_pkg::LLR_W-1:0] out_y_llr,

    // APB4 slave
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic pready,
    output logic [31:0] prdata,
    output logic pslverr,

    output logic irq,
    output logic fade_detect
);

  import scv_pkg::*;

  scv_sample_if #(
      .PAR(ADC_PAR),
      .W(SAMPLE_W)
  ) ingest_out ();
  scv_sample_if #(
      .PAR(ADC_PAR),
      .W(SAMPLE_W)
  ) rate_out ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(2),
      .W(SAMPLE_W)
  ) timing_out ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) demux_out ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) freq_out ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) cpe_out ();
  scv_sym_if #(
      .LANES(LANES),
      .SPS(1),
      .W(SYM_W)
  ) frame_out ();
  scv_doubt_if #(
      .LANES(LANES)
  ) cpe_doubt ();
  scv_dd_err_if #(
      .LANES(LANES),
      .W(ERR_W)
  ) dd_err ();
  scv_ctrl_if control ();
  scv_reg_if registers ();

  // Datapath chain
  scv_ingest #(
      .ADC_PAR(ADC_PAR)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .out(ingest_out.source),
      .control(control.ingest)
  );

  scv_rate_adapter #(
      .ADC_PAR(ADC_PAR)
  ) u_rate_adapter (
      .clk(clk),
      .rst_n(rst_n),
      .in(ingest_out.sink),
      .out(rate_out.source),
      .control(control.rate_adapter)
  );

  scv_timing_recovery #(
      .ADC_PAR(ADC_PAR)
  ) u_timing_recovery (
      .clk(clk),
      .rst_n(rst_n),
      .in(rate_out.sink),
      .out(timing_out.source),
      .control(control.timing)
  );

  scv_pol_demux #(
      .LANES(LANES)
  ) u_pol_demux (
      .clk(clk),
      .rst_n(rst_n),
      .in(timing_out.sink),
      .out(demux_out.source),
      .dd_err(dd_err.sink),
      .control(control.pol_demux)
  );

  scv_freq_est #(
      .LANES(LANES)
  ) u_freq_est (
      .clk(clk),
      .rst_n(rst_n),
      .in(demux_out.sink),
      .samples(timing_out.monitor),
      .out(freq_out.source),
      .control(control.freq_est)
  );

  scv_cpe #(
      .LANES(LANES)
  ) u_cpe (
      .clk(clk),
      .rst_n(rst_n),
      .in(freq_out.sink),
      .out(cpe_out.source),
      .dd_err(dd_err.source),
      .doubt(cpe_doubt.source),
      .control(control.cpe)
  );

  scv_frame_pilot #(
      .LANES(LANES)
  ) u_frame_pilot (
      .clk(clk),
      .rst_n(rst_n),
      .in(cpe_out.sink),
      .doubt(cpe_doubt.sink),
      .out(frame_out.source),
      .control(control.frame_pilot)
  );

  scv_demapper #(
      .LANES(LANES),
      .OUT_LANES(OUT_LANES)
  ) u_demapper (
      .clk(clk),
      .rst_n(rst_n),
      .in(frame_out.sink),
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

  // Observation and control
  scv_monitor #(
      .LANES(LANES)
  ) u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .cpe_tap(cpe_out.monitor),
      .frame_tap(frame_out.monitor),
      .control(control.monitor),
      .registers(registers.datapath)
  );

  scv_supervisor #(
      .TIMEOUT_SHIFT($clog2(128 / ADC_PAR))
  ) u_supervisor (
      .clk(clk),
      .rst_n(rst_n),
      .control(control.supervisor),
      .registers(registers.supervisor),
      .fade_detect(fade_detect)
  );

  scv_regs #(
      .APB_ADDR_W(APB_ADDR_W)
  ) u_regs (
      .clk(clk),
      .preset_n(preset_n),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .registers(registers.regs)
  );

endmodule
