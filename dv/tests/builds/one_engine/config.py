TOPLEVEL = "cln_top"
FILELISTS = ["rtl/cln.f", "rtl/cln_checkers.f"]
SOURCES = []
# 65,535 commits take too long on the four-engine top
PARAMETERS = {"NUM_ENGINES": 1, "NUM_CELLS": 16}
DEFINES = {}
TEST_MODULE = "test_generation_wrap"
TESTCASES = ["test_generation_wrap"]
TIMEOUT_S = 3600
