TOPLEVEL = "cln_unpack"
FILELISTS = ["rtl/cln_common.f"]
SOURCES = [
    "rtl/engine/cln_unpack_fetch.v",
    "rtl/engine/cln_unpack_window.v",
    "rtl/engine/cln_unpack_start.v",
    "rtl/engine/cln_unpack_ctx.v",
    "rtl/engine/cln_unpack_stream.v",
    "rtl/engine/cln_unpack_lead.v",
    "rtl/engine/cln_unpack.v",
    "rtl/checkers/cln_fifo_checker.sv",
    "rtl/checkers/cln_unpack_checker.sv",
    "rtl/checkers/cln_unpack_ctx_checker.sv",
    "rtl/checkers/cln_unpack_stream_checker.sv",
    "rtl/checkers/cln_unpack_lead_checker.sv",
    "rtl/checkers/cln_unpack_fetch_checker.sv",
    "rtl/checkers/cln_unpack_read_checker.sv",
    "rtl/checkers/cln_unpack_window_checker.sv",
    "rtl/checkers/cln_bind_common.sv",
    "rtl/checkers/cln_bind_unpack.sv",
]
PARAMETERS = {"ROW_W": 256}
DEFINES = {}
TEST_MODULE = "test_lane,test_lane_order,test_lane_back"
