// Common module checker binds
bind kn_fifo kn_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_kn_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind kn_arb_rr kn_arb_rr_chk #(
    .N      (N),
    .INDEX_W(INDEX_W)
) u_kn_arb_rr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_index(grant_index)
);

bind kn_ram_sp kn_ram_sp_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_kn_ram_sp_chk (
    .clk  (clk),
    .rd_en(rd_en),
    .wr_en(wr_en),
    .addr (addr)
);
