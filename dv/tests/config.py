from pathlib import Path

TOPLEVEL = "cln_top"
FILELISTS = ["rtl/cln.f", "rtl/cln_checkers.f"]
SOURCES = []
PARAMETERS = {"NUM_ENGINES": 4, "NUM_CELLS": 64}
DEFINES = {}
TEST_MODULE = ("test_top,test_features,test_early_stop,test_band_scores,test_profile_commit,test_local_width,"
               "test_switch,test_stress,test_directed,test_park_tiles,test_backpressure,test_read_errors,"
               "test_handback,test_fill_edges,test_window_chunks,test_write_lines,test_two_piece,test_map,"
               "test_map_phases,test_stops,test_stop_storm")
TIMEOUT_S = 5400
# the top tests run in this many simulator processes side by side
SHARDS = 8

# only the top ports and the band step tokens need VPI access, and keeping the rest private makes the model
# several times smaller
BUILD_ARGS = ["--no-public-flat-rw", str(Path(__file__).resolve().parent / "cln_top.vlt")]

# specified features that the design does not carry yet
KNOWN_FAIL = [
    "test_job_switch_after_stop",
]
