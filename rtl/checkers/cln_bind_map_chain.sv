bind cln_map_chain cln_map_chain_checker u_checker (
    .*,
    .chain_fin_valid(u_ctrl.fin_valid_q)
);
