// Attach the address checker to every RAM wrapper
bind scv_ram_1r1w scv_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk(clk),
    .write(write),
    .write_addr(write_addr),
    .read(read),
    .read_addr(read_addr)
);

bind scv_ram_1rw scv_ram_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_checker (
    .clk(clk),
    .write(enable && write),
    .write_addr(addr),
    .read(enable && !write),
    .read_addr(addr)
);
