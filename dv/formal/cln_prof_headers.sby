[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 30
timeout 300
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I. cln_ram_1p.v cln_prof.v cln_prof_headers_formal.sv --top cln_prof_headers_formal --blackboxed-module cln_ram_1p
hierarchy -top cln_prof_headers_formal
# the table rams and the range check are free, only the header rows and the width check are followed
cutpoint -blackbox
cutpoint cln_prof_headers_formal/w:u_prof.range_ok
prep -flatten -top cln_prof_headers_formal
setundef -anyseq
opt_clean

[files]
../../rtl/include/cln_defs.vh
../../rtl/common/cln_ram_1p.v
../../rtl/prof/cln_prof.v
cln_prof_headers_formal.sv
