TOPLEVEL = "cln_map_seed"
FILELISTS = ["rtl/cln_common.f"]
SOURCES = [
    "rtl/map/cln_map_seed.v",
    "rtl/checkers/cln_fifo_checker.sv",
    "rtl/checkers/cln_map_seed_checker.sv",
    "rtl/checkers/cln_bind_common.sv",
    "rtl/checkers/cln_bind_map_seed.sv",
]
PARAMETERS = {}
DEFINES = {}
TEST_MODULE = "test_map_seed"
