[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20
timeout 300
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I. cln_unpack_ctx.v cln_lane_formal.sv --top cln_lane_formal
prep -flatten -top cln_lane_formal
setundef -anyseq
opt_clean

[files]
../../rtl/include/cln_defs.vh
../../rtl/engine/cln_unpack_ctx.v
cln_lane_formal.sv
