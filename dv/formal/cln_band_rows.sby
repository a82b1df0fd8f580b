[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 600
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -I. cln_band_step.v cln_band_backward.v cln_band.v cln_band_rows_formal.sv --top cln_band_rows_formal
# the covers run at eight cells, so a restored band is filled and stepping within the depth
cover: read_slang -I. -G NUM_CELLS=8 cln_band_step.v cln_band_backward.v cln_band.v cln_band_rows_formal.sv --top cln_band_rows_formal
prep -flatten -top cln_band_rows_formal
setundef -anyseq
opt_clean

[files]
../../rtl/include/cln_defs.vh
../../rtl/engine/cln_band_step.v
../../rtl/engine/cln_band_backward.v
../../rtl/engine/cln_band.v
cln_band_rows_formal.sv
