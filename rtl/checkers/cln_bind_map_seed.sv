bind cln_map_seed cln_map_seed_checker u_checker (
    .*,
    .seed_busy_q     (u_fetch.seed_busy_q),
    .fetch_issue     (u_fetch.fetch_issue),
    .fetch_reserved_q(u_fetch.fetch_reserved_q),
    .fetch_open_q    (u_fetch.fetch_open_q),
    .rsp_take        (u_fetch.rsp_take),
    .beat_in_ready   (u_fetch.beat_in_ready),
    .beat_count      (u_fetch.beat_count),
    .out_in_ready    (u_window.out_in_ready),
    .out_count       (u_window.out_count),
    .out_held_q      (u_fetch.out_held_q)
);

bind cln_map_lookup cln_map_lookup_checker u_checker (.*);
