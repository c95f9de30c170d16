// Event log in a RAM FIFO. A run of cycles with the event input high becomes one entry, its start
// time and length, written in the first cycle after the run. A full log drops the new entry, sets
// the sticky overflow bit and pulses overflow_event. The head entry is read through the window, and
// pop takes it off later, once the read has been delivered.
module scv_monitor_log #(
    parameter  int DEPTH   = 64,
    parameter  int TIME_W  = 32,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int ENTRY_W = 2 * TIME_W
) (
    input logic clk,
    input logic rst_n,

    input logic active,
    input logic [TIME_W-1:0] time_now,

    input logic read,
    input logic pop,
    input logic clear_overflow,
    output logic [PTR_W:0] fill,
    output logic overflow,
    output logic overflow_event,
    output logic [ENTRY_W-1:0] head_entry
);

  logic in_run;
  logic [TIME_W-1:0] run_start;
  logic [TIME_W-1:0] run_length;
  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic push;
  logic accept;
  logic take;

  // Run of event cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_run <= 1'b0;
      run_start <= '0;
      run_length <= '0;
    end else begin
      in_run <= active;
      if (active && !in_run) begin
        run_start  <= time_now;
        run_length <= TIME_W'(1);
      end else if (active && run_length != '1) begin
        run_length <= run_length + 1'b1;
      end
    end
  end

  // FIFO pointers; an entry that finds the log full is dropped even if the same cycle pops
  assign push = in_run && !active;
  assign accept = push && fill != (PTR_W + 1)'(DEPTH);
  assign take = pop && fill != '0;
  assign overflow_event = push && !accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      fill <= '0;
      overflow <= 1'b0;
    end else begin
      if (accept) begin
        tail <= tail + 1'b1;
      end
      if (take) begin
        head <= head + 1'b1;
      end
      fill <= fill + (PTR_W + 1)'(accept) - (PTR_W + 1)'(take);
      overflow <= (overflow && !clear_overflow) || overflow_event;
    end
  end

  scv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_entries (
      .clk(clk),
      .write(accept),
      .write_addr(tail),
      .wdata({run_start, run_length}),
      .read(read),
      .read_addr(head),
      .rdata(head_entry)
  );

endmodule
