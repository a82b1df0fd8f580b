from pathlib import Path

TOPLEVEL = "cln_top"
FILELISTS = ["rtl/cln.f", "rtl/cln_checkers.f"]
SOURCES = []
PARAMETERS = {"NUM_ENGINES": 4, "NUM_CELLS": 64}
DEFINES = {}
TEST_MODULE = "test_top,test_features,test_review,test_local_width,test_switch"
TIMEOUT_S = 5400

# only the top ports and the band step tokens need VPI access, and keeping the rest private makes the model
# several times smaller
BUILD_ARGS = ["--no-public-flat-rw", str(Path(__file__).resolve().parent / "cln_top.vlt")]

# specified features that the design does not carry yet
KNOWN_FAIL = [
    "test_cigar_modes",
    "test_cigar_write_error",
    "test_cigar_overflow",
    "test_cigar_long_then_short",
    "test_tiled_cigar",
    "test_local_long_cigar",
    "test_gap_across_tile",
    "test_zdrop_tile_edge",
    "test_read_error_mid_tile",
    "test_throughput",
    # a park keeps a bound job that has not started on the parked engine instead of handing it back
    "test_park_handback_keeps_pin",
    "test_reconfiguration",
    "test_job_switch_after_stop",
]
