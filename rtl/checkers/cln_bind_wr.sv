bind cln_wr cln_wr_checker #(.NUM_ENGINES(NUM_ENGINES)) u_checker (.*);

bind cln_wr_lane cln_wr_lane_checker u_checker (.*);
