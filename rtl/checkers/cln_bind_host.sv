bind cln_regs cln_regs_checker u_checker (.*);

bind cln_disp cln_disp_checker #(.NUM_ENGINES(NUM_ENGINES)) u_checker (.*);

bind cln_top cln_axil_checker u_axil_checker (.*);

bind cln_top cln_axi_wr_checker u_axi_wr_checker (.*);
