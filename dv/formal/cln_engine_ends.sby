[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 22
cover: mode cover
cover: depth 24
timeout 900
vcd_sim on

[engines]
prove: smtbmc --nopresat bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -f rtl/cln_common.f -f rtl/cln_units.f cln_engine_formal.sv --top cln_engine_formal --blackboxed-module cln_ram_1p --blackboxed-module cln_ram_1r1w --blackboxed-module cln_array
cover: read_slang -D CLN_FORMAL_COVER -f rtl/cln_common.f -f rtl/cln_units.f cln_engine_formal.sv --top cln_engine_formal --blackboxed-module cln_ram_1p --blackboxed-module cln_ram_1r1w --blackboxed-module cln_array
hierarchy -top cln_engine_formal
# the rams, the array, the multipliers and the wide selects become free outputs, so the checks hold for any
# data they return and the unrolled model stays small
cutpoint -blackbox
prep -flatten -top cln_engine_formal
cutpoint t:$mul t:$shiftx
memory_map
opt -fast
setundef -anyseq
opt_clean

[files]
rtl ../../rtl
cln_engine_formal.sv
