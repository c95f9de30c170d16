// Reduced netlist on the static channel: cold start from a random state, output words written for the model
`timescale 1ns / 1ps

module tb_gate_link;

  localparam int ADC_PAR = 16;
  localparam int OUT_LANES = ADC_PAR / 2;
  localparam int ADC_BITS = 4 * ADC_PAR * 8;
  localparam int LLR_BITS = OUT_LANES * 2 * 4;
  localparam real HALF_PERIOD = 1.0415;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 64;
  localparam int MAX_CYCLES = 32768;
  localparam int STEPS = 8;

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

  logic [ADC_BITS-1:0] adc_words[MAX_CYCLES];
  logic [31:0] steps[STEPS];
  int cycles;
  int cycle = 0;
  int out_file;
  int errors = 0;
  bit released = 1'b0;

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

  // Output words
  // Sampled at the falling edge, as the cocotb monitors do. An unknown valid counts as a word with
  // unknown bits, which the check fails on.
  always @(negedge clk) begin
    if (released) begin
      cycle <= cycle + 1;
      if (out_x_valid !== 1'b0) begin
        $fdisplay(out_file, "0 %0d %b %b %h %h", cycle, out_x_valid, out_x_frame_start, out_x_erasure, out_x_llr);
      end
      if (out_y_valid !== 1'b0) begin
        $fdisplay(out_file, "1 %0d %b %b %h %h", cycle, out_y_valid, out_y_frame_start, out_y_erasure, out_y_llr);
      end
    end
  end

  task automatic apb_transfer(input logic [15:0] address, input logic write, input logic [31:0] data,
                              output logic [31:0] read_data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : '0;
    pstrb = write ? 4'hf : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
    end while (pready !== 1'b1);
    read_data = prdata;
    if (pslverr !== 1'b0) begin
      errors++;
      $display("APB %s of 0x%03h: PSLVERR %b", write ? "write" : "read", address, pslverr);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    int status_file;

    if (!$value$plusargs("cycles=%d", cycles) || cycles > MAX_CYCLES) begin
      $fatal(1, "give +cycles=N, at most %0d", MAX_CYCLES);
    end
    $readmemh("adc.hex", adc_words, 0, cycles - 1);
    $readmemh("apb.hex", steps);
    out_file = $fopen("out.txt", "w");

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
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    preset_n = 1'b1;
    released = 1'b1;

    // No output before any input
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      if (out_x_valid !== 1'b0 || out_y_valid !== 1'b0) begin
        errors++;
        $display("cycle %0d: output valid %b %b before any input", cycle, out_x_valid, out_y_valid);
      end
    end

    // Window N, then commit
    apb_transfer(steps[0][15:0], 1'b0, '0, data);
    apb_transfer(steps[0][15:0], 1'b1, (data & ~steps[1]) | steps[2], data);
    apb_transfer(steps[3][15:0], 1'b1, steps[4], data);

    // Static channel, one block a cycle, with the link state read before the stream ends
    fork
      begin
        for (int index = 0; index < cycles; index++) begin
          @(negedge clk);
          adc_valid = 1'b1;
          adc_data = adc_words[index];
        end
        @(negedge clk);
        adc_valid = 1'b0;
      end
      begin
        repeat (cycles - 16) @(negedge clk);
        apb_transfer(steps[5][15:0], 1'b0, '0, data);
      end
    join

    status_file = $fopen("status.txt", "w");
    $fdisplay(status_file, "%s 0x%08h", (data & steps[6]) === steps[7] ? "locked" : "unlocked", data);
    $fclose(status_file);
    $fclose(out_file);
    $display("gate link: %0d cycles after the release, STATUS 0x%08h, %0d bench errors", cycle, data, errors);
    if (errors != 0) begin
      $error("gate link: %0d bench errors", errors);
    end
    $finish;
  end

endmodule
