import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cln_model import checks, defs, host, profile, seq  # noqa: E402
from cln_model.align import NEG_INF, RangeError, align  # noqa: E402
from cln_model.align import tile_plan as align_tiles  # noqa: E402

GLOBAL, SEMI, LOCAL = defs.MODE_GLOBAL, defs.MODE_SEMI, defs.MODE_LOCAL
PROFILES = (
    profile.dna_profile(2, -4, 4, 2),
    profile.dna_profile(1, -3, 5, 2),
    profile.dna_profile(3, -2, 0, 1),
    profile.race_logic_profile(),
)


def mutate(rng, symbols, rate):
    out = []
    for symbol in symbols:
        draw = rng.random()
        if draw < rate / 3:
            continue
        if draw < 2 * rate / 3:
            out.append(int(rng.integers(0, 4)))
        elif draw < rate:
            symbol = (symbol + 1 + int(rng.integers(0, 3))) % 4
        out.append(symbol)
    return np.array(out or [0], dtype=np.uint8)


def related_pair(rng, low, high, rate=0.05):
    target = seq.random_dna(rng, int(rng.integers(low, high + 1)))
    return mutate(rng, target, rate), target


def assert_cigar(query, target, prof, result, mode):
    if mode == LOCAL and result.score == 0:
        assert result.cigar == []
        return
    rescored = checks.rescore_cigar(query, target, prof, result.cigar, result.qstart, result.tstart, mode)
    assert rescored == (result.score, result.qend, result.tend), (rescored, result)
    assert result.cigar_words == [length << 4 | op for op, length in result.cigar]


def assert_score_only_twin(query, target, prof, mode, traced, **options):
    plain = align(query, target, prof, mode, **options)
    fields = ("score", "qend", "tend", "status", "flags", "cells", "last_step", "query_used", "target_used")
    assert [getattr(traced, name) for name in fields] == [getattr(plain, name) for name in fields]
    if mode != LOCAL:
        assert (traced.qstart, traced.tstart) == (plain.qstart, plain.tstart) == (0, 0)
    assert plain.cigar == []


# worked example and race logic

def test_race_logic_example():
    prof = profile.race_logic_profile()
    result = align(seq.from_string("ACTGAGA"), seq.from_string("GATTCGA"), prof, GLOBAL, cigar=True)
    assert result.score == -10
    assert result.status == defs.ST_OK
    assert (result.qstart, result.qend, result.tstart, result.tend) == (0, 7, 0, 7)
    assert_cigar(seq.from_string("ACTGAGA"), seq.from_string("GATTCGA"), prof, result, GLOBAL)


def test_race_logic_equals_lcs():
    rng = np.random.default_rng(101)
    prof = profile.race_logic_profile()
    for _ in range(300):
        query = seq.random_dna(rng, int(rng.integers(1, 30)))
        target = seq.random_dna(rng, int(rng.integers(1, 30)))
        result = align(query, target, prof, GLOBAL)
        assert result.score == checks.lcs(query, target) - len(query) - len(target), (query, target)


# banded against unbanded

def test_banded_equals_unbanded():
    rng = np.random.default_rng(102)
    for mode in (GLOBAL, SEMI, LOCAL):
        for prof in PROFILES:
            for _ in range(60):
                if rng.random() < 0.5:
                    query, target = related_pair(rng, 1, 40, 0.1)
                else:
                    query = seq.random_dna(rng, int(rng.integers(1, 40)))
                    target = seq.random_dna(rng, int(rng.integers(1, 40)))
                result = align(query, target, prof, mode)
                score, end_i, end_j = checks.gotoh(query, target, prof, mode)
                assert result.score == score, (mode, query, target)
                if mode != LOCAL or score > 0:
                    assert (result.qend, result.tend) == (end_i + 1, end_j + 1)


def test_matches_cell_by_cell_reference():
    rng = np.random.default_rng(119)
    for _ in range(150):
        query = seq.random_dna(rng, int(rng.integers(1, 60)))
        target = seq.random_dna(rng, int(rng.integers(1, 60)))
        if rng.random() < 0.6:
            common = min(len(query), len(target))
            target[:common] = query[:common]
            target[rng.integers(0, len(target), size=len(target) // 10 + 1)] = rng.integers(0, 4)
        mode = int(rng.integers(0, 3))
        prof = profile.dna_profile(int(rng.integers(1, 4)), -int(rng.integers(1, 6)), int(rng.integers(0, 8)),
                                   int(rng.integers(1, 4)), band_width=int(rng.integers(1, 30)),
                                   adaptive=bool(rng.random() < 0.5), zdrop=int(rng.choice([0, 5, 10, 30])),
                                   min_score=int(rng.choice([-(1 << 31), -50, 0, 20, 60])))
        ref = checks.band_reference(query, target, prof, mode)
        result = align(query, target, prof, mode, trace=True, cigar=True)
        assert_score_only_twin(query, target, prof, mode, result)
        if result.status == defs.ST_OK and ref["end"] is not None:
            assert (result.cigar, (result.qstart, result.tstart)) == checks.band_walk(ref, ref["end"], mode)
        assert (result.cells, result.last_step) == (ref["cells"], ref["last_step"])
        if ref["stop"] == "reject":
            assert (result.status, result.flags, result.score) == (defs.ST_BELOW_MIN, defs.FLAG_REJECTED, 0)
        else:
            assert result.score == ref["score"]
            if ref["end"] is not None:
                assert (result.qend, result.tend) == (ref["end"][0] + 1, ref["end"][1] + 1)
            flags = (defs.FLAG_ZDROP if ref["stop"] == "zdrop" else 0) | (defs.FLAG_CLIPPED if ref["clipped"] else 0)
            assert result.flags == flags
        for entry in result.trace:
            assert entry["i0"] == ref["top"][entry["step"]]
            for k in np.flatnonzero(entry["live"]):
                cell = (int(entry["i0"] + k), int(entry["step"] - entry["i0"] - k))
                values = [None if value == NEG_INF else int(value) for value in
                          (entry["H"][k], entry["I"][k], entry["D"][k])]
                assert values == [ref["h"].get(cell), ref["ins"].get(cell), ref["dele"].get(cell)]
                assert entry["pointer"][k] == ref["pointers"][cell]


def test_adaptive_follows_drift():
    rng = np.random.default_rng(103)
    static = profile.dna_profile(2, -4, 4, 2, band_width=16)
    adaptive = profile.dna_profile(2, -4, 4, 2, band_width=16, adaptive=True)
    for mode in (GLOBAL, SEMI, LOCAL):
        for _ in range(4):
            target = seq.random_dna(rng, 400)
            pieces = []
            for start in range(0, 400, 10):
                pieces += [target[start:start + 10], seq.random_dna(rng, 1)]
            query = np.concatenate(pieces)
            best = checks.gotoh(query, target, adaptive, mode)[0]
            result = align(query, target, adaptive, mode, cigar=True)
            assert result.score == best
            assert_cigar(query, target, adaptive, result, mode)
            assert align(query, target, static, mode).score < best


def test_protein_and_narrow_array():
    rng = np.random.default_rng(118)
    table = rng.integers(-6, 9, size=(32, 32))
    table = (table + table.T) // 2
    for mode in (GLOBAL, SEMI, LOCAL):
        for _ in range(30):
            prof = profile.protein_profile(table, 6, 1, band_width=int(rng.choice([16, 32])))
            query = seq.random_protein(rng, int(rng.integers(1, 30)))
            target = seq.random_protein(rng, int(rng.integers(1, 30)))
            result = align(query, target, prof, mode, protein=True, num_cells=32, cigar=True)
            assert result.score == checks.gotoh(query, target, prof, mode)[0]
            assert_cigar(query, target, prof, result, mode)
    result = align(query, target, prof, GLOBAL, protein=True, num_cells=32, trace=True)
    assert all(len(entry["H"]) == 32 for entry in result.trace)


# cigar

def test_cigar_rescores():
    rng = np.random.default_rng(104)
    for mode in (GLOBAL, SEMI, LOCAL):
        for prof in PROFILES:
            for _ in range(40):
                query, target = related_pair(rng, 1, 120, 0.15)
                result = align(query, target, prof, mode, cigar=True)
                assert_cigar(query, target, prof, result, mode)


def test_cigar_job_equals_score_only():
    rng = np.random.default_rng(105)
    profiles = PROFILES + (profile.dna_profile(2, -4, 4, 2, zdrop=30, adaptive=True),
                           profile.dna_profile(1, -3, 5, 2, min_score=40, band_width=24),
                           profile.dna_profile(2, -4, 4, 2, zdrop=60, min_score=-200, band_width=9))
    for mode in (GLOBAL, SEMI, LOCAL):
        for prof in profiles:
            for _ in range(12):
                query, target = related_pair(rng, 1, 200, float(rng.choice([0.02, 0.15, 0.5])))
                result = align(query, target, prof, mode, cigar=True)
                assert_score_only_twin(query, target, prof, mode, result)
                if result.status == defs.ST_OK:
                    assert_cigar(query, target, prof, result, mode)
                else:
                    assert result.cigar == []


def test_tiled_cigar():
    # jobs of two to five tiles in every mode, with static and adaptive steering
    rng = np.random.default_rng(106)
    for trial in range(12):
        query, target = related_pair(rng, 520, 2600, 0.05)
        mode = trial % 3
        prof = profile.dna_profile(2, -4, 4, 2, adaptive=trial % 2 == 1, zdrop=[0, 200][trial % 4 // 2])
        result = align(query, target, prof, mode, cigar=True)
        assert result.tiles > 1
        assert_score_only_twin(query, target, prof, mode, result)
        assert_cigar(query, target, prof, result, mode)


def test_tile_boundary_steps():
    # last steps 1,023, 1,024 and 1,025 all run one band with one walk
    rng = np.random.default_rng(120)
    for last, tiles in ((1023, 1), (1024, 2), (1025, 2)):
        for mode in (GLOBAL, SEMI, LOCAL):
            target = seq.random_dna(rng, 512)
            query = mutate(rng, target, 0.05)[:last + 2 - 512]
            query = np.concatenate([query, seq.random_dna(rng, last + 2 - 512 - len(query))])
            assert len(query) + len(target) - 2 == last
            prof = profile.dna_profile(2, -4, 4, 2, adaptive=mode == SEMI)
            result = align(query, target, prof, mode, cigar=True)
            assert result.tiles == (tiles if result.last_step == last else 1)
            assert_score_only_twin(query, target, prof, mode, result)
            assert_cigar(query, target, prof, result, mode)


def test_tiled_cigar_odd_shapes():
    rng = np.random.default_rng(107)
    for trial in range(12):
        lengths = [int(rng.integers(1, 80)), int(rng.integers(900, 2000))]
        if trial % 2:
            lengths.reverse()
        query = seq.random_dna(rng, lengths[0])
        target = seq.random_dna(rng, lengths[1])
        mode = trial % 3
        prof = profile.dna_profile(2, -4, 4, 2, band_width=int(rng.choice([1, 2, 17, 64])))
        result = align(query, target, prof, mode, cigar=True)
        assert_score_only_twin(query, target, prof, mode, result)
        assert_cigar(query, target, prof, result, mode)


def test_three_tile_walk_equals_reference():
    # the walk over the cell-by-cell band of checks.band_reference, independent of the model's band
    rng = np.random.default_rng(121)
    cases = ((GLOBAL, profile.dna_profile(2, -4, 4, 2, band_width=32)),
             (SEMI, profile.dna_profile(1, -3, 5, 2, band_width=24, adaptive=True)),
             (LOCAL, profile.dna_profile(2, -4, 4, 2, band_width=16, zdrop=300)))
    for mode, prof in cases:
        target = seq.random_dna(rng, 1100)
        query = mutate(rng, target, 0.06)
        ref = checks.band_reference(query, target, prof, mode)
        result = align(query, target, prof, mode, cigar=True)
        assert result.tiles == 3
        assert (result.score, result.cells, result.last_step) == (ref["score"], ref["cells"], ref["last_step"])
        assert (result.qend - 1, result.tend - 1) == ref["end"]
        cigar, start = checks.band_walk(ref, ref["end"], mode)
        assert result.cigar == cigar
        assert (result.qstart, result.tstart) == start
        assert_cigar(query, target, prof, result, mode)


def test_local_long_cigar():
    # unrelated sequences sharing positions 700 to 1,199 on the diagonal, traced across tiles 1 and 2
    rng = np.random.default_rng(122)
    query = seq.random_dna(rng, 1500)
    target = seq.random_dna(rng, 1500)
    target[700:1200] = query[700:1200]
    prof = profile.dna_profile(1, -3, 5, 2, band_width=64)
    score_only = align(query, target, prof, LOCAL)
    result = align(query, target, prof, LOCAL, cigar=True)
    best = checks.gotoh(query, target, prof, LOCAL)
    assert 500 <= result.score == best[0] < 520
    assert (result.qend, result.tend) == (best[1] + 1, best[2] + 1)
    assert_score_only_twin(query, target, prof, LOCAL, result)
    assert (score_only.qstart, score_only.tstart) == (0, 0)
    assert result.qstart == result.tstart <= 700 and result.qend == result.tend >= 1200
    assert result.cigar == [(defs.CIGAR_M, result.qend - result.qstart)]
    assert result.tiles == 3
    assert_cigar(query, target, prof, result, LOCAL)


def test_cigar_placement():
    words = [0x51, 0x12, 0x30, 0x22]
    base = 0x1000
    assert host.cigar_placement(base, 16, words) == [(base + 4 * c, word) for c, word in enumerate(words)]
    assert host.cigar_placement(base, 27, words) == [(base + 8 + 4 * c, word) for c, word in enumerate(words)]
    assert host.cigar_placement(base, 12, words) == [(base, 0x12), (base + 4, 0x30), (base + 8, 0x22)]
    assert host.cigar_placement(base, 7, words) == [(base, 0x22)]
    assert host.cigar_placement(base, 64, []) == []


# profile

def test_range_check_limit():
    table = np.full((32, 32), -3)
    table[31, 31] = 192
    edge = profile.Profile(10, 5, 64, False, 0, 0, table)
    assert profile.range_margin(edge) == 255
    assert profile.check_profile(edge) == "DONE"
    table[31, 31] = 193
    over = profile.Profile(10, 5, 64, False, 0, 0, table)
    assert profile.range_margin(over) == 256
    assert profile.check_profile(over) == "REJECTED"
    assert profile.check_profile(profile.dna_profile(1, -1, 1, 1, band_width=0)) == "REJECTED"
    assert profile.check_profile(profile.dna_profile(1, -1, 1, 1, band_width=65)) == "REJECTED"
    assert profile.check_profile(profile.dna_profile(1, -1, 1, 1, band_width=32), num_cells=32) == "DONE"
    assert profile.check_profile(profile.dna_profile(1, -1, 1, 1, band_width=33), num_cells=32) == "REJECTED"


def test_range_fault_raises():
    prof = profile.dna_profile(127, -128, 100, 100)
    assert profile.check_profile(prof) == "REJECTED"
    raised = False
    try:
        align(seq.from_string("ACGT"), seq.from_string("ACGT"), prof, GLOBAL)
    except RangeError:
        raised = True
    assert raised


def test_profile_image_round_trip():
    rng = np.random.default_rng(107)
    table = rng.integers(-20, 20, size=(32, 32))
    prof = profile.Profile(7, 3, 48, True, 123456, -77, table)
    image = prof.to_image()
    assert len(image) == 1056
    assert image[32 + 32 * 3 + 5] == int(table[3, 5]) & 0xFF
    back = profile.Profile.from_image(image)
    assert (back.gap_open, back.gap_extend, back.band_width, back.adaptive, back.zdrop, back.min_score) == \
        (7, 3, 48, True, 123456, -77)
    assert np.array_equal(back.table, table)
    header = profile.header_row(prof)
    assert header & 0xFF == 7 and header >> 8 & 0xFF == 3 and header >> 16 & 0xFF == 48
    assert header >> 24 & 0xFF == 1 and header >> 32 & 0xFFFFFFFF == 123456
    assert header >> 64 & 0xFFFFFFFF == (-77) & 0xFFFFFFFF
    assert header >> 96 & 0xFF == int(table[:5, :5].max()) & 0xFF
    assert header >> 104 & 0xFF == int(table.max()) & 0xFF
    assert header >> 112 == 0


# lengths and corner cases

def test_short_and_band_length_queries():
    rng = np.random.default_rng(108)
    for mode in (GLOBAL, SEMI, LOCAL):
        for prof in PROFILES[:2]:
            for length in (1, 65):
                for _ in range(8):
                    query = seq.random_dna(rng, length)
                    target = seq.random_dna(rng, int(rng.integers(1, 90)))
                    if length == 65 and rng.random() < 0.5:
                        target = mutate(rng, query, 0.05)
                    result = align(query, target, prof, mode, cigar=True)
                    assert_cigar(query, target, prof, result, mode)
                    if length == 1 or abs(len(target) - length) < 20:
                        assert result.score == checks.gotoh(query, target, prof, mode)[0]


def test_local_zero_score():
    prof = profile.dna_profile(2, -4, 4, 2)
    result = align(seq.from_string("AAAA"), seq.from_string("CCCCCC"), prof, LOCAL, cigar=True)
    assert result.status == defs.ST_OK
    assert (result.score, result.qstart, result.qend, result.tstart, result.tend) == (0, 0, 0, 0, 0)
    assert result.cigar == [] and result.cigar_words == []


def test_score_only_local_start():
    prof = profile.dna_profile(2, -4, 4, 2)
    query = seq.from_string("TTTTACGTACGT")
    target = seq.from_string("GGACGTACGTGG")
    score_only = align(query, target, prof, LOCAL)
    traced = align(query, target, prof, LOCAL, cigar=True)
    assert (score_only.qstart, score_only.tstart) == (0, 0)
    assert (traced.qstart, traced.tstart) == (4, 2)
    assert score_only.score == traced.score == 16
    assert (score_only.qend, score_only.tend) == (traced.qend, traced.tend) == (12, 10)


def test_cells_count_global():
    prof = profile.dna_profile(2, -4, 4, 2, band_width=64)
    result = align(seq.random_dna(np.random.default_rng(1), 20), seq.random_dna(np.random.default_rng(2), 30),
                   prof, GLOBAL)
    assert result.cells == 20 * 30
    assert result.last_step == 20 + 30 - 2


# stop conditions

def test_early_rejection_needs_two_steps():
    query = seq.random_dna(np.random.default_rng(109), 100)
    prof = profile.dna_profile(1, -4, 6, 1, min_score=95)
    result = align(query, query, prof, GLOBAL)
    assert result.status == defs.ST_OK
    assert result.score == 100 and result.flags == 0


def test_early_rejection_fires():
    query = seq.random_dna(np.random.default_rng(110), 100)
    prof = profile.dna_profile(1, -4, 6, 1, min_score=101)
    result = align(query, query, prof, GLOBAL, cigar=True)
    assert result.status == defs.ST_BELOW_MIN
    assert result.flags == defs.FLAG_REJECTED
    assert (result.score, result.qend, result.tend, result.cigar) == (0, 0, 0, [])
    assert result.last_step == 1 and result.cells == 3


def test_below_min_reports_score():
    rng = np.random.default_rng(111)
    query, target = related_pair(rng, 50, 60, 0.1)
    plain = align(query, target, profile.dna_profile(2, -4, 4, 2), GLOBAL)
    prof = profile.dna_profile(2, -4, 4, 2, min_score=plain.score + 1)
    result = align(query, target, prof, GLOBAL, cigar=True)
    if result.flags & defs.FLAG_REJECTED:
        assert result.score == 0
    else:
        assert result.status == defs.ST_BELOW_MIN and result.score == plain.score
        assert result.cigar == []


def test_semi_zdrop_clips_before_last_row():
    # the tail mismatches every target symbol it can reach, so only the diagonal step 460 drops by more than 40
    rng = np.random.default_rng(112)
    target = np.concatenate([seq.random_dna(rng, 220), rng.integers(1, 4, size=180).astype(np.uint8)])
    query = np.concatenate([target[:220], np.full(30, seq.A, dtype=np.uint8)])
    prof = profile.dna_profile(2, -4, 4, 2, band_width=64, zdrop=40)
    for cigar in (False, True):
        result = align(query, target, prof, SEMI, cigar=cigar)
        assert result.status == defs.ST_OK
        assert result.score == 440
        assert (result.qstart, result.qend, result.tstart, result.tend) == (0, 220, 0, 220)
        assert result.flags == defs.FLAG_CLIPPED | defs.FLAG_ZDROP
        assert result.last_step == 460
        if cigar:
            assert result.cigar == [(defs.CIGAR_M, 220)]

    # without z-drop the same job ends on the last row
    result = align(query, target, profile.dna_profile(2, -4, 4, 2, band_width=64), SEMI)
    assert result.flags == 0 and result.qend == 250 and result.score < 440


def test_local_zdrop_stops():
    rng = np.random.default_rng(113)
    target = seq.random_dna(rng, 400)
    query = np.concatenate([seq.random_dna(rng, 20), target[:200], seq.random_dna(rng, 200)])
    prof = profile.dna_profile(2, -4, 4, 2, zdrop=40, adaptive=True)
    result = align(query, target, prof, LOCAL, cigar=True)
    assert result.flags == defs.FLAG_ZDROP
    assert result.score == 400
    assert (result.qstart, result.qend, result.tstart, result.tend) == (20, 220, 0, 200)
    assert_cigar(query, target, prof, result, LOCAL)


def test_read_error_rule():
    rng = np.random.default_rng(114)
    query = seq.random_dna(rng, 200)
    target = seq.random_dna(rng, 200)
    prof = profile.dna_profile(2, -4, 4, 2)
    errors = np.zeros(200, dtype=bool)
    errors[-1] = True
    assert align(query, target, prof, GLOBAL, query_errors=errors).status == defs.ST_SEQ_READ_ERR

    # a z-drop stop leaves the end of the sequences unused
    prof = profile.dna_profile(2, -4, 4, 2, zdrop=20)
    query = np.concatenate([target[:50], seq.random_dna(rng, 150)])
    clean = align(query, target, prof, LOCAL)
    assert clean.flags & defs.FLAG_ZDROP
    assert align(query, target, prof, LOCAL, target_errors=errors).status == defs.ST_OK
    late = np.zeros(200, dtype=bool)
    late[clean.target_used - 1] = True
    assert align(query, target, prof, LOCAL, target_errors=late).status == defs.ST_SEQ_READ_ERR
    late = np.zeros(200, dtype=bool)
    late[clean.target_used] = True
    assert align(query, target, prof, LOCAL, target_errors=late).status == defs.ST_OK


def test_trace_layout():
    prof = profile.dna_profile(2, -4, 4, 2, band_width=8)
    result = align(seq.from_string("ACGTA"), seq.from_string("ACTA"), prof, GLOBAL, cigar=True, trace=True)
    steps = [entry["step"] for entry in result.trace]
    assert steps == list(range(-2, 5 + 4 - 1))
    origin = result.trace[0]
    assert origin["live"].sum() == 1 and origin["H"][4] == 0 and origin["pointer"][4] == 0
    first = result.trace[1]
    assert first["H"][3] == first["H"][4] == -6
    assert first["pointer"][3] == defs.SRC_DEL | defs.PTR_DEL_OPEN
    assert first["pointer"][4] == defs.SRC_INS | defs.PTR_INS_OPEN
    assert [entry["move"] for entry in result.trace[1:4]] == [defs.MOVE_DOWN, defs.MOVE_RIGHT, defs.MOVE_DOWN]
    last = result.trace[-1]
    k = 4 - last["i0"]
    assert last["matrix"][k] and last["H"][k] == result.score


# sequences and host formats

def test_sequence_encodings():
    rng = np.random.default_rng(115)
    symbols = seq.random_dna(rng, 37)
    for offset in range(4):
        packed = seq.encode_2bit(symbols, offset)
        assert len(packed) == (37 + offset + 3) // 4
        assert np.array_equal(seq.decode_2bit(packed, 37, offset), symbols)
    with_n = symbols.copy()
    with_n[::5] = seq.N
    for offset in range(2):
        packed = seq.encode_4bit(with_n, offset)
        assert np.array_equal(seq.decode_4bit(packed, 37, offset), with_n)
    assert seq.encode_2bit(seq.from_string("ACGT")) == bytes([0b00011011])
    assert seq.encode_4bit(seq.from_string("AC")) == bytes([0x12])
    assert seq.decode_4bit(bytes([0x5F]), 2).tolist() == [seq.N, seq.N]
    assert seq.to_string(seq.revcomp(seq.from_string("AACGN"))) == "NCGTT"
    protein = np.arange(32, dtype=np.uint8)
    assert np.array_equal(seq.decode_protein(bytes(value | 0xE0 for value in protein), 32), protein)


def test_descriptor_round_trip():
    desc = host.Descriptor(cookie=0x1122334455667788, qaddr=0x1000, taddr=0x2003, raddr=0x3000, qlen=100,
                           tlen=200, rsize=64, mode=SEMI, protein=False, cigar=True, slot=5, qrc=True,
                           qenc=1, tenc=0, qoff=1, toff=3)
    data = desc.pack()
    assert len(data) == 64
    assert int.from_bytes(data[44:48], "little") == desc.ctrl
    assert desc.ctrl == 1 | 1 << 3 | 5 << 4 | 1 << 7 | 1 << 8 | 1 << 16 | 3 << 18
    assert host.Descriptor.unpack(data) == desc


def test_completion_round_trip():
    entry = host.Completion(cookie=0xDEADBEEF, score=-17, qstart=1, qend=2, tstart=3, tend=4, words=5,
                            status=defs.ST_BELOW_MIN, flags=3, sqidx=65535, gen=9, slot=7, queue=6, engine=3,
                            phase=1)
    data = entry.pack()
    assert len(data) == 32 and data[31] >> 7 == 1
    assert int.from_bytes(data[8:12], "little", signed=True) == -17
    assert host.Completion.unpack(data) == entry


def test_codes_from_defines():
    text = defs.DEFS_PATH.read_text()
    assert "CLN_ST_SEQ_READ_ERR = 8'h21" in text
    assert defs.ST_SEQ_READ_ERR == 0x21 and defs.FLAG_ZDROP == 4 and defs.ST_END_UNREACHABLE == 0x24


def test_descriptor_check_order():
    build = host.Build(traceback=False, protein=False, adaptive=True)
    base = dict(qlen=10, tlen=10, cigar=True, raddr=2, rsize=2, protein=True, mode=3, qrc=True)
    desc = host.Descriptor(**base)
    order = []
    generation = 0
    for fix in ("mode", "length", "profile", "buffer", "unsupported"):
        if fix == "length":
            desc.qlen = 0
        status = host.check_descriptor(desc, generation, build)
        order.append(status)
        if fix == "mode":
            desc.mode, desc.qrc = GLOBAL, False
        elif fix == "length":
            desc.qlen = 10
        elif fix == "profile":
            generation = 1
        elif fix == "buffer":
            desc.raddr, desc.rsize = 4, 4
    assert order == [defs.ST_BAD_MODE, defs.ST_BAD_LENGTH, defs.ST_BAD_PROFILE, defs.ST_BAD_BUFFER,
                     defs.ST_UNSUPPORTED]
    desc.cigar = desc.protein = False
    assert host.check_descriptor(desc, 1, build) is None
    desc.tlen = 65536
    assert host.check_descriptor(desc, 1, build) == defs.ST_BAD_LENGTH
    desc.tlen = 10
    desc.protein, desc.qrc = True, True
    assert host.check_descriptor(desc, [0] * 8, build) == defs.ST_BAD_MODE


def test_map_descriptor_checks():
    build = host.Build(traceback=False, protein=True, adaptive=True)
    desc = host.Descriptor(qlen=100, tlen=0, mode=3, raddr=0x1000, rsize=64)
    assert host.check_descriptor(desc, 1, build) is None
    desc.cigar = True
    assert host.check_descriptor(desc, 1, build) == defs.ST_UNSUPPORTED
    desc.cigar = False
    desc.raddr = 0x1010
    assert host.check_descriptor(desc, 1, build) == defs.ST_BAD_BUFFER
    desc.raddr, desc.rsize = 0x1000, 63
    assert host.check_descriptor(desc, 1, build) == defs.ST_BAD_BUFFER
    assert host.check_descriptor(desc, 0, build) == defs.ST_BAD_PROFILE
    desc.qlen = 0
    assert host.check_descriptor(desc, 0, build) == defs.ST_BAD_LENGTH
    desc.protein = True
    assert host.check_descriptor(desc, 0, build) == defs.ST_BAD_MODE


def test_expected_completion():
    rng = np.random.default_rng(116)
    query, target = related_pair(rng, 40, 60, 0.1)
    prof = profile.dna_profile(2, -4, 4, 2)
    desc = host.Descriptor(cookie=77, qlen=len(query), tlen=len(target), mode=GLOBAL, cigar=True, slot=2,
                           raddr=0x100, rsize=4, qrc=True, qenc=1, qoff=1, toff=2)
    stored = seq.revcomp(query)
    entry = host.expected_completion(desc, prof, 5, 12, 3, seq.encode_4bit(stored, 1),
                                     seq.encode_2bit(target, 2))
    result = align(query, target, prof, GLOBAL, cigar=True)
    if len(result.cigar_words) > 1:
        assert entry["status"] == defs.ST_CIGAR_OVERFLOW and entry["words"] == len(result.cigar_words)
        assert entry["score"] == result.score
    desc.rsize = 4 * len(result.cigar_words)
    job = host.expected_job(desc, prof, 5, 12, 3, stored, target)
    assert job.completion["status"] == defs.ST_OK and job.completion["score"] == result.score
    assert job.cigar_words == result.cigar_words and job.completion["words"] == len(result.cigar_words)
    assert (job.completion["gen"], job.completion["sqidx"], job.completion["queue"], job.completion["slot"]) == \
        (5, 12, 3, 2)
    assert "engine" not in job.completion and "phase" not in job.completion
    adaptive = profile.dna_profile(2, -4, 4, 2, adaptive=True)
    entry = host.expected_completion(desc, adaptive, 5, 12, 3, stored, target,
                                     build=host.Build(adaptive=False))
    assert entry["status"] == defs.ST_UNSUPPORTED and entry["gen"] == 5
    entry = host.expected_completion(desc, prof, 0, 12, 3, stored, target)
    assert entry["status"] == defs.ST_BAD_PROFILE and entry["gen"] == 0


# two-piece gaps

TWO_PIECE = (
    profile.two_piece_dna_profile(2, -4, 4, 2, 24, 1),
    profile.two_piece_dna_profile(1, -3, 5, 2, 12, 0),
    profile.two_piece_dna_profile(3, -2, 0, 3, 8, 1),
    profile.two_piece_dna_profile(2, -4, 20, 1, 2, 3),
)


def pointer_at(result, i, j):
    entry = result.trace[i + j + 2]
    return int(entry["pointer"][i - entry["i0"]])


def assert_two_piece_job(query, target, prof, mode, protein=False, num_cells=64):
    # every matrix cell in the band means the band holds the optimum, otherwise it can only fall short
    result = align(query, target, prof, mode, cigar=True, protein=protein, num_cells=num_cells)
    score, end_i, end_j = checks.gotoh(query, target, prof, mode)
    covered = result.cells == len(query) * len(target)
    if covered:
        assert result.score == score, (mode, prof.pieces, query, target)
        if mode != LOCAL or score > 0:
            assert (result.qend, result.tend) == (end_i + 1, end_j + 1)
    else:
        assert result.score <= score
    assert_cigar(query, target, prof, result, mode)
    return covered


def test_two_piece_profile_image():
    rng = np.random.default_rng(123)
    table = rng.integers(-20, 20, size=(32, 32))
    prof = profile.Profile(7, 3, 48, True, 123456, -77, table, two_piece=True, gap_open2=200, gap_extend2=9)
    image = prof.to_image()
    assert (image[3], image[12], image[13]) == (3, 200, 9)
    back = profile.Profile.from_image(image)
    assert (back.two_piece, back.gap_open2, back.gap_extend2, back.adaptive) == (True, 200, 9, True)
    assert np.array_equal(back.table, table)
    header = profile.header_row(prof)
    assert header >> 24 & 0xFF == 3 and header >> 112 & 0xFF == 200 and header >> 120 == 9

    # with the flag clear, bytes 12 and 13 are written 0 and ignored on reading
    single = profile.Profile(7, 3, 48, False, 0, 0, table, gap_open2=200, gap_extend2=9)
    image = bytearray(single.to_image())
    assert (image[3], image[12], image[13]) == (0, 0, 0)
    assert profile.header_row(single) >> 112 == 0
    image[12], image[13] = 55, 66
    back = profile.Profile.from_image(image)
    assert (back.two_piece, back.gap_open2, back.gap_extend2) == (False, 0, 0)
    assert profile.Profile(1, 1, 64, False, 0, 0, table).two_piece is False


def test_two_piece_range_limit():
    table = np.full((32, 32), -3)
    table[31, 31] = 192
    for first, second in (((10, 5), (2, 1)), ((2, 1), (10, 5)), ((15, 0), (0, 15)), ((0, 15), (15, 0))):
        edge = profile.Profile(*first, 64, False, 0, 0, table, True, *second)
        assert profile.range_margin(edge) == 255
        assert profile.check_profile(edge) == "DONE"
    over = profile.Profile(2, 1, 64, False, 0, 0, table, True, 10, 6)
    assert profile.range_margin(over) == 259 and profile.check_profile(over) == "REJECTED"
    over = profile.Profile(11, 5, 64, False, 0, 0, table, True, 2, 1)
    assert profile.range_margin(over) == 259 and profile.check_profile(over) == "REJECTED"
    table[31, 31] = 193
    over = profile.Profile(2, 1, 64, False, 0, 0, table, True, 10, 5)
    assert profile.range_margin(over) == 256 and profile.check_profile(over) == "REJECTED"

    # a single-piece profile ignores the second piece
    table[31, 31] = 192
    single = profile.Profile(10, 5, 64, False, 0, 0, table, False, 255, 255)
    assert profile.range_margin(single) == 255 and profile.check_profile(single) == "DONE"

    # a second piece past the limit faults the model
    prof = profile.two_piece_dna_profile(2, -4, 4, 2, 200, 100)
    assert profile.check_profile(prof) == "REJECTED"
    raised = False
    try:
        align(seq.from_string("ACGTAC"), seq.from_string("AC"), prof, GLOBAL)
    except RangeError:
        raised = True
    assert raised


def test_two_piece_equals_unbanded():
    rng = np.random.default_rng(124)
    covered = 0
    for mode in (GLOBAL, SEMI, LOCAL):
        for prof in TWO_PIECE:
            for _ in range(30):
                if rng.random() < 0.5:
                    query, target = related_pair(rng, 1, 60, 0.15)
                else:
                    query = seq.random_dna(rng, int(rng.integers(1, 60)))
                    target = seq.random_dna(rng, int(rng.integers(1, 60)))
                covered += assert_two_piece_job(query, target, prof, mode)
    assert covered > 150


def test_two_piece_protein():
    rng = np.random.default_rng(125)
    table = rng.integers(-6, 9, size=(32, 32))
    table = (table + table.T) // 2
    covered = 0
    for mode in (GLOBAL, SEMI, LOCAL):
        for _ in range(30):
            prof = profile.protein_profile(table, int(rng.integers(0, 12)), int(rng.integers(0, 4)),
                                           band_width=int(rng.choice([16, 32])), two_piece=True,
                                           gap_open2=int(rng.integers(0, 30)), gap_extend2=int(rng.integers(0, 3)))
            query = seq.random_protein(rng, int(rng.integers(1, 40)))
            target = seq.random_protein(rng, int(rng.integers(1, 40)))
            covered += assert_two_piece_job(query, target, prof, mode, protein=True, num_cells=32)
    assert covered > 30


def test_two_piece_long_gaps():
    # long indels that only the second piece makes worth taking, in jobs of one to three tiles
    rng = np.random.default_rng(126)
    prof = profile.two_piece_dna_profile(2, -4, 4, 2, 24, 1, band_width=64, adaptive=True)
    for trial in range(9):
        mode = trial % 3
        target = seq.random_dna(rng, int(rng.integers(200, 700)))
        cut = int(rng.integers(40, len(target) - 60))
        gap = int(rng.integers(15, 28))
        query = mutate(rng, np.concatenate([target[:cut], target[cut + gap:]]), 0.03)
        if trial % 2:
            query, target = target, query
        result = align(query, target, prof, mode, cigar=True)
        assert_score_only_twin(query, target, prof, mode, result)
        assert_cigar(query, target, prof, result, mode)
        assert result.score == checks.gotoh(query, target, prof, mode)[0]
        if mode == GLOBAL:
            assert max(length for op, length in result.cigar if op != defs.CIGAR_M) >= 15


def test_two_piece_matches_cell_by_cell_reference():
    rng = np.random.default_rng(127)
    for _ in range(80):
        query = seq.random_dna(rng, int(rng.integers(1, 50)))
        target = seq.random_dna(rng, int(rng.integers(1, 50)))
        if rng.random() < 0.6:
            common = min(len(query), len(target))
            target[:common] = query[:common]
            target[rng.integers(0, len(target), size=len(target) // 10 + 1)] = rng.integers(0, 4)
        mode = int(rng.integers(0, 3))
        prof = profile.two_piece_dna_profile(
            int(rng.integers(1, 4)), -int(rng.integers(1, 6)), int(rng.integers(0, 8)), int(rng.integers(1, 4)),
            int(rng.integers(0, 30)), int(rng.integers(0, 3)), band_width=int(rng.integers(1, 30)),
            adaptive=bool(rng.random() < 0.5), zdrop=int(rng.choice([0, 5, 10, 30])),
            min_score=int(rng.choice([-(1 << 31), -50, 0, 20, 60])))
        ref = checks.band_reference(query, target, prof, mode)
        result = align(query, target, prof, mode, trace=True, cigar=True)
        assert_score_only_twin(query, target, prof, mode, result)
        assert (result.cells, result.last_step) == (ref["cells"], ref["last_step"])
        if result.status == defs.ST_OK and ref["end"] is not None:
            assert (result.cigar, (result.qstart, result.tstart)) == checks.band_walk(ref, ref["end"], mode)
        if ref["stop"] == "reject":
            assert (result.status, result.flags, result.score) == (defs.ST_BELOW_MIN, defs.FLAG_REJECTED, 0)
        else:
            assert result.score == ref["score"]
        for entry in result.trace:
            assert entry["i0"] == ref["top"][entry["step"]]
            for k in np.flatnonzero(entry["live"]):
                cell = (int(entry["i0"] + k), int(entry["step"] - entry["i0"] - k))
                values = [None if entry[name][k] == NEG_INF else int(entry[name][k])
                          for name in ("H", "I1", "I2", "D1", "D2")]
                expected = [ref[name].get(cell) for name in ("h", "ins", "ins2", "dele", "dele2")]
                if expected[0] == float("-inf"):
                    expected[0] = None
                assert values == expected, cell
                assert entry["pointer"][k] == ref["pointers"][cell] < 0x80, cell


def test_two_piece_without_second_piece_win():
    # o2 above o1 with e2 = e1 leaves every second-piece state at or below the first
    rng = np.random.default_rng(128)
    pairs = ((profile.dna_profile(2, -4, 4, 2, zdrop=40, min_score=-30),
              profile.two_piece_dna_profile(2, -4, 4, 2, 50, 2, zdrop=40, min_score=-30)),
             (profile.dna_profile(1, -3, 5, 2, band_width=24, adaptive=True),
              profile.two_piece_dna_profile(1, -3, 5, 2, 40, 2, band_width=24, adaptive=True)))
    fields = ("score", "qstart", "qend", "tstart", "tend", "status", "flags", "cells", "last_step", "cigar")
    for mode in (GLOBAL, SEMI, LOCAL):
        for single, double in pairs:
            for _ in range(12):
                query, target = related_pair(rng, 1, 300, float(rng.choice([0.05, 0.3])))
                one = align(query, target, single, mode, cigar=True)
                two = align(query, target, double, mode, cigar=True)
                assert [getattr(one, name) for name in fields] == [getattr(two, name) for name in fields]


def test_two_piece_hand_worked():
    prof = profile.two_piece_dna_profile(2, -4, 4, 2, 24, 1)
    single = profile.dna_profile(2, -4, 4, 2)
    head, tail = seq.from_string("ACGTTGCAAC"), seq.from_string("GGATCCTAGT")
    joined = np.concatenate([head, tail])

    # thirty deletions cost min(4 + 30 * 2, 24 + 30 * 1) = 54 against 64 for the first piece alone
    target = np.concatenate([head, np.full(30, seq.T, dtype=np.uint8), tail])
    result = align(joined, target, prof, GLOBAL, cigar=True)
    assert result.score == 2 * 20 - 54 == -14
    assert result.cigar == [(defs.CIGAR_M, 10), (defs.CIGAR_D, 30), (defs.CIGAR_M, 10)]
    assert align(joined, target, single, GLOBAL).score == 2 * 20 - 64
    for mode in (GLOBAL, SEMI):
        assert align(target, joined, prof, mode, cigar=True).cigar == \
            [(defs.CIGAR_M, 10), (defs.CIGAR_I, 30), (defs.CIGAR_M, 10)]
        assert align(target, joined, prof, mode).score == -14

    # two deletions cost min(4 + 4, 24 + 2) = 8, so the first piece wins
    target = np.concatenate([head, np.full(2, seq.T, dtype=np.uint8), tail])
    result = align(joined, target, prof, GLOBAL, cigar=True, trace=True)
    assert result.score == 2 * 20 - 8 == 32
    assert pointer_at(result, 9, 11) & 7 == defs.SRC2_DEL1

    # 39 insertions along column -1 cost min(4 + 78, 24 + 39) = 63, ahead of the A/A match
    query = seq.from_string("C" * 39 + "A")
    result = align(query, seq.from_string("A"), prof, GLOBAL, cigar=True, trace=True)
    assert result.score == 2 - 63 == -61
    assert result.cigar == [(defs.CIGAR_I, 39), (defs.CIGAR_M, 1)]
    assert pointer_at(result, 38, -1) & 7 == defs.SRC2_INS2
    assert pointer_at(result, 0, -1) == defs.SRC2_INS1 | defs.PTR2_INS1_OPEN | defs.PTR2_INS2_OPEN
    result = align(seq.from_string("A"), query, prof, GLOBAL, cigar=True, trace=True)
    assert result.score == -61 and result.cigar == [(defs.CIGAR_D, 39), (defs.CIGAR_M, 1)]
    assert pointer_at(result, -1, 38) & 7 == defs.SRC2_DEL2


def test_two_piece_ties():
    # gaps of six cost 4 + 6 * 2 = 10 + 6 * 1 = 16 under both pieces, so the first piece takes the tie
    prof = profile.two_piece_dna_profile(2, -4, 4, 2, 10, 1)
    head, tail = seq.from_string("ACGTTGCAAC"), seq.from_string("GGATCCTAGT")
    joined = np.concatenate([head, tail])
    for gap, cost, piece in ((5, 14, 1), (6, 16, 1), (7, 17, 2)):
        longer = np.concatenate([head, np.full(gap, seq.T, dtype=np.uint8), tail])
        deletion = align(joined, longer, prof, GLOBAL, cigar=True, trace=True)
        insertion = align(longer, joined, prof, GLOBAL, cigar=True, trace=True)
        assert deletion.score == insertion.score == 40 - cost
        assert deletion.cigar == [(defs.CIGAR_M, 10), (defs.CIGAR_D, gap), (defs.CIGAR_M, 10)]
        assert insertion.cigar == [(defs.CIGAR_M, 10), (defs.CIGAR_I, gap), (defs.CIGAR_M, 10)]
        assert pointer_at(deletion, 9, 9 + gap) & 7 == (defs.SRC2_DEL1 if piece == 1 else defs.SRC2_DEL2)
        assert pointer_at(insertion, 9 + gap, 9) & 7 == (defs.SRC2_INS1 if piece == 1 else defs.SRC2_INS2)
        assert pointer_at(deletion, 9, 9 + gap) & (defs.PTR2_DEL1_OPEN | defs.PTR2_DEL2_OPEN) == 0

    # with o2 = 0 opening ties extending, and opening wins
    prof = profile.two_piece_dna_profile(2, -4, 30, 2, 0, 3)
    result = align(joined, np.concatenate([head, np.full(4, seq.T, dtype=np.uint8), tail]), prof, GLOBAL,
                   cigar=True, trace=True)
    assert result.score == 40 - 12
    assert result.cigar == [(defs.CIGAR_M, 10), (defs.CIGAR_D, 4), (defs.CIGAR_M, 10)]
    for column in range(11, 14):
        assert pointer_at(result, 9, column) & defs.PTR2_DEL2_OPEN

    # step -1 holds the first piece when O1 <= O2, and the second otherwise
    for pieces, source in (((4, 2, 5, 2), defs.SRC2_DEL1), ((4, 2, 5, 1), defs.SRC2_DEL1),
                           ((4, 2, 0, 3), defs.SRC2_DEL2)):
        prof = profile.two_piece_dna_profile(2, -4, *pieces)
        first, second = pieces[0] + pieces[1], pieces[2] + pieces[3]
        for mode in (GLOBAL, LOCAL):
            result = align(seq.from_string("ACG"), seq.from_string("ACG"), prof, mode, trace=True)
            step = result.trace[1]
            cell = -step["i0"] - 1
            opens = defs.PTR2_DEL1_OPEN | defs.PTR2_DEL2_OPEN
            gaps = [[int(step[name][k]) for name in ("I1", "I2", "D1", "D2")] for k in (cell, cell + 1)]
            assert gaps == [[NEG_INF, NEG_INF, -first, -second], [-first, -second, NEG_INF, NEG_INF]]
            if mode == GLOBAL:
                assert step["H"][cell] == step["H"][cell + 1] == -min(first, second)
                assert step["pointer"][cell] == source | opens
                assert step["pointer"][cell + 1] == (source - 2) | opens >> 2
            else:
                assert step["H"][cell] == step["H"][cell + 1] == 0
                assert step["pointer"][cell] & 7 == step["pointer"][cell + 1] & 7 == defs.SRC2_ZERO


def test_two_piece_edge_slides_at_range_limit():
    # 20 x 400 jobs keep every matrix cell in the band, so they match gotoh exactly
    rng = np.random.default_rng(129)
    limits = (profile.two_piece_dna_profile(3, -4, 4, 3, 60, 2),
              profile.two_piece_dna_profile(3, -4, 50, 12, 10, 1),
              profile.two_piece_dna_profile(3, -4, 2, 2, 62, 0),
              profile.two_piece_dna_profile(63, -60, 3, 30, 33, 0),
              profile.two_piece_dna_profile(1, -2, 0, 63, 3, 60),
              profile.two_piece_dna_profile(120, -115, 4, 1, 0, 5))
    for prof in limits:
        assert profile.range_margin(prof) == 255 and profile.check_profile(prof) == "DONE"
        for mode in (GLOBAL, SEMI, LOCAL):
            target = seq.random_dna(rng, 400)
            query = target[120:140].copy() if rng.random() < 0.5 else seq.random_dna(rng, 20)
            for query, target in ((query, target), (target, query)):
                assert assert_two_piece_job(query, target, prof, mode)


def test_two_piece_local_zero_score():
    for prof in TWO_PIECE:
        result = align(seq.from_string("AAAA"), seq.from_string("CCCCCC"), prof, LOCAL, cigar=True)
        assert result.status == defs.ST_OK
        assert (result.score, result.qstart, result.qend, result.tstart, result.tend) == (0, 0, 0, 0, 0)
        assert result.cigar == [] and result.cigar_words == []


def test_two_piece_zdrop_extend():
    # the inequality uses min(e1, e2) = 1, under which this job stops and under e1 = 4 it would not yet
    rng = np.random.default_rng(0)
    target = seq.random_dna(rng, 120)
    query = np.concatenate([target[:60], seq.random_dna(rng, 60)])
    prof = profile.two_piece_dna_profile(2, -4, 2, 4, 30, 1, zdrop=15)
    result = align(query, target, prof, SEMI, trace=True)
    assert result.flags & defs.FLAG_ZDROP

    def first_drop(extend):
        best = None
        for entry in result.trace:
            cells = np.flatnonzero(entry["matrix"])
            if entry["step"] < 0 or not len(cells):
                continue
            k = cells[np.argmax(entry["H"][cells])]
            value, row = int(entry["H"][k]), int(entry["i0"] + k)
            column = entry["step"] - row
            if best is None or value > best[0]:
                best = (value, row, column)
            if best[0] - value > 15 + extend * abs((row - best[1]) - (column - best[2])):
                return entry["step"]
        return None

    assert first_drop(1) == result.last_step
    assert first_drop(4) != result.last_step


def test_two_piece_tiles():
    # 511, 512 and 513 steps: two-piece tiles are 512 steps, single-piece tiles 1,024
    rng = np.random.default_rng(130)
    prof = profile.two_piece_dna_profile(2, -4, 4, 2, 24, 1)
    for steps, tiles in ((511, 1), (512, 1), (513, 2)):
        for mode in (GLOBAL, SEMI, LOCAL):
            target = seq.random_dna(rng, 256)
            query = mutate(rng, target, 0.05)[:steps + 1 - 256]
            query = np.concatenate([query, seq.random_dna(rng, steps + 1 - 256 - len(query))])
            assert len(query) + len(target) - 1 == steps
            result = align(query, target, prof, mode, cigar=True)
            assert result.last_step == steps - 1
            assert (result.tiles, result.groups) == (tiles, 0)
            assert_score_only_twin(query, target, prof, mode, result)
            assert_cigar(query, target, prof, result, mode)
            assert align(query, target, profile.dna_profile(2, -4, 4, 2), mode).tiles == 1
    traced = align(query, target, prof, GLOBAL, trace=True).trace
    assert [entry["tile"] for entry in traced if entry["step"] in (0, 511, 512)] == [0, 0, 1]

    # groups of 8,192 steps beyond 32 tiles, in both models
    last = 65535 + 65535 - 2
    assert align_tiles(last, True) == (256, 16)
    assert align_tiles(last, False) == (128, 16)
    assert align_tiles(32 * 512 - 1, True) == (32, 0)
    assert align_tiles(32 * 512, True) == (33, 3)
    assert align_tiles(32 * 1024 - 1, False) == (32, 0)
    assert align_tiles(32 * 1024, False) == (33, 5)


def test_two_piece_three_tile_walk_equals_reference():
    rng = np.random.default_rng(131)
    prof = profile.two_piece_dna_profile(2, -4, 4, 2, 24, 1, band_width=16, adaptive=True, zdrop=300)
    target = seq.random_dna(rng, 620)
    query = mutate(rng, np.concatenate([target[:300], target[320:]]), 0.06)
    for mode in (GLOBAL, LOCAL):
        ref = checks.band_reference(query, target, prof, mode)
        result = align(query, target, prof, mode, cigar=True)
        assert result.tiles == 3
        assert (result.score, result.cells, result.last_step) == (ref["score"], ref["cells"], ref["last_step"])
        assert (result.qend - 1, result.tend - 1) == ref["end"]
        assert (result.cigar, (result.qstart, result.tstart)) == checks.band_walk(ref, ref["end"], mode)
        assert_cigar(query, target, prof, result, mode)


# speed

def test_speed():
    rng = np.random.default_rng(117)
    prof = profile.dna_profile(2, -4, 4, 2)
    query, target = related_pair(rng, 3000, 3000, 0.05)
    start = time.perf_counter()
    align(query, target, prof, GLOBAL)
    assert time.perf_counter() - start < 3.0
    start = time.perf_counter()
    for _ in range(20):
        query, target = related_pair(rng, 200, 300, 0.05)
        align(query, target, prof, GLOBAL)
    assert (time.perf_counter() - start) / 20 < 0.05


def main():
    tests = [(name, value) for name, value in globals().items() if name.startswith("test_") and callable(value)]
    failed = 0
    for name, test in tests:
        start = time.perf_counter()
        try:
            test()
            print(f"PASS {name} ({time.perf_counter() - start:.2f} s)")
        except Exception as error:
            failed += 1
            print(f"FAIL {name}: {type(error).__name__} {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
