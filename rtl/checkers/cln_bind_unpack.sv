bind cln_unpack cln_unpack_checker #(.ROW_W(ROW_W)) u_checker (.*);

bind cln_unpack_window cln_unpack_window_checker #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_checker (.*);

bind cln_unpack_fetch cln_unpack_fetch_checker #(.SLOTS(SLOTS)) u_checker (.*);
