+incdir+rtl/include
rtl/map/cln_map_seed.v
rtl/map/cln_map_lookup.v
