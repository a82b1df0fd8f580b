TOPLEVEL = "cln_array"
FILELISTS = []
SOURCES = [
    "rtl/common/cln_fifo.v",
    "rtl/engine/cln_pe.v",
    "rtl/engine/cln_array.v",
    "rtl/engine/cln_band_step.v",
    "rtl/engine/cln_band_backward.v",
    "rtl/engine/cln_band.v",
    "rtl/engine/cln_term_tree.v",
    "rtl/engine/cln_term_decision.v",
    "rtl/engine/cln_term.v",
    "rtl/checkers/cln_array_checker.sv",
    "rtl/checkers/cln_band_checker.sv",
    "rtl/checkers/cln_band_step_checker.sv",
    "rtl/checkers/cln_term_checker.sv",
    "rtl/checkers/cln_engine_checker.sv",
    "rtl/checkers/cln_tile_checker.sv",
    "rtl/checkers/cln_bind_engine.sv",
]
PARAMETERS = {"NUM_CELLS": 64, "ROW_W": 256}
DEFINES = {}
BUILD_ARGS = ["-Irtl/include"]
TEST_MODULE = "test_array"
# the tests are dealt to this many simulator processes, capped by dv/run.py -j
SHARDS = 2
