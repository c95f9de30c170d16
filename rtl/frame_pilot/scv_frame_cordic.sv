// Vectoring CORDIC: angle of a symbol in 1/4096 of a turn, five register stages
module scv_frame_cordic
  import scv_pkg::*;
(
    input logic clk,
    input logic [IQ-1:0][SYM_W-1:0] in_data,
    output logic [11:0] angle
);

  localparam int XY_W = SYM_W + 3;
  localparam int Z_W = 12;
  localparam int ITERATIONS = 8;
  localparam int STAGES = ITERATIONS / 2;

  // atan(2^-i) in 1/4096 of a turn
  localparam logic [ITERATIONS-1:0][Z_W-1:0] ATAN = {
    12'd5, 12'd10, 12'd20, 12'd41, 12'd81, 12'd160, 12'd302, 12'd512
  };

  typedef struct packed {
    logic signed [XY_W-1:0] x;
    logic signed [XY_W-1:0] y;
    logic [Z_W-1:0] z;
  } vector_t;

  function automatic vector_t rotate(input vector_t v, input int i);
    vector_t r;
    if (!v.y[XY_W-1]) begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.z = v.z + ATAN[i];
    end else begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.z = v.z - ATAN[i];
    end
    return r;
  endfunction

  // Fold into the right half plane
  vector_t stage[STAGES+1];

  always_ff @(posedge clk) begin
    logic signed [XY_W-1:0] re;
    logic signed [XY_W-1:0] im;
    re = XY_W'($signed(in_data[RE]));
    im = XY_W'($signed(in_data[IM]));
    if (re < 0) begin
      stage[0] <= '{x: -re, y: -im, z: Z_W'(2048)};
    end else begin
      stage[0] <= '{x: re, y: im, z: '0};
    end
  end

  // Two iterations a stage
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    always_ff @(posedge clk) begin
      stage[s+1] <= rotate(rotate(stage[s], 2 * s), 2 * s + 1);
    end
  end

  assign angle = stage[STAGES].z;

endmodule
