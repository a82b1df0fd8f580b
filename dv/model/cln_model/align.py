from dataclasses import dataclass, field

import numpy as np

from . import defs
from .profile import DNA_SYMBOLS

GLOBAL = defs.MODE_GLOBAL
SEMI = defs.MODE_SEMI
LOCAL = defs.MODE_LOCAL
RIGHT = defs.MOVE_RIGHT
DOWN = defs.MOVE_DOWN

NEG_INF = -(1 << 40)
DIFF_LIMIT = 255
TILE_STEPS = defs.TILE_STEPS
TILE_STEPS_TWO = defs.TILE_STEPS_TWO
CHUNK = 256

STATE_H, STATE_I, STATE_D = 0, 1, 2
STATE_I1, STATE_I2, STATE_D1, STATE_D2 = 1, 2, 3, 4
OP_M, OP_I, OP_D = defs.CIGAR_M, defs.CIGAR_I, defs.CIGAR_D
SRC_MASK = 3
SRC2_MASK = 7
# int32 cells with a finite stand-in for minus infinity, far below any reachable score
NEG = -(1 << 30)
UNREACHED = -(1 << 29)
CELL = np.int32


class RangeError(ArithmeticError):
    pass


@dataclass
class Result:
    score: int = 0
    qstart: int = 0
    qend: int = 0
    tstart: int = 0
    tend: int = 0
    status: int = defs.ST_OK
    flags: int = 0
    cigar: list = field(default_factory=list)
    cigar_words: list = field(default_factory=list)
    cells: int = 0
    last_step: int = 0
    tiles: int = 1
    groups: int = 0
    query_used: int = 0
    target_used: int = 0
    trace: list = None

    @property
    def status_name(self):
        return defs.STATUS_NAMES.get(self.status, hex(self.status))


def tile_plan(last_step, two_piece=False):
    # tiles up to the last step, and the checkpoint groups of 8,192 steps beyond 32 tiles (0 when none)
    tiles = last_step // (TILE_STEPS_TWO if two_piece else TILE_STEPS) + 1
    groups = last_step // defs.GROUP_STEPS + 1 if tiles > defs.CKPT_ENTRIES else 0
    return tiles, groups


def cigar_words(cigar):
    return [length << defs.CIGAR_OP_W | op for op, length in cigar]


def merge_runs(ops):
    cigar = []
    for op in ops:
        if cigar and cigar[-1][0] == op:
            cigar[-1][1] += 1
        else:
            cigar.append([op, 1])
    return [(op, length) for op, length in cigar]


def cigar_string(cigar):
    return "".join(f"{length}{'MID'[op]}" for op, length in cigar)


class _Band:
    STATES = ("H", "I", "D")

    def __init__(self, query, target, profile, mode, num_cells, smax, pointers=False, check_range=True):
        self.query = query
        self.target = target
        self.n = len(query)
        self.m = len(target)
        self.w = profile.band_width
        self.c = self.w // 2
        self.num_cells = num_cells
        self.mode = mode
        self.local = mode == LOCAL
        self.gap_open = profile.gap_open
        self.open_cost = profile.gap_open + profile.gap_extend
        self.extend_cost = profile.gap_extend
        self.zdrop_extend = min(extend for _, extend in profile.pieces)
        self.adaptive = profile.adaptive
        self.zdrop = profile.zdrop if mode != GLOBAL else 0
        self.min_score = profile.min_score
        self.smax = smax
        self.pointers = pointers
        self.check_range = check_range
        self.tile_steps = TILE_STEPS_TWO if profile.two_piece else TILE_STEPS
        self.final = self.n + self.m - 2
        self.last = self.final

        rows = self.last + 4
        w = self.w
        self.hist = np.full((rows, len(self.STATES), w + 2), NEG, dtype=CELL)
        self.H = self.hist[:, 0]
        self.I = self.hist[:, 1]
        self.D = self.hist[:, 2]
        self.ptr = np.zeros((rows, w), dtype=np.uint8) if pointers else None

        # row r holds step r - 3, so rows 0 and 1 are the empty step -3 and the origin step -2
        self.i0 = [-self.c - 2, -self.c - 1]
        self.move = [DOWN, DOWN]
        self.kmax = [-1, -1]
        self.H[1, self.c + 1] = 0
        self.done = 1
        self._slots()

        pad = w + 8
        self.qoff = pad
        self.qpad = np.zeros(self.n + 2 * pad, dtype=np.intp)
        self.qpad[pad:pad + self.n] = query
        extended = np.zeros(self.m + 2 * pad, dtype=np.intp)
        extended[pad:pad + self.m] = target
        self.trev = extended[::-1].copy()
        self.tbase = len(extended) - 1 - pad
        self.table = np.asarray(profile.table, dtype=CELL)
        self.flat_table = self.table.reshape(-1)
        self.qrow = self.qpad * self.table.shape[1]
        self.score = None
        if not self.adaptive:
            self._static_moves()

        self.need_scan = mode != GLOBAL or pointers or self._may_stop()
        self.stats = []
        self.range_fault = None
        self.stop = None
        self.stop_kind = None

    def _slots(self):
        # three rolling rows with fixed views, so the loop builds no slices. The rolling rows hold
        # H, I and D plus r * extend for row r, which removes the extend cost from the gap recurrences.
        w = self.w
        self.rows = np.full((3, 3, w + 2), NEG, dtype=CELL)
        self.opens = np.full((3, w + 2), NEG, dtype=CELL)
        self.rows[1] = self.hist[1]
        origin = self.rows[1] > UNREACHED
        self.rows[1][origin] += self.extend_cost
        np.subtract(self.rows[1, 0], self.gap_open, out=self.opens[1])
        self.view_h = [self.rows[slot, 0, 1:w + 1] for slot in range(3)]
        self.view_i = [self.rows[slot, 1, 1:w + 1] for slot in range(3)]
        self.view_d = [self.rows[slot, 2, 1:w + 1] for slot in range(3)]
        self.view_diag = [[self.rows[slot, 0, shift:shift + w] for shift in range(3)] for slot in range(3)]
        self.view_up = [[(self.opens[slot, move:move + w], self.rows[slot, 1, move:move + w])
                         for move in range(2)] for slot in range(3)]
        self.view_left = [[(self.opens[slot, move + 1:move + 1 + w], self.rows[slot, 2, move + 1:move + 1 + w])
                           for move in range(2)] for slot in range(3)]

    def _static_moves(self):
        # alternate until a clamp holds, then down along the last column and right along the last row
        n, m, w, c = self.n, self.m, self.w, self.c
        last = self.last
        steps = np.arange(last + 1)
        i0 = -c + (steps + 1) // 2
        j0 = steps - i0
        bottom = np.flatnonzero(i0 + w - 1 >= n - 1)
        side = np.flatnonzero(j0 >= m - 1)
        free = min(bottom[0] if len(bottom) else last, side[0] if len(side) else last)
        moves = np.empty(last + 1, dtype=np.int64)
        moves[0] = RIGHT
        moves[1:free + 1] = np.where(steps[1:free + 1] % 2 == 1, DOWN, RIGHT)
        if free < last:
            row = i0[free]
            downs = 0 if row + w - 1 >= n - 1 else n - w - row
            moves[free + 1:free + 1 + downs] = DOWN
            moves[free + 1 + downs:] = RIGHT
        i0 = -c + np.cumsum(moves)
        self.move.extend([DOWN] + moves.tolist())
        self.i0.extend([-c] + i0.tolist())
        self.score = self._scores(np.arange(last + 4), np.array(self.i0)) + 2 * self.extend_cost

    def _scores(self, rows, i0):
        cells = np.arange(self.w)
        j0 = rows - 3 - i0
        index = self.qrow.take(i0[:, None] + (self.qoff + cells))
        index += self.trev.take((self.tbase - j0)[:, None] + cells)
        return self.flat_table.take(index)

    # steering

    def _steer(self, t, r):
        w, c = self.w, self.c
        i0 = self.i0[r - 1]
        j0 = t - 1 - i0
        if i0 + w - 1 >= self.n - 1:
            return RIGHT
        if j0 >= self.m - 1:
            return DOWN
        if self.adaptive and t >= defs.STEER_LAG:
            k = self.kmax[r - defs.STEER_LAG]
            if k >= 0 and k != c:
                return RIGHT if k < c else DOWN
        return 1 - self.move[r - 1]

    # cell loop

    def _compute(self, last_row):
        w, n, m = self.w, self.n, self.m
        hist, rows, opens = self.hist, self.rows, self.opens
        view_h, view_i, view_d = self.view_h, self.view_i, self.view_d
        view_diag, view_up, view_left = self.view_diag, self.view_up, self.view_left
        local, adaptive = self.local, self.adaptive
        gap_open, extend = self.gap_open, self.extend_cost
        i0_list, move_list, kmax_list = self.i0, self.move, self.kmax
        static = self.score
        maximum, add, subtract = np.maximum, np.add, np.subtract
        if adaptive:
            qpad, trev, table = self.qpad, self.trev, self.table + 2 * extend
            qoff, tbase = self.qoff, self.tbase
        first_row = self.done + 1
        if local:
            floor = np.broadcast_to((np.arange(last_row + 1, dtype=CELL) * CELL(extend))[:, None],
                                    (last_row + 1, w))

        for r in range(first_row, last_row + 1):
            t = r - 3
            if adaptive:
                if t == -1:
                    move = DOWN
                elif t == 0:
                    move = RIGHT
                else:
                    move = self._steer(t, r)
                i0 = i0_list[r - 1] + move
                move_list.append(move)
                i0_list.append(i0)
            else:
                move = move_list[r]
                i0 = i0_list[r]
            j0 = t - i0
            slot = r % 3
            prev = (r - 1) % 3

            h_row = view_h[slot]
            i_row = view_i[slot]
            d_row = view_d[slot]
            up_h, up_i = view_up[prev][move]
            left_h, left_d = view_left[prev][move]
            maximum(up_h, up_i, out=i_row)
            maximum(left_h, left_d, out=d_row)
            if static is None:
                score = table[qpad[i0 + qoff:i0 + qoff + w], trev[tbase - j0:tbase - j0 + w]]
            else:
                score = static[r]
            add(view_diag[(r - 2) % 3][move + move_list[r - 1]], score, out=h_row)
            maximum(h_row, i_row, out=h_row)
            maximum(h_row, d_row, out=h_row)
            if local:
                maximum(h_row, floor[r], out=h_row)

            low = -1 - i0
            if j0 - m + 1 > low:
                low = j0 - m + 1
            high = n - 1 - i0
            if j0 + 1 < high:
                high = j0 + 1
            if low > 0:
                rows[slot, :, 1:low + 1] = NEG
            if high < w - 1:
                rows[slot, :, max(high + 2, 1):w + 1] = NEG

            subtract(rows[slot, 0], gap_open, out=opens[slot])
            hist[r] = rows[slot]

            if adaptive:
                low = max(0, -i0, j0 - m + 1)
                high = min(w - 1, n - 1 - i0, j0)
                kmax_list.append(low + int(np.argmax(h_row[low:high + 1])) if t >= 0 and low <= high else -1)

        # back to absolute values, leaving minus infinity far below every score
        block = hist[first_row:last_row + 1]
        block -= (np.arange(first_row, last_row + 1, dtype=CELL) * CELL(extend))[:, None, None]
        self.done = last_row

    # per-step values, range check and pointers

    def _evaluate(self, first_row, last_row):
        w, n, m = self.w, self.n, self.m
        rows = np.arange(first_row, last_row + 1)
        steps = rows - 3
        cells = np.arange(w)
        i0 = np.array(self.i0[first_row:last_row + 1], dtype=np.int64)
        move = np.array(self.move[first_row:last_row + 1], dtype=np.int64)
        prev = np.array(self.move[first_row - 1:last_row], dtype=np.int64)
        j0 = steps - i0

        # operands by shift, without index arrays
        down = (move == DOWN)[:, None]
        shift = (move + prev)[:, None]
        h_prev = self.H[first_row - 1:last_row]
        h_up = np.where(down, h_prev[:, 1:w + 1], h_prev[:, :w])
        h_left = np.where(down, h_prev[:, 2:], h_prev[:, 1:w + 1])
        i_prev = self.I[first_row - 1:last_row]
        i_up = np.where(down, i_prev[:, 1:w + 1], i_prev[:, :w])
        d_prev = self.D[first_row - 1:last_row]
        d_left = np.where(down, d_prev[:, 2:], d_prev[:, 1:w + 1])
        h_back = self.H[first_row - 2:last_row - 1]
        h_diag = np.where(shift == 1, h_back[:, 1:w + 1], np.where(shift == 0, h_back[:, :w], h_back[:, 2:]))
        if self.score is not None:
            score = self.score[first_row:last_row + 1] - 2 * self.extend_cost
        else:
            score = self._scores(rows, i0)
        h = self.H[first_row:last_row + 1, 1:w + 1]
        ins = self.I[first_row:last_row + 1, 1:w + 1]
        dele = self.D[first_row:last_row + 1, 1:w + 1]
        diag_term = h_diag + score

        low = np.maximum(np.maximum(0, -1 - i0), j0 - m + 1)
        high = np.minimum(np.minimum(w - 1, n - 1 - i0), j0 + 1)

        if self.check_range and self.range_fault is None:
            gaps = np.empty((8,) + h.shape, dtype=CELL)
            np.subtract(h_up, i_up, out=gaps[0])
            np.subtract(h_left, d_left, out=gaps[1])
            gaps[:2] += self.extend_cost - self.open_cost
            np.subtract(diag_term, ins, out=gaps[2])
            np.subtract(diag_term, dele, out=gaps[3])
            np.subtract(ins, dele, out=gaps[4])
            np.subtract(h, h_up, out=gaps[5])
            np.subtract(h, h_left, out=gaps[6])
            np.subtract(h, h_diag, out=gaps[7])
            np.abs(gaps, out=gaps)

            # one unsigned compare finds gaps above the limit that do not involve minus infinity
            gaps -= DIFF_LIMIT + 1
            bad = gaps.view(np.uint32) < -UNREACHED - DIFF_LIMIT - 1
            if bad.any():
                # confirm on live cells and on pairs of two reachable values only
                live = (cells >= low[:, None]) & (cells <= high[:, None])
                operands = ((h_up, i_up), (h_left, d_left), (diag_term, ins), (diag_term, dele),
                            (ins, dele), (h, h_up), (h, h_left), (h, h_diag))
                for pair, (first, second) in enumerate(operands):
                    bad[pair] &= live & (first > UNREACHED) & (second > UNREACHED)
                names = ("insertion open/extend", "deletion open/extend", "diagonal/insertion",
                         "diagonal/deletion", "insertion/deletion", "H/up H", "H/left H", "H/diagonal H")
                hits = np.argwhere(bad)
                if len(hits):
                    pair, index, cell = min(hits.tolist(), key=lambda hit: (hit[1], hit[0]))
                    self.range_fault = (int(steps[index]), int(cell), names[pair],
                                        int(gaps[pair, index, cell]) + DIFF_LIMIT + 1)

        if self.pointers:
            live = (cells >= low[:, None]) & (cells <= high[:, None])
            i_open = h_up - self.open_cost
            i_extend = i_up - self.extend_cost
            d_open = h_left - self.open_cost
            d_extend = d_left - self.extend_cost
            best_gap = np.maximum(ins, dele)
            source = np.where(diag_term >= best_gap, defs.SRC_DIAG,
                              np.where(ins >= dele, defs.SRC_INS, defs.SRC_DEL))
            if self.local:
                source = np.where(np.maximum(diag_term, best_gap) <= 0, defs.SRC_ZERO, source)
            pointer = (source
                       | np.where((d_open >= d_extend) & (dele > UNREACHED), defs.PTR_DEL_OPEN, 0)
                       | np.where((i_open >= i_extend) & (ins > UNREACHED), defs.PTR_INS_OPEN, 0))
            self.ptr[first_row:last_row + 1] = np.where(live, pointer, 0)

        self._step_stats(rows, steps, i0, j0, h)

    def _step_stats(self, rows, steps, i0, j0, h):
        w, n, m = self.w, self.n, self.m
        cells = np.arange(w)
        matrix_low = np.maximum(np.maximum(0, -i0), j0 - m + 1)
        matrix_high = np.minimum(np.minimum(w - 1, n - 1 - i0), j0)
        has = (matrix_low <= matrix_high) & (steps >= 0)
        stats = {"step": steps, "i0": i0, "has": has, "cells": np.where(has, matrix_high - matrix_low + 1, 0)}
        self.stats.append(stats)
        if not self.need_scan:
            return

        # band maximum and the cell on the last row
        matrix = (cells >= matrix_low[:, None]) & (cells <= matrix_high[:, None]) & has[:, None]
        masked = np.where(matrix, h, NEG)
        index = np.arange(len(rows))
        stats["kmax"] = np.argmax(masked, axis=1)
        stats["hmax"] = masked[index, stats["kmax"]]
        row_k = n - 1 - i0
        on_row = has & (row_k >= matrix_low) & (row_k <= matrix_high)
        stats["row_h"] = np.where(on_row, h[index, np.clip(row_k, 0, w - 1)], NEG)

    def _joined(self):
        if len(self.stats) > 1:
            joined = {key: np.concatenate([chunk[key] for chunk in self.stats]) for key in self.stats[0]}
            self.stats = [joined]
        stats = self.stats[0]
        start = int(np.searchsorted(stats["step"], 0))
        return {key: value[start:] for key, value in stats.items()}

    # stop conditions over steps 0 onwards

    def _scan(self):
        s = self._joined()
        steps = s["step"]
        if not self.need_scan:
            self.scan = {"steps": steps, "cells": s["cells"], "i0": s["i0"], "has": s["has"]}
            return
        has = s["has"]
        hmax = np.where(has, s["hmax"], NEG).astype(np.int64)
        im = s["i0"] + s["kmax"]
        jm = steps - im

        running = np.maximum.accumulate(hmax)
        earlier = np.concatenate(([NEG], running[:-1]))
        improved = hmax > earlier
        best_index = np.maximum.accumulate(np.where(improved, np.arange(len(steps)), -1))
        safe = np.maximum(best_index, 0)
        ib = im[safe]
        jb = jm[safe]

        zdrop = np.zeros(len(steps), dtype=bool)
        if self.zdrop > 0:
            zdrop = has & (best_index >= 0) & (
                running - hmax > self.zdrop + self.zdrop_extend * np.abs((im - ib) - (jm - jb)))
        bound = np.where(has, hmax + self.smax * ((self.final - steps) // 2), NEG)
        bound_prev = np.concatenate(([NEG], bound[:-1]))
        reject = has & (steps >= 1) & (steps < self.final) & (bound < self.min_score) & (bound_prev < self.min_score)
        if self.mode != GLOBAL:
            reject &= running < self.min_score
        stop = zdrop | reject
        hits = np.flatnonzero(stop)
        if len(hits):
            index = int(hits[0])
            self.stop = index
            self.stop_kind = "reject" if reject[index] else "zdrop"
        self.scan = {
            "steps": steps, "has": has, "hmax": hmax, "im": im, "jm": jm,
            "running": running, "best_index": best_index, "cells": s["cells"],
            "row_h": s["row_h"], "i0": s["i0"],
        }

    def _may_stop(self):
        if self.zdrop > 0:
            return True
        return self.min_score > -(1 << 31)

    def run(self):
        last_row = self.last + 3
        may_stop = self._may_stop()
        row = 1
        scanned = 1
        while row < last_row:
            upper = min(row + CHUNK, last_row)
            self._compute(upper)
            self._evaluate(row + 1, upper)
            row = upper
            if may_stop and (row == last_row or row - scanned >= max(CHUNK, row // 4)):
                scanned = row
                self._scan()
                if self.stop is not None:
                    break
        if scanned != row:
            self._scan()
        if self.stop is None:
            self.end_step = len(self.scan["steps"]) - 1
        else:
            self.end_step = self.stop
        return self

    def raise_range(self, last_step):
        if self.range_fault is not None and self.range_fault[0] <= last_step:
            step, cell, name, gap = self.range_fault
            raise RangeError(f"{name} differ by {gap} at step {step} cell {cell}")

    # results

    def cells_through(self, step):
        return int(self.scan["cells"][:step + 1].sum())

    def value(self, i, j, state=STATE_H):
        r = i + j + 3
        k = i - self.i0[r]
        if not 0 <= k < self.w:
            return None
        value = self.hist[r, state, k + 1]
        return None if value < UNREACHED else int(value)

    def pointer(self, i, j):
        r = i + j + 3
        return int(self.ptr[r, i - self.i0[r]])

    def live(self, i, j):
        r = i + j + 3
        if r >= len(self.i0):
            return False
        k = i - self.i0[r]
        return 0 <= k < self.w and -1 <= i < self.n and -1 <= j < self.m

    def best_cell(self, step):
        scan = self.scan
        index = scan["best_index"][step]
        if index < 0:
            return None
        return int(scan["im"][index]), int(scan["jm"][index]), int(scan["hmax"][index])

    def walk(self, i, j, state):
        ops = []
        ptr, i0, w = self.ptr, self.i0, self.w
        while True:
            if i < 0 and j < 0:
                return ops, (i, j, state), "origin"
            r = i + j + 3
            k = i - i0[r]
            if not 0 <= k < w:
                raise AssertionError(f"traceback left the band at ({i}, {j})")
            pointer = int(ptr[r, k])
            if state == STATE_H:
                source = pointer & SRC_MASK
                if source == defs.SRC_DIAG:
                    ops.append(OP_M)
                    i -= 1
                    j -= 1
                elif source == defs.SRC_INS:
                    state = STATE_I
                elif source == defs.SRC_DEL:
                    state = STATE_D
                else:
                    return ops, (i, j, state), "zero"
            elif state == STATE_I:
                ops.append(OP_I)
                i -= 1
                if pointer & defs.PTR_INS_OPEN:
                    state = STATE_H
            else:
                ops.append(OP_D)
                j -= 1
                if pointer & defs.PTR_DEL_OPEN:
                    state = STATE_H

    def trace(self):
        w, num = self.w, self.num_cells
        out = []
        for r in range(1, self.end_step + 4):
            t = r - 3
            i0 = self.i0[r]
            j0 = t - i0
            cells = np.arange(num)
            i = i0 + cells
            j = j0 - cells
            live = (cells < w) & (i >= -1) & (i < self.n) & (j >= -1) & (j < self.m)
            entry = {"tile": max(t, 0) // self.tile_steps, "step": t, "i0": i0,
                     "move": None if t == -2 else self.move[r],
                     "live": live, "matrix": live & (i >= 0) & (j >= 0) & (t >= 0)}
            for state, name in enumerate(self.STATES):
                values = np.full(num, NEG_INF, dtype=np.int64)
                row = self.hist[r, state, 1:w + 1]
                finite = row > UNREACHED
                values[:w][finite] = row[finite].astype(np.int64)
                values[~live] = NEG_INF
                entry[name] = values
            pointer = np.zeros(num, dtype=np.uint8)
            if self.ptr is not None:
                pointer[:w] = self.ptr[r]
            entry["pointer"] = pointer
            out.append(entry)
        return out


class _TwoPieceBand(_Band):
    # five states per cell in absolute values, without the rolling rows of the single-piece loop
    STATES = ("H", "I1", "I2", "D1", "D2")
    SOURCES = np.array([defs.SRC2_DIAG, defs.SRC2_INS1, defs.SRC2_INS2, defs.SRC2_DEL1, defs.SRC2_DEL2])
    GAP_STATES = {defs.SRC2_INS1: STATE_I1, defs.SRC2_INS2: STATE_I2,
                  defs.SRC2_DEL1: STATE_D1, defs.SRC2_DEL2: STATE_D2}
    OPEN_FLAGS = {STATE_I1: defs.PTR2_INS1_OPEN, STATE_I2: defs.PTR2_INS2_OPEN,
                  STATE_D1: defs.PTR2_DEL1_OPEN, STATE_D2: defs.PTR2_DEL2_OPEN}
    TERMS = ("diagonal", "insertion 1", "insertion 2", "deletion 1", "deletion 2")

    def __init__(self, query, target, profile, **options):
        (open1, extend1), (open2, extend2) = profile.pieces
        self.open_costs = np.array([[open1 + extend1], [open2 + extend2]], dtype=CELL)
        self.extend_costs = np.array([[extend1], [extend2]], dtype=CELL)
        super().__init__(query, target, profile, **options)

    def _slots(self):
        pass

    def _static_moves(self):
        super()._static_moves()
        self.score -= 2 * self.extend_cost

    def _compute(self, last_row):
        w, n, m = self.w, self.n, self.m
        hist = self.hist
        local, adaptive = self.local, self.adaptive
        opens, extends = self.open_costs, self.extend_costs
        i0_list, move_list, kmax_list = self.i0, self.move, self.kmax
        static = self.score
        maximum, subtract = np.maximum, np.subtract
        up_terms = np.empty((2, 2, w), dtype=CELL)
        left_terms = np.empty((2, 2, w), dtype=CELL)

        for r in range(self.done + 1, last_row + 1):
            t = r - 3
            if adaptive:
                if t == -1:
                    move = DOWN
                elif t == 0:
                    move = RIGHT
                else:
                    move = self._steer(t, r)
                i0 = i0_list[r - 1] + move
                move_list.append(move)
                i0_list.append(i0)
            else:
                move = move_list[r]
                i0 = i0_list[r]
            j0 = t - i0

            # gap states of both pieces, then H over the five terms
            prev = hist[r - 1]
            row = hist[r, :, 1:w + 1]
            up = prev[:, move:move + w]
            left = prev[:, move + 1:move + 1 + w]
            subtract(up[0], opens, out=up_terms[0])
            subtract(up[1:3], extends, out=up_terms[1])
            maximum(up_terms[0], up_terms[1], out=row[1:3])
            subtract(left[0], opens, out=left_terms[0])
            subtract(left[3:5], extends, out=left_terms[1])
            maximum(left_terms[0], left_terms[1], out=row[3:5])
            if static is None:
                score = self.table[self.qpad[i0 + self.qoff:i0 + self.qoff + w],
                                   self.trev[self.tbase - j0:self.tbase - j0 + w]]
            else:
                score = static[r]
            shift = move + move_list[r - 1]
            np.add(hist[r - 2, 0, shift:shift + w], score, out=row[0])
            maximum(row[0], row[1:].max(axis=0), out=row[0])
            if local:
                maximum(row[0], 0, out=row[0])
            maximum(row, NEG, out=row)

            low = max(-1 - i0, j0 - m + 1)
            high = min(n - 1 - i0, j0 + 1)
            if low > 0:
                row[:, :low] = NEG
            if high < w - 1:
                row[:, max(high + 1, 0):] = NEG

            if adaptive:
                low = max(0, -i0, j0 - m + 1)
                high = min(w - 1, n - 1 - i0, j0)
                kmax_list.append(low + int(np.argmax(row[0, low:high + 1])) if t >= 0 and low <= high else -1)
        self.done = last_row

    def _evaluate(self, first_row, last_row):
        w, n, m = self.w, self.n, self.m
        rows = np.arange(first_row, last_row + 1)
        steps = rows - 3
        cells = np.arange(w)
        i0 = np.array(self.i0[first_row:last_row + 1], dtype=np.int64)
        move = np.array(self.move[first_row:last_row + 1], dtype=np.int64)
        prev = np.array(self.move[first_row - 1:last_row], dtype=np.int64)
        j0 = steps - i0

        # neighbours of every state, widened so that no difference wraps
        down = (move == DOWN)[:, None, None]
        shift = (move + prev)[:, None]
        before = self.hist[first_row - 1:last_row].astype(np.int64)
        up = np.where(down, before[:, :, 1:w + 1], before[:, :, :w])
        left = np.where(down, before[:, :, 2:], before[:, :, 1:w + 1])
        back = self.hist[first_row - 2:last_row - 1, 0].astype(np.int64)
        h_diag = np.where(shift == 1, back[:, 1:w + 1], np.where(shift == 0, back[:, :w], back[:, 2:]))
        if self.score is not None:
            score = self.score[first_row:last_row + 1]
        else:
            score = self._scores(rows, i0)
        state = self.hist[first_row:last_row + 1, :, 1:w + 1].astype(np.int64)
        h = state[:, 0]
        terms = np.stack([h_diag + score, state[:, 1], state[:, 2], state[:, 3], state[:, 4]])

        opens = self.open_costs.astype(np.int64)[:, :, None]
        extends = self.extend_costs.astype(np.int64)[:, :, None]
        gap_open = np.concatenate([up[None, :, 0] - opens, left[None, :, 0] - opens])
        gap_extend = np.concatenate([up[:, 1:3].transpose(1, 0, 2) - extends,
                                     left[:, 3:5].transpose(1, 0, 2) - extends])

        low = np.maximum(np.maximum(0, -1 - i0), j0 - m + 1)
        high = np.minimum(np.minimum(w - 1, n - 1 - i0), j0 + 1)
        live = (cells >= low[:, None]) & (cells <= high[:, None])

        if self.check_range and self.range_fault is None:
            pairs = [(f"{self.TERMS[gap + 1]} open/extend", gap_open[gap], gap_extend[gap]) for gap in range(4)]
            pairs += [(f"{self.TERMS[one]}/{self.TERMS[other]}", terms[one], terms[other])
                      for one in range(5) for other in range(one + 1, 5)]
            pairs += [("H/up H", h, up[:, 0]), ("H/left H", h, left[:, 0]), ("H/diagonal H", h, h_diag)]
            faults = []
            for pair, (name, one, other) in enumerate(pairs):
                difference = np.abs(one - other)
                bad = live & (one > UNREACHED) & (other > UNREACHED) & (difference > DIFF_LIMIT)
                hits = np.argwhere(bad)
                if len(hits):
                    index, cell = hits[0]
                    faults.append((int(index), pair, int(cell), name, int(difference[index, cell])))
            if faults:
                index, _, cell, name, gap = min(faults)
                self.range_fault = (int(steps[index]), cell, name, gap)

        if self.pointers:
            source = self.SOURCES[np.argmax(terms, axis=0)]
            if self.local:
                source = np.where(terms.max(axis=0) <= 0, defs.SRC2_ZERO, source)
            opened = (gap_open >= gap_extend) & (state[:, 1:].transpose(1, 0, 2) > UNREACHED)
            pointer = source
            for flag, bit in zip(opened, (defs.PTR2_INS1_OPEN, defs.PTR2_INS2_OPEN,
                                          defs.PTR2_DEL1_OPEN, defs.PTR2_DEL2_OPEN)):
                pointer = pointer | np.where(flag, bit, 0)
            self.ptr[first_row:last_row + 1] = np.where(live, pointer, 0)

        self._step_stats(rows, steps, i0, j0, h)

    def walk(self, i, j, state):
        ops = []
        ptr, i0, w = self.ptr, self.i0, self.w
        while True:
            if i < 0 and j < 0:
                return ops, (i, j, state), "origin"
            r = i + j + 3
            k = i - i0[r]
            if not 0 <= k < w:
                raise AssertionError(f"traceback left the band at ({i}, {j})")
            pointer = int(ptr[r, k])
            if state == STATE_H:
                source = pointer & SRC2_MASK
                if source == defs.SRC2_DIAG:
                    ops.append(OP_M)
                    i -= 1
                    j -= 1
                elif source in self.GAP_STATES:
                    state = self.GAP_STATES[source]
                elif source == defs.SRC2_ZERO:
                    return ops, (i, j, state), "zero"
                else:
                    raise AssertionError(f"pointer {pointer:#x} at ({i}, {j})")
            elif state in (STATE_I1, STATE_I2):
                ops.append(OP_I)
                i -= 1
                if pointer & self.OPEN_FLAGS[state]:
                    state = STATE_H
            else:
                ops.append(OP_D)
                j -= 1
                if pointer & self.OPEN_FLAGS[state]:
                    state = STATE_H


def _mode_result(band, step):
    scan = band.scan
    n = band.n
    result = {"cell": None, "score": 0, "flags": 0, "status": defs.ST_OK}
    if band.mode == GLOBAL:
        if not band.live(n - 1, band.m - 1) or step != band.final:
            result["status"] = defs.ST_END_UNREACHABLE
            return result
        result["cell"] = (n - 1, band.m - 1)
        result["score"] = band.value(n - 1, band.m - 1)
        return result

    best = band.best_cell(step)
    if band.mode == LOCAL:
        if best is not None and best[2] > 0:
            result["cell"] = best[:2]
            result["score"] = best[2]
        return result

    reached = np.flatnonzero(scan["has"][:step + 1] & (scan["im"][:step + 1] == n - 1))
    row_h = scan["row_h"][:step + 1]
    if band.stop_kind == "zdrop" and len(reached) == 0:
        result["cell"] = best[:2]
        result["score"] = best[2]
        result["flags"] |= defs.FLAG_CLIPPED
        return result
    index = int(np.argmax(row_h))
    if row_h[index] < UNREACHED:
        result["status"] = defs.ST_END_UNREACHABLE
        return result
    result["cell"] = (n - 1, index - (n - 1))
    result["score"] = int(row_h[index])
    return result


def _symbols(values, name):
    values = np.asarray(values, dtype=np.intp).reshape(-1)
    if values.size == 0:
        raise ValueError(f"{name} is empty")
    return values


def align(query, target, profile, mode, cigar=False, num_cells=64, protein=False, trace=False,
          query_errors=None, target_errors=None, check_range=True):
    query = _symbols(query, "query")
    target = _symbols(target, "target")
    limit = 32 if protein else DNA_SYMBOLS
    if query.max() >= limit or target.max() >= limit:
        raise ValueError("symbol outside the alphabet")
    if mode not in (GLOBAL, SEMI, LOCAL):
        raise ValueError(f"mode {mode}")
    if not 1 <= profile.band_width <= num_cells:
        raise ValueError(f"band width {profile.band_width}")
    rows = slice(None) if protein else slice(0, DNA_SYMBOLS)
    smax = max(int(np.asarray(profile.table)[rows, rows].max()), 0)

    common = dict(profile=profile, mode=mode, num_cells=num_cells, smax=smax, check_range=check_range)
    n, m = len(query), len(target)
    result = Result()
    trace_steps = [] if trace else None

    # a CIGAR job runs the band of the score-only job and walks its pointers
    band_class = _TwoPieceBand if profile.two_piece else _Band
    band = band_class(query, target, pointers=cigar or trace, **common).run()
    step = band.end_step
    band.raise_range(step)
    result.cells = band.cells_through(step)
    i0 = band.i0[step + 3]
    result.query_used = min(n, i0 + num_cells)
    result.target_used = min(m, step - i0 + 1)
    result.last_step = step
    result.tiles, result.groups = tile_plan(step, profile.two_piece)
    if trace:
        result.trace = band.trace()

    if band.stop_kind == "zdrop":
        result.flags |= defs.FLAG_ZDROP
    if band.stop_kind == "reject":
        result.status = defs.ST_BELOW_MIN
        result.flags = defs.FLAG_REJECTED
        return _read_errors(result, query_errors, target_errors)
    found = _mode_result(band, step)
    result.flags |= found["flags"]
    if found["status"] != defs.ST_OK:
        result.status = found["status"]
        result.flags = 0
        return _read_errors(result, query_errors, target_errors)

    result.score = found["score"]
    cell = found["cell"]
    if cell is not None:
        result.qend = cell[0] + 1
        result.tend = cell[1] + 1

    if result.score < profile.min_score:
        result.status = defs.ST_BELOW_MIN
        return _read_errors(result, query_errors, target_errors)

    if cigar and cell is not None:
        ops, (i, j, _), reason = band.walk(cell[0], cell[1], STATE_H)
        result.cigar = merge_runs(reversed(ops))
        result.cigar_words = cigar_words(result.cigar)
        if mode == LOCAL:
            result.qstart, result.tstart = i + 1, j + 1
    return _read_errors(result, query_errors, target_errors)


def _read_errors(result, query_errors, target_errors):
    bad = False
    if query_errors is not None:
        bad |= bool(np.any(np.asarray(query_errors, dtype=bool)[:result.query_used]))
    if target_errors is not None:
        bad |= bool(np.any(np.asarray(target_errors, dtype=bool)[:result.target_used]))
    if bad:
        cells = result.cells
        last_step = result.last_step
        used = (result.query_used, result.target_used)
        trace = result.trace
        result.__init__(status=defs.ST_SEQ_READ_ERR, cells=cells, last_step=last_step,
                        tiles=result.tiles, groups=result.groups, trace=trace)
        result.query_used, result.target_used = used
    return result
