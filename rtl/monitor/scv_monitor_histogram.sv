// Bin counts in a RAM, updated one sample a cycle by a read-modify-write pipeline. Each RAM word
// holds two neighbouring bins, so a 32-bit count fills its half of a 64-bit register file. A
// sample reads the word of its bin, and the next cycle writes the word back with that bin's count
// plus one, saturating. The RAM returns the old word while that word is being written, so the word
// written in the cycle before is forwarded to both the update and a window read.
module scv_monitor_histogram #(
    parameter int BINS = 1024,
    parameter int COUNT_W = 32,
    parameter int SWEEP_W = 10,
    localparam int BIN_ADDR_W = $clog2(BINS),
    localparam int WORDS = BINS / 2,
    localparam int WORD_ADDR_W = BIN_ADDR_W - 1,
    localparam int WORD_W = 2 * COUNT_W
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
  logic [WORD_ADDR_W-1:0] last_word_addr;
  logic [WORD_W-1:0] last_word;
  logic [WORD_W-1:0] ram_rdata;
  logic [WORD_W-1:0] current_word;
  logic [COUNT_W-1:0] current;
  logic [COUNT_W-1:0] next_count;
  logic [WORD_W-1:0] next_word;
  logic [WORD_W-1:0] read_word;
  logic sweep_write;
  logic ram_write;
  logic [WORD_ADDR_W-1:0] ram_write_addr;
  logic [WORD_ADDR_W-1:0] ram_read_addr;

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
  assign current_word = (last_write && last_word_addr == pending_bin[BIN_ADDR_W-1:1]) ?
      last_word : ram_rdata;
  assign current = pending_bin[0] ? current_word[COUNT_W+:COUNT_W] : current_word[0+:COUNT_W];
  assign next_count = &current ? current : current + 1'b1;

  always_comb begin
    next_word = current_word;
    if (pending_bin[0]) begin
      next_word[COUNT_W+:COUNT_W] = next_count;
    end else begin
      next_word[0+:COUNT_W] = next_count;
    end
  end

  assign sweep_write = sweep && 32'(sweep_addr) < WORDS;
  assign ram_write = sweep_write || (pending && !sweep);
  assign ram_write_addr = sweep ? WORD_ADDR_W'(sweep_addr) : pending_bin[BIN_ADDR_W-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write <= 1'b0;
    end else begin
      last_write <= pending && !sweep;
    end
  end

  always_ff @(posedge clk) begin
    last_word_addr <= pending_bin[BIN_ADDR_W-1:1];
    last_word <= next_word;
  end

  assign ram_read_addr = read ? read_bin[BIN_ADDR_W-1:1] : update_bin[BIN_ADDR_W-1:1];

  scv_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_bins (
      .clk(clk),
      .write(ram_write),
      .write_addr(ram_write_addr),
      .wdata(sweep ? '0 : next_word),
      .read(taken || read),
      .read_addr(ram_read_addr),
      .rdata(ram_rdata)
  );

  // Window read, answered the cycle after its request
  assign read_word = (last_write && last_word_addr == reading_bin[BIN_ADDR_W-1:1]) ?
      last_word : ram_rdata;
  assign read_data = reading_bin[0] ? read_word[COUNT_W+:COUNT_W] : read_word[0+:COUNT_W];

endmodule
