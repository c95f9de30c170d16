// Reduced netlist from X: control outputs known after reset, and PRDATA on a read
`timescale 1ns / 1ps

module tb_gate_x;

  localparam int ADC_PAR = 16;
  localparam int OUT_LANES = ADC_PAR / 2;
  localparam int ADC_BITS = 4 * ADC_PAR * 8;
  localparam int LLR_BITS = OUT_LANES * 2 * 4;
  localparam real HALF_PERIOD = 1.0415;
  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 256;
  localparam logic [31:0] ID_VALUE = 32'h5343_5644;

  logic clk = 1'b0;
  logic rst_n;
  logic preset_n;
  logic adc_valid;
  logic [ADC_BITS-1:0] adc_data;
  logic out_x_valid;
  logic out_x_frame_start;
  logic [OUT_LANES-1:0] out_x_erasure;
  logic [LLR_BITS-1:0] out_x_llr;
  logic out_y_valid;
  logic out_y_frame_start;
  logic [OUT_LANES-1:0] out_y_erasure;
  logic [LLR_BITS-1:0] out_y_llr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic fade_detect;

  int errors = 0;

  always #(HALF_PERIOD) clk = ~clk;

  scv_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .preset_n(preset_n),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .out_x_valid(out_x_valid),
      .out_x_frame_start(out_x_frame_start),
      .out_x_erasure(out_x_erasure),
      .out_x_llr(out_x_llr),
      .out_y_valid(out_y_valid),
      .out_y_frame_start(out_y_frame_start),
      .out_y_erasure(out_y_erasure),
      .out_y_llr(out_y_llr),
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
      .fade_detect(fade_detect)
  );

  // Control outputs
  // The erasure markers only mean something beside a valid, so they are checked on valid cycles.
  task automatic check_controls(input int cycle);
    if ($isunknown(
            {out_x_valid, out_y_valid, out_x_frame_start, out_y_frame_start, irq, fade_detect, pready, pslverr}
        )) begin
      errors++;
      if (errors <= 10) begin
        $display("cycle %0d: unknown control output, valid %b %b, frame_start %b %b, irq %b, fade %b, pready %b, pslverr %b",
                 cycle, out_x_valid, out_y_valid, out_x_frame_start, out_y_frame_start, irq, fade_detect,
                 pready, pslverr);
      end
    end
    if ((out_x_valid === 1'b1 && $isunknown(out_x_erasure)) ||
        (out_y_valid === 1'b1 && $isunknown(out_y_erasure))) begin
      errors++;
      $display("cycle %0d: unknown erasure marker beside a valid", cycle);
    end
  endtask

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
    end while (pready !== 1'b1);
    data = prdata;
    if ($isunknown({pslverr, prdata})) begin
      errors++;
      $display("read of 0x%03h: PRDATA %h, PSLVERR %b", address, prdata, pslverr);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    logic [31:0] data;

    // Idle inputs, both resets asserted
    rst_n = 1'b0;
    preset_n = 1'b0;
    adc_valid = 1'b0;
    adc_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;

    // Registers hold X until the first edge in reset, else the run proves nothing
    #0.5;
    if (!$isunknown({out_x_valid, out_y_valid, pready})) begin
      errors++;
      $display("outputs known before the first clock edge, so the netlist did not start from X");
    end
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    preset_n = 1'b1;

    // Outputs after release
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(posedge clk);
      #0.1 check_controls(cycle);
    end

    // Register reads
    apb_read(16'h000, data);
    $display("ID read 0x%08h after %0d cycles out of reset", data, WATCH_CYCLES);
    if (data !== ID_VALUE) begin
      errors++;
      $display("ID read 0x%08h, expected 0x%08h", data, ID_VALUE);
    end
    for (int offset = 'h004; offset < 'h040; offset += 4) begin
      apb_read(offset[15:0], data);
    end
    for (int cycle = 0; cycle < 16; cycle++) begin
      @(posedge clk);
      #0.1 check_controls(WATCH_CYCLES + cycle);
    end

    if (errors == 0) begin
      $display("gate from X: pass");
    end else begin
      $error("gate from X: %0d unknown values", errors);
    end
    $finish;
  end

endmodule
