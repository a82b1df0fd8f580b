bind cln_map_chain cln_map_chain_checker u_checker (.*);

bind cln_map_pick cln_map_pick_checker u_checker (.*);
