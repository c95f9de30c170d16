// Symbol order through the frame unit, whatever its lock and swap decisions
`include "scv_formal_assert.svh"

module scv_frame_pilot_order_checker
  import scv_pkg::*;
#(
    parameter  int LANES  = 9,
    parameter  int DELAY  = 29,
    localparam int DEPTH  = DELAY + 1,
    localparam int ADDR_W = $clog2(DEPTH),
    localparam int FILL_W = $clog2(DELAY + 1),
    parameter  int SLOT_W = IQ * SYM_W + PHASE_W + 6,
    localparam int WORD_W = POLS * LANES * SLOT_W + 8
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [POLS-1:0][LANES-1:0][0:0][IQ-1:0][SYM_W-1:0] in_data,
    input logic valid_0,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] data_0,
    input logic [ADDR_W-1:0] write_addr,
    input logic [FILL_W-1:0] fill,
    input logic [WORD_W-1:0] line[1<<ADDR_W],
    input logic read_valid,
    input logic [WORD_W-1:0] read_word,
    input logic valid_1,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] data_1,
    input logic out_valid,
    input logic [POLS-1:0][LANES-1:0][0:0][IQ-1:0][SYM_W-1:0] out_data
);

  typedef logic [SYM_W-1:0] number_t;
  typedef logic [POLS-1:0][LANES-1:0][IQ-1:0][SYM_W-1:0] block_t;

  number_t blocks_in;
  number_t written;
  number_t blocks_out;
  number_t line_block[DEPTH];

  // Blocks counted at the input, into the delay line and at the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_in  <= '0;
      written    <= '0;
      blocks_out <= '0;
    end else begin
      blocks_in  <= blocks_in + number_t'(in_valid);
      written    <= written + number_t'(valid_0);
      blocks_out <= blocks_out + number_t'(out_valid);
    end
  end

  // Block number written to each delay-line word
  always_ff @(posedge clk) begin
    if (rst_n && valid_0) begin
      line_block[write_addr] <= written;
    end
  end

  function automatic number_t place(input int p, input int lane);
    return number_t'(p * 2 ** (SYM_W - 1) + lane);
  endfunction

  function automatic block_t unpack(input logic [WORD_W-1:0] word);
    block_t block;
    for (int p = 0; p < POLS; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        block[p][lane] = word[(p*LANES+lane)*SLOT_W+SLOT_W-1-:IQ*SYM_W];
      end
    end
    return block;
  endfunction

  // A stage before the swap holds block index, every symbol in its own place
  function automatic logic holds(input block_t block, input number_t index);
    logic match;
    match = 1'b1;
    for (int p = 0; p < POLS; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        match &= block[p][lane][RE] == index && block[p][lane][IM] == place(p, lane);
      end
    end
    return match;
  endfunction

  // Stimulus: the valid-block number in the real part, polarization and lane in the imaginary part
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      `SCV_ASSUME(input_numbered, !in_valid
          || (in_data[p][lane][0][RE] == blocks_in && in_data[p][lane][0][IM] == place(p, lane)))
    end
  end

  // Every output lane holds the next block, with both polarizations exactly once
  for (genvar lane = 0; lane < LANES; lane++) begin : g_out
    `SCV_ASSERT(output_in_order, !out_valid
        || (out_data[POL_X][lane][0][RE] == blocks_out
        && out_data[POL_Y][lane][0][RE] == blocks_out))

    `SCV_ASSERT(polarization_once, !out_valid
        || (out_data[POL_X][lane][0][IM] == place(POL_X, lane)
        && out_data[POL_Y][lane][0][IM] == place(POL_Y, lane))
        || (out_data[POL_X][lane][0][IM] == place(POL_Y, lane)
        && out_data[POL_Y][lane][0][IM] == place(POL_X, lane)))
  end

  // The stage and delay-line rules below only make the order rules inductive

  // Input register
  `SCV_ASSERT(input_stage_held, (blocks_in == written + number_t'(valid_0))
      && (!valid_0 || holds(data_0, written)))

  // Delay line: while it fills, words 0 to fill - 1 are in use; once full, every word but the
  // write address is, oldest at the read address. Neighbouring words hold consecutive blocks.
  logic filled;
  logic [ADDR_W-1:0] newest;
  logic [ADDR_W-1:0] oldest;

  assign filled = fill == FILL_W'(DELAY);
  assign newest = write_addr == '0 ? ADDR_W'(DEPTH - 1) : write_addr - 1'b1;
  assign oldest = !filled ? '0 : write_addr == ADDR_W'(DEPTH - 1) ? '0 : write_addr + 1'b1;

  `SCV_ASSERT(line_bounds, write_addr < ADDR_W'(DEPTH) && fill <= FILL_W'(DELAY))

  `SCV_ASSERT(line_filling, filled
      || (write_addr == ADDR_W'(fill) && written == number_t'(fill)
      && !read_valid && !valid_1 && !out_valid))

  `SCV_ASSERT(blocks_conserved, written - number_t'(fill)
      == blocks_out + number_t'(out_valid) + number_t'(valid_1) + number_t'(read_valid))

  `SCV_ASSERT(line_ends, fill == '0
      || (line_block[newest] == written - 1'b1 && line_block[oldest] == written - number_t'(fill)))

  for (genvar address = 0; address < DEPTH; address++) begin : g_line
    localparam int NEXT = (address + 1) % DEPTH;
    logic live;
    logic next_live;

    assign live = filled ? write_addr != ADDR_W'(address) : ADDR_W'(address) < ADDR_W'(fill);
    assign next_live = filled ? write_addr != ADDR_W'(NEXT) : ADDR_W'(NEXT) < ADDR_W'(fill);

    `SCV_ASSERT(line_held, !live || holds(unpack(line[address]), line_block[address]))

    `SCV_ASSERT(line_consecutive, !(live && next_live)
        || line_block[NEXT] == line_block[address] + 1'b1)
  end

  // Read data and the marking stage
  `SCV_ASSERT(read_held, !read_valid
      || holds(unpack(read_word), blocks_out + number_t'(out_valid) + number_t'(valid_1)))

  `SCV_ASSERT(mark_held, !valid_1 || holds(data_1, blocks_out + number_t'(out_valid)))

endmodule
