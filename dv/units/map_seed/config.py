TOPLEVEL = "cln_map_seed_bench"
FILELISTS = ["rtl/cln_common.f"]
SOURCES = [
    "rtl/map/cln_map_seed_fetch.v",
    "rtl/map/cln_map_seed_hash.v",
    "rtl/map/cln_map_seed_window.v",
    "rtl/map/cln_map_seed.v",
    "rtl/map/cln_map_lookup.v",
    "dv/units/map_seed/cln_map_seed_bench.v",
    "rtl/checkers/cln_fifo_checker.sv",
    "rtl/checkers/cln_map_seed_checker.sv",
    "rtl/checkers/cln_map_lookup_checker.sv",
    "rtl/checkers/cln_bind_common.sv",
    "rtl/checkers/cln_bind_map_seed.sv",
]
PARAMETERS = {}
DEFINES = {}
TEST_MODULE = "test_map_seed,test_map_lookup"
