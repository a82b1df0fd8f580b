bind cln_unpack cln_unpack_checker #(.ROW_W(ROW_W)) u_checker (.*);

bind cln_unpack_window cln_unpack_window_checker #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_checker (.*);

bind cln_unpack_fetch cln_unpack_fetch_checker #(.SLOTS(SLOTS)) u_checker (.*);

bind cln_unpack cln_unpack_read_checker u_read_checker (
    .*,
    .fetch_issue    (u_fetch.issue),
    .fetch_issue_ctx(u_fetch.issue_index[1]),
    .qr_ctx         (qr_ptr_q),
    .tr_ctx         (tr_ptr_q),
    .ctx_tags       ({ctx_tag_q[1], ctx_tag_q[0]})
);
