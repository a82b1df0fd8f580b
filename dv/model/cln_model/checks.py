import numpy as np

MINUS = -(1 << 40)
MODE_NAMES = {0: "global", 1: "semi", 2: "local"}


def _mode(mode):
    return MODE_NAMES.get(mode, mode)


def gotoh(query, target, profile, mode):
    mode = _mode(mode)
    if profile.two_piece:
        return _gotoh_two_piece(query, target, profile, mode)
    query = np.asarray(query, dtype=np.intp)
    target = np.asarray(target, dtype=np.intp)
    n, m = len(query), len(target)
    table = np.asarray(profile.table, dtype=np.int64)
    first = profile.gap_open + profile.gap_extend
    extend = profile.gap_extend
    local = mode == "local"
    columns = np.arange(m + 1)

    # slot j + 1 holds target column j and slot 0 the column edge
    if local:
        h = np.zeros(m + 1, dtype=np.int64)
    else:
        h = -(profile.gap_open + columns * extend)
        h[0] = 0
    vertical = np.full(m + 1, MINUS, dtype=np.int64)

    best = (0, -1, -1) if local else None
    for i in range(n):
        edge = 0 if local else -(profile.gap_open + (i + 1) * extend)
        vertical = np.maximum(h - first, vertical - extend)
        vertical[0] = edge
        diagonal = np.full(m + 1, MINUS, dtype=np.int64)
        diagonal[1:] = h[:-1] + table[query[i], target]
        partial = np.maximum(diagonal, vertical)
        partial[0] = edge
        if local:
            partial = np.maximum(partial, 0)

        # a horizontal gap opens from the best non-horizontal value to its left
        opened = partial + columns * extend
        running = np.maximum.accumulate(opened)
        horizontal = np.full(m + 1, MINUS, dtype=np.int64)
        horizontal[1:] = running[:-1] - first - (columns[1:] - 1) * extend
        h = np.maximum(partial, horizontal)
        h[0] = edge

        if local:
            row_best = int(h[1:].max())
            if row_best > best[0]:
                j = int(np.argmax(h[1:]))
                best = (row_best, i, j)
            elif row_best == best[0] and row_best > 0:
                j = int(np.argmax(h[1:]))
                if i + j < best[1] + best[2]:
                    best = (row_best, i, j)
    if mode == "global":
        return int(h[m]), n - 1, m - 1
    if mode == "semi":
        j = int(np.argmax(h[1:]))
        return int(h[j + 1]), n - 1, j
    return best


def _gotoh_two_piece(query, target, profile, mode):
    query = np.asarray(query, dtype=np.intp)
    target = np.asarray(target, dtype=np.intp)
    n, m = len(query), len(target)
    table = np.asarray(profile.table, dtype=np.int64)
    pieces = [(gap_open + gap_extend, gap_extend) for gap_open, gap_extend in profile.pieces]
    local = mode == "local"
    slots = np.arange(m + 1)

    def edge(length):
        return 0 if local else -min(gap_open + length * gap_extend for gap_open, gap_extend in profile.pieces)

    # slot j + 1 holds target column j and slot 0 the column edge, both edges in closed form
    h = np.array([edge(slot) for slot in slots], dtype=np.int64)
    h[0] = 0
    verticals = [np.full(m + 1, MINUS, dtype=np.int64) for _ in pieces]
    best_score, best_i, best_j = 0, -1, -1

    for i in range(n):
        verticals = [np.maximum(h - first, vertical - extend)
                     for (first, extend), vertical in zip(pieces, verticals)]
        partial = np.full(m + 1, MINUS, dtype=np.int64)
        partial[1:] = h[:-1] + table[query[i], target]
        for vertical in verticals:
            partial = np.maximum(partial, vertical)
        if local:
            partial = np.maximum(partial, 0)
        partial[0] = edge(i + 1)

        # horizontal gaps open from the values above and diagonal only. A gap of one piece opened
        # straight after a gap of the other never beats the merged gap, because both opens are >= 0.
        row = partial.copy()
        for first, extend in pieces:
            reach = np.maximum.accumulate(partial + slots * extend)
            row[1:] = np.maximum(row[1:], reach[:-1] - first - (slots[1:] - 1) * extend)
        h = row

        if local:
            top = int(h[1:].max())
            j = int(np.flatnonzero(h[1:] == top)[0])
            if (top, -(i + j), -i) > (best_score, -(best_i + best_j), -best_i) and top > 0:
                best_score, best_i, best_j = top, i, j
    if mode == "global":
        return int(h[m]), n - 1, m - 1
    if mode == "semi":
        j = int(np.flatnonzero(h[1:] == h[1:].max())[0])
        return int(h[j + 1]), n - 1, j
    return best_score, best_i, best_j


def lcs(a, b):
    a = list(np.asarray(a).tolist())
    masks = {}
    for index, symbol in enumerate(a):
        masks[symbol] = masks.get(symbol, 0) | 1 << index
    full = (1 << len(a)) - 1
    v = full
    for symbol in np.asarray(b).tolist():
        u = v & masks.get(symbol, 0)
        v = ((v + u) | (v - u)) & full
    return len(a) - bin(v).count("1")


def gap_cost(profile, length):
    return min(gap_open + length * gap_extend for gap_open, gap_extend in profile.pieces)


def rescore_cigar(query, target, profile, cigar, qstart, tstart, mode):
    mode = _mode(mode)
    query = np.asarray(query)
    target = np.asarray(target)
    table = np.asarray(profile.table)
    if mode in ("global", "semi") and (qstart, tstart) != (0, 0):
        raise ValueError(f"{mode} alignment starts at ({qstart}, {tstart})")
    i, j = qstart, tstart
    score = 0
    previous = None
    for op, length in cigar:
        if length <= 0:
            raise ValueError(f"run of length {length}")
        if op == previous:
            raise ValueError("two runs of the same operation in a row")
        previous = op
        if op == 0:
            if i + length > len(query) or j + length > len(target):
                raise ValueError("match run beyond the sequences")
            score += int(table[query[i:i + length], target[j:j + length]].sum())
            i += length
            j += length
        elif op == 1:
            if i + length > len(query):
                raise ValueError("insertion beyond the query")
            score -= gap_cost(profile, length)
            i += length
        elif op == 2:
            if j + length > len(target):
                raise ValueError("deletion beyond the target")
            score -= gap_cost(profile, length)
            j += length
        else:
            raise ValueError(f"operation {op}")
    if mode == "global" and (i, j) != (len(query), len(target)):
        raise ValueError(f"global alignment ends at ({i}, {j})")
    return score, i, j


def band_reference(query, target, profile, mode, protein=False):
    # cell by cell from the text of the algorithm, for short jobs; no tiles and no traceback
    mode = _mode(mode)
    inf = float("-inf")
    query = [int(x) for x in query]
    target = [int(x) for x in target]
    n, m = len(query), len(target)
    table = np.asarray(profile.table).tolist()
    w = profile.band_width
    c = w // 2
    pieces = [(gap_open + gap_extend, gap_extend) for gap_open, gap_extend in profile.pieces]
    extend = min(gap_extend for _, gap_extend in pieces)
    local = mode == "local"
    alphabet = 32 if protein else 5
    smax = max(max(max(row[:alphabet]) for row in table[:alphabet]), 0)
    last = n + m - 2

    top = {-2: -c - 1, -1: -c}
    moves = {-1: 1, 0: 0}
    h, pointers = {(-1, -1): 0}, {(-1, -1): 0}
    ins = [{} for _ in pieces]
    dele = [{} for _ in pieces]

    # pointer open bits per piece and the zero floor code, single-piece then two-piece layout
    if len(pieces) == 1:
        ins_bits, del_bits, zero = (8,), (4,), 3
    else:
        ins_bits, del_bits, zero = (8, 16), (32, 64), 5
    peaks = {}

    def live(step, k):
        i = top[step] + k
        j = step - i
        return 0 <= k < w and -1 <= i < n and -1 <= j < m

    def get(values, i, j):
        return values.get((i, j), inf)

    best = None
    row_best = None
    reached = False
    previous_bound = inf
    cells = 0
    stop_kind = None
    for step in range(-1, last + 1):
        if step >= 1:
            row = top[step - 1]
            if row + w - 1 >= n - 1:
                move = 0
            elif step - 1 - row >= m - 1:
                move = 1
            else:
                move = None
                if profile.adaptive and step >= 4 and peaks.get(step - 4) is not None:
                    k = peaks[step - 4][0]
                    if k < c:
                        move = 0
                    elif k > c:
                        move = 1
                if move is None:
                    move = 1 - moves[step - 1]
            moves[step] = move
        top[step] = top[step - 1] + moves[step]

        for k in range(w):
            if not live(step, k):
                continue
            i = top[step] + k
            j = step - i
            diagonal = get(h, i - 1, j - 1)
            if i >= 0 and j >= 0:
                diagonal += table[query[i]][target[j]]
            else:
                diagonal = inf
            pointer = 0
            gaps = {}
            for states, bits, (di, dj) in ((ins, ins_bits, (1, 0)), (dele, del_bits, (0, 1))):
                for piece, (first, gap_extend) in enumerate(pieces):
                    opening = get(h, i - di, j - dj) - first
                    extending = get(states[piece], i - di, j - dj) - gap_extend
                    gap = max(opening, extending)
                    gaps[(di, piece)] = gap
                    if gap > inf:
                        states[piece][(i, j)] = gap
                        if opening >= extending:
                            pointer |= bits[piece]

            # terms in tie order, the earliest of the largest wins
            terms = [diagonal] + [gaps[(1, piece)] for piece in range(len(pieces))] + \
                [gaps[(0, piece)] for piece in range(len(pieces))]
            source = 0
            for index in range(1, len(terms)):
                if terms[index] > terms[source]:
                    source = index
            value = terms[source]
            if local and value <= 0:
                value, source = 0, zero
            h[(i, j)] = value
            pointers[(i, j)] = source | pointer

        if step < 0:
            continue
        matrix = [(h[(top[step] + k, step - top[step] - k)], k) for k in range(w)
                  if live(step, k) and top[step] + k >= 0 and step - top[step] - k >= 0]
        cells += len(matrix)
        peak = None
        for value, k in matrix:
            if peak is None or value > peak[1]:
                peak = (k, value)
        peaks[step] = peak
        if peak is None:
            bound = inf
        else:
            im = top[step] + peak[0]
            jm = step - im
            if best is None or peak[1] > best[0]:
                best = (peak[1], im, jm)
            if im == n - 1:
                reached = True
            on_row = n - 1 - top[step]
            if (n - 1, step - (n - 1)) in h and 0 <= step - (n - 1) < m and 0 <= on_row < w:
                value = h[(n - 1, step - (n - 1))]
                if row_best is None or value > row_best[0]:
                    row_best = (value, n - 1, step - (n - 1))
            bound = peak[1] + smax * ((last - step) // 2)

        rejected = (step >= 1 and peak is not None and bound < profile.min_score
                    and previous_bound < profile.min_score
                    and (mode == "global" or best[0] < profile.min_score))
        previous_bound = bound
        zdrop = (mode != "global" and profile.zdrop > 0 and peak is not None
                 and best[0] - peak[1] > profile.zdrop + extend * abs((im - best[1]) - (jm - best[2])))
        if rejected or zdrop:
            stop_kind = "reject" if rejected else "zdrop"
            break

    out = {"stop": stop_kind, "last_step": step, "cells": cells, "h": h, "ins": ins[0], "dele": dele[0],
           "pointers": pointers, "top": top, "moves": moves, "clipped": False, "pieces": pieces}
    if len(pieces) == 2:
        out.update(ins2=ins[1], dele2=dele[1])
    if stop_kind == "reject":
        out.update(score=0, end=None)
    elif mode == "global":
        out.update(score=h[(n - 1, m - 1)], end=(n - 1, m - 1))
    elif mode == "local":
        out.update(score=best[0], end=best[1:]) if best[0] > 0 else out.update(score=0, end=None)
    elif stop_kind == "zdrop" and not reached:
        out.update(score=best[0], end=best[1:], clipped=True)
    else:
        out.update(score=row_best[0], end=row_best[1:])
    return out


def band_walk(reference, end, mode):
    # the traceback of the algorithm over the pointers of band_reference, steps -1 and -2 fixed
    local = _mode(mode) == "local"
    pointers = reference["pointers"]
    pieces = reference.get("pieces", [None])
    if len(pieces) == 1:
        sources, mask = {0: "M", 1: "I", 2: "D", 3: "zero"}, 3
        opens = {"I": 8, "D": 4}
        fixed = {(-1, 0): 3 if local else 2 | 4, (0, -1): 3 if local else 1 | 8}
    else:
        sources, mask = {0: "M", 1: "I1", 2: "I2", 3: "D1", 4: "D2", 5: "zero"}, 7
        opens = {"I1": 8, "I2": 16, "D1": 32, "D2": 64}
        second = pieces[1][0] < pieces[0][0]
        fixed = {(-1, 0): 5 if local else (4 if second else 3) | 32 | 64,
                 (0, -1): 5 if local else (2 if second else 1) | 8 | 16}
    fixed[(-1, -1)] = 0
    i, j = end
    state = "H"
    ops = []
    while (i, j) != (-1, -1):
        pointer = fixed[(i, j)] if (i, j) in fixed else pointers[(i, j)]
        if state == "H":
            source = sources[pointer & mask]
            if source == "zero":
                break
            if source == "M":
                ops.append(0)
                i, j = i - 1, j - 1
            else:
                state = source
        elif state.startswith("I"):
            ops.append(1)
            i -= 1
            if pointer & opens[state]:
                state = "H"
        else:
            ops.append(2)
            j -= 1
            if pointer & opens[state]:
                state = "H"
    cigar = []
    for op in reversed(ops):
        if cigar and cigar[-1][0] == op:
            cigar[-1][1] += 1
        else:
            cigar.append([op, 1])
    return [tuple(run) for run in cigar], (i + 1, j + 1)
