+incdir+rtl/include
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
