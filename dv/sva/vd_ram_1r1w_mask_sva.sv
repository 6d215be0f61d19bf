// The two-port checker, bound to the lane-masked wrapper.
bind vd_ram_1r1w_mask vd_ram_1r1w_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_ram_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
