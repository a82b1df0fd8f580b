TOPLEVEL = "cln_map_chain_tb"
FILELISTS = []
SOURCES = [
    "rtl/common/cln_ram_1r1w.v",
    "rtl/map/cln_map_chain_lane.v",
    "rtl/map/cln_map_chain_max4.v",
    "rtl/map/cln_map_chain_score.v",
    "rtl/map/cln_map_chain_ctrl.v",
    "rtl/map/cln_map_chain.v",
    "rtl/map/cln_map_pick_window.v",
    "rtl/map/cln_map_pick.v",
    "rtl/checkers/cln_map_chain_checker.sv",
    "rtl/checkers/cln_map_pick_checker.sv",
    "rtl/checkers/cln_bind_map_chain.sv",
    "rtl/checkers/cln_bind_map_pick.sv",
    "dv/units/map_chain/cln_map_chain_tb.v",
]
PARAMETERS = {}
DEFINES = {}
BUILD_ARGS = ["-Irtl/include"]
TEST_MODULE = "test_map_chain"
