// A row of averaging cells for the exhaustive test: cell j of the forward row takes (j, b) and
// cell j of the reverse row takes (b, j), with the same R and V bits swapped
module scv_cpe_cell_tb #(
    parameter  int WIDTH = 8,
    localparam int COUNT = 1 << WIDTH
) (
    input logic [WIDTH-1:0] b,
    input logic [COUNT-1:0] a_reliable,
    input logic [COUNT-1:0] a_valid,
    input logic [COUNT-1:0] b_reliable,
    input logic [COUNT-1:0] b_valid,
    output logic [COUNT*(WIDTH+1)-1:0] forward_mean,
    output logic [COUNT-1:0] forward_reliable,
    output logic [COUNT-1:0] forward_valid,
    output logic [COUNT*(WIDTH+1)-1:0] reverse_mean,
    output logic [COUNT-1:0] reverse_reliable,
    output logic [COUNT-1:0] reverse_valid
);

  for (genvar j = 0; j < COUNT; j++) begin : g_cell
    scv_cpe_cell #(
        .WIDTH(WIDTH)
    ) u_forward (
        .a(WIDTH'(j)),
        .a_reliable(a_reliable[j]),
        .a_valid(a_valid[j]),
        .b(b),
        .b_reliable(b_reliable[j]),
        .b_valid(b_valid[j]),
        .mean(forward_mean[j*(WIDTH+1)+:WIDTH+1]),
        .mean_reliable(forward_reliable[j]),
        .mean_valid(forward_valid[j])
    );

    scv_cpe_cell #(
        .WIDTH(WIDTH)
    ) u_reverse (
        .a(b),
        .a_reliable(b_reliable[j]),
        .a_valid(b_valid[j]),
        .b(WIDTH'(j)),
        .b_reliable(a_reliable[j]),
        .b_valid(a_valid[j]),
        .mean(reverse_mean[j*(WIDTH+1)+:WIDTH+1]),
        .mean_reliable(reverse_reliable[j]),
        .mean_valid(reverse_valid[j])
    );
  end

endmodule
