// Slips counted over a window of frames for the slip-rate interrupt
module scv_supervisor_slip_rate (
    input logic clk,
    input logic rst_n,

    input logic frame_boundary,
    input logic slip_event,
    input logic [3:0] window,
    input logic [7:0] limit,

    output logic rate_event
);

  localparam int FRAMES_W = 16;
  localparam int SLIPS_W = 8;

  logic [FRAMES_W-1:0] frames;
  logic [SLIPS_W-1:0] slips;
  logic raised;

  logic window_end;
  logic [SLIPS_W-1:0] slips_next;

  // A shortened window ends at the next boundary
  assign window_end = frame_boundary && frames + 1'b1 >= FRAMES_W'(1) << window;

  always_comb begin
    slips_next = slips;
    if (window_end) begin
      slips_next = SLIPS_W'(slip_event);
    end else if (slip_event && slips != '1) begin
      slips_next = slips + 1'b1;
    end
  end

  // Once per window, at the first cycle with the count at or above the limit
  assign rate_event = limit != '0 && slips_next >= limit && (window_end || !raised);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames <= '0;
      slips  <= '0;
      raised <= 1'b0;
    end else begin
      slips  <= slips_next;
      raised <= rate_event || (raised && !window_end);
      if (window_end) begin
        frames <= '0;
      end else if (frame_boundary) begin
        frames <= frames + 1'b1;
      end
    end
  end

endmodule
