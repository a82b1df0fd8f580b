from collections import namedtuple
from dataclasses import dataclass

import numpy as np

from . import host, seq
from .defs import (DEFS, FLAG_NO_CHAIN, FLAG_TRUNCATED, FLAG_WINDOW_CLIPPED, MODE_LOCAL, MODE_MAP, ST_ABORTED,
                   ST_BAD_BUFFER, ST_BAD_INDEX, ST_BAD_LENGTH, ST_BAD_MODE, ST_BAD_PROFILE, ST_OK,
                   ST_SEQ_READ_ERR, ST_UNSUPPORTED, ST_WRITE_ERR)

ANCHORS_MAX = DEFS["CLN_MAP_ANCHORS"]
PREDECESSORS = DEFS["CLN_MAP_PREDS"]
ENDS_TRIED = DEFS["CLN_MAP_ENDS"]
CHAINS_MAX = DEFS["CLN_MAP_CHAINS"]
KEY_BITS = DEFS["CLN_MAP_KEY_W"]
K_MIN = DEFS["CLN_MAP_K_MIN"]
K_MAX = DEFS["CLN_MAP_K_MAX"]
W_MAX = DEFS["CLN_MAP_W_MAX"]
BITS_MIN = DEFS["CLN_MAP_BITS_MIN"]
BITS_MAX = DEFS["CLN_MAP_BITS_MAX"]
WINDOW_MAX = DEFS["CLN_MAP_WINDOW_MAX"]
HEADER_BYTES = DEFS["CLN_MAP_HDR_BYTES"]
RECORD_BYTES = DEFS["CLN_MAP_REC_BYTES"]
BUCKET_BYTES = DEFS["CLN_MAP_BKT_BYTES"]
POSITION_BYTES = DEFS["CLN_MAP_POS_BYTES"]
F_BITS = DEFS["CLN_MAP_F_W"]
INDEX_BITS = DEFS["CLN_MAP_ANC_IDX_W"]
COUNT_MAX = 65535
MAP_STOPS = (ST_SEQ_READ_ERR, ST_WRITE_ERR, ST_UNSUPPORTED, ST_ABORTED)

Minimizer = namedtuple("Minimizer", "hash pos strand")
Anchor = namedtuple("Anchor", "strand r q")
Chain = namedtuple("Chain", "strand r0 q0 r1 q1 score anchors")
Window = namedtuple("Window", "ws tlen qoff clip_start clip_end")
MapResult = namedtuple("MapResult", "minimizers anchors_arrival truncated anchors_sorted f pred chains windows")


class ExpectedMap(namedtuple("ExpectedMap", "completion records cigar")):
    # mapping, extensions and descriptors are set as attributes. A record's engine field (bits 249:248) is
    # predicted as 0, because the model does not know which engine runs the extension
    pass


def _mask(width):
    return (1 << width) - 1


def _get(word, lsb, width):
    return word >> lsb & _mask(width)


def _signed(value, width):
    return value - (1 << width) if value >> (width - 1) & 1 else value


# hash

def kmer_hash(value, k):
    value = int(value)
    mask = _mask(2 * k)
    h = (~value + (value << 21)) & mask
    h ^= h >> 24
    h = (h + (h << 3) + (h << 8)) & mask
    h ^= h >> 14
    h = (h + (h << 2) + (h << 4)) & mask
    h ^= h >> 28
    return (h + (h << 31)) & mask


def _hash_array(values, k):
    # uint64 arithmetic wraps modulo 2^64, as the hash requires before each mask
    mask = np.uint64(_mask(2 * k))
    c = values.astype(np.uint64)
    h = (~c + (c << np.uint64(21))) & mask
    h ^= h >> np.uint64(24)
    h = (h + (h << np.uint64(3)) + (h << np.uint64(8))) & mask
    h ^= h >> np.uint64(14)
    h = (h + (h << np.uint64(2)) + (h << np.uint64(4))) & mask
    h ^= h >> np.uint64(28)
    return (h + (h << np.uint64(31))) & mask


# minimizers

def _kmers(symbols, k):
    # values for the k-mers ending at k - 1 .. n - 1
    x = np.asarray(symbols, dtype=np.uint8).reshape(-1)
    count = x.size - k + 1
    if count <= 0:
        empty = np.zeros(0, dtype=np.uint64)
        return empty, np.zeros(0, dtype=bool), np.zeros(0, dtype=bool)
    codes = (x & 3).astype(np.uint64)
    forward = np.zeros(count, dtype=np.uint64)
    reverse = np.zeros(count, dtype=np.uint64)
    for m in range(k):
        shift = np.uint64(2 * (k - 1 - m))
        forward |= codes[m:m + count] << shift
        reverse |= (np.uint64(3) - codes[k - 1 - m:k - 1 - m + count]) << shift
    unknown = np.concatenate(([0], np.cumsum(x > 3)))
    valid = unknown[k:] == unknown[:count]
    strand = reverse < forward
    return np.minimum(forward, reverse), strand, valid


def _window_minima(hashes, w, chunk=1 << 16):
    # argmin of every window of w, first index on ties
    count = hashes.size - w + 1
    out = np.empty(max(count, 0), dtype=np.int64)
    for start in range(0, count, chunk):
        stop = min(count, start + chunk)
        view = np.lib.stride_tricks.sliding_window_view(hashes[start:stop + w - 1], w)
        out[start:stop] = np.arange(start, stop) + np.argmin(view, axis=1)
    return out


def _minimizer_arrays(symbols, k, w):
    canonical, strand, valid = _kmers(symbols, k)
    hashes = _hash_array(canonical, k)
    count = hashes.size
    if count == 0 or not valid.any():
        return np.zeros(0, dtype=np.int64), hashes, strand

    index = np.arange(count)
    starts = valid & np.concatenate(([True], ~valid[:-1]))
    segment_start = np.maximum.accumulate(np.where(starts, index, -1))
    ends = valid & np.concatenate((~valid[1:], [True]))

    chosen = []
    if count >= w:
        minima = _window_minima(hashes, w)
        last = index[w - 1:]
        full = valid[w - 1:] & (segment_start[w - 1:] <= last - w + 1)
        chosen.append(minima[full])

    # segments shorter than w have one window
    for a, b in zip(index[starts], index[ends]):
        if b - a + 1 < w:
            chosen.append(np.array([a + int(np.argmin(hashes[a:b + 1]))]))
    if not chosen:
        return np.zeros(0, dtype=np.int64), hashes, strand
    return np.unique(np.concatenate(chosen)), hashes, strand


def minimizers(read, k, w):
    picked, hashes, strand = _minimizer_arrays(read, k, w)
    return [Minimizer(int(hashes[i]), int(i) + k - 1, int(strand[i])) for i in picked]


# index header

@dataclass
class IndexHeader:
    ref_addr: int = 0
    ref_len: int = 1
    ref_enc: int = 0
    k: int = 15
    w: int = 10
    bits: int = 14
    bucket_addr: int = 0
    pos_addr: int = 0
    repeat_limit: int = 1000
    max_gap: int = 500
    max_dist: int = 5000
    wlin: int = 6
    wlog: int = 2
    min_score: int = 40
    min_anchors: int = 3
    chains: int = 2
    margin: int = 16


# name, lsb, width, signed
HEADER_FIELDS = (
    ("ref_addr", DEFS["CLN_MAP_HDR_REF_ADDR_LSB"], 64, False),
    ("ref_len", DEFS["CLN_MAP_HDR_REF_LEN_LSB"], 32, False),
    ("ref_enc", DEFS["CLN_MAP_HDR_REF_ENC_LSB"], 8, False),
    ("k", DEFS["CLN_MAP_HDR_K_LSB"], 8, False),
    ("w", DEFS["CLN_MAP_HDR_W_LSB"], 8, False),
    ("bits", DEFS["CLN_MAP_HDR_BITS_LSB"], 8, False),
    ("bucket_addr", DEFS["CLN_MAP_HDR_BKT_ADDR_LSB"], 64, False),
    ("pos_addr", DEFS["CLN_MAP_HDR_POS_ADDR_LSB"], 64, False),
    ("repeat_limit", DEFS["CLN_MAP_HDR_REPEAT_LSB"], 16, False),
    ("max_gap", DEFS["CLN_MAP_HDR_MAX_GAP_LSB"], 16, False),
    ("max_dist", DEFS["CLN_MAP_HDR_MAX_DIST_LSB"], 16, False),
    ("wlin", DEFS["CLN_MAP_HDR_WLIN_LSB"], 8, False),
    ("wlog", DEFS["CLN_MAP_HDR_WLOG_LSB"], 8, False),
    ("min_score", DEFS["CLN_MAP_HDR_MIN_SCORE_LSB"], 16, True),
    ("min_anchors", DEFS["CLN_MAP_HDR_MIN_ANCHORS_LSB"], 8, False),
    ("chains", DEFS["CLN_MAP_HDR_CHAINS_LSB"], 8, False),
    ("margin", DEFS["CLN_MAP_HDR_MARGIN_LSB"], 16, False),
)


def pack_header(h):
    word = 0
    for name, lsb, width, _ in HEADER_FIELDS:
        word |= (int(getattr(h, name)) & _mask(width)) << lsb
    return word.to_bytes(HEADER_BYTES, "little")


def unpack_header(data):
    word = int.from_bytes(bytes(data[:HEADER_BYTES]), "little")
    values = {}
    for name, lsb, width, signed in HEADER_FIELDS:
        value = _get(word, lsb, width)
        values[name] = _signed(value, width) if signed else value
    return IndexHeader(**values)


def _header(header):
    return header if isinstance(header, IndexHeader) else unpack_header(header)


def header_status(h, band_width):
    h = _header(h)
    ranges = (
        1 <= h.ref_len <= _mask(32),
        K_MIN <= h.k <= K_MAX,
        1 <= h.w <= W_MAX,
        BITS_MIN <= h.bits <= BITS_MAX and h.bits <= 2 * h.k,
        1 <= h.repeat_limit <= COUNT_MAX,
        0 <= h.max_gap <= COUNT_MAX,
        1 <= h.max_dist <= COUNT_MAX,
        1 <= h.min_anchors <= 255,
        1 <= h.chains <= CHAINS_MAX,
        0 <= h.margin <= band_width // 2,
    )
    return None if all(ranges) else ST_BAD_INDEX


# index

def build_index(reference, k, w, bits, order=None):
    # order: None sorts each bucket by reference position, "reverse" the other way, and a numpy Generator
    # shuffles each bucket
    picked, hashes, strand = _minimizer_arrays(reference, k, w)
    hashes = hashes[picked]
    buckets = hashes & np.uint64(_mask(bits))
    keys = (hashes >> np.uint64(bits)) & np.uint64(_mask(KEY_BITS))
    positions = (picked + k - 1).astype(np.uint64)
    strands = strand[picked].astype(np.uint64)

    if order is None:
        rank = positions
    elif isinstance(order, str) and order == "reverse":
        rank = np.uint64(_mask(32)) - positions
    elif isinstance(order, np.random.Generator):
        rank = order.permutation(positions.size).astype(np.uint64)
    else:
        raise ValueError(f"index order {order!r}")
    sequence = np.lexsort((rank, buckets))

    entries = positions[sequence] | keys[sequence] << np.uint64(32) | strands[sequence] << np.uint64(63)
    counts = np.bincount(buckets.astype(np.int64), minlength=1 << bits).astype(np.uint64)
    offsets = np.concatenate(([0], np.cumsum(counts)[:-1])).astype(np.uint64)
    table = offsets | counts << np.uint64(32)
    return table.astype("<u8").tobytes(), entries.astype("<u8").tobytes()


def _words(table):
    # tables as bytes, byte arrays or arrays of 64-bit entries
    if isinstance(table, np.ndarray) and table.dtype.itemsize == 8:
        return table.astype(np.uint64, copy=False).reshape(-1)
    return np.frombuffer(bytes(table), dtype="<u8")


def bucket_entry(bucket_table, v):
    word = int(_words(bucket_table)[v])
    return word & _mask(32), word >> 32


def position_entry(position_table, e):
    word = int(_words(position_table)[e])
    return word & _mask(32), word >> 32 & _mask(KEY_BITS), word >> 63


# lookup

def lookup(mins, n, k, header, bucket_table, position_table):
    h = _header(header)
    buckets = _words(bucket_table)
    positions = _words(position_table)
    anchors = []
    for minimizer in mins:
        offset, count = bucket_entry(buckets, minimizer.hash & _mask(h.bits))
        if count == 0 or count > h.repeat_limit:
            continue
        key = minimizer.hash >> h.bits & _mask(KEY_BITS)
        entries = positions[offset:offset + count]
        r = entries & np.uint64(_mask(32))
        hit = (entries >> np.uint64(32) & np.uint64(_mask(KEY_BITS)) == key) & (r < h.ref_len)
        for entry in entries[hit]:
            entry = int(entry)
            if len(anchors) == ANCHORS_MAX:
                return anchors, True
            strand = minimizer.strand ^ entry >> 63
            q = minimizer.pos if strand == 0 else n + k - 2 - minimizer.pos
            anchors.append(Anchor(strand, entry & _mask(32), q))
    return anchors, False


def sort_anchors(anchors):
    return sorted(anchors, key=lambda a: (a.strand, a.r, a.q))


# bank words

def anchor_word(anchor):
    return (anchor.q << DEFS["CLN_MAP_ANC_Q_LSB"] | anchor.r << DEFS["CLN_MAP_ANC_R_LSB"]
            | anchor.strand << DEFS["CLN_MAP_ANC_STRAND"])


def unpack_anchor_word(x):
    return Anchor(_get(x, DEFS["CLN_MAP_ANC_STRAND"], 1), _get(x, DEFS["CLN_MAP_ANC_R_LSB"], 32),
                  _get(x, DEFS["CLN_MAP_ANC_Q_LSB"], 16))


def dp_word(f, pred):
    word = f << DEFS["CLN_MAP_DP_F_LSB"]
    if pred >= 0:
        word |= pred << DEFS["CLN_MAP_DP_PRED_LSB"] | 1 << DEFS["CLN_MAP_DP_PRED_VALID"]
    return word


def unpack_dp_word(x):
    f = _get(x, DEFS["CLN_MAP_DP_F_LSB"], F_BITS)
    if not _get(x, DEFS["CLN_MAP_DP_PRED_VALID"], 1):
        return f, -1
    return f, _get(x, DEFS["CLN_MAP_DP_PRED_LSB"], INDEX_BITS)


# chaining

def gap_cost(g, wlin, wlog):
    return ((wlin * g) >> 6) + ((wlog * int(g).bit_length()) >> 1)


_BITLEN = np.array([int(g).bit_length() for g in range(1 << 16)], dtype=np.int64)


def chain_dp(anchors, k, max_dist, max_gap, wlin, wlog):
    count = len(anchors)
    strand = np.array([a.strand for a in anchors], dtype=np.int64)
    r = np.array([a.r for a in anchors], dtype=np.int64)
    q = np.array([a.q for a in anchors], dtype=np.int64)
    f = np.zeros(count, dtype=np.int64)
    pred = np.full(count, -1, dtype=np.int64)
    for i in range(count):
        low = max(0, i - PREDECESSORS)
        f[i] = k
        if low == i:
            continue
        dr = r[i] - r[low:i]
        dq = q[i] - q[low:i]
        gap = np.abs(dr - dq)
        ok = ((strand[low:i] == strand[i]) & (dr > 0) & (dr <= max_dist) & (dq > 0) & (dq <= max_dist)
              & (gap <= max_gap))
        if not ok.any():
            continue
        gap = np.where(ok, gap, 0)
        beta = ((wlin * gap) >> 6) + ((wlog * _BITLEN[gap]) >> 1)
        score = f[low:i] + np.minimum(np.minimum(dq, dr), k) - beta
        score = np.where(ok, score, np.iinfo(np.int64).min)
        best = i - low - 1 - int(np.argmax(score[::-1]))
        if score[best] > k:
            f[i] = score[best]
            pred[i] = low + best
    return [int(value) for value in f], [int(value) for value in pred]


def chain_dp_brute(anchors, k, max_dist, max_gap, wlin, wlog):
    f = []
    pred = []
    for i, a in enumerate(anchors):
        best_score = None
        best_j = -1
        j = i - 1
        while j >= 0 and j >= i - 64:
            b = anchors[j]
            dr = a.r - b.r
            dq = a.q - b.q
            g = dr - dq if dr >= dq else dq - dr
            if (a.strand == b.strand and 0 < dr <= max_dist and 0 < dq <= max_dist and g <= max_gap):
                bits = 0
                rest = g
                while rest:
                    bits += 1
                    rest //= 2
                cost = (wlin * g) // 64 + (wlog * bits) // 2
                score = f[j] + min(dq, dr, k) - cost
                # j runs downwards, so only a strictly larger score replaces
                if best_score is None or score > best_score:
                    best_score = score
                    best_j = j
            j -= 1
        if best_score is not None and best_score > k:
            f.append(best_score)
            pred.append(best_j)
        else:
            f.append(k)
            pred.append(-1)
    return f, pred


def chain_ends(pred):
    linked = set(p for p in pred if p >= 0)
    return [i for i in range(len(pred)) if i not in linked]


def pick_chains(anchors, f, pred, chains, min_score, min_anchors):
    ends = sorted(chain_ends(pred), key=lambda i: (-f[i], i))[:ENDS_TRIED]
    used = [False] * len(anchors)
    kept = []
    for end in ends:
        if len(kept) == chains:
            break
        i = end
        count = 0
        first = end
        score = f[end]
        while True:
            used[i] = True
            count += 1
            first = i
            p = pred[i]
            if p < 0:
                break
            if used[p]:
                score = f[end] - f[p]
                break
            i = p
        if score >= min_score and count >= min_anchors:
            a0 = anchors[first]
            a1 = anchors[end]
            kept.append(Chain(a1.strand, a0.r, a0.q, a1.r, a1.q, score, count))
    return kept


def extension_window(chain, n, margin, ref_len):
    ws0 = chain.r0 - chain.q0 - margin
    we0 = chain.r1 + (n - 1 - chain.q1) + margin
    ws = max(ws0, 0)
    qoff = max(0, chain.q0 - chain.r0) if ws0 < 0 else 0
    we = min(we0, ref_len - 1, ws + WINDOW_MAX - 1)
    return Window(ws, we - ws + 1, qoff, ws0 < 0, we < we0)


# result buffer

def map_layout(raddr, rsize, chains, cigar):
    need = RECORD_BYTES * chains + (4 * chains if cigar else 0)
    if rsize < need:
        return None
    share_words = (rsize - RECORD_BYTES * chains) // 4 // chains
    records = [raddr + RECORD_BYTES * c for c in range(chains)]
    shares = [raddr + RECORD_BYTES * chains + 4 * c * share_words for c in range(chains)]
    return records, shares, share_words


# name, lsb, width
RECORD_FIELDS = (
    ("ws", DEFS["CLN_MAP_REC_WS_LSB"], 32),
    ("tlen", DEFS["CLN_MAP_REC_TLEN_LSB"], 16),
    ("qoff", DEFS["CLN_MAP_REC_QOFF_LSB"], 16),
    ("r0", DEFS["CLN_MAP_REC_R0_LSB"], 32),
    ("q0", DEFS["CLN_MAP_REC_Q0_LSB"], 16),
    ("q1", DEFS["CLN_MAP_REC_Q1_LSB"], 16),
    ("r1", DEFS["CLN_MAP_REC_R1_LSB"], 32),
    ("score", DEFS["CLN_MAP_REC_SCORE_LSB"], 32),
    ("anchors", DEFS["CLN_MAP_REC_ANCHORS_LSB"], 16),
    ("flags", DEFS["CLN_MAP_REC_FLAGS_LSB"], 8),
    ("index", DEFS["CLN_MAP_REC_INDEX_LSB"], 8),
    ("words", DEFS["CLN_MAP_REC_WORDS_LSB"], 32),
)


def chain_flags(chain, window):
    return (chain.strand << DEFS["CLN_MAP_REC_MINUS"] | int(window.clip_start) << DEFS["CLN_MAP_REC_CLIP_START"]
            | int(window.clip_end) << DEFS["CLN_MAP_REC_CLIP_END"])


def chain_half(chain, window, index, share_words):
    values = dict(ws=window.ws, tlen=window.tlen, qoff=window.qoff, r0=chain.r0, q0=chain.q0, q1=chain.q1,
                  r1=chain.r1, score=chain.score, anchors=chain.anchors, flags=chain_flags(chain, window),
                  index=index, words=share_words)
    word = 0
    for name, lsb, width in RECORD_FIELDS:
        word |= (values[name] & _mask(width)) << lsb
    return word.to_bytes(RECORD_BYTES // 2, "little")


def unpack_chain_half(data):
    word = int.from_bytes(bytes(data[:RECORD_BYTES // 2]), "little")
    values = {name: _get(word, lsb, width) for name, lsb, width in RECORD_FIELDS}
    values["score"] = _signed(values["score"], 32)
    return values


def unpack_record(data):
    return unpack_chain_half(data), host.unpack_completion(bytes(data[RECORD_BYTES // 2:RECORD_BYTES]))


# whole read

def map_read(read, header, bucket_table, position_table):
    h = _header(header)
    read = np.asarray(read, dtype=np.uint8).reshape(-1)
    n = read.size
    mins = minimizers(read, h.k, h.w)
    arrival, truncated = lookup(mins, n, h.k, h, bucket_table, position_table)
    ordered = sort_anchors(arrival)
    f, pred = chain_dp(ordered, h.k, h.max_dist, h.max_gap, h.wlin, h.wlog)
    chains = pick_chains(ordered, f, pred, h.chains, h.min_score, h.min_anchors)
    windows = [extension_window(chain, n, h.margin, h.ref_len) for chain in chains]
    return MapResult(mins, arrival, truncated, ordered, f, pred, chains, windows)


# extension jobs

def _field_start(address, offset, start, four_bit):
    field = offset + start
    if four_bit:
        return address + (field >> 1), field & 1
    return address + (field >> 2), field & 3


def _query_offset(desc):
    # four-bit sequences use bit 16 of the offset only
    return desc.qoff & 1 if desc.qenc == 1 else desc.qoff


def extension_descriptor(map_desc, header, chain, window, share_addr, share_words):
    h = _header(header)
    n = map_desc.qlen
    start = 0 if chain.strand else window.qoff
    qaddr, qoff = _field_start(map_desc.qaddr, _query_offset(map_desc), start, map_desc.qenc == 1)
    tenc = h.ref_enc & 1
    taddr, toff = _field_start(h.ref_addr, 0, window.ws, tenc == 1)
    return host.Descriptor(cookie=map_desc.cookie, qaddr=qaddr, taddr=taddr, raddr=share_addr,
                           qlen=n - window.qoff, tlen=window.tlen, rsize=4 * share_words, mode=MODE_LOCAL,
                           protein=False, cigar=map_desc.cigar, slot=map_desc.slot, qrc=bool(chain.strand),
                           qenc=map_desc.qenc, tenc=tenc, qoff=qoff, toff=toff)


def check_map_descriptor(desc, generation, build=None):
    build = host._build(build)
    if not isinstance(generation, int):
        generation = generation[desc.slot]
    if desc.protein:
        return ST_BAD_MODE
    if not 1 <= desc.qlen <= COUNT_MAX:
        return ST_BAD_LENGTH
    if generation == 0:
        return ST_BAD_PROFILE
    if desc.raddr % 32 != 0 or desc.rsize < 64:
        return ST_BAD_BUFFER
    if desc.cigar and not build.traceback:
        return ST_UNSUPPORTED
    return None


def _symbols(data, length, four_bit, offset):
    if isinstance(data, (bytes, bytearray)):
        if four_bit:
            return seq.decode_4bit(data, length, offset & 1)
        return seq.decode_2bit(data, length, offset)
    return np.asarray(data, dtype=np.uint8).reshape(-1)[:length]


def expected_map_job(desc, header, read, reference, bucket_table, position_table, profile, generation, sq_index,
                     queue, build=None):
    # read as stored at the descriptor's offset or as symbols, reference as stored from symbol 0 or as symbols
    build = host._build(build)
    h = _header(header)
    entry = {"cookie": desc.cookie, "score": 0, "qstart": 0, "qend": 0, "tstart": 0, "tend": 0, "words": 0,
             "status": ST_OK, "flags": 0, "sqidx": sq_index & 0xFFFF, "gen": 0, "slot": desc.slot,
             "queue": queue, "engine": 0}
    expected = ExpectedMap(entry, [], [])
    expected.mapping = None
    expected.extensions = []
    expected.descriptors = []
    if desc.mode != MODE_MAP:
        raise ValueError("expected_map_job takes mode 3 descriptors")

    status = check_map_descriptor(desc, generation, build)
    if status is not None:
        entry["status"] = status
        return expected
    if not isinstance(generation, int):
        generation = generation[desc.slot]
    entry["gen"] = generation
    status = header_status(h, profile.band_width)
    layout = map_layout(desc.raddr, desc.rsize, h.chains, desc.cigar) if status is None else None
    if status is None and layout is None:
        status = ST_BAD_BUFFER
    if status is not None:
        entry["status"] = status
        return expected

    read = _symbols(read, desc.qlen, desc.qenc == 1, _query_offset(desc))
    reference = _symbols(reference, h.ref_len, h.ref_enc & 1, 0)
    mapping = map_read(read, h, bucket_table, position_table)
    expected.mapping = mapping
    record_addrs, share_addrs, share_words = layout

    records = []
    cigar = []
    best = 0
    for index, (chain, window) in enumerate(zip(mapping.chains, mapping.windows)):
        ext = extension_descriptor(desc, h, chain, window, share_addrs[index], share_words)
        stored = read[:desc.qlen - window.qoff] if chain.strand else read[window.qoff:]
        target = reference[window.ws:window.ws + window.tlen]
        job = host.expected_job(ext, profile, generation, sq_index, queue, stored, target, build=build,
                                num_cells=build.cells)
        expected.descriptors.append(ext)
        expected.extensions.append(job)
        result = dict(job.completion, engine=0, phase=0)
        if result["status"] in MAP_STOPS:
            entry["status"] = result["status"]
            break
        if result["status"] == ST_OK:
            best = max(best, result["score"])
        half = host.Completion(**result).pack()
        records.append((record_addrs[index], chain_half(chain, window, index, share_words) + half))
        placed = host.cigar_placement(share_addrs[index], 4 * share_words, job.cigar_words)
        if placed:
            cigar.append((placed[0][0], [word for _, word in placed]))

    if entry["status"] != ST_OK:
        return _failed(expected)

    flags = 0
    if not mapping.chains:
        flags |= FLAG_NO_CHAIN
    if mapping.truncated:
        flags |= FLAG_TRUNCATED
    if any(window.clip_start or window.clip_end for window in mapping.windows):
        flags |= FLAG_WINDOW_CLIPPED
    entry.update(score=best, tstart=min(len(mapping.minimizers), COUNT_MAX), tend=len(mapping.anchors_arrival),
                 words=len(mapping.chains), flags=flags)
    expected.records.extend(records)
    expected.cigar.extend(cigar)
    return expected


def _failed(expected):
    # a map job that fails keeps no counts, and its buffer is undefined
    expected.completion.update(score=0, tstart=0, tend=0, words=0, flags=0)
    return expected


def completion_fields(entry):
    # the map job's names for the completion words it reuses
    return {"score": entry["score"], "minimizers": entry["tstart"], "anchors": entry["tend"],
            "chains": entry["words"], "status": entry["status"], "flags": entry["flags"]}
