rtl/checkers/cln_fifo_checker.sv
rtl/checkers/cln_bind_common.sv
rtl/checkers/cln_rdma_checker.sv
rtl/checkers/cln_bind_rdma.sv
