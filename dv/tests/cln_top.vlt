`verilator_config
public_flat_rw -module "cln_top" -var "*"
public_flat_rd -module "cln_tb" -var "walk_state_q"
public_flat_rd -module "cln_band" -var "band_tok_valid"
public_flat_rd -module "cln_band" -var "band_tok_first"
public_flat_rd -module "cln_band" -var "band_tok_last"
public_flat_rd -module "cln_band" -var "term_stop"
