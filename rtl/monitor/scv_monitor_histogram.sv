// Bin counts in a RAM, updated one sample a cycle by a read-modify-write pipeline. A sample reads
// its bin, and the next cycle writes the count plus one, saturating. The RAM returns the old word
// while that word is being written, so the write of the cycle before is forwarded to both the
// update and a window read. A window read takes the read port for its cycle, so the caller holds
// the sample of that cycle back, and the clear sweep owns the write port while it runs.
module scv_monitor_histogram #(
    parameter int BINS = 1024,
    parameter int COUNT_W = 32,
    parameter int SWEEP_W = 10,
    localparam int BIN_ADDR_W = $clog2(BINS)
) (
    input logic clk,
    input logic rst_n,

    input logic sweep,
    input logic [SWEEP_W-1:0] sweep_addr,

    input logic update,
    input logic hold,
    input logic [BIN_ADDR_W-1:0] update_bin,
    output logic taken,

    input logic read,
    input logic [BIN_ADDR_W-1:0] read_bin,
    output logic [COUNT_W-1:0] read_data
);

  logic pending;
  logic [BIN_ADDR_W-1:0] pending_bin;
  logic [BIN_ADDR_W-1:0] reading_bin;
  logic last_write;
  logic [BIN_ADDR_W-1:0] last_bin;
  logic [COUNT_W-1:0] last_count;
  logic [COUNT_W-1:0] ram_rdata;
  logic [COUNT_W-1:0] current;
  logic [COUNT_W-1:0] next_count;
  logic sweep_write;
  logic ram_write;
  logic [BIN_ADDR_W-1:0] ram_write_addr;

  assign taken = update && !hold && !sweep;

  // Read stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      pending <= taken;
    end
  end

  always_ff @(posedge clk) begin
    pending_bin <= update_bin;
    reading_bin <= read_bin;
  end

  // Modify and write stage
  assign current = (last_write && last_bin == pending_bin) ? last_count : ram_rdata;
  assign next_count = &current ? current : current + 1'b1;

  assign sweep_write = sweep && 32'(sweep_addr) < BINS;
  assign ram_write = sweep_write || (pending && !sweep);
  assign ram_write_addr = sweep ? BIN_ADDR_W'(sweep_addr) : pending_bin;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write <= 1'b0;
    end else begin
      last_write <= pending && !sweep;
    end
  end

  always_ff @(posedge clk) begin
    last_bin   <= pending_bin;
    last_count <= next_count;
  end

  scv_ram_1r1w #(
      .DEPTH(BINS),
      .WIDTH(COUNT_W)
  ) u_bins (
      .clk(clk),
      .write(ram_write),
      .write_addr(ram_write_addr),
      .wdata(sweep ? '0 : next_count),
      .read(taken || read),
      .read_addr(read ? read_bin : update_bin),
      .rdata(ram_rdata)
  );

  // Window read, answered the cycle after its request
  assign read_data = (last_write && last_bin == reading_bin) ? last_count : ram_rdata;

endmodule
