bind cln_map_chain cln_map_chain_checker u_checker (.*);
