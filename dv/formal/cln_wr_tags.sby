[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
timeout 300
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -I. cln_fifo.v cln_wr_lane.v cln_wr.v cln_wr_formal.sv --top cln_wr_formal
cover: read_slang -I. -D CLN_FORMAL_COVER cln_fifo.v cln_wr_lane.v cln_wr.v cln_wr_formal.sv --top cln_wr_formal
prep -flatten -top cln_wr_formal
setundef -anyseq
opt_clean

[files]
../../rtl/include/cln_defs.vh
../../rtl/common/cln_fifo.v
../../rtl/host/cln_wr_lane.v
../../rtl/host/cln_wr.v
cln_wr_formal.sv
