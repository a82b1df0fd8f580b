TOPLEVEL = "cln_map_sort"
FILELISTS = []
SOURCES = [
    "rtl/common/cln_fifo.v",
    "rtl/common/cln_ram_1r1w.v",
    "rtl/map/cln_map_sort.v",
    "rtl/checkers/cln_fifo_checker.sv",
    "rtl/checkers/cln_bind_common.sv",
    "rtl/checkers/cln_map_sort_checker.sv",
    "rtl/checkers/cln_bind_map_sort.sv",
]
PARAMETERS = {}
DEFINES = {}
BUILD_ARGS = ["-Irtl/include"]
TEST_MODULE = "test_map_sort"
