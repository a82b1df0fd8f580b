bind cln_unpack cln_unpack_checker #(.ROW_W(ROW_W)) u_checker (.*);

bind cln_unpack_ctx cln_unpack_ctx_checker u_checker (.*);

bind cln_unpack_stream cln_unpack_stream_checker u_checker (.*);

bind cln_unpack_lead cln_unpack_lead_checker u_checker (.*);

bind cln_unpack_window cln_unpack_window_checker #(
    .SLOTS  (SLOTS),
    .SLOT_W (SLOT_W),
    .ENTRY_W(ENTRY_W)
) u_checker (.*);

bind cln_unpack_fetch cln_unpack_fetch_checker #(.SLOTS(SLOTS)) u_checker (.*);

bind cln_unpack cln_unpack_read_checker u_read_checker (
    .*,
    .fetch_issue    (u_fetch.issue),
    .fetch_issue_ctx(u_fetch.issue_index[1]),
    .qr_ctx         (qr_ptr_q),
    .tr_ctx         (tr_ptr_q)
);
