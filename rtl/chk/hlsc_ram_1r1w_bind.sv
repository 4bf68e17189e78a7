// Binds the RAM use checker into every RAM wrapper.
bind hlsc_ram_1r1w hlsc_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk  (clk),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);
