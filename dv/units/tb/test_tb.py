import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

NUM_CELLS = 64
CENTER = NUM_CELLS // 2
PTR_ROWS = 1024
RIGHT, DOWN = 0, 1
SRC_DIAG, SRC_INS, SRC_DEL, SRC_ZERO = 0, 1, 2, 3
DEL_OPEN, INS_OPEN = 4, 8
TWO_ROWS = 512
TILE_STEPS, TILE_STEPS_TWO = 1024, 512
GROUP_STEPS = 8192
CKPT_ENTRIES = 32
SRC2_DIAG, SRC2_INS1, SRC2_INS2, SRC2_DEL1, SRC2_DEL2, SRC2_ZERO = range(6)
OPEN2 = {SRC2_INS1: 1 << 3, SRC2_INS2: 1 << 4, SRC2_DEL1: 1 << 5, SRC2_DEL2: 1 << 6}
NEG = float("-inf")
OP_M, OP_I, OP_D = 0, 1, 2
ST_OK, ST_BELOW_MIN, ST_ABORTED, ST_SEQ_READ_ERR = 0x00, 0x01, 0x02, 0x21
WATCHDOG_CYCLES = 200000
# cycles from the kill mark to the result taken, with the writer taking words and results at random
KILL_CYCLES = 32
SEED_OFFSET = int(os.environ.get("CLN_SEED_OFFSET", "0"))


def fixed_pointer(i, j, local):
    """Pointers of the two cells of step -1."""
    if (i, j) == (-1, 0):
        return DEL_OPEN | (SRC_ZERO if local else SRC_DEL)
    return INS_OPEN | (SRC_ZERO if local else SRC_INS)


def merge_runs(ops):
    runs = []
    for op in reversed(ops):
        if runs and runs[-1][0] == op:
            runs[-1][1] += 1
        else:
            runs.append([op, 1])
    return [(op, length) for op, length in runs]


def fixed_pointer_two(i, j, local, edge2):
    """Two-piece pointers of the two cells of step -1, on the piece with the cheaper first symbol."""
    if (i, j) == (-1, 0):
        src = SRC2_DEL2 if edge2 else SRC2_DEL1
        flags = OPEN2[SRC2_DEL1] | OPEN2[SRC2_DEL2]
    else:
        src = SRC2_INS2 if edge2 else SRC2_INS1
        flags = OPEN2[SRC2_INS1] | OPEN2[SRC2_INS2]
    return flags | (SRC2_ZERO if local else src)


def reference_walk_two(job):
    """The walk with states H, I1, I2, D1 and D2, keeping the step that each move leaves."""
    i, j = job.end
    state = SRC2_DIAG
    ops = []
    job.walk_steps = []
    while (i, j) != (-1, -1):
        t = i + j
        if t == -1:
            ptr = fixed_pointer_two(i, j, job.local, job.edge2)
        else:
            ptr = job.rows[t][i - job.i0[t]]
        if state == SRC2_DIAG:
            src = ptr & 7
            if src >= SRC2_ZERO:
                break
            if src == SRC2_DIAG:
                ops.append(OP_M)
                job.walk_steps.append((OP_M, t))
                i, j = i - 1, j - 1
                continue
            state = src
        if state in (SRC2_INS1, SRC2_INS2):
            ops.append(OP_I)
            i -= 1
        else:
            ops.append(OP_D)
            j -= 1
        job.walk_steps.append((ops[-1], t))
        if ptr & OPEN2[state]:
            state = SRC2_DIAG
    return merge_runs(ops), (i + 1, j + 1)


def reference_walk(job):
    """The walk of the traceback section, over the pointer rows and band of the job."""
    i, j = job.end
    state = "H"
    ops = []
    job.walk_steps = []
    while (i, j) != (-1, -1):
        t = i + j
        if t == -1:
            ptr = fixed_pointer(i, j, job.local)
        else:
            ptr = job.rows[t][i - job.i0[t]]
        src = ptr & 3
        if state == "H":
            if src == SRC_ZERO:
                break
            if src == SRC_DIAG:
                ops.append(OP_M)
                job.walk_steps.append((OP_M, t))
                i, j = i - 1, j - 1
                continue
            state = "I" if src == SRC_INS else "D"
        if state == "I":
            ops.append(OP_I)
            state = "H" if ptr & INS_OPEN else "I"
            i -= 1
        else:
            ops.append(OP_D)
            state = "H" if ptr & DEL_OPEN else "D"
            j -= 1
        job.walk_steps.append((ops[-1], t))
    runs = []
    for op in reversed(ops):
        if runs and runs[-1][0] == op:
            runs[-1][1] += 1
        else:
            runs.append([op, 1])
    return [(op, length) for op, length in runs], (i + 1, j + 1)


class Job:
    """Pointer rows of one synthetic job, built around a chosen path with random cells elsewhere."""

    # last tile whose rows the forward pass of a tiled job sends, None for a forward pass without rows
    keep = None

    def __init__(self, rng, tag, runs, local=False, start=(-1, -1), extra=0, wander=0.0, walk=True,
                 rows=True, two=False, edge2=False, tiled=False, fast_fill=False):
        self.tag = tag
        self.local = local
        self.two = two
        self.edge2 = edge2
        self.tiled = tiled
        self.fast_fill = fast_fill
        if tiled:
            self.forward = rng.randint(10, 60)
        self.walk = walk
        self.has_rows = rows
        self.status = ST_OK if walk else ST_BELOW_MIN
        self.flags = rng.randrange(8)
        self.score = rng.randrange(1, 1 << 20)
        self.steps = 0
        if not rows:
            self.steps = rng.randint(1, 40)
            self.runs = []
            return
        self.build_path(runs, start)
        if sum(self.end) < 0:
            self.build_path(list(runs) + [(OP_M, 1, 0) if two else (OP_M, 1)], start)
        self.last = self.end[0] + self.end[1] + extra
        assert tiled or self.last < (TWO_ROWS if two else PTR_ROWS)
        self.steps = self.last + 1
        for _ in range(50):
            if self.plan_band(rng, wander):
                break
            wander /= 2
        else:
            raise AssertionError("path does not fit the band")
        self.fill_rows(rng)
        self.runs, self.start = (reference_walk_two if two else reference_walk)(self)
        if walk:
            assert self.runs == self.path_runs and self.start == self.path_start, (
                f"job {tag}: walk {self.runs[:4]} from {self.start}, "
                f"path {self.path_runs[:4]} from {self.path_start}")

    def build_path(self, runs, start):
        if self.two:
            self.build_path_two(runs, start)
            return
        i, j = start
        self.cells = {}
        self.path_runs = []
        self.path_start = (start[0] + 1, start[1] + 1)
        self.start_cell = start
        for op, length in runs:
            if self.path_runs and self.path_runs[-1][0] == op:
                self.path_runs[-1] = (op, self.path_runs[-1][1] + length)
            else:
                self.path_runs.append((op, length))
        # fixed bits and their mask for every path cell, the other bits stay random
        pointers = {}
        if start != (-1, -1) and start[0] + start[1] >= 0:
            pointers[start] = (SRC_ZERO, 3)
        for op, length in self.path_runs:
            for index in range(length):
                if op == OP_M:
                    i, j = i + 1, j + 1
                    pointers[(i, j)] = (SRC_DIAG, 3)
                    continue
                if op == OP_I:
                    i += 1
                    value, mask, src = INS_OPEN if index == 0 else 0, INS_OPEN, SRC_INS
                else:
                    j += 1
                    value, mask, src = DEL_OPEN if index == 0 else 0, DEL_OPEN, SRC_DEL
                if index == length - 1:
                    value, mask = value | src, mask | 3
                pointers[(i, j)] = (value, mask)
        self.end = (i, j)
        self.pointers = pointers

    def build_path_two(self, runs, start):
        """Path cells of two-piece gaps, each run (op, length, piece) one gap of its own."""
        i, j = start
        self.path_runs = []
        self.path_start = (start[0] + 1, start[1] + 1)
        self.start_cell = start
        pointers = {}
        if start != (-1, -1) and start[0] + start[1] >= 0:
            pointers[start] = (SRC2_ZERO, 7)
        for op, length, piece in runs:
            if self.path_runs and self.path_runs[-1][0] == op:
                self.path_runs[-1] = (op, self.path_runs[-1][1] + length)
            else:
                self.path_runs.append((op, length))
            for index in range(length):
                if op == OP_M:
                    i, j = i + 1, j + 1
                    pointers[(i, j)] = (SRC2_DIAG, 7)
                    continue
                if op == OP_I:
                    i += 1
                    src = SRC2_INS1 if piece == 1 else SRC2_INS2
                else:
                    j += 1
                    src = SRC2_DEL1 if piece == 1 else SRC2_DEL2
                value, mask = (OPEN2[src] if index == 0 else 0), OPEN2[src]
                if index == length - 1:
                    value, mask = value | src, mask | 7
                pointers[(i, j)] = (value, mask)
        self.end = (i, j)
        self.pointers = pointers

    def plan_band(self, rng, wander):
        """Moves that keep every path cell inside the band."""
        on_path = {}
        for (i, j) in self.pointers:
            on_path[i + j] = i
        target = []
        row = min(self.pointers, key=lambda cell: cell[0] + cell[1])[0]
        for t in range(self.last + 1):
            row = on_path.get(t, row)
            target.append(row)
        self.move = [RIGHT]
        self.i0 = [-CENTER]
        offset = CENTER
        for t in range(1, self.last + 1):
            if rng.random() < wander:
                offset = min(NUM_CELLS - 1, max(0, offset + rng.choice([-1, 1])))
            move = DOWN if target[t] - self.i0[t - 1] > offset else RIGHT
            self.move.append(move)
            self.i0.append(self.i0[t - 1] + move)
        for (i, j) in self.pointers:
            t = i + j
            if t >= 0 and not 0 <= i - self.i0[t] < NUM_CELLS:
                return False
        return True

    def fill_rows(self, rng):
        # jobs of tens of thousands of steps draw their random cells in bulk, which gives other values
        if self.fast_fill and self.two:
            self.rows = [[source | (flags << 3) for source, flags in
                          zip(rng.choices(range(6), k=NUM_CELLS), rng.choices(range(16), k=NUM_CELLS))]
                         for _ in range(self.last + 1)]
        elif self.fast_fill:
            self.rows = [rng.choices(range(16), k=NUM_CELLS) for _ in range(self.last + 1)]
        elif self.two:
            self.rows = [[rng.randrange(6) | (rng.randrange(16) << 3) for _ in range(NUM_CELLS)]
                         for _ in range(self.last + 1)]
        else:
            self.rows = [[rng.randrange(16) for _ in range(NUM_CELLS)] for _ in range(self.last + 1)]
        for (i, j), (value, mask) in self.pointers.items():
            t = i + j
            if t >= 0:
                k = i - self.i0[t]
                self.rows[t][k] = (self.rows[t][k] & ~mask) | value

    def row_bits(self, t):
        value = 0
        for k, ptr in enumerate(self.rows[t]):
            value |= ptr << (8 * k)
        return value

    def expected_words(self):
        if not self.walk:
            return []
        return [(length << 4) | op for op, length in reversed(self.runs)]

    @property
    def moves(self):
        return sum(length for _, length in self.runs)


class RecurrenceJob(Job):
    """Two-piece pointer rows of a banded alignment of random sequences, from the recurrence itself."""

    def __init__(self, rng, tag, length, local=False, tiled=False):
        self.tag = tag
        self.local = local
        self.two = True
        self.tiled = tiled
        self.forward = rng.randint(10, 60)
        self.walk = True
        self.has_rows = True
        self.status = ST_OK
        self.flags = rng.randrange(8)
        target = [rng.randrange(4) for _ in range(length)]
        query = []
        position = 0
        while position < len(target):
            choice = rng.random()
            if choice < 0.04:
                query += [rng.randrange(4) for _ in range(rng.choice([1, 2, 3, rng.randint(4, 25)]))]
            elif choice < 0.08:
                position += rng.choice([1, 2, 3, rng.randint(4, 25)])
            else:
                query.append(target[position] if rng.random() < 0.9 else rng.randrange(4))
                position += 1
        if local:
            query = [rng.randrange(4) for _ in range(rng.randint(0, 20))] + query
            target = target + [rng.randrange(4) for _ in range(rng.randint(0, 20))]
        self.query, self.target = query or [0], target
        self.match = rng.randint(1, 3)
        self.mismatch = -rng.randint(2, 6)
        pieces = [(rng.randint(2, 6), rng.randint(2, 3)), (rng.randint(8, 24), 1)]
        if rng.random() < 0.5:
            pieces.reverse()
        (self.open1, self.extend1), (self.open2, self.extend2) = pieces
        self.edge2 = self.open2 + self.extend2 < self.open1 + self.extend1
        n, m = len(self.query), len(self.target)
        self.last = n + m - 2
        assert tiled or self.last < TWO_ROWS
        self.steps = self.last + 1
        self.plan_band(n, m)
        self.fill_rows()
        self.runs, self.start = reference_walk_two(self)
        rescored = self.rescore()
        assert rescored == self.best, f"job {tag}: cigar rescores to {rescored}, recurrence gives {self.best}"
        self.score = self.best & 0xFFFFFFFF

    def plan_band(self, n, m):
        self.move = [RIGHT]
        self.i0 = [-CENTER]
        for t in range(1, self.last + 1):
            row = (t * n) // (n + m)
            move = DOWN if row - self.i0[t - 1] > CENTER else RIGHT
            self.move.append(move)
            self.i0.append(self.i0[t - 1] + move)

    def gap_cost(self, length):
        return min(self.open1 + length * self.extend1, self.open2 + length * self.extend2)

    def fill_rows(self):
        n, m = len(self.query), len(self.target)
        first = (self.open1 + self.extend1, self.open2 + self.extend2)
        extend = (self.extend1, self.extend2)
        values = {(-1, -1): (0, NEG, NEG, NEG, NEG)}
        edge_cells = [(-1, 0), (0, -1)]
        self.rows = []
        best = None
        for t in range(-1, self.last + 1):
            if t < 0:
                cells = [(k, cell) for k, cell in enumerate(edge_cells)]
            else:
                cells = [(k, (self.i0[t] + k, t - self.i0[t] - k)) for k in range(NUM_CELLS)]
                self.rows.append([0] * NUM_CELLS)
            for k, (i, j) in cells:
                if not (-1 <= i < n and -1 <= j < m):
                    continue
                up = values.get((i - 1, j))
                left = values.get((i, j - 1))
                diag = values.get((i - 1, j - 1)) if i >= 0 and j >= 0 else None
                flags = 0
                gaps = []
                for piece in range(2):
                    for neighbour, state, src in ((up, 1 + piece, SRC2_INS1 + piece), (left, 3 + piece,
                                                                                        SRC2_DEL1 + piece)):
                        if neighbour is None:
                            gaps.append((state, NEG))
                            continue
                        opening = neighbour[0] - first[piece]
                        extending = neighbour[state] - extend[piece]
                        value = max(opening, extending)
                        if value != NEG and opening >= extending:
                            flags |= OPEN2[src]
                        gaps.append((state, value))
                gap = dict(gaps)
                terms = [NEG if diag is None else
                         diag[0] + (self.match if self.query[i] == self.target[j] else self.mismatch),
                         gap[1], gap[2], gap[3], gap[4]]
                top = max(terms)
                src = terms.index(top)
                if self.local and top <= 0:
                    top, src = 0, SRC2_ZERO
                values[(i, j)] = (top, gap[1], gap[2], gap[3], gap[4])
                if t >= 0:
                    self.rows[t][k] = src | flags
                    if self.local and i >= 0 and j >= 0 and (best is None or top > best[0]):
                        best = (top, (i, j))
        if self.local:
            self.best, self.end = best
        else:
            self.end = (n - 1, m - 1)
            self.best = values[self.end][0]
        t = sum(self.end)
        assert 0 <= self.end[0] - self.i0[t] < NUM_CELLS, "result cell outside the band"

    def rescore(self):
        i, j = self.start
        total = 0
        for op, length in self.runs:
            if op == OP_M:
                for _ in range(length):
                    total += self.match if self.query[i] == self.target[j] else self.mismatch
                    i, j = i + 1, j + 1
            else:
                total -= self.gap_cost(length)
                i, j = (i + length, j) if op == OP_I else (i, j + length)
        assert (i, j) == (self.end[0] + 1, self.end[1] + 1), "cigar does not reach the result cell"
        return total


class Bench:
    def __init__(self, dut, seed, row_idle=0.0, cig_ready=1.0, res_ready=1.0, term_lat=(6, 10)):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.row_idle = row_idle
        self.cig_ready = cig_ready
        self.res_ready = res_ready
        self.term_lat = term_lat
        self.walk_cycles = {}
        self.stall_cycles = 0
        self.job_stalls = {}
        self.recomputed = {}
        # tag and cycles after its walk starts at which the job is killed, and the cycles to its result,
        # or with a third field the cycles after the last recomputed row of that tile or after the forward
        # pass ("forward")
        self.kill = None
        self.kill_cycles = None
        self.kills = []
        self.kill_report = {}
        self.killed = set()
        self.kill_before_take = {}
        # read error of a recompute by tag: tile and row within it, or None for the load of the tile
        self.errors = {}
        self.errored = {}
        self.stops = {}
        self.refills = {}
        self.tile_end = {}
        self.forward_end = {}
        self.cycle = 0

    def fail(self, text):
        raise AssertionError(f"{text} (seed {self.seed})")

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("tb_row_valid", "tb_row_first", "tb_row_last", "tb_row_move", "tb_row_ptr", "term_res_valid",
                     "term_res_tag", "term_res_status", "term_res_flags", "term_res_score", "term_res_qend",
                     "term_res_tend", "term_res_rows", "term_res_tiled", "term_res_walk", "term_res_local",
                     "term_res_step", "term_res_k", "term_res_two", "term_res_edge2", "tb_row_two", "band_bwd_err", "band_bwd_end",
                     "band_keep_valid", "band_keep_tile", "wr_cig_ready", "wr_res_ready"):
            getattr(dut, name).value = 0
        dut.eng_tag_kill.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_result(self, job):
        dut = self.dut
        dut.term_res_valid.value = 1
        dut.term_res_tag.value = job.tag
        dut.term_res_status.value = job.status
        dut.term_res_flags.value = job.flags
        dut.term_res_score.value = job.score
        if job.has_rows:
            i, j = job.end
            dut.term_res_qend.value = i + 1
            dut.term_res_tend.value = j + 1
            dut.term_res_step.value = i + j
            dut.term_res_k.value = i - job.i0[i + j]
        else:
            dut.term_res_qend.value = 0
            dut.term_res_tend.value = 0
            dut.term_res_step.value = 0
            dut.term_res_k.value = 0
        dut.term_res_rows.value = int(job.has_rows and (not job.tiled or job.keep is not None))
        dut.term_res_tiled.value = int(job.tiled)
        dut.term_res_walk.value = int(job.walk)
        dut.term_res_local.value = int(job.local)
        dut.term_res_two.value = int(job.two)
        dut.term_res_edge2.value = int(job.edge2)

    def check_killed(self, job, fields, words, status=ST_ABORTED):
        want_words = job.expected_words()
        got = [word for word, _, _ in words]
        if status == ST_SEQ_READ_ERR:
            # the words of a job ended by a read error are undefined, only their count is bounded
            if len(got) >= len(want_words):
                self.fail(f"job {job.tag}: {len(got)} words after a read error, of its {len(want_words)}")
        elif got != want_words[:len(got)] or len(got) == len(want_words):
            self.fail(f"killed job {job.tag}: {len(got)} words, not a strict prefix of its {len(want_words)}")
        for index, (_, tag, first) in enumerate(words):
            if tag != job.tag or first != int(index == 0):
                self.fail(f"job {job.tag}: word {index} has tag {tag} and first {first}")
        want = {"tag": job.tag, "status": status, "flags": 0, "score": 0, "qstart": 0, "qend": 0,
                "tstart": 0, "tend": 0, "words": 0}
        for name, value in want.items():
            if fields[name] != value:
                self.fail(f"job {job.tag}: result {name} {fields[name]} after its cut, expected {value}")

    def check_result(self, job, fields, words):
        want_words = job.expected_words()
        if [word for word, _, _ in words] != want_words:
            got = [(word >> 4, word & 15) for word, _, _ in words][:8]
            want = [(word >> 4, word & 15) for word in want_words][:8]
            self.fail(f"job {job.tag}: {len(words)} words {got}, expected {len(want_words)} {want}")
        for index, (_, tag, first) in enumerate(words):
            if tag != job.tag or first != int(index == 0):
                self.fail(f"job {job.tag}: word {index} has tag {tag} and first {first}")
        qstart, tstart = job.start if (job.walk and job.local) else (0, 0)
        if job.has_rows:
            qend, tend = job.end[0] + 1, job.end[1] + 1
        else:
            qend, tend = 0, 0
        want = {"tag": job.tag, "status": job.status, "flags": job.flags, "score": job.score,
                "qstart": qstart, "qend": qend, "tstart": tstart, "tend": tend, "words": len(want_words)}
        for name, value in want.items():
            if fields[name] != value:
                self.fail(f"job {job.tag}: result {name} {fields[name]}, expected {value}")

    async def run(self, jobs):
        dut = self.dut
        rng = self.rng
        pending = list(jobs)
        band_job = None
        band_step = 0
        # backward pass of a tiled job: phase, tile, cycles of checkpoint load and last step of the tile
        back = None
        first_cycle = 0
        term_ready = False
        row_next = None
        result_queue = []
        term_head = None
        walk_start = {}
        taken = []
        words = []
        done = 0
        cycle = 0
        kill_cycle = None
        while done < len(jobs):
            await FallingEdge(dut.clk)
            cycle += 1
            self.cycle = cycle
            if self.kill is None and self.kills:
                self.kill = self.kills.pop(0)
                kill_cycle = None
            if cycle > WATCHDOG_CYCLES:
                self.fail(f"watchdog, {done} of {len(jobs)} results")
            stall = int(dut.tb_row_stall.value)
            start_ok = int(dut.tb_start_ok.value)
            tile_ok = int(dut.tb_tile_ok.value)
            bwd_valid = int(dut.tb_bwd_valid.value)
            bwd_walk = int(dut.tb_bwd_walk.value)
            bwd_stop = int(dut.tb_bwd_stop.value)
            if bwd_stop and (back is None or back["phase"] == "hold"):
                self.fail("backward-pass stop while the band holds no backward pass")

            # result taken by the unit at the last edge
            if term_head is not None and term_ready:
                taken.append(term_head)
                walk_start[term_head.tag] = cycle
                term_head = None
                result_queue.pop(0)

            # writer side
            cig_ready = int(rng.random() < self.cig_ready)
            dut.wr_cig_ready.value = cig_ready
            if int(dut.eng_cig_valid.value) and cig_ready:
                words.append((int(dut.eng_cig_word.value), int(dut.eng_cig_tag.value),
                              int(dut.eng_cig_first.value)))
            res_ready = int(rng.random() < self.res_ready)
            dut.wr_res_ready.value = res_ready
            if int(dut.eng_res_valid.value) and res_ready:
                fields = {name: int(getattr(dut, f"eng_res_{name}").value)
                          for name in ("tag", "status", "flags", "score", "qstart", "qend", "tstart", "tend",
                                       "words")}
                if not taken:
                    self.fail(f"result of tag {fields['tag']} without a job")
                job = taken.pop(0)
                job_words = [word for word in words if word[1] == job.tag]
                if len(job_words) != len(words):
                    self.fail(f"job {job.tag}: words of another job in its stream")
                if self.kill is not None and job.tag == self.kill[0]:
                    if kill_cycle is None:
                        self.fail(f"job {job.tag}: result before its kill")
                    self.check_killed(job, fields, words)
                    self.kill_cycles = cycle - kill_cycle
                    self.kill_report[job.tag] = (self.kill_cycles, walked_to(job, words))
                    dut.eng_tag_kill.value = 0
                    self.kill = None
                elif job.tag in self.errored:
                    self.check_killed(job, fields, words, ST_SEQ_READ_ERR)
                    self.errored[job.tag] = walked_to(job, words)
                else:
                    self.check_result(job, fields, words)
                if job.tag in walk_start:
                    self.walk_cycles[job.tag] = cycle - walk_start[job.tag]
                words = []
                done += 1

            # kill during the walk, or before its result is taken
            if self.kill is not None and kill_cycle is None:
                tag, delay, *after = self.kill
                if not after:
                    mark = walk_start.get(tag)
                elif after[0] == "forward":
                    mark = self.forward_end.get(tag)
                else:
                    mark = self.tile_end.get((tag, after[0]))
                if mark is not None and cycle >= mark + delay:
                    dut.eng_tag_kill.value = 1 << tag
                    self.killed.add(tag)
                    self.kill_before_take[tag] = tag not in walk_start
                    kill_cycle = cycle

            # term side, results in job order after their latency
            if term_head is None and result_queue and result_queue[0][0] <= cycle:
                term_head = result_queue[0][1]
                self.drive_result(term_head)
            elif term_head is None:
                dut.term_res_valid.value = 0
            term_ready = term_head is not None and int(dut.tb_res_ready.value)

            # rows, one cycle after the step advanced
            dut.band_bwd_end.value = 0
            dut.band_bwd_err.value = 0
            if row_next is not None:
                job, t, first, last, forward = row_next
                dut.tb_row_valid.value = 1
                dut.tb_row_first.value = int(first)
                dut.tb_row_last.value = int(last)
                dut.tb_row_move.value = job.move[t]
                dut.tb_row_ptr.value = job.row_bits(t)
                dut.tb_row_two.value = int(job.two)
                if first:
                    first_cycle = cycle
                if forward:
                    dut.band_keep_valid.value = 1
                    dut.band_keep_tile.value = t // (TILE_STEPS_TWO if job.two else TILE_STEPS)
                if t == job.last and not job.tiled:
                    result_queue.append((cycle + rng.randint(*self.term_lat), job))
                row_next = None
            else:
                dut.tb_row_valid.value = 0
                dut.tb_row_first.value = 0
                dut.tb_row_last.value = 0

            # band, a job starts in one cycle and advances from the next, one step per cycle unless stalled
            if band_job is None and pending:
                job = pending[0]
                if not job.has_rows or (job.tiled and job.keep is None):
                    pending.pop(0)
                    band_job = job
                    band_step = 0
                    back = None
                    dut.band_keep_valid.value = 0
                elif start_ok and first_cycle < cycle:
                    pending.pop(0)
                    band_job = job
                    band_step = 0
                    back = None
                    first_cycle = WATCHDOG_CYCLES
                    dut.band_keep_valid.value = 0
            elif band_job is not None and band_job.keep is not None and back is None:
                # forward pass that sends the rows of its tiles up to the kept one
                job = band_job
                sending = band_step // (TILE_STEPS_TWO if job.two else TILE_STEPS) <= job.keep
                if sending and stall:
                    self.count_stall(job)
                elif rng.random() >= self.row_idle:
                    if sending:
                        row_next = (job, band_step, band_step == 0, False, True)
                    band_step += 1
                    if band_step > job.last:
                        result_queue.append((cycle + rng.randint(*self.term_lat), job))
                        self.forward_end[job.tag] = cycle
                        back = {"phase": "hold"}
            elif band_job is not None and (not band_job.has_rows or (band_job.tiled and back is None)):
                # a score-only job or the forward pass of a tiled job, which send no rows
                job = band_job
                band_step += 1
                if band_step >= (job.forward if job.tiled else job.steps):
                    result_queue.append((cycle + rng.randint(*self.term_lat), job))
                    if job.tiled:
                        back = {"phase": "hold"}
                    else:
                        band_job = None
            elif band_job is not None and band_job.tiled:
                # the band samples the kill a cycle after the mark and ends its backward pass
                if band_job.tag in self.killed and back["phase"] not in ("hold", "done", "end") and \
                        kill_cycle is not None and cycle > kill_cycle:
                    self.stops.setdefault(band_job.tag, ("kill", back["phase"], back.get("tile")))
                    back.update(phase="done", delay=rng.randint(2, 4))
                back = self.backward_step(band_job, back, bwd_valid, bwd_walk, bwd_stop, tile_ok, stall)
                if "row" in back:
                    row_next = back.pop("row")
                if back.pop("err", False):
                    dut.band_bwd_err.value = 1
                if back["phase"] == "end":
                    self.recomputed[band_job.tag] = back.get("tiles", 0)
                    dut.band_bwd_end.value = 1
                    band_job = None
                    back = None
            elif band_job is not None:
                job = band_job
                if stall:
                    self.count_stall(job)
                elif rng.random() >= self.row_idle:
                    row_next = (job, band_step, band_step == 0, False, False)
                    band_step += 1
                    if band_step > job.last:
                        band_job = None
        for _ in range(5):
            await FallingEdge(dut.clk)
            if int(dut.eng_cig_valid.value) or int(dut.eng_res_valid.value):
                self.fail("output after the last result")
        return cycle

    def count_stall(self, job):
        self.stall_cycles += 1
        self.job_stalls[job.tag] = self.job_stalls.get(job.tag, 0) + 1

    def backward_step(self, job, back, bwd_valid, bwd_walk, bwd_stop, tile_ok, stall):
        """One cycle of the band in the backward pass of a tiled job, as Design, Tiled jobs describes it."""
        rng = self.rng
        size = TILE_STEPS_TWO if job.two else TILE_STEPS
        end_step = sum(job.end)
        phase = back["phase"]
        error = self.errors.get(job.tag)
        if phase == "hold":
            if bwd_valid:
                keep = job.keep is not None and job.walk and end_step // size == job.keep
                if int(self.dut.tb_bwd_keep.value) != keep:
                    self.fail(f"job {job.tag}: keep {int(self.dut.tb_bwd_keep.value)} for a result in tile "
                              f"{end_step // size} with tile {job.keep} kept, expected {int(keep)}")
                back = {"phase": "wait" if bwd_walk else "done", "tile": end_step // size, "stop": False,
                        "delay": 2, "top": True}
                if keep and back["tile"] == 0:
                    back["phase"] = "done"
                elif keep:
                    back["tile"] -= 1
            return back
        if bwd_stop and not back["stop"]:
            self.stops.setdefault(job.tag, ("stop", phase, back["tile"]))
            back.update(stop=True, phase="done", delay=rng.randint(2, 4))
        elif phase == "wait" and tile_ok:
            refill = refill_steps(job, back["tile"], back.pop("top", False))
            if refill:
                self.refills[job.tag] = self.refills.get(job.tag, 0) + 1
            # a refill sends no rows, so an eighth of its steps is wait enough for the unit and saves run time
            back.update(phase="load", delay=rng.randint(3, 70) + refill // 8)
        elif phase == "load":
            back["delay"] -= 1
            if error == (back["tile"], None) and back["delay"] == 1:
                back["phase"] = "error"
            elif back["delay"] == 0:
                back.update(phase="rows", step=back["tile"] * size,
                            last=min(end_step, back["tile"] * size + size - 1))
        elif phase == "rows":
            if stall:
                self.count_stall(job)
            elif rng.random() >= self.row_idle:
                back["row"] = (job, back["step"], back["step"] == back["tile"] * size, back["step"] == back["last"],
                               False)
                if error == (back["tile"], back["step"] - back["tile"] * size):
                    back["phase"] = "error"
                    return back
                back["step"] += 1
                if back["step"] > back["last"]:
                    back["tiles"] = back.get("tiles", 0) + 1
                    self.tile_end[(job.tag, back["tile"])] = self.cycle
                    if back["tile"] == 0:
                        back.update(phase="done", delay=rng.randint(2, 4))
                    else:
                        back.update(phase="wait", tile=back["tile"] - 1)
        elif phase == "error":
            # the mark is seen with the step that used the symbol, and no further step is taken
            self.errored[job.tag] = None
            back.update(err=True, phase="done", delay=rng.randint(2, 4))
        elif phase == "done":
            back["delay"] -= 1
            if back["delay"] == 0:
                back["phase"] = "end"
        return back


def refill_steps(job, tile, top):
    """Steps that the band runs without rows to refill the group of a tile before its recompute."""
    size = TILE_STEPS_TWO if job.two else TILE_STEPS
    per_group = GROUP_STEPS // size
    if job.last // size + 1 <= CKPT_ENTRIES or tile % per_group == 0:
        return 0
    if not top and tile % per_group != per_group - 1:
        return 0
    return (tile % per_group) * size


def walked_to(job, words):
    """Step of the cell that the walk reached with the moves of the words it sent."""
    moves = sum(word >> 4 for word, _, _ in words)
    if moves == 0:
        return sum(job.end)
    op, t = job.walk_steps[moves - 1]
    return t - (2 if op == OP_M else 1)


def runs_for(rng, kind, budget):
    """Runs whose steps stay within the budget."""
    runs = []
    steps = 0
    while True:
        if kind == "mixed":
            op = rng.choice([OP_M, OP_M, OP_I, OP_D])
            length = rng.choice([1, 1, 2, 3, rng.randint(1, 40)])
        elif kind == "choppy":
            op = rng.choice([OP_M, OP_I, OP_D])
            length = rng.choice([1, 1, 2])
        else:
            op = {"diag": OP_M, "ins": OP_I, "del": OP_D}[kind]
            length = budget
        cost = 2 * length if op == OP_M else length
        if steps + cost > budget:
            length = (budget - steps) // (2 if op == OP_M else 1)
            if length > 0:
                runs.append((op, length))
            return runs
        runs.append((op, length))
        steps += cost


def random_job(rng, tag, max_steps, local_rate=0.3, below_rate=0.05, score_only_rate=0.1):
    if rng.random() < score_only_rate:
        return Job(rng, tag, [], rows=False, walk=False)
    budget = rng.randint(1, max_steps)
    local = rng.random() < local_rate
    start = (-1, -1)
    lead = []
    if local:
        choice = rng.random()
        if choice < 0.2:
            start = rng.choice([(-1, 0), (0, -1)])
        elif choice < 0.9:
            start = (rng.randint(-1, budget // 3), rng.randint(-1, budget // 3))
            if start[0] + start[1] < 0:
                start = (0, 0)
        budget = max(2, budget - (start[0] + start[1] + 2))
        if start == (-1, -1):
            lead = [(OP_M, 1)]
    runs = lead + (runs_for(rng, "mixed", budget) or [(OP_M, 1)])
    extra = rng.choice([0, 0, 1, 2, 5])
    walk = rng.random() >= below_rate
    return Job(rng, tag, runs, local=local, start=start, extra=extra, wander=0.2, walk=walk)


def with_pieces(rng, runs):
    """Each run becomes one gap on a random piece."""
    return [(op, length, 0 if op == OP_M else rng.choice([1, 2])) for op, length in runs]


def random_job_two(rng, tag, max_steps, local_rate=0.3, below_rate=0.05, score_only_rate=0.1, tiled=False,
                   kind="mixed"):
    if rng.random() < score_only_rate:
        return Job(rng, tag, [], rows=False, walk=False, two=True)
    budget = rng.randint(max_steps // 2 if tiled else 1, max_steps)
    local = rng.random() < local_rate
    start = (-1, -1)
    lead = []
    if local:
        choice = rng.random()
        if choice < 0.2:
            start = rng.choice([(-1, 0), (0, -1)])
        elif choice < 0.9:
            start = (rng.randint(-1, budget // 3), rng.randint(-1, budget // 3))
            if start[0] + start[1] < 0:
                start = (0, 0)
        budget = max(2, budget - (start[0] + start[1] + 2))
        if start == (-1, -1):
            lead = [(OP_M, 1, 0)]
    runs = lead + with_pieces(rng, runs_for(rng, kind, budget) or [(OP_M, 1)])
    extra = 0 if tiled else rng.choice([0, 0, 1, 2, 5])
    walk = rng.random() >= below_rate
    return Job(rng, tag, runs, local=local, start=start, extra=extra, wander=0.2, walk=walk, two=True,
               edge2=rng.random() < 0.5, tiled=tiled)


def kept_tile(job, mode):
    """Tile whose rows the forward pass leaves in the store, by the rule of its mode."""
    size = TILE_STEPS_TWO if job.two else TILE_STEPS
    if mode == "semi":
        # no rows after the tile of the first step whose band holds a matrix cell of row N - 1
        row = job.end[0]
        for t in range(job.last + 1):
            if job.i0[t] <= row < job.i0[t] + NUM_CELLS and t >= row:
                return t // size
    return job.last // size


def kept_job(rng, tag, runs, two=False, mode=None, keep=None, last=None, stopped=False, wander=0.2, **kwargs):
    """A tiled job whose forward pass ends at step last and sends its rows up to the tile it keeps.

    The kept tile follows from the mode, and a keep given here is checked against it. A stopped job ends
    its forward pass by Z-drop, within tile 0 if need be.
    """
    size = TILE_STEPS_TWO if two else TILE_STEPS
    mode = mode or ("local" if kwargs.get("local") else "global")
    if two:
        runs = with_pieces(rng, runs)
    probe = Job(rng, tag, runs, two=two, tiled=True, wander=wander, **kwargs)
    if last is not None:
        extra = last - sum(probe.end)
        assert extra >= 0, f"job {tag}: result step {sum(probe.end)} beyond step {last}"
        probe = Job(rng, tag, runs, two=two, tiled=True, wander=wander, extra=extra, **kwargs)
    assert stopped or probe.last >= size, f"job {tag}: {probe.last + 1} steps fit one tile"
    assert (mode == "local") == probe.local, f"job {tag}: {mode} mode with local {probe.local}"
    assert mode != "global" or probe.last == sum(probe.end), f"job {tag}: global result before the last step"
    probe.keep = kept_tile(probe, mode)
    assert keep is None or keep == probe.keep, f"job {tag}: {mode} mode keeps tile {probe.keep}, not {keep}"
    return probe


def tile_crossings(job):
    """Operations of the moves that leave a two-piece tile for the one below."""
    crossed = set()
    for op, t in getattr(job, "walk_steps", []):
        below = t - (2 if op == OP_M else 1)
        if job.walk and below >= 0 and below // TILE_STEPS_TWO != t // TILE_STEPS_TWO:
            crossed.add(op)
    return crossed


async def start_bench(dut, seed, **kwargs):
    seed += SEED_OFFSET
    bench = Bench(dut, seed, **kwargs)
    await bench.reset()
    return bench


@cocotb.test()
async def test_random_jobs(dut):
    bench = await start_bench(dut, 21, row_idle=0.1, cig_ready=0.6, res_ready=0.6)
    rng = random.Random(bench.seed * 7919)
    jobs = [random_job(rng, tag % 32, rng.choice([8, 60, 300, 1000])) for tag in range(60)]
    cycles = await bench.run(jobs)
    dut._log.info(f"seed {bench.seed}: {len(jobs)} jobs in {cycles} cycles, {bench.stall_cycles} stalled steps")


@cocotb.test()
async def test_short_jobs(dut):
    bench = await start_bench(dut, 22, row_idle=0.0, cig_ready=0.8, res_ready=0.5)
    rng = random.Random(bench.seed * 7919)
    jobs = [random_job(rng, tag % 32, 6, score_only_rate=0.3) for tag in range(150)]
    await bench.run(jobs)


@cocotb.test()
async def test_local_ends(dut):
    bench = await start_bench(dut, 23, row_idle=0.05, cig_ready=0.7, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [random_job(rng, tag % 32, 400, local_rate=1.0, score_only_rate=0.0) for tag in range(40)]
    await bench.run(jobs)


@cocotb.test()
async def test_long_short_long(dut):
    """A long job at one end, a short one at the other and another long one, at full store."""
    bench = await start_bench(dut, 24, row_idle=0.0, cig_ready=0.3, res_ready=0.5)
    rng = random.Random(bench.seed * 7919)
    jobs = []
    for round_index in range(4):
        base = 3 * round_index
        kind = "choppy" if round_index % 2 else "mixed"
        jobs.append(Job(rng, base, runs_for(rng, kind, 1020), extra=3, wander=0.2))
        jobs.append(Job(rng, base + 1, runs_for(rng, "mixed", rng.choice([3, 12, 200])), extra=0, wander=0.2))
        jobs.append(Job(rng, base + 2, runs_for(rng, kind, 1019), extra=4, wander=0.2))
    await bench.run(jobs)
    assert bench.stall_cycles > 0, "the store never filled"
    dut._log.info(f"{bench.stall_cycles} stalled steps")


@cocotb.test()
async def test_walk_kill(dut):
    """A walk killed midway ends as ABORTED within the bound and frees its end for the jobs after it."""
    bench = await start_bench(dut, 26, row_idle=0.0, cig_ready=0.7, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [Job(rng, 1, runs_for(rng, "choppy", 1020), extra=3, wander=0.2)]
    jobs += [random_job(rng, tag, 1000, score_only_rate=0.0, below_rate=0.0) for tag in range(2, 8)]
    bench.kill = (1, 120)
    await bench.run(jobs)
    dut._log.info(f"killed walk reported {bench.kill_cycles} cycles after its kill")
    assert bench.kill_cycles is not None, "the killed job was not reported"
    assert bench.kill_cycles <= KILL_CYCLES, f"killed walk reported after {bench.kill_cycles} cycles"


@cocotb.test()
async def test_walker_rate(dut):
    """Moves retired per cycle on long runs, from the result taken to the result out."""
    bench = await start_bench(dut, 25)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        Job(rng, 1, [(OP_M, 511)]),
        Job(rng, 2, [(OP_M, 1), (OP_I, 1016), (OP_M, 1)]),
        Job(rng, 3, [(OP_M, 1), (OP_D, 1016), (OP_M, 1)]),
        Job(rng, 4, [(OP_M, 511)], local=True, start=(-1, 0)),
    ]
    await bench.run(jobs)
    limits = {1: 1.9, 2: 1.9, 3: 1.9, 4: 1.9}
    for job in jobs:
        rate = job.moves / bench.walk_cycles[job.tag]
        dut._log.info(f"job {job.tag} (runs {job.runs}): {job.moves} moves in "
                      f"{bench.walk_cycles[job.tag]} cycles, {rate:.3f} moves per cycle")
        assert rate >= limits[job.tag], f"job {job.tag}: {rate:.3f} moves per cycle"


@cocotb.test()
async def test_two_piece_jobs(dut):
    """Two-piece jobs of every length the store holds, global and local, on both edge pieces."""
    bench = await start_bench(dut, 27, row_idle=0.1, cig_ready=0.6, res_ready=0.6)
    rng = random.Random(bench.seed * 7919)
    jobs = [random_job_two(rng, tag % 32, rng.choice([8, 60, 250, 500])) for tag in range(60)]
    cycles = await bench.run(jobs)
    dut._log.info(f"seed {bench.seed}: {len(jobs)} jobs in {cycles} cycles, {bench.stall_cycles} stalled steps")


@cocotb.test()
async def test_two_piece_recurrence(dut):
    """Pointer rows of the two-piece recurrence over random similar sequences, each CIGAR rescored."""
    bench = await start_bench(dut, 28, row_idle=0.05, cig_ready=0.7, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [RecurrenceJob(rng, tag, rng.randint(10, 230), local=tag % 2 == 1) for tag in range(16)]
    gaps = sum(1 for job in jobs for op, _ in job.runs if op != OP_M)
    assert gaps > 0, "no gap in any alignment"
    await bench.run(jobs)
    dut._log.info(f"{len(jobs)} jobs with {gaps} gap runs")


@cocotb.test()
async def test_model_mix(dut):
    """Single-piece and two-piece jobs alternate on one unit, long ones at full store."""
    bench = await start_bench(dut, 29, row_idle=0.0, cig_ready=0.3, res_ready=0.5)
    rng = random.Random(bench.seed * 7919)
    jobs = []
    for round_index in range(4):
        base = 4 * round_index
        kind = "choppy" if round_index % 2 else "mixed"
        jobs.append(Job(rng, base, runs_for(rng, kind, 1020), extra=3, wander=0.2))
        jobs.append(Job(rng, base + 1, with_pieces(rng, runs_for(rng, kind, 505)), extra=rng.choice([0, 6]),
                        wander=0.2, two=True, edge2=rng.random() < 0.5))
        jobs.append(Job(rng, base + 2, runs_for(rng, "mixed", rng.choice([3, 12, 200])), extra=0, wander=0.2))
        jobs.append(Job(rng, base + 3, with_pieces(rng, runs_for(rng, kind, 504)), extra=7, wander=0.2, two=True,
                        edge2=rng.random() < 0.5))
    jobs += [random_job(rng, 16 + tag, 1000) if tag % 2 else random_job_two(rng, 16 + tag, 500)
             for tag in range(16)]
    await bench.run(jobs)
    assert bench.stall_cycles > 0, "the store never filled"
    dut._log.info(f"{bench.stall_cycles} stalled steps")


@cocotb.test()
async def test_two_piece_tiles(dut):
    """Tiled two-piece jobs walked across 512-step tiles, between single-pass jobs of both models."""
    bench = await start_bench(dut, 30, row_idle=0.05, cig_ready=0.7, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    tiled = []
    crossed = set()
    while len(tiled) < 8 or crossed != {OP_M, OP_I, OP_D}:
        assert len(tiled) < 40, f"tile boundaries crossed only by {crossed}"
        kind = rng.choice(["mixed", "choppy"])
        job = random_job_two(rng, len(tiled), 1800, local_rate=0.3, below_rate=0.0, score_only_rate=0.0,
                             tiled=True, kind=kind)
        tiled.append(job)
        crossed |= tile_crossings(job)
    tiled.append(RecurrenceJob(rng, len(tiled), rng.randint(380, 600), tiled=True))
    tiled.append(RecurrenceJob(rng, len(tiled), rng.randint(380, 600), local=True, tiled=True))
    tiled.append(Job(rng, len(tiled), with_pieces(rng, runs_for(rng, "mixed", 1500)), walk=False, two=True,
                     tiled=True))
    jobs = []
    for tag, job in enumerate(tiled):
        job.tag = tag % 32
        jobs.append(job)
        if tag % 3 == 0:
            jobs.append(random_job(rng, (tag + 16) % 32, 1000, score_only_rate=0.0))
        elif tag % 3 == 1:
            jobs.append(random_job_two(rng, (tag + 16) % 32, 500, score_only_rate=0.0))
    await bench.run(jobs)
    tiles = sum(sum(job.end) // TILE_STEPS_TWO + 1 for job in tiled)
    dut._log.info(f"{len(tiled)} tiled jobs over {tiles} tiles, tile boundaries crossed by "
                  f"{sorted('MID'[op] for op in crossed)}, {bench.stall_cycles} stalled steps")


@cocotb.test()
async def test_two_piece_rate(dut):
    """Moves retired per cycle by two-piece walks, with a single-piece walk beside them."""
    bench = await start_bench(dut, 31)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        Job(rng, 1, [(OP_M, 255, 0)], two=True),
        Job(rng, 2, [(OP_M, 1, 0), (OP_I, 507, 1), (OP_M, 1, 0)], two=True),
        Job(rng, 3, [(OP_M, 1, 0), (OP_D, 507, 2), (OP_M, 1, 0)], two=True, edge2=True),
        Job(rng, 4, [(OP_M, 1, 0), (OP_I, 250, 2), (OP_I, 257, 1), (OP_M, 1, 0)], two=True),
        Job(rng, 5, [(OP_M, 255, 0)], local=True, start=(-1, 0), two=True),
        Job(rng, 6, [(OP_M, 511)]),
    ]
    await bench.run(jobs)
    limits = {1: 0.9, 2: 1.8, 3: 1.8, 4: 1.8, 5: 0.9, 6: 1.9}
    for job in jobs:
        cycles = bench.walk_cycles[job.tag]
        rate = job.moves / cycles
        model = "two-piece" if job.two else "single-piece"
        dut._log.info(f"job {job.tag}, {model} (runs {job.runs}): {job.moves} moves in {cycles} cycles, "
                      f"{rate:.3f} moves per cycle, {cycles / job.moves:.3f} cycles per move")
        assert rate >= limits[job.tag], f"job {job.tag}: {rate:.3f} moves per cycle"


@cocotb.test()
async def test_two_piece_kill(dut):
    """A two-piece walk killed midway ends as ABORTED within the bound and frees its end."""
    bench = await start_bench(dut, 32, row_idle=0.0, cig_ready=0.7, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [Job(rng, 1, with_pieces(rng, runs_for(rng, "choppy", 505)), extra=3, wander=0.2, two=True)]
    jobs += [random_job_two(rng, tag, 500, score_only_rate=0.0, below_rate=0.0) if tag % 2 else
             random_job(rng, tag, 1000, score_only_rate=0.0, below_rate=0.0) for tag in range(2, 8)]
    bench.kill = (1, 60)
    await bench.run(jobs)
    dut._log.info(f"killed walk reported {bench.kill_cycles} cycles after its kill")
    assert bench.kill_cycles is not None, "the killed job was not reported"
    assert bench.kill_cycles <= KILL_CYCLES, f"killed walk reported after {bench.kill_cycles} cycles"


@cocotb.test()
async def test_tiles_both_models(dut):
    """Tiled jobs of both models and single-pass jobs alternate, so tiles of one model meet rows of the other."""
    bench = await start_bench(dut, 33, row_idle=0.05, cig_ready=0.5, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = []
    for tag in range(16):
        choice = tag % 4
        if choice == 0:
            local = rng.random() < 0.3
            start = (rng.randint(0, 400), rng.randint(0, 400)) if local else (-1, -1)
            runs = runs_for(rng, rng.choice(["mixed", "choppy"]), rng.randint(1100, 3000))
            jobs.append(Job(rng, tag, runs, local=local, start=start, wander=0.2, tiled=True))
        elif choice == 1:
            jobs.append(random_job_two(rng, tag, 500, score_only_rate=0.0))
        elif choice == 2:
            jobs.append(random_job_two(rng, tag, 1800, local_rate=0.3, below_rate=0.0, score_only_rate=0.0,
                                       tiled=True, kind=rng.choice(["mixed", "choppy"])))
        else:
            jobs.append(random_job(rng, tag, 1000, score_only_rate=0.0))
    await bench.run(jobs)
    dut._log.info(f"{len(jobs)} jobs, {bench.stall_cycles} stalled steps")


@cocotb.test()
async def test_two_piece_long_cigar(dut):
    """A tiled two-piece walk of more than 4,096 CIGAR words, with runs longer than 4,095."""
    bench = await start_bench(dut, 34, row_idle=0.0, cig_ready=0.8, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    runs = with_pieces(rng, runs_for(rng, "choppy", 14000))
    runs += [(OP_M, 2100, 0), (OP_D, 4200, 2), (OP_M, 1, 0), (OP_I, 4300, 1), (OP_M, 1, 0)]
    job = Job(rng, 1, runs, two=True, edge2=rng.random() < 0.5, tiled=True)
    assert len(job.runs) > 4096, f"only {len(job.runs)} runs"
    assert max(length for _, length in job.runs) > 4095, "no run longer than 4,095"
    await bench.run([job])
    dut._log.info(f"{len(job.runs)} words over {job.last // TILE_STEPS_TWO + 1} tiles")


def expected_recomputed(job):
    size = TILE_STEPS_TWO if job.two else TILE_STEPS
    if not job.walk:
        return 0
    top = sum(job.end) // size
    return top if top == job.keep else top + 1


def log_tiles(dut, bench, jobs, cycles):
    for job in jobs:
        if job.tiled:
            size = TILE_STEPS_TWO if job.two else TILE_STEPS
            dut._log.info(f"job {job.tag}, {'two' if job.two else 'single'}-piece: result in tile "
                          f"{sum(job.end) // size}, tile {job.keep} kept, {bench.recomputed.get(job.tag)} "
                          f"tiles recomputed, {len(job.runs)} words")
    dut._log.info(f"{len(jobs)} jobs in {cycles} cycles, {bench.stall_cycles} stalled steps")


@cocotb.test()
async def test_kept_tile_walk(dut):
    """Tiled jobs whose result lies in the kept top tile, walked from it into tiles recomputed below."""
    bench = await start_bench(dut, 35, row_idle=0.05, cig_ready=0.7, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "mixed", rng.randint(2200, 2900))),
        kept_job(rng, 2, runs_for(rng, "choppy", rng.randint(1100, 1450)), two=True, edge2=rng.random() < 0.5),
        kept_job(rng, 3, runs_for(rng, "choppy", rng.randint(700, 900)), two=True, edge2=rng.random() < 0.5),
        kept_job(rng, 4, runs_for(rng, "mixed", rng.randint(1200, 1500)), local=True, start=(600, 560)),
        kept_job(rng, 5, runs_for(rng, "mixed", rng.randint(400, 600)), two=True, local=True, start=(330, 300)),
    ]
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    for job in jobs[:3]:
        assert bench.recomputed[job.tag] == expected_recomputed(job), (
            f"job {job.tag}: {bench.recomputed[job.tag]} tiles recomputed, expected {expected_recomputed(job)}")


@cocotb.test()
async def test_kept_tile_zero(dut):
    """Tiled jobs that keep tile 0 with their result in it, so the walk needs no recompute.

    Semi-global jobs whose last row enters the band in tile 0 run on into tile 1, and local jobs stop by
    Z-drop within tile 0.
    """
    bench = await start_bench(dut, 36, row_idle=0.05, cig_ready=0.7, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "mixed", rng.randint(500, 950)), mode="semi", keep=0,
                 last=rng.randint(1024, 1300)),
        kept_job(rng, 2, runs_for(rng, "choppy", rng.randint(250, 470)), two=True, edge2=rng.random() < 0.5,
                 mode="semi", keep=0, last=rng.randint(512, 700)),
        kept_job(rng, 3, runs_for(rng, "mixed", rng.randint(300, 500)), keep=0, last=rng.randint(900, 1023),
                 stopped=True, local=True, start=(200, 150)),
        kept_job(rng, 4, runs_for(rng, "mixed", rng.randint(200, 400)), two=True, keep=0,
                 last=rng.randint(500, 511), stopped=True, local=True, start=(40, 60)),
    ]
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    for job in jobs:
        assert bench.recomputed[job.tag] == 0, f"job {job.tag}: {bench.recomputed[job.tag]} tiles recomputed"


@cocotb.test()
async def test_kept_tile_outside(dut):
    """Results above the kept tile, and one not walked, free the forward pass's end and recompute as before.

    The results above the kept tile are semi-global ones, whose last row enters the band while their path
    runs along a deletion a few rows above it.
    """
    bench = await start_bench(dut, 37, row_idle=0.05, cig_ready=0.7, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "mixed", rng.randint(1800, 1950)) + [(OP_D, 250), (OP_M, 20)],
                 mode="semi", keep=1, last=2900, wander=0.0),
        kept_job(rng, 2, runs_for(rng, "choppy", rng.randint(300, 400)) + [(OP_D, 250), (OP_M, 20)], two=True,
                 edge2=rng.random() < 0.5, mode="semi", keep=0, last=1400, wander=0.0),
        kept_job(rng, 3, runs_for(rng, "mixed", rng.randint(1300, 1800)), keep=1, walk=False),
        random_job_two(rng, 4, 500, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 5, runs_for(rng, "mixed", rng.randint(600, 900)), two=True, keep=1, walk=False),
        random_job(rng, 6, 1000, score_only_rate=0.0, below_rate=0.0),
    ]
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    for job in jobs:
        if job.tiled:
            assert bench.recomputed[job.tag] == expected_recomputed(job), (
                f"job {job.tag}: {bench.recomputed[job.tag]} tiles recomputed, expected {expected_recomputed(job)}")


@cocotb.test()
async def test_kept_tile_other_model(dut):
    """A single-pass job of the other model follows each kept-tile job and stalls on the walk in progress."""
    bench = await start_bench(dut, 38, row_idle=0.0, cig_ready=0.15, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "choppy", rng.randint(960, 1020)), mode="semi", keep=0,
                 last=rng.randint(1024, 1100)),
        Job(rng, 2, with_pieces(rng, runs_for(rng, "mixed", 505)), extra=3, wander=0.2, two=True,
            edge2=rng.random() < 0.5),
        kept_job(rng, 3, runs_for(rng, "choppy", rng.randint(960, 1020)), two=True, edge2=rng.random() < 0.5),
        Job(rng, 4, runs_for(rng, "mixed", 1019), extra=3, wander=0.2),
        kept_job(rng, 5, runs_for(rng, "choppy", rng.randint(1700, 1840)), local=True, start=(100, 80)),
        Job(rng, 6, with_pieces(rng, runs_for(rng, "choppy", 505)), extra=2, wander=0.2, two=True),
        random_job(rng, 7, 60, score_only_rate=0.0),
        random_job_two(rng, 8, 60, score_only_rate=0.0),
    ]
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    for tag in (1, 2, 3, 4, 5, 6):
        dut._log.info(f"job {tag}: {bench.job_stalls.get(tag, 0)} stalled steps")
    for tag in (2, 3, 4, 6):
        assert bench.job_stalls.get(tag, 0) > 0, f"job {tag} never stalled on the walk before it"


def log_stops(dut, bench, jobs):
    for job in jobs:
        if job.tiled:
            dut._log.info(f"job {job.tag}: pass ended by {bench.stops.get(job.tag)}, "
                          f"{bench.refills.get(job.tag, 0)} refills, kill {bench.kill_report.get(job.tag)}, "
                          f"read error at step {bench.errored.get(job.tag, '-')}")


@cocotb.test()
async def test_kept_tile_group(dut):
    """A kept tile 32 opens a group, so the tiles below it are recomputed after a refill of the group below.

    The first two-piece walk ends at a zero floor in tile 30 while tile 29 is recomputed. The single-piece
    job meets a read error in the refill, and the second two-piece job, whose result lies on the first steps
    of tile 32, is killed in it.
    """
    bench = await start_bench(dut, 39, row_idle=0.0, cig_ready=0.8, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "choppy", 800), two=True, edge2=rng.random() < 0.5, local=True,
                 start=(7860, 7850), fast_fill=True),
        random_job(rng, 2, 1000, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 3, runs_for(rng, "choppy", 1400), local=True, start=(15720, 15720), fast_fill=True),
        random_job_two(rng, 4, 500, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 5, runs_for(rng, "choppy", 285), two=True, edge2=rng.random() < 0.5, local=True,
                 start=(8000, 8100), fast_fill=True),
        random_job(rng, 6, 1000, score_only_rate=0.0, below_rate=0.0),
    ]
    bench.errors[3] = (31, None)
    bench.kills = [(5, 300)]
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    log_stops(dut, bench, jobs)
    for job in (jobs[0], jobs[2], jobs[4]):
        size = TILE_STEPS_TWO if job.two else TILE_STEPS
        assert job.keep == 32 and sum(job.end) // size == 32, f"job {job.tag}: result not in kept tile 32"
        assert job.last // size + 1 > CKPT_ENTRIES, f"job {job.tag}: not grouped"
        assert bench.refills.get(job.tag) == 1, f"job {job.tag}: {bench.refills.get(job.tag)} refills"
    assert sum(jobs[0].start_cell) // TILE_STEPS_TWO == 30
    assert bench.stops.get(1) is not None and bench.stops[1][0] == "stop" and bench.stops[1][1] in ("load", "rows") \
        and bench.stops[1][2] == 29, f"job 1: pass ended by {bench.stops.get(1)}, not a stop in tile 29"
    assert bench.recomputed[1] == 2, f"job 1: {bench.recomputed[1]} tiles recomputed, expected 31 and 30"
    assert 3 in bench.errored, "job 3: no read error"
    assert bench.errored[3] >= 32 * TILE_STEPS, f"job 3: walk reached step {bench.errored[3]} below its kept tile"
    assert sum(jobs[4].end) - 32 * TILE_STEPS_TWO < 4, f"job 5: result at step {sum(jobs[4].end)}"
    assert bench.stops.get(5) == ("kill", "load", 31), f"job 5: pass ended by {bench.stops.get(5)}, not in the refill"
    assert bench.kill_report[5][0] <= KILL_CYCLES, f"job 5: killed walk reported after {bench.kill_report[5][0]} cycles"


@cocotb.test()
async def test_kept_tile_kill(dut):
    """Kills in the walk of a kept tile and of the first tile recomputed below it, each followed by a clean job.

    Job 10 keeps tile 0 and is killed while its result tile 1 is recomputed, and job 12 is killed in the walk
    of a kept tile 0.
    """
    bench = await start_bench(dut, 40, row_idle=0.0, cig_ready=0.8, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "choppy", 1800)),
        random_job_two(rng, 2, 500, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 3, runs_for(rng, "choppy", 1300), two=True, edge2=rng.random() < 0.5),
        random_job(rng, 4, 1000, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 5, runs_for(rng, "choppy", 700), two=True, local=True, start=(200, 230)),
        random_job(rng, 6, 1000, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 7, runs_for(rng, "choppy", 1500)),
        kept_job(rng, 8, runs_for(rng, "choppy", 900), two=True, edge2=rng.random() < 0.5),
        random_job_two(rng, 9, 500, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 10, runs_for(rng, "choppy", 350) + [(OP_D, 250), (OP_M, 20)], two=True, mode="semi",
                 keep=0, last=1100, wander=0.0),
        random_job(rng, 11, 1000, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 12, runs_for(rng, "choppy", 470), two=True, mode="semi", keep=0, last=560),
        random_job_two(rng, 13, 500, score_only_rate=0.0, below_rate=0.0),
    ]
    # in the kept tile's walk, then in tile 1 while tile 0 is recomputed and in tile 0 after the pass
    bench.kills = [(1, 80), (3, 60, 1), (5, 40), (7, 60, 0), (10, 100), (12, 40)]
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    log_stops(dut, bench, jobs)
    for tag, kept_walk in ((1, True), (3, False), (5, True), (7, False)):
        job = jobs[tag - 1]
        size = TILE_STEPS_TWO if job.two else TILE_STEPS
        assert tag in bench.kill_report, f"job {tag}: never killed"
        latency, reached = bench.kill_report[tag]
        assert latency <= KILL_CYCLES, f"job {tag}: killed walk reported after {latency} cycles"
        if kept_walk:
            assert job.keep * size + 16 <= reached < sum(job.end), f"job {tag}: killed at step {reached}"
        else:
            assert (job.keep - 1) * size <= reached < job.keep * size, f"job {tag}: killed at step {reached}"
    for tag in (10, 12):
        assert bench.kill_report.get(tag, (KILL_CYCLES + 1,))[0] <= KILL_CYCLES, (
            f"job {tag}: killed walk reported as {bench.kill_report.get(tag)}")
    assert sum(jobs[9].end) // TILE_STEPS_TWO == 1, f"job 10: result at step {sum(jobs[9].end)}"
    for tag in (1, 3, 5, 10):
        assert bench.stops.get(tag, ("",))[0] == "kill", f"job {tag}: pass ended by {bench.stops.get(tag)}"
    for tag in (7, 12):
        assert tag not in bench.stops, f"job {tag}: pass ended by {bench.stops.get(tag)} after its last tile"


@cocotb.test()
async def test_kept_tile_read_error(dut):
    """Read errors in the recomputes below a kept tile, and in a forward pass, each followed by a clean job.

    Job 7 keeps tile 0 and meets its read error while its result tile 1 is recomputed.
    """
    bench = await start_bench(dut, 41, row_idle=0.0, cig_ready=0.8, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "choppy", 2600)),
        random_job_two(rng, 2, 500, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 3, runs_for(rng, "choppy", 1300), two=True, edge2=rng.random() < 0.5),
        random_job(rng, 4, 1000, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 5, runs_for(rng, "mixed", 1500), walk=False),
        kept_job(rng, 6, runs_for(rng, "choppy", 700), two=True, local=True, start=(150, 120)),
        kept_job(rng, 7, runs_for(rng, "choppy", 350) + [(OP_D, 250), (OP_M, 20)], two=True, mode="semi",
                 keep=0, last=1100, wander=0.0),
        random_job(rng, 8, 1000, score_only_rate=0.0, below_rate=0.0),
    ]
    jobs[4].status = ST_SEQ_READ_ERR
    # a row of tile 1 while the kept tile 2 is walked, and a row of tile 0 while tile 1 is walked
    bench.errors = {1: (1, 300), 3: (0, 100), 7: (1, 50)}
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    log_stops(dut, bench, jobs)
    assert sorted(bench.errored) == [1, 3, 7], f"read errors in jobs {sorted(bench.errored)}"
    assert bench.errored[1] >= 2 * TILE_STEPS, f"job 1: walk reached step {bench.errored[1]} below its kept tile"
    assert TILE_STEPS_TWO <= bench.errored[3] < 2 * TILE_STEPS_TWO, f"job 3: walk reached step {bench.errored[3]}"


@cocotb.test()
async def test_kept_tile_stop(dut):
    """Local walks from a kept tile end at a zero floor while the band recomputes the tile below the end."""
    bench = await start_bench(dut, 42, row_idle=0.0, cig_ready=0.8, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "choppy", 420), local=True, start=(960, 940)),
        random_job_two(rng, 2, 500, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 3, runs_for(rng, "choppy", 300), two=True, local=True, start=(300, 310)),
        random_job(rng, 4, 1000, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 5, runs_for(rng, "choppy", 230), two=True, edge2=True, local=True, start=(470, 480)),
        kept_job(rng, 6, runs_for(rng, "choppy", 600), local=True, start=(600, 620)),
        random_job_two(rng, 7, 500, score_only_rate=0.0, below_rate=0.0),
    ]
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    log_stops(dut, bench, jobs)
    for job in jobs:
        if not job.tiled:
            continue
        size = TILE_STEPS_TWO if job.two else TILE_STEPS
        floor_tile = sum(job.start_cell) // size
        assert 0 < floor_tile <= job.keep == sum(job.end) // size, f"job {job.tag}: zero floor in tile {floor_tile}"
        stop = bench.stops.get(job.tag)
        assert stop is not None and stop[0] == "stop" and stop[1] in ("load", "rows") and stop[2] == floor_tile - 1, (
            f"job {job.tag}: pass ended by {stop}, not a stop in the recompute of tile {floor_tile - 1}")
        assert bench.recomputed[job.tag] == job.keep - floor_tile, (
            f"job {job.tag}: {bench.recomputed[job.tag]} tiles recomputed, expected {job.keep - floor_tile}")


@cocotb.test()
async def test_kept_tile_cuts(dut):
    """Two-tile kept jobs cut at random points of their walk and backward pass, each followed by a job."""
    bench = await start_bench(dut, 43, row_idle=0.0, cig_ready=0.8, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    cuts = ["early", "walk", "walk", "wait", "below", "row", "load", "floor"] * 2
    rng.shuffle(cuts)
    jobs = []
    # every job has a tag of its own, because kills and read errors are planned by tag
    for index, cut in enumerate(cuts):
        tag = 2 * index
        two = index % 3 != 0
        size = TILE_STEPS_TWO if two else TILE_STEPS
        if cut == "floor":
            start_step = rng.randint(size // 2, size + size // 2)
            start = (start_step // 2, start_step - start_step // 2)
            runs = runs_for(rng, "choppy", rng.randint(size + 2, 2 * size - 10) - start_step)
            job = kept_job(rng, tag, runs, two=two, edge2=rng.random() < 0.5, local=True, start=start)
        else:
            runs = runs_for(rng, "choppy", rng.randint(2 * size - 200, 2 * size - 10))
            job = kept_job(rng, tag, runs, two=two, edge2=rng.random() < 0.5)
        job.cut = cut
        jobs.append(job)
        if cut == "early":
            bench.kills.append((tag, rng.randint(0, 14), "forward"))
        elif cut == "walk":
            bench.kills.append((tag, rng.choice([0, 1, 2, 3, rng.randint(4, 150)])))
        elif cut == "wait":
            bench.kills.append((tag, rng.randint(300, 420)))
        elif cut == "below":
            bench.kills.append((tag, rng.choice([0, 1, 2, rng.randint(3, 100)]), 0))
        elif cut == "row":
            bench.errors[tag] = (0, rng.randrange(size))
        elif cut == "load":
            bench.errors[tag] = (0, None)
        follow = random_job_two(rng, tag + 1, 500, score_only_rate=0.1) if rng.random() < 0.5 else \
            random_job(rng, tag + 1, 1000, score_only_rate=0.1)
        jobs.append(follow)
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    log_stops(dut, bench, jobs)
    early = 0
    for job in jobs:
        if not job.tiled:
            continue
        if job.cut == "early":
            assert job.tag in bench.kill_report, f"job {job.tag}: never killed"
            early += bench.kill_before_take[job.tag]
        if job.cut in ("walk", "wait", "below"):
            latency, reached = bench.kill_report[job.tag]
            assert latency <= KILL_CYCLES, f"job {job.tag}: killed walk reported after {latency} cycles"
        if job.cut in ("row", "load"):
            assert job.tag in bench.errored, f"job {job.tag}: no read error"
    dut._log.info(f"{early} of 2 early kills marked before the result was taken")
    assert early > 0, "no kill marked before its result was taken"


@cocotb.test()
async def test_kept_tile_stop_edge(dut):
    """Zero floors on the first step of a kept tile and on the last step of the tile below it.

    A walk that ends on the first step of the kept tile needs no row of the tile below, so the band must stop
    in that tile's recompute. A walk that ends on the last step of the tile below needs that tile only.
    """
    bench = await start_bench(dut, 44, row_idle=0.0, cig_ready=0.8, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = [
        kept_job(rng, 1, runs_for(rng, "choppy", 180), two=True, local=True, start=(512, 512)),
        random_job(rng, 2, 1000, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 3, runs_for(rng, "choppy", 180), two=True, edge2=True, local=True, start=(511, 512)),
        kept_job(rng, 4, runs_for(rng, "choppy", 200), local=True, start=(1024, 1024)),
        random_job_two(rng, 5, 500, score_only_rate=0.0, below_rate=0.0),
        kept_job(rng, 6, runs_for(rng, "choppy", 200), local=True, start=(1023, 1024)),
        random_job_two(rng, 7, 500, score_only_rate=0.0, below_rate=0.0),
    ]
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    log_stops(dut, bench, jobs)
    errors = []
    for job in jobs:
        if not job.tiled:
            continue
        size = TILE_STEPS_TWO if job.two else TILE_STEPS
        floor_tile = sum(job.start_cell) // size
        assert job.keep == 2 and sum(job.start_cell) in (2 * size - 1, 2 * size), f"job {job.tag}: floor misplaced"
        stop = bench.stops.get(job.tag)
        if stop is None or stop[0] != "stop" or stop[2] != floor_tile - 1:
            errors.append(f"job {job.tag}: zero floor at step {sum(job.start_cell)}, pass ended by {stop}, "
                          f"not in tile {floor_tile - 1}")
        if bench.recomputed[job.tag] != job.keep - floor_tile:
            errors.append(f"job {job.tag}: {bench.recomputed[job.tag]} tiles recomputed, "
                          f"expected {job.keep - floor_tile}")
    assert not errors, "; ".join(errors)


@cocotb.test()
async def test_tile_first_steps_stop(dut):
    """Zero floors on each of the first steps of a tile above tile 0, kept or recomputed, in both models.

    The floors on the first group of a tile lie above the group that the tile below fills, and those of the
    next group above it, so every walk must end while the band recomputes the tile below the floor.
    """
    bench = await start_bench(dut, 45, row_idle=0.0, cig_ready=0.8, res_ready=0.7)
    rng = random.Random(bench.seed * 7919)
    jobs = []
    for two, offsets in ((True, range(4)), (False, range(6))):
        size = TILE_STEPS_TWO if two else TILE_STEPS
        for offset in offsets:
            for keep in (2, 3):
                step = 2 * size + offset
                budget = (keep - 2) * size + rng.randint(120, 220)
                tag = len(jobs) % 32
                job = kept_job(rng, tag, runs_for(rng, "choppy", budget), two=two, local=True,
                               edge2=two and rng.random() < 0.5, start=(step // 2, step - step // 2), keep=keep)
                jobs.append(job)
                if rng.random() < 0.5 or (not two and offset == 5 and keep == 3):
                    tag = len(jobs) % 32
                    jobs.append(random_job_two(rng, tag, 500, score_only_rate=0.0, below_rate=0.0) if two else
                                random_job(rng, tag, 1000, score_only_rate=0.0, below_rate=0.0))
    cycles = await bench.run(jobs)
    log_tiles(dut, bench, jobs, cycles)
    log_stops(dut, bench, jobs)
    errors = []
    for job in jobs:
        if not job.tiled:
            continue
        size = TILE_STEPS_TWO if job.two else TILE_STEPS
        floor_tile = sum(job.start_cell) // size
        assert floor_tile == 2 and sum(job.end) // size == job.keep, f"job {job.tag}: floor or result misplaced"
        stop = bench.stops.get(job.tag)
        if stop is None or stop[0] != "stop" or stop[2] != floor_tile - 1:
            errors.append(f"job {job.tag}: zero floor at step {sum(job.start_cell)}, pass ended by {stop}, "
                          f"not in tile {floor_tile - 1}")
        if bench.recomputed[job.tag] != job.keep - floor_tile:
            errors.append(f"job {job.tag}: {bench.recomputed[job.tag]} tiles recomputed, "
                          f"expected {job.keep - floor_tile}")
    assert not errors, "; ".join(errors)
