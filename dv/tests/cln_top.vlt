`verilator_config
public_flat_rw -module "cln_top" -var "*"
public_flat_rd -module "cln_tb_walk" -var "walk_state_q"
public_flat_rd -module "cln_band" -var "band_tok_valid"
public_flat_rd -module "cln_band" -var "band_tok_first"
public_flat_rd -module "cln_band" -var "band_tok_last"
public_flat_rd -module "cln_band" -var "term_stop"
public_flat_rd -module "cln_band" -var "lane_qrow_valid"
public_flat_rd -module "cln_band" -var "band_qrow_ready"
public_flat_rd -module "cln_band" -var "lane_tsym_valid"
public_flat_rd -module "cln_band" -var "band_tsym_ready"
public_flat_rd -module "cln_band" -var "tb_start_ok"
public_flat_rd -module "cln_band" -var "tb_row_stall"
public_flat_rd -module "cln_band" -var "band_bwd_end"
public_flat_rd -module "cln_band" -var "tb_row_last"
public_flat_rd -module "cln_band" -var "lane_job_valid"
public_flat_rd -module "cln_band" -var "band_job_ready"
public_flat_rd -module "cln_band" -var "lane_job_tag"
public_flat_rd -module "cln_band" -var "eng_tag_kill"
public_flat_rd -module "cln_tile_checker" -var "rows_compared_q"
