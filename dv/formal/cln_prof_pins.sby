[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 300
vcd_sim on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. cln_ram_1p.v cln_prof.v cln_prof_formal.sv --top cln_prof_formal
hierarchy -top cln_prof_formal
# the image checks only decide whether a finished commit swaps
cutpoint cln_prof_formal/w:u_prof.commit_pass
prep -flatten -top cln_prof_formal
opt_clean

[files]
../../rtl/include/cln_defs.vh
../../rtl/common/cln_ram_1p.v
../../rtl/prof/cln_prof.v
cln_prof_formal.sv
