TOPLEVEL = "cln_rdma"
FILELISTS = ["rtl/cln_common.f"]
SOURCES = [
    "rtl/host/cln_rdma_arb.v",
    "rtl/host/cln_rdma_issue.v",
    "rtl/host/cln_rdma_seq.v",
    "rtl/host/cln_rdma_pack.v",
    "rtl/host/cln_rdma.v",
    "rtl/checkers/cln_fifo_checker.sv",
    "rtl/checkers/cln_bind_common.sv",
    "rtl/checkers/cln_rdma_checker.sv",
    "rtl/checkers/cln_bind_rdma.sv",
]
PARAMETERS = {}
DEFINES = {}
TEST_MODULE = "test_rdma"
