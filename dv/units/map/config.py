TOPLEVEL = "cln_map"
FILELISTS = ["rtl/cln_common.f", "rtl/cln_map.f"]
SOURCES = [
    "rtl/checkers/cln_fifo_checker.sv",
    "rtl/checkers/cln_bind_common.sv",
    "rtl/checkers/cln_map_seed_checker.sv",
    "rtl/checkers/cln_map_lookup_checker.sv",
    "rtl/checkers/cln_bind_map_seed.sv",
    "rtl/checkers/cln_map_sort_checker.sv",
    "rtl/checkers/cln_bind_map_sort.sv",
    "rtl/checkers/cln_map_chain_checker.sv",
    "rtl/checkers/cln_map_pick_checker.sv",
    "rtl/checkers/cln_bind_map_chain.sv",
    "rtl/checkers/cln_bind_map_pick.sv",
    "rtl/checkers/cln_map_checker.sv",
    "rtl/checkers/cln_bind_map.sv",
]
PARAMETERS = {}
DEFINES = {}
TEST_MODULE = "test_map_stage"
