// Flat-port wrapper of the register block for cocotb
module scv_regs_tb
  import scv_pkg::*;
(
    input logic clk,
    input logic preset_n,
    input logic rst_n,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic pready,
    output logic [31:0] prdata,
    output logic pslverr,
    output logic irq,

    output logic [$bits(scv_cfg_t)-1:0] shadow,
    output logic [$bits(scv_cfg_t)-1:0] committed,
    output logic commit,
    output logic hist_pol,
    output logic hist_clear,
    output logic jones_capture,
    input logic [$bits(scv_cfg_t)-1:0] active,
    input logic commit_pending,
    input logic [$bits(scv_status_t)-1:0] status,
    input logic [IRQ_W-1:0] event_pulse,
    input logic datapath_ready,
    output logic window_req,
    output logic window_write,
    output logic [12:0] window_addr,
    output logic [31:0] window_wdata,
    input logic window_ack,
    input logic window_err,
    input logic [31:0] window_rdata,
    output logic window_done
);

  scv_reg_if registers ();

  scv_regs #(
      .APB_ADDR_W(16)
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

  assign shadow = registers.shadow;
  assign committed = registers.committed;
  assign commit = registers.commit;
  assign hist_pol = registers.hist_pol;
  assign hist_clear = registers.hist_clear;
  assign jones_capture = registers.jones_capture;
  assign registers.active = active;
  assign registers.commit_pending = commit_pending;
  assign registers.status = status;
  assign registers.event_pulse = event_pulse;
  assign registers.datapath_ready = datapath_ready;
  assign window_req = registers.window_req;
  assign window_write = registers.window_write;
  assign window_addr = registers.window_addr;
  assign window_wdata = registers.window_wdata;
  assign registers.window_ack = window_ack;
  assign registers.window_err = window_err;
  assign registers.window_rdata = window_rdata;
  assign window_done = registers.window_done;

endmodule
