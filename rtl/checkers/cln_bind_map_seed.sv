bind cln_map_seed cln_map_seed_checker u_checker (.*);

bind cln_map_lookup cln_map_lookup_checker u_checker (.*);
