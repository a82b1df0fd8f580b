`verilator_config
public_flat_rw -module "cln_top" -var "*"
