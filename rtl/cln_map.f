rtl/map/cln_map_sort.v
