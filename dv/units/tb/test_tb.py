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
OP_M, OP_I, OP_D = 0, 1, 2
ST_OK, ST_BELOW_MIN, ST_ABORTED = 0x00, 0x01, 0x02
WATCHDOG_CYCLES = 200000
# cycles from the kill mark to the result taken, with the writer taking words and results at random
KILL_CYCLES = 32
SEED_OFFSET = int(os.environ.get("CLN_SEED_OFFSET", "0"))


def fixed_pointer(i, j, local):
    """Pointers of the two cells of step -1."""
    if (i, j) == (-1, 0):
        return DEL_OPEN | (SRC_ZERO if local else SRC_DEL)
    return INS_OPEN | (SRC_ZERO if local else SRC_INS)


def reference_walk(job):
    """The walk of the traceback section, over the pointer rows and band of the job."""
    i, j = job.end
    state = "H"
    ops = []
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
    runs = []
    for op in reversed(ops):
        if runs and runs[-1][0] == op:
            runs[-1][1] += 1
        else:
            runs.append([op, 1])
    return [(op, length) for op, length in runs], (i + 1, j + 1)


class Job:
    """Pointer rows of one synthetic job, built around a chosen path with random cells elsewhere."""

    def __init__(self, rng, tag, runs, local=False, start=(-1, -1), extra=0, wander=0.0, walk=True,
                 rows=True):
        self.tag = tag
        self.local = local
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
            self.build_path(list(runs) + [(OP_M, 1)], start)
        self.last = self.end[0] + self.end[1] + extra
        assert self.last < PTR_ROWS
        self.steps = self.last + 1
        for _ in range(50):
            if self.plan_band(rng, wander):
                break
            wander /= 2
        else:
            raise AssertionError("path does not fit the band")
        self.fill_rows(rng)
        self.runs, self.start = reference_walk(self)
        if walk:
            assert self.runs == self.path_runs and self.start == self.path_start, (
                f"job {tag}: walk {self.runs[:4]} from {self.start}, "
                f"path {self.path_runs[:4]} from {self.path_start}")

    def build_path(self, runs, start):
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
        # tag and cycles after its walk starts at which the job is killed, and the cycles to its result
        self.kill = None
        self.kill_cycles = None

    def fail(self, text):
        raise AssertionError(f"{text} (seed {self.seed})")

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("tb_row_valid", "tb_row_first", "tb_row_last", "tb_row_move", "tb_row_ptr", "term_res_valid",
                     "term_res_tag", "term_res_status", "term_res_flags", "term_res_score", "term_res_qend",
                     "term_res_tend", "term_res_rows", "term_res_tiled", "term_res_walk", "term_res_local",
                     "term_res_step", "term_res_k", "term_res_two", "term_res_edge2", "tb_row_two", "band_bwd_err", "band_bwd_end", "wr_cig_ready", "wr_res_ready"):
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
        dut.term_res_rows.value = int(job.has_rows)
        dut.term_res_walk.value = int(job.walk)
        dut.term_res_local.value = int(job.local)

    def check_killed(self, job, fields, words):
        want_words = job.expected_words()
        got = [word for word, _, _ in words]
        if got != want_words[:len(got)] or len(got) == len(want_words):
            self.fail(f"killed job {job.tag}: {len(got)} words, not a strict prefix of its {len(want_words)}")
        want = {"tag": job.tag, "status": ST_ABORTED, "flags": 0, "score": 0, "qstart": 0, "qend": 0,
                "tstart": 0, "tend": 0, "words": 0}
        for name, value in want.items():
            if fields[name] != value:
                self.fail(f"killed job {job.tag}: result {name} {fields[name]}, expected {value}")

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
            if cycle > WATCHDOG_CYCLES:
                self.fail(f"watchdog, {done} of {len(jobs)} results")
            stall = int(dut.tb_row_stall.value)
            start_ok = int(dut.tb_start_ok.value)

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
                    self.check_killed(job, fields, words)
                    self.kill_cycles = cycle - kill_cycle
                    dut.eng_tag_kill.value = 0
                    self.kill = None
                else:
                    self.check_result(job, fields, words)
                if job.tag in walk_start:
                    self.walk_cycles[job.tag] = cycle - walk_start[job.tag]
                words = []
                done += 1

            # kill during the walk
            if self.kill is not None and kill_cycle is None and self.kill[0] in walk_start and \
                    cycle == walk_start[self.kill[0]] + self.kill[1]:
                dut.eng_tag_kill.value = 1 << self.kill[0]
                kill_cycle = cycle

            # term side, results in job order after their latency
            if term_head is None and result_queue and result_queue[0][0] <= cycle:
                term_head = result_queue[0][1]
                self.drive_result(term_head)
            elif term_head is None:
                dut.term_res_valid.value = 0
            term_ready = term_head is not None and int(dut.tb_res_ready.value)

            # rows, one cycle after the step advanced
            if row_next is not None:
                job, t = row_next
                dut.tb_row_valid.value = 1
                dut.tb_row_first.value = int(t == 0)
                dut.tb_row_move.value = job.move[t]
                dut.tb_row_ptr.value = job.row_bits(t)
                if t == 0:
                    first_cycle = cycle
                if t == job.last:
                    result_queue.append((cycle + rng.randint(*self.term_lat), job))
                row_next = None
            else:
                dut.tb_row_valid.value = 0
                dut.tb_row_first.value = 0

            # band, a job starts in one cycle and advances from the next, one step per cycle unless stalled
            if band_job is None and pending:
                job = pending[0]
                if not job.has_rows:
                    pending.pop(0)
                    band_job = job
                    band_step = 0
                elif start_ok and first_cycle < cycle:
                    pending.pop(0)
                    band_job = job
                    band_step = 0
                    first_cycle = WATCHDOG_CYCLES
            elif band_job is not None:
                job = band_job
                if not job.has_rows:
                    band_step += 1
                    if band_step >= job.steps:
                        result_queue.append((cycle + rng.randint(*self.term_lat), job))
                        band_job = None
                elif stall:
                    self.stall_cycles += 1
                elif rng.random() >= self.row_idle:
                    row_next = (job, band_step)
                    band_step += 1
                    if band_step > job.last:
                        band_job = None
        for _ in range(5):
            await FallingEdge(dut.clk)
            if int(dut.eng_cig_valid.value) or int(dut.eng_res_valid.value):
                self.fail("output after the last result")
        return cycle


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
