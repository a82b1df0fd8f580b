from pathlib import Path

TOPLEVEL = "cln_top"
FILELISTS = ["rtl/cln.f", "rtl/cln_checkers.f"]
SOURCES = []
PARAMETERS = {"NUM_ENGINES": 1, "NUM_CELLS": 16}
DEFINES = {}
TEST_MODULE = ("test_top,test_features,test_early_stop,test_band_scores,test_profile_commit,test_local_width,"
               "test_switch,test_stress,test_directed,test_park_tiles,test_backpressure,test_read_errors,"
               "test_window_chunks,test_write_lines")
# top-level tests that pass unchanged at one engine of 16 cells, for the mutant rows that run on this top
TESTCASES = [
    "test_random_global",
    "test_fetch_ahead",
    "test_chunked_sequences",
    "test_idle_queue_reset",
    "test_lite_split_write",
    "test_queue_reset",
    "test_queue_state_after_reset",
    "test_registers",
    "test_ring_lines",
    "test_ring_lines_high",
    "test_cigar_lines",
    "test_cigar_lines_high",
]
TIMEOUT_S = 3600
SHARDS = 8
BUILD_ARGS = ["--no-public-flat-rw", str(Path(__file__).resolve().parents[2] / "cln_top.vlt")]
MANUAL = True
