// Collects the DD errors of each output block from two cpe blocks and issues them by group
module scv_pol_demux_pairing
  import scv_pkg::*;
  import scv_pol_demux_pkg::*;
#(
    parameter int LANES = 65,
    parameter int GRAD_LANES = 8,
    localparam int SLOTS = MAX_FACTOR * GRAD_LANES,
    localparam int LANE_W = $clog2(LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] factor_code,

    input logic dd_valid,
    input logic [TAG_W-1:0] dd_tag,
    input logic [POLS-1:0][LANES-1:0][IQ-1:0][ERR_W-1:0] dd_err,
    input logic [POLS-1:0][LANES-1:0] dd_err_valid,

    // One group per cycle after a block is complete
    output logic issue_valid,
    output logic [1:0] issue_group,
    output logic [TAG_W-1:0] issue_tag,
    output logic [GRAD_LANES-1:0][POLS-1:0][IQ-1:0][ERR_W-1:0] issue_err,
    output logic [GRAD_LANES-1:0][POLS-1:0] issue_mask,
    output logic [GRAD_LANES-1:0][TAG_W-1:0] issue_src_tag,
    output logic [GRAD_LANES-1:0][LANE_W-1:0] issue_src_lane
);

  localparam int FIRST_TAIL = LANES - CPE_LAG;

  typedef struct packed {
    logic [POLS-1:0][IQ-1:0][ERR_W-1:0] err;
    logic [POLS-1:0] mask;
    logic [LANE_W-1:0] lane;
  } scv_pd_slot_t;

  logic pend_valid;
  logic [TAG_W-1:0] pend_tag;
  scv_pd_slot_t [SLOTS-1:0] pend;
  scv_pd_slot_t [SLOTS-1:0] comp;
  logic [SLOTS-1:0] comp_tail;
  logic [TAG_W-1:0] comp_tag;
  logic complete;
  logic [1:0] group;

  assign complete = dd_valid && pend_valid && (dd_tag == pend_tag + 1'b1);

  // Held tag of the errors still waiting for their tail
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend_tag   <= '0;
    end else if (dd_valid) begin
      pend_valid <= 1'b1;
      pend_tag   <= dd_tag;
    end
  end

  // Per slot: head lanes from this cpe block, tail lanes from the next one
  for (genvar m = 0; m < SLOTS; m++) begin : g_slot
    scv_pd_slot_t [2:0] head;
    scv_pd_slot_t [2:0] tail;
    logic [2:0] is_tail;

    for (genvar option = 0; option < 3; option++) begin : g_option
      localparam int FACTOR = factor_of_code(option);
      localparam int LANE = gradient_lane(LANES, GRAD_LANES, FACTOR, m);
      if (m >= FACTOR * GRAD_LANES) begin : g_unused
        assign head[option] = '0;
        assign tail[option] = '0;
        assign is_tail[option] = 1'b0;
      end else if (LANE < FIRST_TAIL) begin : g_head
        assign head[option].err = {dd_err[POL_Y][LANE+CPE_LAG], dd_err[POL_X][LANE+CPE_LAG]};
        assign head[option].mask = {
          dd_err_valid[POL_Y][LANE+CPE_LAG], dd_err_valid[POL_X][LANE+CPE_LAG]
        };
        assign head[option].lane = LANE_W'(LANE + CPE_LAG);
        assign tail[option] = '0;
        assign is_tail[option] = 1'b0;
      end else begin : g_tail
        assign head[option] = '0;
        assign tail[option].err = {dd_err[POL_Y][LANE-FIRST_TAIL], dd_err[POL_X][LANE-FIRST_TAIL]};
        assign tail[option].mask = {
          dd_err_valid[POL_Y][LANE-FIRST_TAIL], dd_err_valid[POL_X][LANE-FIRST_TAIL]
        };
        assign tail[option].lane = LANE_W'(LANE - FIRST_TAIL);
        assign is_tail[option] = 1'b1;
      end
    end

    scv_pd_slot_t head_mode;
    scv_pd_slot_t tail_mode;
    logic is_tail_mode;

    always_comb begin
      head_mode = head[0];
      tail_mode = tail[0];
      is_tail_mode = is_tail[0];
      for (int option = 1; option < 3; option++) begin
        if (factor_code == 2'(option)) begin
          head_mode = head[option];
          tail_mode = tail[option];
          is_tail_mode = is_tail[option];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (dd_valid) begin
        pend[m] <= head_mode;
      end
      if (complete) begin
        comp[m] <= is_tail_mode ? tail_mode : pend[m];
        comp_tail[m] <= is_tail_mode;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      comp_tag <= pend_tag;
    end
  end

  // Group sequence after each complete block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      group <= '0;
    end else if (complete) begin
      issue_valid <= 1'b1;
      group <= '0;
    end else if (issue_valid) begin
      if (group == last_group(factor_code)) begin
        issue_valid <= 1'b0;
      end else begin
        group <= group + 1'b1;
      end
    end
  end

  assign issue_group = group;
  assign issue_tag   = comp_tag;

  for (genvar k = 0; k < GRAD_LANES; k++) begin : g_issue
    scv_pd_slot_t slot;
    logic tail;
    always_comb begin
      slot = comp[k];
      tail = comp_tail[k];
      for (int g = 1; g < MAX_FACTOR; g++) begin
        if (group == 2'(g)) begin
          slot = comp[g*GRAD_LANES+k];
          tail = comp_tail[g*GRAD_LANES+k];
        end
      end
    end
    assign issue_err[k] = slot.err;
    assign issue_mask[k] = slot.mask;
    assign issue_src_lane[k] = slot.lane;
    assign issue_src_tag[k] = tail ? comp_tag + 1'b1 : comp_tag;
  end

endmodule
