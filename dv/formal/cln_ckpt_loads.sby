[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 32
timeout 300
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I. cln_ram_1p.v cln_ckpt.v cln_ckpt_formal.sv --top cln_ckpt_formal --blackboxed-module cln_ram_1p
hierarchy -top cln_ckpt_formal
# the ram's read data is free, and the harness states what a read of the watched entry returns
cutpoint -blackbox
prep -flatten -top cln_ckpt_formal
setundef -anyseq
opt_clean

[files]
../../rtl/include/cln_defs.vh
../../rtl/common/cln_ram_1p.v
../../rtl/engine/cln_ckpt.v
cln_ckpt_formal.sv
