TOPLEVEL = "cln_wr"
FILELISTS = ["rtl/cln_common.f"]
SOURCES = [
    "rtl/host/cln_wr_lane.v",
    "rtl/host/cln_wr.v",
    "rtl/checkers/cln_fifo_checker.sv",
    "rtl/checkers/cln_bind_common.sv",
    "rtl/checkers/cln_wr_checker.sv",
    "rtl/checkers/cln_wr_lane_checker.sv",
    "rtl/checkers/cln_bind_wr.sv",
]
PARAMETERS = {"NUM_ENGINES": 4}
DEFINES = {}
TEST_MODULE = "test_wr"
