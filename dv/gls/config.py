TOPLEVEL = "cln_top"
# the netlist is built from the default file list at this size
FILELISTS = ["rtl/cln.f"]
PARAMETERS = {"NUM_ENGINES": 1, "NUM_CELLS": 64}
DEFINES = {}
# each module runs in its own simulation, so both start with every flop at x
TESTS = {
    "test_reset": ["test_reset_outputs"],
    "test_top": ["test_latency"],
}
TIMEOUT_S = 7200
# every net starts at x in icarus, so the first rising edge waits half a period for the reset to settle
CLOCK_START_HIGH = False
