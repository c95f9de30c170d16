// Assertions on the frame unit: delay-line order, output roles, pilot counts and control pulses
module scv_frame_pilot_checker
  import scv_pkg::*;
  import scv_frame_pilot_pkg::*;
#(
    parameter int LANES = 65
) (
    input logic clk,
    input logic rst_n,
    input logic valid_0,
    input logic filled,
    input logic read_valid,
    input logic [BLK_W-1:0] read_block,
    input logic [BLK_W-1:0] block_0,
    input logic out_valid,
    input scv_flags_t [POLS-1:0][LANES-1:0] out_flags,
    input logic lock_lost,
    input logic [POLS-1:0] pilot_event,
    input logic [POLS-1:0] pilot_error,
    input logic [POLS-1:0][1:0] pilot_count,
    input logic [POLS-1:0][1:0] pilot_error_count,
    input logic locked,
    input logic [SLOTS-1:0][POLS-1:0] table_disagree,
    input logic [SLOTS-1:0][POLS-1:0] table_weak,
    input logic [SLOTS-1:0][POLS-1:0][1:0] table_offset,
    input logic [SLOTS-1:0][POLS-1:0] table_doubt,
    input logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_first,
    input logic [SLOTS-1:0][POLS-1:0][OFFSET_W-1:0] table_last
);

  // Armed by the first clock edge in reset, because the history that |=> and $past read is random
  // before it
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;  // testbench code, so it may rely on its initial value
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  localparam int DELAY = frame_delay_blocks(LANES);

  // Blocks leave the delay line in order, exactly DELAY blocks behind the input
  logic [BLK_W-1:0] expected_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_block <= '0;
    end else if (read_valid) begin
      expected_block <= expected_block + 1'b1;
    end
  end

  property read_in_order;
    @(posedge clk) disable iff (!armed || !rst_n) read_valid |-> read_block == expected_block;
  endproperty
  assert property (read_in_order);

  property read_delay;
    @(posedge clk) disable iff (!armed || !rst_n) valid_0 && filled |=> read_block == BLK_W'(block_0 - BLK_W'(DELAY) - 1'b1);
  endproperty
  assert property (read_delay);

  // Nothing leaves during or right after reset
  property quiet_in_reset;
    @(posedge clk) disable iff (!armed) !rst_n |=> !out_valid;
  endproperty
  assert property (quiet_in_reset);

  // At most one role per symbol, erasure only inside a frame, both polarizations in step
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar j = 0; j < LANES; j++) begin : g_lane
      property one_role;
        @(posedge clk) disable iff (!armed || !rst_n) out_valid |-> $onehot0(
            {out_flags[p][j].training, out_flags[p][j].pilot, out_flags[p][j].payload}
        );
      endproperty
      assert property (one_role);

      property erased_in_frame;
        @(posedge clk) disable iff (!armed || !rst_n) out_valid && out_flags[p][j].erased |->
            out_flags[p][j].training || out_flags[p][j].pilot || out_flags[p][j].payload;
      endproperty
      assert property (erased_in_frame);

      property last_is_payload;
        @(posedge clk) disable iff (!armed || !rst_n) out_valid && out_flags[p][j].frame_last |->
            out_flags[p][j].payload;
      endproperty
      assert property (last_is_payload);

      property pols_aligned;
        @(posedge clk) disable iff (!armed || !rst_n) out_valid |->
            out_flags[p][j].payload == out_flags[0][j].payload
            && out_flags[p][j].frame_first == out_flags[0][j].frame_first;
      endproperty
      assert property (pols_aligned);
    end
  end

  // Pilot counts and the event bits that OR them
  localparam int PILOTS_PER_BLOCK = (LANES + PILOT_SPACING - 1) / PILOT_SPACING;

  for (genvar p = 0; p < POLS; p++) begin : g_count
    property errors_within_count;
      @(posedge clk) disable iff (!armed || !rst_n) pilot_error_count[p] <= pilot_count[p];
    endproperty
    assert property (errors_within_count);

    if (PILOTS_PER_BLOCK < 3) begin : g_bound
      property count_bound;
        @(posedge clk) disable iff (!armed || !rst_n) pilot_count[p] <= 2'(PILOTS_PER_BLOCK);
      endproperty
      assert property (count_bound);
    end

    // The event bits are registered beside the counts, not behind them
    property event_is_or;
      @(posedge clk) disable iff (!armed || !rst_n)
          pilot_event[p] == (pilot_count[p] != '0) && pilot_error[p] == (pilot_error_count[p] != '0);
    endproperty
    assert property (event_is_or);

    property event_in_lock;
      @(posedge clk) disable iff (!armed || !rst_n) pilot_event[p] |-> locked;
    endproperty
    assert property (event_in_lock);
  end

  // A slot is never weak and disagreeing at once, and a flagged span never runs backwards
  property weak_or_disagree;
    @(posedge clk) disable iff (!armed || !rst_n) (table_weak & table_disagree) == '0;
  endproperty
  assert property (weak_or_disagree);

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    for (genvar p = 0; p < POLS; p++) begin : g_pol
      property span_order;
        @(posedge clk) disable iff (!armed || !rst_n) table_doubt[k][p] |-> table_first[k][p] <= table_last[k][p];
      endproperty
      assert property (span_order);

      // A weak pilot read a wrong quadrant on this polarization only
      property weak_alone;
        @(posedge clk) disable iff (!armed || !rst_n)
            table_weak[k][p] |-> table_offset[k][p] != 2'd0 && table_offset[k][p] != table_offset[k][p^1];
      endproperty
      assert property (weak_alone);
    end
  end

  // Loss of lock is a single pulse and drops the frame lock
  property lost_pulse;
    @(posedge clk) disable iff (!armed || !rst_n) lock_lost |=> !lock_lost && !locked;
  endproperty
  assert property (lost_pulse);

endmodule
