bind cln_ckpt cln_ckpt_checker #(
    .DATA_W(DATA_W),
    .LATE_W(LATE_W)
) u_checker (.*);
