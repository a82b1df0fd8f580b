rtl/checkers/cln_array_checker.sv
rtl/checkers/cln_ckpt_checker.sv
rtl/checkers/cln_axi_wr_checker.sv
rtl/checkers/cln_axil_checker.sv
rtl/checkers/cln_band_checker.sv
rtl/checkers/cln_band_step_checker.sv
rtl/checkers/cln_disp_checker.sv
rtl/checkers/cln_engine_checker.sv
rtl/checkers/cln_fifo_checker.sv
rtl/checkers/cln_prof_checker.sv
rtl/checkers/cln_rdma_checker.sv
rtl/checkers/cln_regs_checker.sv
rtl/checkers/cln_tag_checker.sv
rtl/checkers/cln_tb_checker.sv
rtl/checkers/cln_term_checker.sv
rtl/checkers/cln_tile_checker.sv
rtl/checkers/cln_unpack_checker.sv
rtl/checkers/cln_unpack_ctx_checker.sv
rtl/checkers/cln_unpack_stream_checker.sv
rtl/checkers/cln_unpack_lead_checker.sv
rtl/checkers/cln_unpack_fetch_checker.sv
rtl/checkers/cln_unpack_read_checker.sv
rtl/checkers/cln_unpack_window_checker.sv
rtl/checkers/cln_wr_checker.sv
rtl/checkers/cln_wr_lane_checker.sv
rtl/checkers/cln_map_seed_checker.sv
rtl/checkers/cln_map_lookup_checker.sv
rtl/checkers/cln_map_sort_checker.sv
rtl/checkers/cln_map_chain_checker.sv
rtl/checkers/cln_map_pick_checker.sv
rtl/checkers/cln_map_checker.sv
rtl/checkers/cln_map_host_checker.sv
rtl/checkers/cln_bind_ckpt.sv
rtl/checkers/cln_bind_common.sv
rtl/checkers/cln_bind_engine.sv
rtl/checkers/cln_bind_host.sv
rtl/checkers/cln_bind_prof.sv
rtl/checkers/cln_bind_rdma.sv
rtl/checkers/cln_bind_wr.sv
rtl/checkers/cln_bind_unpack.sv
rtl/checkers/cln_bind_map_seed.sv
rtl/checkers/cln_bind_map_sort.sv
rtl/checkers/cln_bind_map_chain.sv
rtl/checkers/cln_bind_map_pick.sv
rtl/checkers/cln_bind_map.sv
