+incdir+rtl/include
rtl/host/cln_rdma_arb.v
rtl/host/cln_rdma_issue.v
rtl/host/cln_rdma_seq.v
rtl/host/cln_rdma_pack.v
rtl/host/cln_rdma.v
rtl/host/cln_regs.v
rtl/host/cln_disp_arb.v
rtl/host/cln_disp_bind.v
rtl/host/cln_disp_alloc.v
rtl/host/cln_disp_park.v
rtl/host/cln_disp.v
rtl/host/cln_wr_lane.v
rtl/host/cln_wr.v
rtl/prof/cln_prof.v
rtl/engine/cln_unpack_fetch.v
rtl/engine/cln_unpack_window.v
rtl/engine/cln_unpack_start.v
rtl/engine/cln_unpack_ctx.v
rtl/engine/cln_unpack_stream.v
rtl/engine/cln_unpack_lead.v
rtl/engine/cln_unpack.v
rtl/engine/cln_pe.v
rtl/engine/cln_array.v
rtl/engine/cln_band_step.v
rtl/engine/cln_band_backward.v
rtl/engine/cln_band.v
rtl/engine/cln_term_tree.v
rtl/engine/cln_term_decision.v
rtl/engine/cln_term.v
rtl/engine/cln_ckpt.v
rtl/engine/cln_tb_store.v
rtl/engine/cln_tb_walk.v
rtl/engine/cln_tb.v
rtl/engine/cln_engine.v
rtl/map/cln_map_seed_fetch.v
rtl/map/cln_map_seed_hash.v
rtl/map/cln_map_seed_window.v
rtl/map/cln_map_seed.v
rtl/map/cln_map_lookup.v
rtl/map/cln_map_sort.v
rtl/map/cln_map_chain_lane.v
rtl/map/cln_map_chain_max4.v
rtl/map/cln_map_chain_score.v
rtl/map/cln_map_chain_ctrl.v
rtl/map/cln_map_chain.v
rtl/map/cln_map_pick_window.v
rtl/map/cln_map_pick.v
rtl/map/cln_map_issue.v
rtl/map/cln_map_table.v
rtl/map/cln_map_bank.v
rtl/map/cln_map_route.v
rtl/map/cln_map_ctx.v
rtl/map/cln_map.v
rtl/cln_top.v
