from dataclasses import dataclass, field, fields

import numpy as np

from . import defs, seq
from .align import align
from .defs import (DEFS, FLAG_CLIPPED, FLAG_REJECTED, FLAG_ZDROP, MODE_GLOBAL, MODE_LOCAL, MODE_SEMI,
                   ST_ABORTED, ST_BAD_BUFFER, ST_BAD_LENGTH, ST_BAD_MODE, ST_BAD_PROFILE, ST_BELOW_MIN,
                   ST_CIGAR_OVERFLOW, ST_DESC_READ_ERR, ST_END_UNREACHABLE, ST_OK, ST_SEQ_READ_ERR,
                   ST_UNSUPPORTED, ST_WRITE_ERR, STATUS, STATUS_NAMES)

DESC_BYTES = DEFS["CLN_DESC_BYTES"]
CPL_BYTES = DEFS["CLN_CPL_BYTES"]
MODE_MAP = 3

# name, lsb, width
DESC_FIELDS = (
    ("cookie", DEFS["CLN_DESC_COOKIE_LSB"], 64),
    ("qaddr", DEFS["CLN_DESC_QADDR_LSB"], 64),
    ("taddr", DEFS["CLN_DESC_TADDR_LSB"], 64),
    ("raddr", DEFS["CLN_DESC_RADDR_LSB"], 64),
    ("qlen", DEFS["CLN_DESC_QLEN_LSB"], 32),
    ("tlen", DEFS["CLN_DESC_TLEN_LSB"], 32),
    ("rsize", DEFS["CLN_DESC_RSIZE_LSB"], 32),
    ("ctrl", DEFS["CLN_DESC_CTRL_LSB"], 32),
)
CTRL_FIELDS = (
    ("mode", DEFS["CLN_CTRL_MODE_LSB"], 2),
    ("protein", DEFS["CLN_CTRL_PROTEIN"], 1),
    ("cigar", DEFS["CLN_CTRL_CIGAR"], 1),
    ("slot", DEFS["CLN_CTRL_SLOT_LSB"], DEFS["CLN_SLOT_W"]),
    ("qrc", DEFS["CLN_CTRL_QRC"], 1),
    ("qenc", DEFS["CLN_CTRL_QENC"], 1),
    ("tenc", DEFS["CLN_CTRL_TENC"], 1),
    ("qoff", DEFS["CLN_CTRL_QOFF_LSB"], 2),
    ("toff", DEFS["CLN_CTRL_TOFF_LSB"], 2),
)
CPL_FIELDS = (
    ("cookie", DEFS["CLN_CPL_COOKIE_LSB"], 64),
    ("score", DEFS["CLN_CPL_SCORE_LSB"], 32),
    ("qstart", DEFS["CLN_CPL_QSTART_LSB"], 16),
    ("qend", DEFS["CLN_CPL_QEND_LSB"], 16),
    ("tstart", DEFS["CLN_CPL_TSTART_LSB"], 16),
    ("tend", DEFS["CLN_CPL_TEND_LSB"], 16),
    ("words", DEFS["CLN_CPL_WORDS_LSB"], 32),
    ("status", DEFS["CLN_CPL_STATUS_LSB"], 8),
    ("flags", DEFS["CLN_CPL_FLAGS_LSB"], 8),
    ("sqidx", DEFS["CLN_CPL_SQIDX_LSB"], 16),
    ("gen", DEFS["CLN_CPL_GEN_LSB"], 16),
    ("slot", DEFS["CLN_CPL_SLOT_LSB"], DEFS["CLN_SLOT_W"]),
    ("queue", DEFS["CLN_CPL_QUEUE_LSB"], DEFS["CLN_QUEUE_W"]),
    ("engine", DEFS["CLN_CPL_ENGINE_LSB"], 2),
    ("phase", DEFS["CLN_CPL_PHASE"], 1),
)


def _get(word, lsb, width):
    return word >> lsb & ((1 << width) - 1)


def _put(word, lsb, width, value):
    mask = (1 << width) - 1
    return word & ~(mask << lsb) | (value & mask) << lsb


@dataclass
class Build:
    traceback: bool = True
    protein: bool = True
    adaptive: bool = True
    engines: int = 4
    cells: int = 64

    @classmethod
    def from_register(cls, value):
        return cls(traceback=bool(value & 1), protein=bool(value >> 1 & 1), adaptive=bool(value >> 2 & 1),
                   engines=value >> 8 & 15, cells=value >> 16 & 255)

    def register(self):
        return (int(self.traceback) | int(self.protein) << 1 | int(self.adaptive) << 2
                | (self.engines & 15) << 8 | (self.cells & 255) << 16)


@dataclass
class Descriptor:
    cookie: int = 0
    qaddr: int = 0
    taddr: int = 0
    raddr: int = 0
    qlen: int = 1
    tlen: int = 1
    rsize: int = 0
    mode: int = MODE_GLOBAL
    protein: bool = False
    cigar: bool = False
    slot: int = 0
    qrc: bool = False
    qenc: int = 0
    tenc: int = 0
    qoff: int = 0
    toff: int = 0
    ctrl_extra: int = 0
    reserved: bytes = field(default=bytes(16), repr=False)

    @property
    def ctrl(self):
        word = self.ctrl_extra
        for name, lsb, width in CTRL_FIELDS:
            word = _put(word, lsb, width, int(getattr(self, name)))
        return word

    def pack(self):
        word = 0
        for name, lsb, width in DESC_FIELDS:
            word = _put(word, lsb, width, getattr(self, name))
        data = bytearray(word.to_bytes(DESC_BYTES, "little"))
        data[48:64] = bytes(self.reserved).ljust(16, b"\0")[:16]
        return bytes(data)

    @classmethod
    def unpack(cls, data):
        word = int.from_bytes(bytes(data[:DESC_BYTES]), "little")
        values = {name: _get(word, lsb, width) for name, lsb, width in DESC_FIELDS if name != "ctrl"}
        ctrl = _get(word, DEFS["CLN_DESC_CTRL_LSB"], 32)
        known = 0
        for name, lsb, width in CTRL_FIELDS:
            values[name] = _get(ctrl, lsb, width)
            known |= ((1 << width) - 1) << lsb
        for name in ("protein", "cigar", "qrc"):
            values[name] = bool(values[name])
        values["ctrl_extra"] = ctrl & ~known
        values["reserved"] = bytes(data[48:64])
        return cls(**values)


@dataclass
class Completion:
    cookie: int = 0
    score: int = 0
    qstart: int = 0
    qend: int = 0
    tstart: int = 0
    tend: int = 0
    words: int = 0
    status: int = ST_OK
    flags: int = 0
    sqidx: int = 0
    gen: int = 0
    slot: int = 0
    queue: int = 0
    engine: int = 0
    phase: int = 0

    def pack(self):
        word = 0
        for name, lsb, width in CPL_FIELDS:
            word = _put(word, lsb, width, int(getattr(self, name)))
        return word.to_bytes(CPL_BYTES, "little")

    @classmethod
    def unpack(cls, data):
        word = int.from_bytes(bytes(data[:CPL_BYTES]), "little")
        values = {name: _get(word, lsb, width) for name, lsb, width in CPL_FIELDS}
        if values["score"] >= 1 << 31:
            values["score"] -= 1 << 32
        return cls(**values)

    def as_dict(self):
        return {item.name: getattr(self, item.name) for item in fields(self)}


def pack_completion(**values):
    return Completion(**values).pack()


def unpack_completion(data):
    return Completion.unpack(data).as_dict()


def pack_descriptor(**values):
    return Descriptor(**values).pack()


def unpack_descriptor(data):
    return Descriptor.unpack(data)


# descriptor checks

def _build(build):
    if build is None:
        return Build()
    if isinstance(build, int):
        return Build.from_register(build)
    if isinstance(build, dict):
        return Build(**build)
    return build


def check_descriptor(desc, slot_generation, build=None):
    build = _build(build)
    if not isinstance(slot_generation, int):
        slot_generation = slot_generation[desc.slot]
    is_map = desc.mode == MODE_MAP
    if desc.protein and (desc.qrc or is_map):
        return ST_BAD_MODE
    if not 1 <= desc.qlen <= defs.MAX_LEN or (not is_map and not 1 <= desc.tlen <= defs.MAX_LEN):
        return ST_BAD_LENGTH
    if slot_generation == 0:
        return ST_BAD_PROFILE
    if is_map and (desc.raddr % 32 != 0 or desc.rsize < 64):
        return ST_BAD_BUFFER
    if not is_map and desc.cigar and (desc.raddr % 4 != 0 or desc.rsize < 4):
        return ST_BAD_BUFFER
    if (desc.cigar and not build.traceback) or (desc.protein and not build.protein):
        return ST_UNSUPPORTED
    return None


# sequences as the engine sees them

def stored_bytes(desc, which):
    length = desc.qlen if which == "query" else desc.tlen
    four_bit = (desc.qenc if which == "query" else desc.tenc) == 1
    offset = desc.qoff if which == "query" else desc.toff
    return seq.packed_bytes(length, four_bit, offset & 1 if four_bit else offset, desc.protein)


def decode_sequence(desc, which, data):
    length = desc.qlen if which == "query" else desc.tlen
    if desc.protein:
        return seq.decode_protein(data, length)
    four_bit = (desc.qenc if which == "query" else desc.tenc) == 1
    offset = desc.qoff if which == "query" else desc.toff
    if four_bit:
        return seq.decode_4bit(data, length, offset & 1)
    return seq.decode_2bit(data, length, offset)


def aligned_query(desc, query):
    query = np.asarray(query, dtype=np.uint8)
    return seq.revcomp(query) if desc.qrc else query


@dataclass
class Expected:
    # cigar_words holds the whole CIGAR, also when it overflows the buffer
    completion: dict
    cigar_words: list
    cells: int
    result: object = None


def expected_job(desc, profile, generation, sq_index, queue, query, target, build=None,
                 query_errors=None, target_errors=None, num_cells=64):
    # query and target as stored (symbols, or bytes in the descriptor's encoding), marks per stored symbol
    build = _build(build)
    entry = {"cookie": desc.cookie, "score": 0, "qstart": 0, "qend": 0, "tstart": 0, "tend": 0,
             "words": 0, "status": ST_OK, "flags": 0, "sqidx": sq_index & 0xFFFF, "gen": 0,
             "slot": desc.slot, "queue": queue}

    status = check_descriptor(desc, generation, build)
    if status is not None:
        entry["status"] = status
        return Expected(entry, [], 0)
    if not isinstance(generation, int):
        generation = generation[desc.slot]
    entry["gen"] = generation
    if profile.adaptive and not build.adaptive:
        entry["status"] = ST_UNSUPPORTED
        return Expected(entry, [], 0)

    if isinstance(query, (bytes, bytearray)):
        query = decode_sequence(desc, "query", query)
    if isinstance(target, (bytes, bytearray)):
        target = decode_sequence(desc, "target", target)
    query = aligned_query(desc, np.asarray(query, dtype=np.uint8)[:desc.qlen])
    target = np.asarray(target, dtype=np.uint8)[:desc.tlen]
    if query_errors is not None:
        query_errors = np.asarray(query_errors, dtype=bool)[:desc.qlen]
        if desc.qrc:
            query_errors = query_errors[::-1]

    result = align(query, target, profile, desc.mode, cigar=desc.cigar, num_cells=num_cells,
                   protein=desc.protein, query_errors=query_errors, target_errors=target_errors)
    entry["status"] = result.status
    if result.status in (ST_OK, ST_BELOW_MIN):
        entry.update(score=result.score, qstart=result.qstart, qend=result.qend, tstart=result.tstart,
                     tend=result.tend, flags=result.flags)
    words = []
    if result.status == ST_OK and desc.cigar:
        words = list(result.cigar_words)
        entry["words"] = len(words)
        if len(words) > desc.rsize // 4:
            entry["status"] = ST_CIGAR_OVERFLOW
    return Expected(entry, words, result.cells, result)


def cigar_placement(raddr, rsize, words):
    # the CIGAR ends at the end of the buffer, and an overflow keeps its last words
    room = rsize // 4
    count = len(words)
    return [(raddr + 4 * (room - count + index), word) for index, word in enumerate(words)
            if index >= count - room]


def expected_completion(desc, profile, generation, sq_index, queue, query, target, build=None,
                        query_errors=None, target_errors=None, num_cells=64):
    return expected_job(desc, profile, generation, sq_index, queue, query, target, build=build,
                        query_errors=query_errors, target_errors=target_errors,
                        num_cells=num_cells).completion
