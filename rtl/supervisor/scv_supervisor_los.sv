// Loss-of-signal detector with its reference power, threshold, return rule and power rise
module scv_supervisor_los
  import scv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic power_valid,
    input logic [POWER_W-1:0] power,
    input logic power_sat,
    input logic [5:0] los_drop,
    input logic [5:0] los_rise,
    input logic [5:0] los_return,
    input logic [POWER_W-1:0] los_floor,
    input logic [7:0] los_blocks,

    input logic watch_loss,
    input logic watch_return,
    input logic watch_rise,
    input logic episode_start,
    input logic locked,
    input logic lock_entry,
    input logic fade_expired,

    output logic loss,
    output logic back,
    output logic rise,
    output logic [POWER_W-1:0] threshold
);

  localparam int REF_FRAC = 4;
  localparam int REF_SHIFT = 4;
  localparam int LOW_SHIFT = 2;
  localparam int REF_W = POWER_W + REF_FRAC;
  localparam int RETURN_BLOCKS = 4;
  localparam int RETURN_W = $clog2(RETURN_BLOCKS + 1);

  logic have_reference;
  logic awaiting;
  logic returned;
  logic [REF_W-1:0] reference;
  logic [POWER_W-1:0] last_power;
  logic [7:0] low_count;
  logic [REF_W-1:0] low_level;
  logic [RETURN_W-1:0] high_count;
  logic [REF_W-1:0] fade_level;
  logic [POWER_W-1:0] fade_floor;
  logic [RETURN_W-1:0] rise_count;
  logic [POWER_W-1:0] attempt_min;
  logic low_seen;

  logic clean;
  logic [POWER_W-1:0] reference_power;
  logic signed [POWER_W+1:0] dropped;
  logic power_low;
  logic [8:0] low_count_next;
  logic [REF_W-1:0] low_next;
  logic rise_seen;
  logic attempt_rise_seen;
  logic [REF_W-1:0] reference_step;
  logic [REF_W-1:0] fade_step;
  logic [POWER_W-1:0] fade_level_power;

  // A block with a saturated sample reads high, so it never sets or moves the reference
  assign clean = power_valid && !power_sat;

  // Threshold
  assign reference_power = reference[REF_W-1:REF_FRAC];
  assign dropped = $signed({2'b00, reference_power}) - $signed({5'b00000, los_drop});

  always_comb begin
    threshold = los_floor;
    if (have_reference && dropped > $signed({2'b00, los_floor})) begin
      threshold = dropped[POWER_W-1:0];
    end
  end

  // Fade declaration
  // The power is compared with the floor and with the dropped reference apart, which gives the
  // same result as power < threshold and keeps the threshold's own compare off the loss path.
  assign power_low = power < los_floor || (have_reference && $signed({2'b00, power}) < dropped);
  assign low_count_next = {1'b0, low_count} + 9'd1;
  assign loss = watch_loss && power_valid && power_low && low_count_next >= {1'b0, los_blocks};

  // Level of the low run, a 1/4 filter from its first block. It seeds the fade's noise floor,
  // because the single block that declares the fade may lie deep in the tail of the noise.
  assign low_next = low_count == '0 ? {power, {REF_FRAC{1'b0}}} : low_level + REF_W'(($signed(
      {2'b00, power, {REF_FRAC{1'b0}}}
  ) - $signed(
      {2'b00, low_level}
  )) >>> LOW_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_count <= '0;
      low_level <= '0;
    end else if (!watch_loss || (power_valid && !power_low)) begin
      low_count <= '0;
    end else if (power_valid) begin
      low_level <= low_next;
      if (low_count != 8'hFF) begin
        low_count <= low_count_next[7:0];
      end
    end
  end

  // Noise floor of the fade: the 1/16 filter of its clean blocks, and the lowest value the filter
  // has reached. The filter follows a slow return up, so only its lowest value serves as the floor.
  assign fade_step = fade_level + REF_W'(($signed(
      {2'b00, power, {REF_FRAC{1'b0}}}
  ) - $signed(
      {2'b00, fade_level}
  )) >>> REF_SHIFT);
  assign fade_level_power = fade_level[REF_W-1:REF_FRAC];

  // Signal return: every counted block is at least los_return above the fade's floor and at the
  // floor register. Four noise blocks in a row do not come that far above the floor.
  assign rise_seen = {1'b0, power} >= {1'b0, fade_floor} + {4'b0000, los_return}
      && power >= los_floor;
  assign back = watch_return && power_valid && rise_seen
      && {1'b0, high_count} + 1'b1 >= (RETURN_W + 1)'(RETURN_BLOCKS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_count <= '0;
      fade_level <= '0;
      fade_floor <= '0;
    end else if (loss) begin
      high_count <= '0;
      fade_level <= low_next;
      fade_floor <= low_next[REF_W-1:REF_FRAC];
    end else if (watch_return) begin
      if (power_valid) begin
        high_count <= rise_seen ? high_count + 1'b1 : '0;
      end
      if (clean) begin
        fade_level <= fade_step;
      end
      if (fade_level_power < fade_floor) begin
        fade_floor <= fade_level_power;
      end
    end
  end

  // Power rise during an attempt, against the lowest block below the threshold since the episode
  // began
  assign attempt_rise_seen = low_seen
      && {1'b0, power} >= {1'b0, attempt_min} + {4'b0000, los_rise} && power >= los_floor;
  assign rise = watch_rise && power_valid && attempt_rise_seen
      && {1'b0, rise_count} + 1'b1 >= (RETURN_W + 1)'(RETURN_BLOCKS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rise_count  <= '0;
      attempt_min <= '1;
      low_seen    <= 1'b0;
    end else if (episode_start) begin
      rise_count  <= '0;
      attempt_min <= '1;
      low_seen    <= 1'b0;
    end else if (watch_rise && power_valid) begin
      if (!attempt_rise_seen) begin
        rise_count <= '0;
      end else if (rise_count != RETURN_W'(RETURN_BLOCKS)) begin
        rise_count <= rise_count + 1'b1;
      end
      if (power_low) begin
        low_seen <= 1'b1;
      end
      if (power_low && power < attempt_min) begin
        attempt_min <= power;
      end
    end
  end

  // Reference filter, gain 1/16 per block
  assign reference_step = reference + REF_W'(($signed(
      {2'b00, power, {REF_FRAC{1'b0}}}
  ) - $signed(
      {2'b00, reference}
  )) >>> REF_SHIFT);

  // Reference: taken after every lock and after every return, filtered in lock and from a
  // return until lock, and moved up only between a lost lock and the next lock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_reference <= 1'b0;
      awaiting <= 1'b0;
      returned <= 1'b0;
      reference <= '0;
      last_power <= '0;
    end else begin
      if (clean) begin
        last_power <= power;
      end

      if (fade_expired) begin
        have_reference <= 1'b0;
        awaiting <= 1'b0;
        returned <= 1'b0;
      end else if (back) begin
        // Until a block without saturation arrives, the floor alone sets the threshold.
        have_reference <= clean;
        awaiting <= !clean;
        returned <= 1'b1;
        if (clean) begin
          reference <= {power, {REF_FRAC{1'b0}}};
        end
      end else if (lock_entry) begin
        have_reference <= 1'b1;
        awaiting <= 1'b0;
        returned <= 1'b0;
        reference <= {clean ? power : last_power, {REF_FRAC{1'b0}}};
      end else if (awaiting && clean) begin
        have_reference <= 1'b1;
        awaiting <= 1'b0;
        reference <= {power, {REF_FRAC{1'b0}}};
      end else if (clean && locked && !power_low) begin
        // Low blocks are kept out, or a slow fade would drag the reference down with it.
        reference <= reference_step;
      end else if (clean && returned && !awaiting && !watch_return) begin
        reference <= reference_step;
      end else if (clean && have_reference && !returned && !locked && !watch_return
          && power > reference_power) begin
        reference <= {power, {REF_FRAC{1'b0}}};
      end
    end
  end

endmodule
