bind cln_regs cln_regs_checker u_checker (.*);

bind cln_disp cln_disp_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_checker (
    .*,
    .disp_elig_q           (u_arb.disp_elig_q),
    .disp_req_count_q      (u_arb.disp_req_count_q),
    .disp_fetch_valid_s1   (u_arb.disp_fetch_valid_s1),
    .disp_fetch_valid_s2   (u_arb.disp_fetch_valid_s2),
    .disp_req_fifo_in_ready(u_arb.disp_req_fifo_in_ready),
    .disp_req_fifo_count   (u_arb.disp_req_fifo_count),
    .disp_meta_count       (u_arb.disp_meta_count),
    .disp_meta_out_valid   (u_arb.disp_meta_out_valid),
    .disp_rsp_beat_q       (u_bind.disp_rsp_beat_q),
    .disp_chk_valid_q      (u_bind.disp_chk_valid_q),
    .disp_job_count        (u_bind.disp_job_count),
    .disp_bad_count        (u_bind.disp_bad_count),
    .disp_head_valid       (u_bind.disp_head_valid),
    .disp_head_cpl         (u_bind.disp_head_cpl),
    .disp_head_pop         (u_bind.disp_head_pop),
    .disp_bad_push         (u_bind.disp_bad_push),
    .disp_ret_valid_q      (u_bind.disp_ret_valid_q),
    .disp_ret_bind         (u_bind.disp_ret_bind),
    .disp_decide_q         (u_arb.disp_decide_q),
    .disp_chk_free_q       (u_bind.disp_chk_free_q)
);

bind cln_top cln_axil_checker u_axil_checker (.*);

bind cln_top cln_axi_wr_checker u_axi_wr_checker (.*);

bind cln_top cln_tag_checker #(
    .NUM_ENGINES(NUM_ENGINES)
) u_tag_checker (
    .clk               (clk),
    .rst_n             (top_rst_n),
    .disp_decide       (u_disp.disp_decide),
    .disp_free_tag_q   (u_disp.disp_free_tag_q),
    .disp_tag_busy_q   (u_disp.disp_tag_busy_q),
    .disp_job_valid    (disp_job_valid),
    .disp_job_tag      (disp_job_tag),
    .eng_handback_valid(eng_handback_valid),
    .eng_handback_tag  (eng_handback_tag),
    .disp_cpl_valid    (disp_cpl_valid),
    .wr_cpl_ready      (wr_cpl_ready),
    .disp_cpl_tag      (disp_cpl_tag),
    .eng_res_valid     (eng_res_valid),
    .wr_res_ready      (wr_res_ready),
    .eng_res_tag       (eng_res_tag),
    .wr_move_s3        (u_wr.wr_move_s3),
    .wr_tag_s3         (u_wr.wr_tag_s3),
    .wr_skip           (u_wr.wr_skip),
    .wr_tag_s2         (u_wr.wr_tag_s2),
    .wr_release_valid  (wr_release_valid),
    .wr_release_tag    (wr_release_tag),
    .prof_slot_copy    (prof_slot_copy),
    .disp_pin_valid    (disp_pin_valid),
    .disp_pin_slot     (disp_pin_slot),
    .disp_unpin_valid  (disp_unpin_valid),
    .disp_unpin_slot   (disp_unpin_slot),
    .disp_unpin_copy   (disp_unpin_copy),
    .regs_eng_park     (regs_eng_park),
    .eng_busy          (eng_busy),
    .disp_tag_abort_q  (u_disp.disp_tag_abort_q),
    .disp_tag_squash_q (u_disp.disp_tag_squash_q),
    .disp_job_slot     (disp_job_slot),
    .disp_job_copy     (disp_job_copy),
    .prof_slot_gen     (prof_slot_gen),
    .disp_bind_gen     (u_disp.u_bind.disp_bind_gen),
    .tt_wr_en          (u_disp.u_bind.u_tag_table.wr_en),
    .tt_wr_addr        (u_disp.u_bind.u_tag_table.wr_addr),
    .tt_wr_data        (u_disp.u_bind.u_tag_table.wr_data),
    .disp_tag_pinned_q (u_disp.u_alloc.disp_tag_pinned_q),
    .disp_tag_slot_q   (u_disp.u_alloc.disp_tag_slot_q),
    .disp_tag_copy_q   (u_disp.u_alloc.disp_tag_copy_q),
    .disp_tag_back_q   (u_disp.disp_tag_back_q),
    .disp_ret_load     (u_disp.disp_ret_load),
    .disp_back_tag     (u_disp.disp_back_tag),
    .disp_ret_valid_q  (u_disp.u_bind.disp_ret_valid_q)
);
