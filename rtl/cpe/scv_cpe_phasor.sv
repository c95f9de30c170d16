// Cosine and sine of a 10-bit fraction of a turn, scaled to 512, from the quarter-wave table
module scv_cpe_phasor #(
    localparam int ANGLE_W = 10,
    localparam int VALUE_W = 11
) (
    input  logic [ANGLE_W-1:0] angle,
    output logic [VALUE_W-1:0] cosine,
    output logic [VALUE_W-1:0] sine
);

  logic [ANGLE_W-1:0] cosine_angle;

  assign cosine_angle = {angle[ANGLE_W-1:ANGLE_W-2] + 2'd1, angle[ANGLE_W-3:0]};

  scv_cpe_phasor_part u_cosine (
      .angle(cosine_angle),
      .value(cosine)
  );

  scv_cpe_phasor_part u_sine (
      .angle(angle),
      .value(sine)
  );

endmodule
