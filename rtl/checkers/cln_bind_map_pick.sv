bind cln_map_pick cln_map_pick_checker u_checker (.*);
