+incdir+rtl/include
rtl/map/cln_map_sort.v
rtl/map/cln_map_table.v
rtl/map/cln_map_ctx.v
rtl/map/cln_map.v
