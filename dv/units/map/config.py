TOPLEVEL = "cln_map"
FILELISTS = ["rtl/cln_common.f", "rtl/cln_map.f"]
SOURCES = [
    "rtl/checkers/cln_map_checker.sv",
    "rtl/checkers/cln_bind_map.sv",
]
PARAMETERS = {}
DEFINES = {}
TEST_MODULE = "test_map_stage"
