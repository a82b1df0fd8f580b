bind cln_fifo cln_fifo_checker #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_data   (out_data),
    .count      (count),
    .fifo_wr_ptr(fifo_wr_ptr),
    .fifo_rd_ptr(fifo_rd_ptr)
);
