import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from cln_model import checks, defs, host, profile, seq  # noqa: E402
from cln_model import mapping as mp  # noqa: E402

U64 = (1 << 64) - 1


def spec_hash(c, k):
    # written out from the formula, with the 64-bit wrap taken at every step
    mask = (1 << 2 * k) - 1
    h = ((U64 ^ c) + ((c << 21) & U64)) & U64 & mask
    h = h ^ (h >> 24)
    h = (h + ((h << 3) & U64) + ((h << 8) & U64)) & U64 & mask
    h = h ^ (h >> 14)
    h = (h + ((h << 2) & U64) + ((h << 4) & U64)) & U64 & mask
    h = h ^ (h >> 28)
    return (h + ((h << 31) & U64)) & U64 & mask


def kmer_values(symbols, k, i):
    fwd = 0
    rev = 0
    for m in range(k):
        fwd = fwd * 4 + int(symbols[i - k + 1 + m])
        rev = rev * 4 + 3 - int(symbols[i - m])
    return fwd, rev


def slow_minimizers(read, k, w):
    # windows taken one by one from the definition
    n = len(read)
    info = {}
    for i in range(k - 1, n):
        if any(read[i - k + 1 + m] > 3 for m in range(k)):
            continue
        fwd, rev = kmer_values(read, k, i)
        info[i] = (spec_hash(min(fwd, rev), k), 1 if rev < fwd else 0)
    picked = set()
    positions = sorted(info)
    segments = []
    for i in positions:
        if segments and segments[-1][-1] == i - 1:
            segments[-1].append(i)
        else:
            segments.append([i])
    for segment in segments:
        windows = ([segment[j:j + w] for j in range(len(segment) - w + 1)] if len(segment) >= w else [segment])
        for window in windows:
            picked.add(min(window, key=lambda i: (info[i][0], i)))
    return [(info[i][0], i, info[i][1]) for i in sorted(picked)]


def header_for(reference, k=15, w=5, bits=14, **fields):
    values = dict(ref_len=len(reference), k=k, w=w, bits=bits, repeat_limit=1000, max_gap=500, max_dist=5000,
                  wlin=6, wlog=2, min_score=30, min_anchors=2, chains=4, margin=8)
    values.update(fields)
    return mp.IndexHeader(**values)


def tables(buckets, entries):
    # bucket and position tables packed from the interface's layout
    bucket_bytes = b"".join((offset | count << 32).to_bytes(8, "little") for offset, count in buckets)
    position_bytes = b"".join((r | key << 32 | strand << 63).to_bytes(8, "little") for r, key, strand in entries)
    return bucket_bytes, position_bytes


def mutate(rng, symbols, rate):
    out = []
    for symbol in symbols:
        draw = rng.random()
        if draw < rate / 3:
            continue
        if draw < 2 * rate / 3:
            out.append(int(rng.integers(0, 4)))
        elif draw < rate:
            symbol = (int(symbol) + 1 + int(rng.integers(0, 3))) % 4
        out.append(int(symbol))
    return np.array(out, dtype=np.uint8)


# hash

def test_hash_against_formula():
    assert mp.kmer_hash(0, 10) != (1 << 20) - 1
    for k in (10, 15, 21, 28):
        rng = np.random.default_rng(k)
        values = [0, 1, (1 << 2 * k) - 1, 0x2AAAAAA & ((1 << 2 * k) - 1)]
        values += [int(v) for v in rng.integers(0, 1 << 2 * k, size=50, dtype=np.uint64)]
        for c in values:
            assert mp.kmer_hash(c, k) == spec_hash(c, k)
            assert mp.kmer_hash(c, k) < 1 << 2 * k


def test_hash_first_step_by_hand():
    # c = 0 leaves M after the first step, then 265 M, a wrap of -265 in 20 bits
    k = 10
    mask = (1 << 20) - 1
    h = mask
    h ^= h >> 24
    assert h == mask
    h = (265 * h) & mask
    assert h == (1 << 20) - 265
    h ^= h >> 14
    h = (21 * h) & mask
    h ^= h >> 28
    h = (h + (h << 31)) & mask
    assert mp.kmer_hash(0, k) == h


def test_hash_is_invertible():
    k = 6
    values = {mp.kmer_hash(c, k) for c in range(1 << 2 * k)}
    assert len(values) == 1 << 2 * k


# minimizers

def test_minimizers_equal_kmers_tie_to_smallest_position():
    read = seq.from_string("A" * 12)
    h = spec_hash(0, 10)
    assert mp.minimizers(read, 10, 1) == [(h, 9, 0), (h, 10, 0), (h, 11, 0)]
    assert mp.minimizers(read, 10, 2) == [(h, 9, 0), (h, 10, 0)]
    assert mp.minimizers(read, 10, 3) == [(h, 9, 0)]
    assert mp.minimizers(read, 10, 32) == [(h, 9, 0)]


def test_minimizer_strands():
    assert mp.minimizers(seq.from_string("T" * 10), 10, 1) == [(spec_hash(0, 10), 9, 1)]
    palindrome = seq.from_string("AAAAATTTTT")
    fwd, rev = kmer_values(palindrome, 10, 9)
    assert fwd == rev
    assert mp.minimizers(palindrome, 10, 1) == [(spec_hash(fwd, 10), 9, 0)]


def test_minimizers_short_reads():
    assert mp.minimizers(seq.from_string("ACGTACGTA"), 10, 1) == []
    assert mp.minimizers(seq.from_string("ACGTANGTACGT"), 10, 1) == []
    assert mp.minimizers(np.zeros(0, dtype=np.uint8), 10, 3) == []

    # two k-mers, fewer than w: one window over both
    read = seq.from_string("ACGGTCATTGC")
    hashes = [spec_hash(min(kmer_values(read, 10, i)), 10) for i in (9, 10)]
    best = 9 if hashes[0] <= hashes[1] else 10
    assert [m.pos for m in mp.minimizers(read, 10, 5)] == [best]


def test_minimizers_restart_after_n():
    rng = np.random.default_rng(3)
    read = seq.random_dna(rng, 40)
    read[5] = seq.N
    found = mp.minimizers(read, 10, 1)
    assert [m.pos for m in found] == list(range(15, 40))
    read[20] = seq.N
    # segments [15, 19] and [30, 39], the first shorter than w = 8
    found = [m.pos for m in mp.minimizers(read, 10, 8)]
    assert found == [m[1] for m in slow_minimizers(read, 10, 8)]
    assert sum(1 for p in found if p < 20) == 1
    assert all(p < 20 or p >= 30 for p in found)


def test_minimizers_against_windows_one_by_one():
    rng = np.random.default_rng(4)
    for trial in range(30):
        n = int(rng.integers(1, 120))
        read = rng.integers(0, 4, size=n).astype(np.uint8)
        if trial % 3 == 0:
            read[rng.random(n) < 0.04] = seq.N
        if trial % 5 == 1:
            read = np.tile(read[:7], 20)[:n]
        k = int(rng.integers(10, 29))
        w = int(rng.integers(1, 33))
        assert [tuple(m) for m in mp.minimizers(read, k, w)] == slow_minimizers(read, k, w), (trial, k, w)


# header and layouts

def test_header_bytes():
    h = mp.IndexHeader(ref_addr=0x1122334455667788, ref_len=0xA0B0C0D0, ref_enc=0xF1, k=21, w=11, bits=24,
                       bucket_addr=0x0102030405060708, pos_addr=0x1112131415161718, repeat_limit=0xBEEF,
                       max_gap=0x1234, max_dist=0x5678, wlin=0x9A, wlog=0xBC, min_score=-2, min_anchors=7,
                       chains=3, margin=0x4321)
    data = mp.pack_header(h)
    assert len(data) == 64
    assert data[0:8] == (0x1122334455667788).to_bytes(8, "little")
    assert data[8:12] == (0xA0B0C0D0).to_bytes(4, "little")
    assert list(data[12:16]) == [0xF1, 21, 11, 24]
    assert data[16:24] == (0x0102030405060708).to_bytes(8, "little")
    assert data[24:32] == (0x1112131415161718).to_bytes(8, "little")
    assert data[32:34] == (0xBEEF).to_bytes(2, "little")
    assert data[34:36] == (0x1234).to_bytes(2, "little")
    assert data[36:38] == (0x5678).to_bytes(2, "little")
    assert list(data[38:40]) == [0x9A, 0xBC]
    assert data[40:42] == b"\xfe\xff"
    assert list(data[42:44]) == [7, 3]
    assert data[44:46] == (0x4321).to_bytes(2, "little")
    assert data[46:] == bytes(18)
    assert mp.unpack_header(data + b"\xff") == h
    assert mp.unpack_header(data[:46] + b"\xa5" * 18) == h


def test_header_ranges():
    good = mp.IndexHeader(ref_len=1000, k=15, w=10, bits=14, repeat_limit=10, max_gap=0, max_dist=1,
                          min_anchors=1, chains=1, margin=32)
    assert mp.header_status(good, 64) is None
    assert mp.header_status(mp.pack_header(good), 64) is None
    bad = defs.ST_BAD_INDEX
    cases = [
        ("ref_len", 0, bad), ("ref_len", (1 << 32) - 1, None),
        ("k", 9, bad), ("k", 10, None), ("k", 28, None), ("k", 29, bad),
        ("w", 0, bad), ("w", 1, None), ("w", 32, None), ("w", 33, bad),
        ("bits", 7, bad), ("bits", 8, None), ("bits", 28, None), ("bits", 29, bad),
        ("repeat_limit", 0, bad), ("repeat_limit", 65535, None),
        ("max_gap", 65535, None), ("max_dist", 0, bad), ("max_dist", 65535, None),
        ("min_anchors", 0, bad), ("min_anchors", 255, None),
        ("chains", 0, bad), ("chains", 4, None), ("chains", 5, bad),
        ("margin", 0, None), ("margin", 33, bad),
        ("wlin", 255, None), ("wlog", 255, None), ("min_score", -32768, None), ("ref_enc", 0xFE, None),
    ]
    for name, value, expected in cases:
        h = mp.IndexHeader(**dict(vars(good), **{name: value}))
        assert mp.header_status(h, 64) == expected, (name, value)

    # bits at most 2k, margin against the band width
    assert mp.header_status(mp.IndexHeader(**dict(vars(good), k=10, bits=20)), 64) is None
    assert mp.header_status(mp.IndexHeader(**dict(vars(good), k=10, bits=21)), 64) == bad
    assert mp.header_status(mp.IndexHeader(**dict(vars(good), margin=3)), 7) is None
    assert mp.header_status(mp.IndexHeader(**dict(vars(good), margin=4)), 7) == bad
    assert mp.header_status(mp.IndexHeader(**dict(vars(good), margin=0)), 1) is None


def test_map_layout():
    for chains in range(1, 5):
        assert mp.map_layout(0x1000, 64 * chains - 1, chains, False) is None
        assert mp.map_layout(0x1000, 64 * chains, chains, False) == (
            [0x1000 + 64 * c for c in range(chains)], [0x1000 + 64 * chains] * chains, 0)
        assert mp.map_layout(0x1000, 68 * chains - 1, chains, True) is None
        records, shares, words = mp.map_layout(0x1000, 68 * chains, chains, True)
        assert words == 1
        assert shares == [0x1000 + 64 * chains + 4 * c for c in range(chains)]
    records, shares, words = mp.map_layout(0x2000, 64 * 3 + 4 * 100 + 3, 3, True)
    assert words == 33
    assert shares == [0x2000 + 192, 0x2000 + 192 + 132, 0x2000 + 192 + 264]
    assert records == [0x2000, 0x2040, 0x2080]


def test_bank_words():
    anchor = mp.Anchor(1, 0xDEADBEEF, 0xABCD)
    word = mp.anchor_word(anchor)
    assert word == 0xABCD | 0xDEADBEEF << 16 | 1 << 48
    assert mp.unpack_anchor_word(word) == anchor
    assert mp.dp_word(0xFFFFF, -1) == 0xFFFFF
    assert mp.dp_word(17, 4095) == 17 | 4095 << 20 | 1 << 32
    assert mp.unpack_dp_word(mp.dp_word(17, 4095)) == (17, 4095)
    assert mp.unpack_dp_word(mp.dp_word(99, -1)) == (99, -1)
    assert mp.unpack_dp_word(mp.dp_word(99, 0)) == (99, 0)


def test_chain_record_bytes():
    chain = mp.Chain(1, 0x01020304, 0x0506, 0x11121314, 0x1516, -5, 0x0708)
    window = mp.Window(0x21222324, 0x2526, 0x2728, True, False)
    half = mp.chain_half(chain, window, 3, 0x31323334)
    assert len(half) == 32
    assert half[0:4] == (0x21222324).to_bytes(4, "little")
    assert half[4:6] == (0x2526).to_bytes(2, "little")
    assert half[6:8] == (0x2728).to_bytes(2, "little")
    assert half[8:12] == (0x01020304).to_bytes(4, "little")
    assert half[12:14] == (0x0506).to_bytes(2, "little")
    assert half[14:16] == (0x1516).to_bytes(2, "little")
    assert half[16:20] == (0x11121314).to_bytes(4, "little")
    assert half[20:24] == (-5 & 0xFFFFFFFF).to_bytes(4, "little")
    assert half[24:26] == (0x0708).to_bytes(2, "little")
    assert half[26] == 0b011
    assert half[27] == 3
    assert half[28:32] == (0x31323334).to_bytes(4, "little")
    assert mp.unpack_chain_half(half)["score"] == -5


# index and lookup

def test_index_layout():
    rng = np.random.default_rng(5)
    reference = seq.random_dna(rng, 3000)
    k, w, bits = 12, 4, 9
    buckets, positions = mp.build_index(reference, k, w, bits)
    assert len(buckets) == 8 << bits
    expected = {(m.pos, m.hash, m.strand) for m in mp.minimizers(reference, k, w)}
    assert len(positions) == 8 * len(expected)
    seen = set()
    running = 0
    for v in range(1 << bits):
        offset, count = mp.bucket_entry(buckets, v)
        assert offset == running
        running += count
        previous = -1
        for e in range(offset, offset + count):
            r, key, strand = mp.position_entry(positions, e)
            h = [x for x in expected if x[0] == r][0][1]
            assert h % (1 << bits) == v and key == (h >> bits) % (1 << 31)
            assert r > previous
            previous = r
            seen.add((r, h, strand))
    assert seen == expected

    # other orders hold the same entries per bucket
    for order in ("reverse", np.random.default_rng(6)):
        other_buckets, other_positions = mp.build_index(reference, k, w, bits, order=order)
        assert other_buckets == buckets
        for v in range(1 << bits):
            offset, count = mp.bucket_entry(buckets, v)
            mine = {mp.position_entry(positions, e) for e in range(offset, offset + count)}
            theirs = {mp.position_entry(other_positions, e) for e in range(offset, offset + count)}
            assert mine == theirs


@pytest.mark.parametrize("minus", [False, True])
def test_lookup_finds_true_positions(minus):
    rng = np.random.default_rng(7 + minus)
    reference = seq.random_dna(rng, 20000)
    k, w, bits = 15, 5, 16
    h = header_for(reference, k, w, bits)
    buckets, positions = mp.build_index(reference, k, w, bits)
    for _ in range(10):
        length = int(rng.integers(40, 400))
        start = int(rng.integers(0, len(reference) - length))
        piece = reference[start:start + length]
        read = seq.revcomp(piece) if minus else piece
        mins = mp.minimizers(read, k, w)
        anchors, truncated = mp.lookup(mins, length, k, h, buckets, positions)
        assert not truncated
        true = {(int(minus), start + q, q) for q in range(k - 1, length)}
        hits = set(anchors) & true
        assert len(hits) == len(mins)
        for m in mins:
            q = length + k - 2 - m.pos if minus else m.pos
            assert (int(minus), start + q, q) in hits


def test_lookup_arrival_order_and_filters():
    n, k, bits = 300, 12, 8
    mins = [mp.Minimizer(0x5 | 0x77 << bits, 20, 0), mp.Minimizer(0x9 | 0x12 << bits, 30, 1),
            mp.Minimizer(0x5 | 0x78 << bits, 40, 1)]
    buckets = [(0, 0)] * (1 << bits)
    buckets[0x5] = (0, 4)
    buckets[0x9] = (4, 2)
    entries = [(500, 0x77, 0), (400, 0x78, 1), (1000, 0x77, 1), (300, 0x77, 1), (700, 0x12, 0), (701, 0x13, 0)]
    bucket_bytes, position_bytes = tables(buckets, entries)
    h = mp.IndexHeader(ref_len=1000, k=k, bits=bits, repeat_limit=4)
    anchors, truncated = mp.lookup(mins, n, k, h, bucket_bytes, position_bytes)
    # r = 1000 is past the reference, and key 0x13 differs
    assert anchors == [mp.Anchor(0, 500, 20), mp.Anchor(1, 300, n + k - 2 - 20), mp.Anchor(1, 700, n + k - 2 - 30),
                       mp.Anchor(0, 400, 40)]
    assert not truncated

    # a bucket above the repeat limit gives no hit
    h.repeat_limit = 3
    anchors, _ = mp.lookup(mins, n, k, h, bucket_bytes, position_bytes)
    assert anchors == [mp.Anchor(1, 700, n + k - 2 - 30)]


def test_lookup_anchor_limit():
    n, k, bits = 100, 12, 8
    key = 0x4321
    for total, hits, truncated in ((4096, 4096, False), (4097, 4096, True), (5000, 4096, True)):
        buckets = [(0, 0)] * (1 << bits)
        buckets[1] = (0, total)
        entries = [(e, key, e & 1) for e in range(total)]
        bucket_bytes, position_bytes = tables(buckets, entries)
        h = mp.IndexHeader(ref_len=1 << 20, k=k, bits=bits, repeat_limit=65535)
        anchors, flag = mp.lookup([mp.Minimizer(1 | key << bits, 50, 0)], n, k, h, bucket_bytes, position_bytes)
        assert (len(anchors), flag) == (hits, truncated)
        assert [a.r for a in anchors] == list(range(hits))

    # the 4,097th hit comes from a second minimizer
    buckets = [(0, 0)] * (1 << bits)
    buckets[1] = (0, 4096)
    buckets[2] = (4096, 1)
    entries = [(e, key, 0) for e in range(4097)]
    bucket_bytes, position_bytes = tables(buckets, entries)
    mins = [mp.Minimizer(1 | key << bits, 50, 0), mp.Minimizer(2 | key << bits, 60, 0)]
    anchors, flag = mp.lookup(mins, n, k, h, bucket_bytes, position_bytes)
    assert len(anchors) == 4096 and flag
    anchors, flag = mp.lookup(mins[:1], n, k, h, bucket_bytes, position_bytes)
    assert len(anchors) == 4096 and not flag


def test_sort_is_stable():
    rng = np.random.default_rng(9)
    anchors = [mp.Anchor(int(rng.integers(0, 2)), int(rng.integers(0, 5)), int(rng.integers(0, 3)))
               for _ in range(300)]
    ordered = mp.sort_anchors(anchors)
    keys = [mp.anchor_word(a) for a in ordered]
    assert keys == sorted(keys)
    for key in set(keys):
        original = [id(a) for a in anchors if mp.anchor_word(a) == key]
        result = [id(a) for a in ordered if mp.anchor_word(a) == key]
        assert original == result
    assert mp.sort_anchors([mp.Anchor(1, 0, 0), mp.Anchor(0, 9, 9), mp.Anchor(0, 9, 1)]) == [
        mp.Anchor(0, 9, 1), mp.Anchor(0, 9, 9), mp.Anchor(1, 0, 0)]


# chaining

def test_gap_cost():
    assert mp.gap_cost(0, 255, 255) == 0
    assert mp.gap_cost(1, 64, 2) == 1 + 1
    assert mp.gap_cost(7, 10, 3) == 70 // 64 + 9 // 2
    assert mp.gap_cost(8, 10, 3) == 80 // 64 + 12 // 2
    assert mp.gap_cost(65535, 255, 255) == (255 * 65535) // 64 + (255 * 16) // 2


def test_chain_dp_by_hand():
    anchors = [mp.Anchor(0, 100, 20), mp.Anchor(0, 110, 30), mp.Anchor(0, 125, 45)]
    assert mp.chain_dp(anchors, 15, 100, 10, 0, 0) == ([15, 25, 40], [-1, 0, 1])

    # equal scores go to the larger index
    anchors = [mp.Anchor(0, 100, 10), mp.Anchor(0, 100, 11), mp.Anchor(0, 120, 30)]
    assert mp.chain_dp(anchors, 15, 100, 10, 0, 0) == ([15, 15, 30], [-1, -1, 1])

    # a candidate must beat k, and distance, gap and strand limits apply
    anchors = [mp.Anchor(0, 100, 10), mp.Anchor(0, 130, 40)]
    assert mp.chain_dp(anchors, 15, 100, 0, 0, 0) == ([15, 30], [-1, 0])
    assert mp.chain_dp(anchors, 15, 29, 0, 0, 0) == ([15, 15], [-1, -1])
    anchors = [mp.Anchor(0, 100, 10), mp.Anchor(0, 130, 41)]
    assert mp.chain_dp(anchors, 15, 100, 0, 0, 0) == ([15, 15], [-1, -1])
    # beta(1) = (64 >> 6) + (28 >> 1) = 15 leaves 15 + 15 - 15, not above k
    assert mp.chain_dp(anchors, 15, 100, 1, 64, 28) == ([15, 15], [-1, -1])
    assert mp.chain_dp(anchors, 15, 100, 1, 64, 26) == ([15, 16], [-1, 0])
    anchors = [mp.Anchor(0, 100, 10), mp.Anchor(1, 130, 40)]
    assert mp.chain_dp(anchors, 15, 100, 10, 0, 0) == ([15, 15], [-1, -1])


def test_chain_dp_window_of_64():
    # 63 anchors between reach back to anchor 0, 64 do not
    for between in (63, 64):
        anchors = [mp.Anchor(0, 100 + 2 * i, 10 + 2 * i) for i in range(3)]
        anchors[1:1] = [mp.Anchor(0, 101, 50) for _ in range(between)]
        f, pred = mp.chain_dp(anchors, 15, 1000, 1000, 0, 0)
        assert pred[1:between + 1] == [0] * between
        assert (f[between + 1], pred[between + 1]) == ((17, 0) if between == 63 else (15, -1))
        assert pred[between + 2] == between + 1


def random_anchor_set(rng, count):
    anchors = []
    while len(anchors) < count:
        strand = int(rng.integers(0, 2))
        r = int(rng.integers(0, 3000))
        q = int(rng.integers(0, 1000))
        for _ in range(int(rng.integers(1, 30))):
            anchors.append(mp.Anchor(strand, r, q))
            step = int(rng.integers(1, 40))
            r += step + int(rng.integers(-3, 4)) * (rng.random() < 0.3)
            q += step
        for _ in range(int(rng.integers(0, 10))):
            anchors.append(mp.Anchor(int(rng.integers(0, 2)), int(rng.integers(0, 3000)),
                                     int(rng.integers(0, 1000))))
    return mp.sort_anchors(anchors[:count])


def test_chain_dp_against_brute():
    rng = np.random.default_rng(11)
    settings = [(15, 5000, 500, 6, 2), (10, 40, 3, 0, 0), (28, 65535, 65535, 255, 255), (12, 30, 0, 255, 0),
                (20, 200, 10, 0, 255), (15, 1, 0, 6, 2)]
    for trial in range(24):
        k, max_dist, max_gap, wlin, wlog = settings[trial % len(settings)]
        anchors = random_anchor_set(rng, int(rng.integers(1, 400)))
        fast = mp.chain_dp(anchors, k, max_dist, max_gap, wlin, wlog)
        assert fast == mp.chain_dp_brute(anchors, k, max_dist, max_gap, wlin, wlog), trial
        f, pred = fast
        assert all(k <= value < 1 << 17 for value in f)
        assert all(-1 <= p < i and (p < 0 or i - p <= 64) for i, p in enumerate(pred))


def test_chain_ends():
    assert mp.chain_ends([-1, 0, 1, 1, 3]) == [2, 4]
    assert mp.chain_ends([-1, -1, -1]) == [0, 1, 2]
    assert mp.chain_ends([]) == []


def test_pick_chains_stop_before_used():
    anchors = [mp.Anchor(0, 100 + 10 * i, 10 * i) for i in range(5)]
    f = [15, 30, 45, 40, 50]
    pred = [-1, 0, 1, 1, 3]
    chains = mp.pick_chains(anchors, f, pred, 4, 10, 1)
    assert chains == [mp.Chain(0, 100, 0, 140, 40, 50, 4), mp.Chain(0, 120, 20, 120, 20, 15, 1)]
    assert mp.pick_chains(anchors, f, pred, 4, 16, 1) == chains[:1]
    assert mp.pick_chains(anchors, f, pred, 4, 10, 2) == chains[:1]
    assert mp.pick_chains(anchors, f, pred, 1, 10, 1) == chains[:1]

    # a rejected chain keeps its marks, so the next walk stops before them
    anchors = [mp.Anchor(0, 100 + 10 * i, 10 * i) for i in range(6)]
    f = [15, 25, 35, 100, 50, 90]
    pred = [-1, 0, 1, 1, 2, 4]
    assert mp.pick_chains(anchors, f, pred, 4, 10, 4) == []
    assert mp.pick_chains(anchors, f, pred, 4, 10, 3) == [mp.Chain(0, 100, 0, 130, 30, 100, 3),
                                                         mp.Chain(0, 120, 20, 150, 50, 65, 3)]


def test_pick_chains_negative_score_and_ties():
    anchors = [mp.Anchor(1, 200 + i, 10 + i) for i in range(4)]
    f = [40, 20, 20, 20]
    pred = [-1, 0, 0, 0]
    chains = mp.pick_chains(anchors, f, pred, 4, -32768, 1)
    assert [c.r1 for c in chains] == [201, 202, 203]
    assert [c.score for c in chains] == [20, -20, -20]
    assert chains[0].strand == 1


def test_pick_chains_tries_sixteen_ends():
    anchors = [mp.Anchor(0, 10 * i, 10 * i) for i in range(20)]
    f = [100] * 16 + [15, 30, 15, 15]
    pred = [-1] * 17 + [16, -1, -1]
    assert mp.pick_chains(anchors, f, pred, 4, 0, 2) == []
    f[0] = 10
    assert mp.pick_chains(anchors, f, pred, 4, 0, 2) == [mp.Chain(0, 160, 160, 170, 170, 30, 2)]


# windows

def test_extension_window():
    chain = mp.Chain(0, 1000, 20, 1200, 220, 0, 2)
    assert mp.extension_window(chain, 300, 10, 100000) == mp.Window(970, 320, 0, False, False)

    # start clipped with the chain right of diagonal 0
    chain = mp.Chain(0, 15, 20, 215, 220, 0, 2)
    assert mp.extension_window(chain, 300, 10, 100000) == mp.Window(0, 215 + 79 + 10 + 1, 5, True, False)
    chain = mp.Chain(0, 25, 20, 225, 220, 0, 2)
    assert mp.extension_window(chain, 300, 10, 100000) == mp.Window(0, 225 + 79 + 10 + 1, 0, True, False)

    # end clipped at the reference
    chain = mp.Chain(1, 800, 20, 980, 200, 0, 2)
    assert mp.extension_window(chain, 300, 16, 1000) == mp.Window(764, 236, 0, False, True)
    assert mp.extension_window(chain, 300, 16, 1096) == mp.Window(764, 332, 0, False, False)
    assert mp.extension_window(chain, 300, 16, 1095) == mp.Window(764, 331, 0, False, True)

    # both ends
    chain = mp.Chain(1, 5, 40, 90, 130, 0, 2)
    assert mp.extension_window(chain, 200, 8, 100) == mp.Window(0, 100, 35, True, True)

    # 65,535 symbols at most
    chain = mp.Chain(0, 100000, 0, 160000, 60000, 0, 2)
    assert mp.extension_window(chain, 65535, 32, 1 << 30) == mp.Window(99968, 65535, 0, False, True)
    chain = mp.Chain(1, 10, 30, 60000, 60020, 0, 2)
    assert mp.extension_window(chain, 65535, 32, 1 << 30) == mp.Window(0, 65535, 20, True, True)


# map jobs

def pack_read(symbols, four_bit, offset):
    return seq.encode_4bit(symbols, offset) if four_bit else seq.encode_2bit(symbols, offset)


def fetch(memory, address, count):
    return bytes(memory.get(address + i, 0) for i in range(count))


def place(memory, address, data):
    for i, byte in enumerate(data):
        memory[address + i] = byte


def map_read_case(rng, reference, minus, four_bit, start, length, before=0, after=0, rate=0.03):
    # a mutated piece with random overhangs, in the read's strand
    forward = np.concatenate((seq.random_dna(rng, before), mutate(rng, reference[start:start + length], rate),
                              seq.random_dna(rng, after)))
    read = seq.revcomp(forward) if minus else forward
    if four_bit and rng.random() < 0.5:
        read[int(rng.integers(0, len(read)))] = seq.N
    return read


@pytest.mark.parametrize("four_bit", [False, True])
def test_map_job_extension_symbols(four_bit):
    rng = np.random.default_rng(21 + four_bit)
    reference = seq.random_dna(rng, 6000)
    k, w, bits = 13, 6, 12
    buckets, positions = mp.build_index(reference, k, w, bits)
    prof = profile.dna_profile(2, -4, 4, 2, band_width=32)
    ref_addr = 0x40000 + 3
    h = header_for(reference, k, w, bits, ref_addr=ref_addr, ref_enc=int(four_bit), margin=16, chains=2,
                   min_score=20, min_anchors=2)
    memory = {}
    place(memory, ref_addr, pack_read(reference, four_bit, 0))

    strands = set()
    shifted = set()
    clips = 0
    cases = [(False, 500, 300), (True, 2000, 250), (False, 0, 200), (True, 0, 200), (False, 5850, 150),
             (True, 5800, 200), (False, 3000, 1), (True, 4000, 12)]
    for index, (minus, start, length) in enumerate(cases):
        # four-bit reads ignore bit 17 of the offset
        offset = int(rng.integers(0, 4))
        stored_offset = offset & 1 if four_bit else offset
        before = 30 if start == 0 else 0
        after = 40 if start + length >= len(reference) else 0
        read = map_read_case(rng, reference, minus, four_bit, start, length, before, after)
        qaddr = 0x1000 + 0x1000 * index + 5
        place(memory, qaddr, pack_read(read, four_bit, stored_offset))
        desc = host.Descriptor(cookie=0x100 + index, qaddr=qaddr, raddr=0x80000, rsize=64 * 2 + 4 * 2 * 600,
                               qlen=len(read), mode=defs.MODE_MAP, cigar=True, slot=2, qenc=int(four_bit),
                               qoff=offset)
        stored = fetch(memory, qaddr, seq.packed_bytes(len(read), four_bit, stored_offset))
        expected = mp.expected_map_job(desc, h, stored, reference, buckets, positions, prof, 9, 40 + index, 3)
        entry = expected.completion
        assert entry["status"] == defs.ST_OK
        assert entry["gen"] == 9 and entry["sqidx"] == 40 + index and entry["queue"] == 3
        assert entry["words"] == len(expected.records) == len(expected.descriptors)
        if length >= 100:
            assert entry["words"] >= 1, (index, entry)
        else:
            assert entry["words"] == 0 and entry["flags"] & defs.FLAG_NO_CHAIN

        for chain, window, ext in zip(expected.mapping.chains, expected.mapping.windows, expected.descriptors):
            strands.add(chain.strand)
            clips += window.clip_start or window.clip_end
            if window.qoff:
                shifted.add(chain.strand)
            assert ext.mode == defs.MODE_LOCAL and ext.qrc == bool(chain.strand) and ext.cigar
            assert ext.qenc == int(four_bit) and ext.tenc == int(four_bit) and ext.slot == 2
            assert ext.qlen == len(read) - window.qoff and ext.tlen == window.tlen
            query_bytes = fetch(memory, ext.qaddr, host.stored_bytes(ext, "query"))
            target_bytes = fetch(memory, ext.taddr, host.stored_bytes(ext, "target"))
            query = host.aligned_query(ext, host.decode_sequence(ext, "query", query_bytes))
            target = host.decode_sequence(ext, "target", target_bytes)
            in_strand = seq.revcomp(read) if chain.strand else read
            assert np.array_equal(query, in_strand[window.qoff:])
            assert np.array_equal(target, reference[window.ws:window.ws + window.tlen])
            # the chain's anchors lie in the window at the margin's diagonal or left of it
            assert chain.r0 - window.ws - (chain.q0 - window.qoff) <= h.margin
    assert strands == shifted == {0, 1}
    assert clips >= 4


def test_map_job_records_and_completion():
    rng = np.random.default_rng(31)
    reference = seq.random_dna(rng, 8000)
    k, w, bits = 15, 5, 14
    buckets, positions = mp.build_index(reference, k, w, bits)
    prof = profile.dna_profile(2, -4, 4, 2)
    h = header_for(reference, k, w, bits, chains=3, min_score=25, min_anchors=3, margin=20)

    # a read made of two pieces keeps two chains
    read = np.concatenate((reference[1000:1200], seq.revcomp(reference[5000:5150])))
    raddr = 0x9000
    rsize = 64 * 3 + 4 * 3 * 10
    desc = host.Descriptor(cookie=0xC0FFEE, qaddr=0x100, raddr=raddr, rsize=rsize, qlen=len(read),
                           mode=defs.MODE_MAP, cigar=True, slot=5)
    expected = mp.expected_map_job(desc, h, read, reference, buckets, positions, prof, [0, 0, 0, 0, 0, 4, 0, 0],
                                   17, 6)
    entry = expected.completion
    chains = expected.mapping.chains
    assert entry["status"] == defs.ST_OK and entry["gen"] == 4
    assert len(chains) >= 2 and entry["words"] == len(chains)
    assert {c.strand for c in chains} == {0, 1}
    assert entry["tstart"] == len(expected.mapping.minimizers)
    assert entry["tend"] == len(expected.mapping.anchors_arrival)
    assert (entry["qstart"], entry["qend"], entry["engine"]) == (0, 0, 0)
    records, shares, share_words = mp.map_layout(raddr, rsize, 3, True)
    assert share_words == 10
    best = 0
    for index, (address, data) in enumerate(expected.records):
        assert address == records[index] and len(data) == 64
        half, result = mp.unpack_record(data)
        chain = chains[index]
        assert (half["r0"], half["q0"], half["r1"], half["q1"]) == (chain.r0, chain.q0, chain.r1, chain.q1)
        assert (half["index"], half["words"], half["flags"] & 1) == (index, 10, chain.strand)
        assert result["cookie"] == 0xC0FFEE and result["sqidx"] == 17 and result["queue"] == 6
        assert result["slot"] == 5 and result["gen"] == 4 and result["phase"] == 0
        job = expected.extensions[index].completion
        assert (result["score"], result["status"], result["words"]) == (job["score"], job["status"], job["words"])
        if result["status"] == defs.ST_OK:
            best = max(best, result["score"])
    assert entry["score"] == best > 0

    # every CIGAR ends at the end of its share
    for address, words in expected.cigar:
        index = [i for i, share in enumerate(shares) if share <= address < share + 40][0]
        assert address + 4 * len(words) == shares[index] + 40


def test_map_job_statuses():
    rng = np.random.default_rng(41)
    reference = seq.random_dna(rng, 3000)
    k, w, bits = 15, 5, 12
    buckets, positions = mp.build_index(reference, k, w, bits)
    prof = profile.dna_profile(2, -4, 4, 2, band_width=16)
    h = header_for(reference, k, w, bits, chains=2, margin=8)
    read = reference[100:300]
    base = dict(cookie=1, qaddr=0, raddr=0x1000, rsize=64 * 2 + 8, qlen=len(read), mode=defs.MODE_MAP,
                cigar=True, slot=1)

    def run(generation=3, header=h, build=None, prof=prof, **changes):
        desc = host.Descriptor(**dict(base, **changes))
        return mp.expected_map_job(desc, header, read, reference, buckets, positions, prof, generation, 0, 0,
                                   build=build).completion

    assert run()["status"] == defs.ST_OK
    assert run(protein=True)["status"] == defs.ST_BAD_MODE
    assert run(qlen=0)["status"] == defs.ST_BAD_LENGTH
    assert run(generation=0)["status"] == defs.ST_BAD_PROFILE
    assert run(raddr=0x1010)["status"] == defs.ST_BAD_BUFFER
    assert run(rsize=63, cigar=False)["status"] == defs.ST_BAD_BUFFER
    assert run(cigar=True, build=host.Build(traceback=False))["status"] == defs.ST_UNSUPPORTED
    assert run(generation=0)["gen"] == 0

    bad = mp.IndexHeader(**dict(vars(h), margin=9))
    entry = run(header=bad)
    assert (entry["status"], entry["gen"]) == (defs.ST_BAD_INDEX, 3)
    assert run(header=mp.pack_header(h))["status"] == defs.ST_OK
    assert run(rsize=64 * 2 + 7)["status"] == defs.ST_BAD_BUFFER
    assert run(rsize=64 * 2, cigar=False)["status"] == defs.ST_OK
    # the header is checked before the buffer
    assert run(header=bad, rsize=64)["status"] == defs.ST_BAD_INDEX

    adaptive = profile.dna_profile(2, -4, 4, 2, band_width=16, adaptive=True)
    entry = run(prof=adaptive, build=host.Build(adaptive=False))
    assert entry["status"] == defs.ST_UNSUPPORTED
    assert (entry["score"], entry["tstart"], entry["tend"], entry["words"], entry["flags"]) == (0, 0, 0, 0, 0)
    # a read that keeps no chain never starts an extension
    entry = run(prof=adaptive, build=host.Build(adaptive=False), qlen=10)
    assert entry["status"] == defs.ST_OK and entry["flags"] == defs.FLAG_NO_CHAIN

    # below the profile's minimum the record keeps the extension's status
    strict = profile.dna_profile(2, -4, 4, 2, band_width=16, min_score=1000)
    expected = mp.expected_map_job(host.Descriptor(**base), h, read, reference, buckets, positions, strict, 3, 0,
                                   0)
    assert expected.completion["status"] == defs.ST_OK and expected.completion["score"] == 0
    assert expected.records
    assert all(mp.unpack_record(data)[1]["status"] == defs.ST_BELOW_MIN for _, data in expected.records)


def test_map_job_truncated_flag():
    rng = np.random.default_rng(51)
    unit = seq.random_dna(rng, 40)
    reference = np.tile(unit, 400)
    k, w, bits = 12, 3, 10
    buckets, positions = mp.build_index(reference, k, w, bits)
    h = header_for(reference, k, w, bits, repeat_limit=65535, chains=1, margin=4, max_dist=50)
    read = np.tile(unit, 5)
    desc = host.Descriptor(cookie=1, raddr=0x1000, rsize=64, qlen=len(read), mode=defs.MODE_MAP)
    prof = profile.dna_profile(2, -4, 4, 2, band_width=16)
    expected = mp.expected_map_job(desc, h, read, reference, buckets, positions, prof, 1, 0, 0)
    assert expected.mapping.truncated
    assert expected.completion["tend"] == 4096
    assert expected.completion["flags"] & defs.FLAG_TRUNCATED


def test_map_read_speed():
    rng = np.random.default_rng(61)
    reference = seq.random_dna(rng, 300000)
    k, w, bits = 15, 10, 18
    start = time.perf_counter()
    buckets, positions = mp.build_index(reference, k, w, bits)
    read = mutate(rng, reference[100000:100000 + 70000], 0.01)[:65535]
    h = header_for(reference, k, w, bits, repeat_limit=100)
    mins = mp.minimizers(read, k, w)
    mp.lookup(mins, len(read), k, h, buckets, positions)
    result = mp.map_read(read, h, buckets, positions)
    assert time.perf_counter() - start < 5.0
    assert result.truncated and len(result.anchors_sorted) == 4096
    assert result.chains[0].strand == 0


def test_chain_dp_on_mapped_reads():
    rng = np.random.default_rng(71)
    reference = seq.random_dna(rng, 20000)
    repeat = seq.random_dna(rng, 300)
    for start in range(2000, 20000, 3000):
        copy = mutate(rng, repeat, 0.02)[:300]
        reference[start:start + len(copy)] = copy
    k, w, bits = 12, 4, 14
    buckets, positions = mp.build_index(reference, k, w, bits)
    h = header_for(reference, k, w, bits, max_gap=20, max_dist=200, wlin=40, wlog=7)
    for start, minus in ((1900, False), (8000, True), (13950, False)):
        read = mutate(rng, reference[start:start + 500], 0.05)
        if minus:
            read = seq.revcomp(read)
        result = mp.map_read(read, h, buckets, positions)
        args = (result.anchors_sorted, k, h.max_dist, h.max_gap, h.wlin, h.wlog)
        assert (result.f, result.pred) == mp.chain_dp_brute(*args)
        assert result.chains and result.chains[0].strand == int(minus)
        # chain scores follow from f along the walk
        for chain in result.chains:
            end = [i for i, a in enumerate(result.anchors_sorted) if (a.strand, a.r, a.q) ==
                   (chain.strand, chain.r1, chain.q1)][0]
            assert chain.score <= result.f[end]


def test_chain_dp_largest_f():
    k = 28
    anchors = [mp.Anchor(0, 1000 + 30 * i, 30 * i) for i in range(4096)]
    f, pred = mp.chain_dp(anchors, k, 100, 0, 0, 0)
    assert f[-1] == 4096 * k and pred[-1] == 4094
    assert mp.unpack_dp_word(mp.dp_word(f[-1], pred[-1])) == (f[-1], pred[-1])
    chains = mp.pick_chains(anchors, f, pred, 4, 0, 1)
    assert chains == [mp.Chain(0, 1000, 0, 1000 + 30 * 4095, 30 * 4095, 4096 * k, 4096)]


def test_map_job_cigar_shares():
    rng = np.random.default_rng(81)
    reference = seq.random_dna(rng, 4000)
    k, w, bits = 13, 5, 12
    buckets, positions = mp.build_index(reference, k, w, bits)
    prof = profile.dna_profile(2, -4, 4, 2, band_width=32)
    h = header_for(reference, k, w, bits, chains=2, margin=12, min_anchors=2, ref_enc=1)
    read = np.concatenate((mutate(rng, reference[300:600], 0.05), seq.revcomp(mutate(rng, reference[2500:2800],
                                                                                       0.05))))
    for words in (1, 3, 200):
        rsize = 64 * 2 + 4 * 2 * words
        desc = host.Descriptor(cookie=5, raddr=0x4000, rsize=rsize, qlen=len(read), mode=defs.MODE_MAP,
                               cigar=True, slot=0)
        packed = seq.encode_4bit(reference)
        expected = mp.expected_map_job(desc, h, read, packed, buckets, positions, prof, 2, 0, 0)
        assert expected.completion["status"] == defs.ST_OK
        assert len(expected.records) == 2
        _, shares, share_words = mp.map_layout(0x4000, rsize, 2, True)
        assert share_words == words
        placed = dict(expected.cigar)
        for index, (_, data) in enumerate(expected.records):
            half, result = mp.unpack_record(data)
            job = expected.extensions[index]
            window = expected.mapping.windows[index]
            chain = expected.mapping.chains[index]
            need = len(job.cigar_words)
            assert result["words"] == need > 1
            status = defs.ST_OK if need <= words else defs.ST_CIGAR_OVERFLOW
            assert result["status"] == status
            kept = job.cigar_words[-words:]
            first = shares[index] + 4 * (words - len(kept))
            assert placed[first] == kept

            # the whole CIGAR rescores to the extension's result
            query = (seq.revcomp(read) if chain.strand else read)[window.qoff:]
            target = reference[window.ws:window.ws + window.tlen]
            cigar = [(word & 15, word >> 4) for word in job.cigar_words]
            rescored = checks.rescore_cigar(query, target, prof, cigar, result["qstart"], result["tstart"],
                                            defs.MODE_LOCAL)
            assert rescored == (result["score"], result["qend"], result["tend"])
        if words == 200:
            assert expected.completion["score"] == max(mp.unpack_record(d)[1]["score"] for _, d in expected.records)
        else:
            assert expected.completion["score"] == 0
