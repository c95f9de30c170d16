// Symbol angle as a 9-bit fraction of a turn from the quadrant number and a table over bit-reduced
// (m, n), in three register stages
module scv_cpe_angle
  import scv_pkg::*;
#(
    localparam int PSI_W = 9
) (
    input  logic             clk,
    input  logic [SYM_W-1:0] re,
    input  logic [SYM_W-1:0] im,
    output logic [PSI_W-1:0] psi
);

  localparam int REDUCED_W = 5;
  localparam int TABLE_W = 8;
  localparam int SHIFT_W = $clog2(SYM_W);

  logic signed [SYM_W-1:0] re_signed;
  logic signed [SYM_W-1:0] im_signed;
  logic [1:0] quadrant;
  logic [SYM_W-1:0] m;
  logic [SYM_W-1:0] n;
  logic [1:0] quadrant_q;
  logic [SYM_W-1:0] m_q;
  logic [SYM_W-1:0] n_q;
  logic [SYM_W-1:0] magnitude_bits;
  logic [SHIFT_W-1:0] shift;
  logic [1:0] reduced_quadrant_q;
  logic [REDUCED_W-1:0] m_reduced_q;
  logic [REDUCED_W-1:0] n_reduced_q;
  logic [TABLE_W-1:0] table_angle;

  // Quadrant number and auxiliary coordinates
  assign re_signed = $signed(re);
  assign im_signed = $signed(im);

  always_comb begin
    if ((re_signed > 0 && im_signed >= 0) || (re_signed == 0 && im_signed == 0)) begin
      quadrant = 2'd0;
      m = re;
      n = im;
    end else if (re_signed <= 0 && im_signed > 0) begin
      quadrant = 2'd1;
      m = im;
      n = -re;
    end else if (re_signed < 0 && im_signed <= 0) begin
      quadrant = 2'd2;
      m = -re;
      n = -im;
    end else begin
      quadrant = 2'd3;
      m = -im;
      n = re;
    end
  end

  always_ff @(posedge clk) begin
    quadrant_q <= quadrant;
    m_q <= m;
    n_q <= n;
  end

  // Bit reduction to 5 bits
  assign magnitude_bits = m_q | n_q;

  always_comb begin
    shift = '0;
    for (int bit_index = REDUCED_W; bit_index < SYM_W; bit_index++) begin
      if (magnitude_bits[bit_index]) shift = SHIFT_W'(bit_index - REDUCED_W + 1);
    end
  end

  always_ff @(posedge clk) begin
    reduced_quadrant_q <= quadrant_q;
    m_reduced_q <= REDUCED_W'(m_q >> shift);
    n_reduced_q <= REDUCED_W'(n_q >> shift);
  end

  // Table and quadrant
  scv_cpe_atan_rom u_table (
      .m(m_reduced_q),
      .n(n_reduced_q),
      .angle(table_angle)
  );

  always_ff @(posedge clk) begin
    psi <= {reduced_quadrant_q, 7'd0} + PSI_W'(table_angle);
  end

endmodule
