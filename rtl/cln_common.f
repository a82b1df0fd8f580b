+incdir+rtl/include
rtl/common/cln_ram_1r1w.v
rtl/common/cln_ram_1p.v
rtl/common/cln_reset_sync.v
rtl/common/cln_fifo.v
