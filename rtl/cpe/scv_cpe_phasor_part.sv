// Sine of a 10-bit fraction of a turn by folding into the first quarter
module scv_cpe_phasor_part #(
    localparam int ANGLE_W = 10,
    localparam int VALUE_W = 11
) (
    input  logic [ANGLE_W-1:0] angle,
    output logic [VALUE_W-1:0] value
);

  logic [1:0] quarter;
  logic [7:0] offset;
  logic [8:0] index;
  logic [9:0] magnitude;

  assign quarter = angle[ANGLE_W-1:ANGLE_W-2];
  assign offset  = angle[ANGLE_W-3:0];
  assign index   = quarter[0] ? 9'd256 - {1'b0, offset} : {1'b0, offset};

  scv_cpe_sine_rom u_table (
      .index(index),
      .value(magnitude)
  );

  assign value = quarter[1] ? -{1'b0, magnitude} : {1'b0, magnitude};

endmodule
