import re
from pathlib import Path

DEFS_PATH = Path(__file__).resolve().parents[3] / "rtl" / "include" / "cln_defs.vh"

_LOCALPARAM = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"^(\d*)'([bdhoBDHO])([0-9a-fA-F_xXzZ]+)$")
_BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def _value(text, known):
    text = text.strip()
    sized = _SIZED.match(text)
    if sized:
        return int(sized.group(3).replace("_", ""), _BASES[sized.group(2).lower()])
    if re.fullmatch(r"[0-9_]+", text):
        return int(text.replace("_", ""))
    if text in known:
        return known[text]

    # simple arithmetic and the ternary selects of the build options
    expression = re.sub(r"\b(CLN_\w+)\b", lambda match: str(known[match.group(1)]), text)
    expression = re.sub(r"(\S+)\s*\?\s*(\S+)\s*:\s*(\S+)", r"(\2 if \1 else \3)", expression)
    if re.fullmatch(r"[0-9_()+\-*/ ifelse]+", expression):
        return eval(expression.replace("/", "//"), {"__builtins__": {}})
    raise ValueError(text)


def parse_defs(path=DEFS_PATH):
    # only the default branch of every `ifdef is read
    known = {}
    skipping = False
    for line in Path(path).read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("`ifdef"):
            skipping = True
            continue
        if stripped.startswith("`else"):
            skipping = False
            continue
        if stripped.startswith("`endif"):
            skipping = False
            continue
        if skipping:
            continue
        match = _LOCALPARAM.match(line)
        if not match:
            continue
        try:
            known[match.group(1)] = _value(match.group(2), known)
        except (ValueError, KeyError, SyntaxError):
            continue
    return known


DEFS = parse_defs()


def _group(prefix):
    return {name[len(prefix):]: value for name, value in DEFS.items() if name.startswith(prefix)}


STATUS = _group("CLN_ST_")
STATUS_NAMES = {value: name for name, value in STATUS.items()}
FLAG_BITS = _group("CLN_FLAG_")
MODES = _group("CLN_MODE_")
PROFILE_RESULTS = _group("CLN_PRES_")

ST_OK = STATUS["OK"]
ST_BELOW_MIN = STATUS["BELOW_MIN"]
ST_ABORTED = STATUS["ABORTED"]
ST_BAD_MODE = STATUS["BAD_MODE"]
ST_BAD_LENGTH = STATUS["BAD_LENGTH"]
ST_BAD_PROFILE = STATUS["BAD_PROFILE"]
ST_BAD_BUFFER = STATUS["BAD_BUFFER"]
ST_UNSUPPORTED = STATUS["UNSUPPORTED"]
ST_DESC_READ_ERR = STATUS["DESC_READ_ERR"]
ST_SEQ_READ_ERR = STATUS["SEQ_READ_ERR"]
ST_WRITE_ERR = STATUS["WRITE_ERR"]
ST_CIGAR_OVERFLOW = STATUS["CIGAR_OVERFLOW"]
ST_END_UNREACHABLE = STATUS["END_UNREACHABLE"]
ST_BAD_INDEX = STATUS["BAD_INDEX"]
ST_INDEX_READ_ERR = STATUS["INDEX_READ_ERR"]

FLAG_CLIPPED = 1 << FLAG_BITS["CLIPPED"]
FLAG_REJECTED = 1 << FLAG_BITS["REJECTED"]
FLAG_ZDROP = 1 << FLAG_BITS["ZDROP"]
FLAG_NO_CHAIN = 1 << FLAG_BITS["NO_CHAIN"]
FLAG_TRUNCATED = 1 << FLAG_BITS["TRUNCATED"]
FLAG_WINDOW_CLIPPED = 1 << FLAG_BITS["WINDOW_CLIPPED"]

MODE_GLOBAL = MODES["GLOBAL"]
MODE_SEMI = MODES["SEMI"]
MODE_LOCAL = MODES["LOCAL"]
MODE_MAP = MODES["MAP"]

MOVE_RIGHT = DEFS["CLN_MOVE_RIGHT"]
MOVE_DOWN = DEFS["CLN_MOVE_DOWN"]
SRC_DIAG = DEFS["CLN_SRC_DIAG"]
SRC_INS = DEFS["CLN_SRC_INS"]
SRC_DEL = DEFS["CLN_SRC_DEL"]
SRC_ZERO = DEFS["CLN_SRC_ZERO"]
PTR_DEL_OPEN = 1 << DEFS["CLN_PTR_DEL_OPEN"]
PTR_INS_OPEN = 1 << DEFS["CLN_PTR_INS_OPEN"]
SRC2_DIAG = DEFS["CLN_SRC2_DIAG"]
SRC2_INS1 = DEFS["CLN_SRC2_INS1"]
SRC2_INS2 = DEFS["CLN_SRC2_INS2"]
SRC2_DEL1 = DEFS["CLN_SRC2_DEL1"]
SRC2_DEL2 = DEFS["CLN_SRC2_DEL2"]
SRC2_ZERO = DEFS["CLN_SRC2_ZERO"]
PTR2_INS1_OPEN = 1 << DEFS["CLN_PTR2_INS1_OPEN"]
PTR2_INS2_OPEN = 1 << DEFS["CLN_PTR2_INS2_OPEN"]
PTR2_DEL1_OPEN = 1 << DEFS["CLN_PTR2_DEL1_OPEN"]
PTR2_DEL2_OPEN = 1 << DEFS["CLN_PTR2_DEL2_OPEN"]
CIGAR_M = DEFS["CLN_CIGAR_M"]
CIGAR_I = DEFS["CLN_CIGAR_I"]
CIGAR_D = DEFS["CLN_CIGAR_D"]
CIGAR_OP_W = DEFS["CLN_CIGAR_OP_W"]
STEER_LAG = DEFS["CLN_STEER_LAG"]
MAX_LEN = DEFS["CLN_MAX_LEN"]
RANGE_LIMIT = DEFS["CLN_PROF_RANGE_LIMIT"]
TILE_STEPS = DEFS["CLN_TILE_STEPS"]
TILE_STEPS_TWO = DEFS["CLN_TILE_STEPS_TWO"]
GROUP_STEPS = DEFS["CLN_GROUP_STEPS"]
CKPT_ENTRIES = DEFS["CLN_CKPT_ENTRIES"]
