TOPLEVEL = "cln_top"
# without the checkers and at -O2 the 65,535 commits of the generation wrap run about a third faster
FILELISTS = ["rtl/cln.f"]
SOURCES = []
PARAMETERS = {"NUM_ENGINES": 1, "NUM_CELLS": 16}
DEFINES = {}
TEST_MODULE = "test_generation_wrap"
TESTCASES = ["test_generation_wrap"]
TIMEOUT_S = 3600
BUILD_ARGS = ["-CFLAGS", "-O2"]
# too long for CI, so the suite runs only when named
MANUAL = True
