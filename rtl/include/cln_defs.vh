// build options
`ifdef CLN_NO_TRACEBACK
localparam CLN_HAS_TRACEBACK = 0;
`else
localparam CLN_HAS_TRACEBACK = 1;
`endif
`ifdef CLN_NO_PROTEIN
localparam CLN_HAS_PROTEIN = 0;
`else
localparam CLN_HAS_PROTEIN = 1;
`endif
`ifdef CLN_NO_ADAPTIVE
localparam CLN_HAS_ADAPTIVE = 0;
`else
localparam CLN_HAS_ADAPTIVE = 1;
`endif

// release 1.2
localparam CLN_VERSION = 32'h0001_0002;

// block sizes
localparam CLN_NUM_QUEUES = 8;
localparam CLN_QUEUE_W = 3;
localparam CLN_NUM_TAGS = 32;
localparam CLN_TAG_W = 5;
localparam CLN_NUM_SLOTS = 8;
localparam CLN_SLOT_W = 3;
localparam CLN_GEN_W = 16;
localparam CLN_PIN_W = 6;
localparam CLN_RING_IDX_W = 16;
localparam CLN_RING_LOG2_MAX = 12;

// axi
localparam CLN_AXI_ADDR_W = 64;
localparam CLN_AXI_DATA_W = 256;
localparam CLN_AXI_STRB_W = 32;
localparam CLN_AXI_ID_W = 5;
localparam CLN_AXIL_ADDR_W = 12;
localparam CLN_AXIL_DATA_W = 32;
localparam [1:0] CLN_RESP_OKAY = 2'b00;
localparam [1:0] CLN_RESP_SLVERR = 2'b10;
localparam [1:0] CLN_RESP_DECERR = 2'b11;

// read dma
localparam CLN_RDMA_LEN_W = 20;
localparam CLN_RDMA_BURST_BEATS = 4;
localparam CLN_RDMA_CLI_DESC = 0;
localparam CLN_RDMA_CLI_PROF = 1;
localparam CLN_RDMA_CLI_LANE0 = 2;

// sequences and scores
localparam CLN_LEN_W = 16;
localparam CLN_MAX_LEN = 65535;
localparam CLN_SYM_W = 5;
localparam CLN_DNA_SYMS = 5;
localparam CLN_PROT_SYMS = 32;
localparam CLN_SUB_W = 8;
localparam CLN_ROW_SYMS = CLN_HAS_PROTEIN ? CLN_PROT_SYMS : CLN_DNA_SYMS;
localparam CLN_ROW_W = CLN_ROW_SYMS * CLN_SUB_W;
localparam CLN_DIFF_W = 9;
localparam CLN_REL_W = 20;
localparam CLN_CELL_REL_W = 24;
localparam CLN_SCORE_W = 32;
localparam CLN_PTR_W = 4;
localparam CLN_STEER_LAG = 4;
localparam CLN_STEP_COPY_CELLS = 8;

// pointer store and tiles
localparam CLN_TILE_STEPS = 1024;
localparam CLN_PTR_ROWS = 1024;
localparam CLN_PTR_ROW_IDX_W = 10;
localparam CLN_STEP_W = 17;
localparam CLN_CKPT_ENTRIES = 32;
localparam CLN_CKPT_GROUP = 8;
localparam CLN_PE_CKPT_W = 96;
localparam CLN_CKPT_BEATS = 8;

// two-piece gaps
localparam CLN_PTR2_W = 8;
localparam CLN_TILE_STEPS_TWO = 512;
localparam CLN_GROUP_STEPS = 8192;

// dna symbol codes
localparam [4:0] CLN_SYM_A = 5'd0;
localparam [4:0] CLN_SYM_C = 5'd1;
localparam [4:0] CLN_SYM_G = 5'd2;
localparam [4:0] CLN_SYM_T = 5'd3;
localparam [4:0] CLN_SYM_N = 5'd4;

// job modes
localparam [1:0] CLN_MODE_GLOBAL = 2'd0;
localparam [1:0] CLN_MODE_SEMI = 2'd1;
localparam [1:0] CLN_MODE_LOCAL = 2'd2;

// band moves
localparam CLN_MOVE_RIGHT = 1'b0;
localparam CLN_MOVE_DOWN = 1'b1;

// pointer fields
localparam [1:0] CLN_SRC_DIAG = 2'd0;
localparam [1:0] CLN_SRC_INS = 2'd1;
localparam [1:0] CLN_SRC_DEL = 2'd2;
localparam [1:0] CLN_SRC_ZERO = 2'd3;
localparam CLN_PTR_SRC_LSB = 0;
localparam CLN_PTR_DEL_OPEN = 2;
localparam CLN_PTR_INS_OPEN = 3;

// two-piece pointer fields, bit 7 reads 0
localparam [2:0] CLN_SRC2_DIAG = 3'd0;
localparam [2:0] CLN_SRC2_INS1 = 3'd1;
localparam [2:0] CLN_SRC2_INS2 = 3'd2;
localparam [2:0] CLN_SRC2_DEL1 = 3'd3;
localparam [2:0] CLN_SRC2_DEL2 = 3'd4;
localparam [2:0] CLN_SRC2_ZERO = 3'd5;
localparam CLN_PTR2_SRC_LSB = 0;
localparam CLN_PTR2_INS1_OPEN = 3;
localparam CLN_PTR2_INS2_OPEN = 4;
localparam CLN_PTR2_DEL1_OPEN = 5;
localparam CLN_PTR2_DEL2_OPEN = 6;

// cigar ops
localparam [3:0] CLN_CIGAR_M = 4'd0;
localparam [3:0] CLN_CIGAR_I = 4'd1;
localparam [3:0] CLN_CIGAR_D = 4'd2;
localparam CLN_CIGAR_OP_W = 4;
localparam CLN_CIGAR_LEN_W = 28;

// completion status
localparam [7:0] CLN_ST_OK = 8'h00;
localparam [7:0] CLN_ST_BELOW_MIN = 8'h01;
localparam [7:0] CLN_ST_ABORTED = 8'h02;
localparam [7:0] CLN_ST_BAD_MODE = 8'h10;
localparam [7:0] CLN_ST_BAD_LENGTH = 8'h11;
localparam [7:0] CLN_ST_BAD_PROFILE = 8'h12;
localparam [7:0] CLN_ST_BAD_BUFFER = 8'h13;
localparam [7:0] CLN_ST_UNSUPPORTED = 8'h14;
localparam [7:0] CLN_ST_BAD_INDEX = 8'h15;
localparam [7:0] CLN_ST_DESC_READ_ERR = 8'h20;
localparam [7:0] CLN_ST_SEQ_READ_ERR = 8'h21;
localparam [7:0] CLN_ST_WRITE_ERR = 8'h22;
localparam [7:0] CLN_ST_CIGAR_OVERFLOW = 8'h23;
localparam [7:0] CLN_ST_END_UNREACHABLE = 8'h24;
localparam [7:0] CLN_ST_INDEX_READ_ERR = 8'h25;

// completion flags
localparam CLN_FLAG_CLIPPED = 0;
localparam CLN_FLAG_REJECTED = 1;
localparam CLN_FLAG_ZDROP = 2;
localparam CLN_FLAG_NO_CHAIN = 4;
localparam CLN_FLAG_TRUNCATED = 5;
localparam CLN_FLAG_WINDOW_CLIPPED = 6;

// descriptor layout, 64 bytes, bit offsets
localparam CLN_DESC_BYTES = 64;
localparam CLN_DESC_COOKIE_LSB = 0;
localparam CLN_DESC_QADDR_LSB = 64;
localparam CLN_DESC_TADDR_LSB = 128;
localparam CLN_DESC_RADDR_LSB = 192;
localparam CLN_DESC_QLEN_LSB = 256;
localparam CLN_DESC_TLEN_LSB = 288;
localparam CLN_DESC_RSIZE_LSB = 320;
localparam CLN_DESC_CTRL_LSB = 352;

// descriptor control word fields
localparam CLN_CTRL_MODE_LSB = 0;
localparam CLN_CTRL_PROTEIN = 2;
localparam CLN_CTRL_CIGAR = 3;
localparam CLN_CTRL_SLOT_LSB = 4;
localparam CLN_CTRL_QRC = 7;
localparam CLN_CTRL_QENC = 8;
localparam CLN_CTRL_TENC = 9;
localparam CLN_CTRL_QOFF_LSB = 16;
localparam CLN_CTRL_TOFF_LSB = 18;

// completion entry layout, 32 bytes, bit offsets
localparam CLN_CPL_BYTES = 32;
localparam CLN_CPL_COOKIE_LSB = 0;
localparam CLN_CPL_SCORE_LSB = 64;
localparam CLN_CPL_QSTART_LSB = 96;
localparam CLN_CPL_QEND_LSB = 112;
localparam CLN_CPL_TSTART_LSB = 128;
localparam CLN_CPL_TEND_LSB = 144;
localparam CLN_CPL_WORDS_LSB = 160;
localparam CLN_CPL_STATUS_LSB = 192;
localparam CLN_CPL_FLAGS_LSB = 200;
localparam CLN_CPL_SQIDX_LSB = 208;
localparam CLN_CPL_GEN_LSB = 224;
localparam CLN_CPL_SLOT_LSB = 240;
localparam CLN_CPL_QUEUE_LSB = 244;
localparam CLN_CPL_ENGINE_LSB = 248;
localparam CLN_CPL_PHASE = 255;

// profile image, bytes
localparam CLN_PROF_BYTES = 1056;
localparam CLN_PROF_HDR_BYTES = 32;
localparam CLN_PROF_ROWS = 32;
localparam CLN_PROF_HDR_ROW = 32;
localparam CLN_PROF_GO_LSB = 0;
localparam CLN_PROF_GE_LSB = 8;
localparam CLN_PROF_WIDTH_LSB = 16;
localparam CLN_PROF_FLAGS_LSB = 24;
localparam CLN_PROF_ZDROP_LSB = 32;
localparam CLN_PROF_MIN_LSB = 64;
localparam CLN_PROF_SMAX_DNA_LSB = 96;
localparam CLN_PROF_SMAX_ALL_LSB = 104;
localparam CLN_PROF_GO2_LSB = 112;
localparam CLN_PROF_GE2_LSB = 120;
localparam CLN_PROF_HDR_W = 128;
localparam CLN_PROF_IMG_GO2_BYTE = 12;
localparam CLN_PROF_IMG_GE2_BYTE = 13;
localparam CLN_PROF_FLAG_ADAPTIVE = 0;
localparam CLN_PROF_FLAG_TWO_PIECE = 1;
localparam CLN_PROF_RANGE_LIMIT = 255;

// global registers
localparam [11:0] CLN_REG_VERSION = 12'h000;
localparam [11:0] CLN_REG_BUILD = 12'h004;
localparam [11:0] CLN_REG_IRQ_STATUS = 12'h010;
localparam [11:0] CLN_REG_IRQ_ENABLE = 12'h014;
localparam [11:0] CLN_REG_PROF_ADDR_LO = 12'h020;
localparam [11:0] CLN_REG_PROF_ADDR_HI = 12'h024;
localparam [11:0] CLN_REG_PROF_CMD = 12'h028;
localparam [11:0] CLN_REG_PROF_STATUS = 12'h02C;
localparam [11:0] CLN_REG_ENG_PARK = 12'h030;
localparam [11:0] CLN_REG_ENG_STATUS = 12'h034;
localparam [11:0] CLN_REG_CELLS_LO = 12'h038;
localparam [11:0] CLN_REG_CELLS_HI = 12'h03C;
localparam [11:0] CLN_REG_PROF_SLOT = 12'h040;
localparam [11:0] CLN_REG_PROF_PINS = 12'h060;
localparam [11:0] CLN_REG_QUEUE_BASE = 12'h100;
localparam CLN_REG_QUEUE_STRIDE = 12'h040;

// per-queue registers, offsets from the queue base
localparam [5:0] CLN_QREG_SQ_BASE_LO = 6'h00;
localparam [5:0] CLN_QREG_SQ_BASE_HI = 6'h04;
localparam [5:0] CLN_QREG_CQ_BASE_LO = 6'h08;
localparam [5:0] CLN_QREG_CQ_BASE_HI = 6'h0C;
localparam [5:0] CLN_QREG_SIZE = 6'h10;
localparam [5:0] CLN_QREG_SQ_TAIL = 6'h14;
localparam [5:0] CLN_QREG_SQ_HEAD = 6'h18;
localparam [5:0] CLN_QREG_CQ_HEAD = 6'h1C;
localparam [5:0] CLN_QREG_CQ_TAIL = 6'h20;
localparam [5:0] CLN_QREG_CTRL = 6'h24;
localparam [5:0] CLN_QREG_STATUS = 6'h28;
localparam [5:0] CLN_QREG_COAL = 6'h2C;
localparam [5:0] CLN_QREG_COUNT = 6'h30;

// queue control and status bits
localparam CLN_QCTRL_ENABLE = 0;
localparam CLN_QCTRL_DRAIN = 1;
localparam CLN_QCTRL_ABORT = 2;
localparam CLN_QCTRL_RESET = 3;
localparam CLN_QCTRL_WEIGHT_LSB = 8;
localparam CLN_QSTAT_IDLE = 0;
localparam CLN_QSTAT_ABORT_BUSY = 2;
localparam CLN_QSTAT_RESET_BUSY = 3;
localparam CLN_QSTAT_FATAL = 4;
localparam CLN_QSTAT_INFLIGHT_LSB = 8;

// profile commit
localparam CLN_PCMD_GO = 31;
localparam [3:0] CLN_PRES_NONE = 4'd0;
localparam [3:0] CLN_PRES_DONE = 4'd1;
localparam [3:0] CLN_PRES_REJECTED = 4'd2;
localparam [3:0] CLN_PRES_BUSY = 4'd3;
localparam [3:0] CLN_PRES_READ_ERR = 4'd4;

// interrupt causes
localparam CLN_IRQ_COMMIT_DONE = 8;
localparam CLN_IRQ_COMMIT_FAIL = 9;
localparam CLN_IRQ_FATAL = 10;

// map stage
localparam [1:0] CLN_MODE_MAP = 2'd3;
localparam CLN_MAP_JOBS = 8;
localparam CLN_MAP_JOB_W = 3;
localparam CLN_MAP_CONTEXTS = 2;
localparam CLN_MAP_BANKS = 3;
localparam CLN_MAP_ANCHORS = 4096;
localparam CLN_MAP_ANC_IDX_W = 12;
localparam CLN_MAP_ANC_CNT_W = 13;
localparam CLN_MAP_WORD_W = 64;
localparam CLN_MAP_HASH_W = 56;
localparam CLN_MAP_KEY_W = 31;
localparam CLN_MAP_K_MIN = 10;
localparam CLN_MAP_K_MAX = 28;
localparam CLN_MAP_W_MAX = 32;
localparam CLN_MAP_BITS_MIN = 8;
localparam CLN_MAP_BITS_MAX = 28;
localparam CLN_MAP_PREDS = 64;
localparam CLN_MAP_ENDS = 16;
localparam CLN_MAP_CHAINS = 4;
localparam CLN_MAP_CHAIN_W = 3;
localparam CLN_MAP_BURSTS = 16;
localparam CLN_MAP_F_W = 20;
localparam CLN_MAP_CHAIN_SCORE_W = 21;
localparam CLN_MAP_CHAIN_F_W = 17;
localparam CLN_MAP_CHAIN_COST_W = 18;
localparam CLN_MAP_WINDOW_MAX = 65535;
localparam CLN_MAP_REC_BYTES = 64;
localparam CLN_MAP_BKT_BYTES = 8;
localparam CLN_MAP_POS_BYTES = 8;

// map read clients, after the lanes
localparam CLN_RDMA_CLI_MAP_HDR_OFS = 0;
localparam CLN_RDMA_CLI_MAP_SEED_OFS = 1;
localparam CLN_RDMA_CLI_MAP_BKT_OFS = 2;
localparam CLN_RDMA_CLI_MAP_POS_OFS = 3;
localparam CLN_RDMA_MAP_CLIENTS = 4;

// anchor word
localparam CLN_MAP_ANC_Q_LSB = 0;
localparam CLN_MAP_ANC_R_LSB = 16;
localparam CLN_MAP_ANC_STRAND = 48;
localparam CLN_MAP_SORT_KEY_W = 49;

// dp word
localparam CLN_MAP_DP_F_LSB = 0;
localparam CLN_MAP_DP_PRED_LSB = 20;
localparam CLN_MAP_DP_PRED_VALID = 32;

// index header, 64 bytes, bit offsets
localparam CLN_MAP_HDR_BYTES = 64;
localparam CLN_MAP_HDR_REF_ADDR_LSB = 0;
localparam CLN_MAP_HDR_REF_LEN_LSB = 64;
localparam CLN_MAP_HDR_REF_ENC_LSB = 96;
localparam CLN_MAP_HDR_K_LSB = 104;
localparam CLN_MAP_HDR_W_LSB = 112;
localparam CLN_MAP_HDR_BITS_LSB = 120;
localparam CLN_MAP_HDR_BKT_ADDR_LSB = 128;
localparam CLN_MAP_HDR_POS_ADDR_LSB = 192;
localparam CLN_MAP_HDR_REPEAT_LSB = 256;
localparam CLN_MAP_HDR_MAX_GAP_LSB = 272;
localparam CLN_MAP_HDR_MAX_DIST_LSB = 288;
localparam CLN_MAP_HDR_WLIN_LSB = 304;
localparam CLN_MAP_HDR_WLOG_LSB = 312;
localparam CLN_MAP_HDR_MIN_SCORE_LSB = 320;
localparam CLN_MAP_HDR_MIN_ANCHORS_LSB = 336;
localparam CLN_MAP_HDR_CHAINS_LSB = 344;
localparam CLN_MAP_HDR_MARGIN_LSB = 352;

// chain record, first half, bit offsets
localparam CLN_MAP_REC_WS_LSB = 0;
localparam CLN_MAP_REC_TLEN_LSB = 32;
localparam CLN_MAP_REC_QOFF_LSB = 48;
localparam CLN_MAP_REC_R0_LSB = 64;
localparam CLN_MAP_REC_Q0_LSB = 96;
localparam CLN_MAP_REC_Q1_LSB = 112;
localparam CLN_MAP_REC_R1_LSB = 128;
localparam CLN_MAP_REC_SCORE_LSB = 160;
localparam CLN_MAP_REC_ANCHORS_LSB = 192;
localparam CLN_MAP_REC_FLAGS_LSB = 208;
localparam CLN_MAP_REC_INDEX_LSB = 216;
localparam CLN_MAP_REC_WORDS_LSB = 224;
localparam CLN_MAP_REC_MINUS = 0;
localparam CLN_MAP_REC_CLIP_START = 1;
localparam CLN_MAP_REC_CLIP_END = 2;
