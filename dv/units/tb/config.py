TOPLEVEL = "cln_tb"
FILELISTS = []
SOURCES = [
    "rtl/common/cln_fifo.v",
    "rtl/common/cln_ram_1r1w.v",
    "rtl/engine/cln_pe.v",
    "rtl/engine/cln_array.v",
    "rtl/engine/cln_band_step.v",
    "rtl/engine/cln_band_backward.v",
    "rtl/engine/cln_band.v",
    "rtl/engine/cln_term_tree.v",
    "rtl/engine/cln_term_decision.v",
    "rtl/engine/cln_term.v",
    "rtl/engine/cln_tb_store.v",
    "rtl/engine/cln_tb_walk.v",
    "rtl/engine/cln_tb.v",
    "rtl/checkers/cln_array_checker.sv",
    "rtl/checkers/cln_band_checker.sv",
    "rtl/checkers/cln_band_step_checker.sv",
    "rtl/checkers/cln_term_checker.sv",
    "rtl/checkers/cln_tb_checker.sv",
    "rtl/checkers/cln_engine_checker.sv",
    "rtl/checkers/cln_tile_checker.sv",
    "rtl/checkers/cln_bind_engine.sv",
]
PARAMETERS = {"NUM_CELLS": 64}
DEFINES = {}
BUILD_ARGS = ["-Irtl/include"]
TEST_MODULE = "test_tb"
