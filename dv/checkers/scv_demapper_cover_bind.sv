// Cover points of the demapper's output packing
bind scv_demapper_pack scv_demapper_cover u_demapper_cover (
    .clk(clk),
    .rst_n(rst_n),
    .word_valid(word_valid),
    .padded(|word_pad)
);
