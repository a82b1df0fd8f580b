bind cln_map cln_map_checker u_checker (
    .*,
    .map_owner_q          (u_ctx.map_owner_q),
    .map_front_bank_q     (u_ctx.map_front_bank_q),
    .map_front_bank_live_q(u_ctx.map_front_bank_live_q),
    .map_back_bank0_q     (u_ctx.map_back_bank0_q),
    .map_back_bank1_q     (u_ctx.map_back_bank1_q),
    .map_back_state_q     (u_ctx.map_back_state_q),
    .map_state_q          (u_table.map_state_q),
    .map_tag_q            (u_table.map_tag_q),
    .map_hdr_rsp_pend_q   (u_ctx.map_hdr_rsp_pend_q),
    .map_hdr_beat_q       (u_ctx.map_hdr_beat_q)
);
