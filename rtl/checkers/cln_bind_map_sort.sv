bind cln_map_sort cln_map_sort_checker u_checker (.*);
