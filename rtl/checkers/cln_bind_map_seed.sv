bind cln_map_seed cln_map_seed_checker u_checker (.*);
