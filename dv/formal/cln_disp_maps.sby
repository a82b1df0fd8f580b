[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 16
cover: mode cover
cover: depth 20
timeout 300
vcd_sim on

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. cln_fifo.v cln_ram_1r1w.v cln_disp_arb.v cln_disp_bind.v cln_disp_alloc.v cln_disp_park.v cln_disp.v cln_disp_maps_formal.sv --top cln_disp_maps_formal
hierarchy -top cln_disp_maps_formal
prep -flatten -top cln_disp_maps_formal
setundef -anyseq
opt_clean

[files]
../../rtl/include/cln_defs.vh
../../rtl/common/cln_fifo.v
../../rtl/common/cln_ram_1r1w.v
../../rtl/host/cln_disp_arb.v
../../rtl/host/cln_disp_bind.v
../../rtl/host/cln_disp_alloc.v
../../rtl/host/cln_disp_park.v
../../rtl/host/cln_disp.v
cln_disp_maps_formal.sv
