bind cln_prof cln_prof_checker #(.NUM_ENGINES(NUM_ENGINES)) u_checker (.*);
