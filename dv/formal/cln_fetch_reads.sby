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
read_slang -I. cln_fifo.v cln_unpack_fetch.v cln_fetch_formal.sv --top cln_fetch_formal
prep -flatten -top cln_fetch_formal
setundef -anyseq
opt_clean

[files]
../../rtl/include/cln_defs.vh
../../rtl/common/cln_fifo.v
../../rtl/engine/cln_unpack_fetch.v
cln_fetch_formal.sv
