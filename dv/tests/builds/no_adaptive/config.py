from pathlib import Path

TOPLEVEL = "cln_top"
FILELISTS = ["rtl/cln_no_adaptive.f", "rtl/cln_checkers.f"]
SOURCES = []
PARAMETERS = {"NUM_ENGINES": 4, "NUM_CELLS": 64}
DEFINES = {}
TEST_MODULE = "test_top"
TESTCASES = ["test_worked_example"]
TIMEOUT_S = 3600
BUILD_ARGS = ["--no-public-flat-rw", str(Path(__file__).resolve().parents[2] / "cln_top.vlt"), "-CFLAGS", "-O0"]
