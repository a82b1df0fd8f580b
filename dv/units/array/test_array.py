import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

NUM_CELLS = 64
SYMBOLS = 32
ENTRY_BITS = 8
ROW_BITS = SYMBOLS * ENTRY_BITS
RIGHT, DOWN = 0, 1
RANGE_LIMIT = 255
NEG = float("-inf")
SRC_DIAG, SRC_INS, SRC_DEL, SRC_ZERO = 0, 1, 2, 3
WATCHDOG_CYCLES = 400000
SEED_OFFSET = int(os.environ.get("CLN_SEED_OFFSET", "0"))


class Job:
    def __init__(self, rng, max_len, local=False, at_limit=False, wander=0.0):
        self.local = local
        while True:
            self.gap_extend = rng.randint(0, 12)
            self.gap_open = rng.randint(0, 30)
            if 4 * (self.gap_open + self.gap_extend) <= RANGE_LIMIT:
                break
        budget = RANGE_LIMIT - 4 * (self.gap_open + self.gap_extend)
        if not at_limit:
            budget = rng.randint(0, budget)
        high = rng.randint(max(0, budget - 128), min(127, budget))
        low = high - budget
        self.table = [[rng.randint(low, high) for _ in range(SYMBOLS)] for _ in range(SYMBOLS)]
        self.table[rng.randrange(SYMBOLS)][rng.randrange(SYMBOLS)] = high
        self.table[rng.randrange(SYMBOLS)][rng.randrange(SYMBOLS)] = low
        if rng.random() < 0.6:
            for symbol in range(SYMBOLS):
                self.table[symbol][symbol] = high
        self.width = rng.choice([1, 2, 3, 5, 16, 33, 63, 64, rng.randint(1, 64)])
        self.center = self.width // 2
        alphabet = rng.choice([4, 5, SYMBOLS])
        if rng.random() < 0.15:
            self.n = rng.randint(1, 3)
            self.m = rng.randint(1, 3)
        else:
            self.n = rng.randint(max(1, max_len // 3), max_len)
            self.m = rng.choice([rng.randint(1, max_len), max(1, self.n + rng.randint(-8, 8))])
        self.target = [rng.randrange(alphabet) for _ in range(self.m)]
        if rng.random() < 0.7:
            self.query = mutate(rng, self.target, alphabet, self.n)
        else:
            self.query = [rng.randrange(alphabet) for _ in range(self.n)]
        self.n = len(self.query)
        self.rows = [row_bits(self.table[symbol]) for symbol in self.query]
        self.last = self.n + self.m - 2
        self.plan_moves(rng, wander)
        self.evaluate()

    def plan_moves(self, rng, wander):
        w, c = self.width, self.center
        self.i0 = {-2: -c - 1, -1: -c, 0: -c}
        self.move = {-1: DOWN, 0: RIGHT}
        for t in range(1, self.last + 2):
            i0 = self.i0[t - 1]
            j0 = t - 1 - i0
            if i0 + w - 1 >= self.n - 1:
                move = RIGHT
            elif j0 >= self.m - 1:
                move = DOWN
            elif rng.random() < wander:
                move = rng.choice([RIGHT, DOWN])
            else:
                move = 1 - self.move[t - 1]
            self.move[t] = move
            self.i0[t] = i0 + move

    def live(self, t, k):
        i = self.i0[t] + k
        j = t - self.i0[t] - k
        return k < self.width and -1 <= i < self.n and -1 <= j < self.m

    def mask(self, t):
        return sum(1 << k for k in range(NUM_CELLS) if self.live(t, k))

    def evaluate(self):
        gap_oe = self.gap_open + self.gap_extend
        gap_e = self.gap_extend
        cells = {(-1, -1): (0, NEG, NEG)}
        self.steps = {}
        self.range_step = None

        def check(a, b, t):
            if a != NEG and b != NEG and abs(a - b) > RANGE_LIMIT and self.range_step is None:
                self.range_step = t

        for t in range(-1, self.last + 1):
            out = []
            for k in range(NUM_CELLS):
                i = self.i0[t] + k
                j = t - i
                if not self.live(t, k):
                    out.append(None)
                    continue
                up = cells.get((i - 1, j), (NEG, NEG, NEG))
                left = cells.get((i, j - 1), (NEG, NEG, NEG))
                diag_cell = cells.get((i - 1, j - 1))
                diag = NEG if diag_cell is None else diag_cell[0] + self.table[self.query[i]][self.target[j]]
                ins_open_term, ins_ext_term = up[0] - gap_oe, up[1] - gap_e
                del_open_term, del_ext_term = left[0] - gap_oe, left[2] - gap_e
                check(ins_open_term, ins_ext_term, t)
                check(del_open_term, del_ext_term, t)
                ins = max(ins_open_term, ins_ext_term)
                dele = max(del_open_term, del_ext_term)
                ins_open = ins_open_term >= ins_ext_term and ins != NEG
                del_open = del_open_term >= del_ext_term and dele != NEG
                check(diag, ins, t)
                check(diag, dele, t)
                check(ins, dele, t)
                if diag >= ins and diag >= dele:
                    h, src = diag, SRC_DIAG
                elif ins >= dele:
                    h, src = ins, SRC_INS
                else:
                    h, src = dele, SRC_DEL
                if self.local and h <= 0:
                    h, src = 0, SRC_ZERO
                check(h, up[0], t)
                check(h, left[0], t)
                if diag_cell is not None:
                    check(h, diag_cell[0], t)
                cells[(i, j)] = (h, ins, dele)
                ptr = src | del_open << 2 | ins_open << 3
                out.append((h, ptr))
            self.steps[t] = out

    def expected(self, t):
        return self.steps[t]


def mutate(rng, source, alphabet, length):
    out = []
    for symbol in source:
        roll = rng.random()
        if roll < 0.05:
            continue
        if roll < 0.1:
            out.append(rng.randrange(alphabet))
        if roll < 0.2:
            out.append(rng.randrange(alphabet))
        else:
            out.append(symbol)
    out = out[:length] if rng.random() < 0.5 else out
    return out or [rng.randrange(alphabet)]


def row_bits(entries):
    value = 0
    for index, entry in enumerate(entries):
        value |= (entry & 0xFF) << (ENTRY_BITS * index)
    return value


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, seed, stall_rate, idle_rate, shadow_rate):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.stall_rate = stall_rate
        self.idle_rate = idle_rate
        self.shadow_rate = shadow_rate
        self.checked_steps = 0
        self.checked_cells = 0
        self.skipped_steps = 0

    def fail(self, text):
        raise AssertionError(f"{text} (seed {self.seed})")

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("arr_adv", "arr_load", "arr_adv_copy", "arr_load_copy",
                     "arr_restore_copy", "arr_fill_copy", "arr_pipe_adv", "arr_move_cur_copy", "arr_move_next_copy",
                     "arr_load_local", "arr_load_gap_open", "arr_load_gap_extend", "arr_load_center", "arr_live",
                     "arr_row_data", "arr_sym_data", "arr_shadow_row_we", "arr_shadow_row_idx",
                     "arr_shadow_sym_we", "arr_shadow_sym_idx", "arr_restore", "arr_restore_first", "arr_fill",
                     "arr_ckpt_in"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def check_step(self, job, t):
        dut = self.dut
        if job.range_step is not None and t >= job.range_step:
            self.skipped_steps += 1
            return
        h_bus = int(dut.arr_h.value)
        hv_bus = int(dut.arr_hv.value)
        ptr_bus = int(dut.arr_ptr.value)
        for k, cell in enumerate(job.expected(t)):
            hv = hv_bus >> k & 1
            ptr = field(ptr_bus, k, 4)
            if cell is None:
                if hv or ptr:
                    self.fail(f"step {t} cell {k}: not live but valid {hv} pointer {ptr}")
                continue
            h, want_ptr = cell
            if h == NEG:
                if hv:
                    self.fail(f"step {t} cell {k}: expected minus infinity")
            else:
                if not hv:
                    self.fail(f"step {t} cell {k}: expected H {h}, got invalid")
                if field(h_bus, k, 9) != h % 512:
                    self.fail(f"step {t} cell {k}: H residue {field(h_bus, k, 9)}, expected {h % 512} ({h})")
                self.checked_cells += 1
            if ptr != want_ptr:
                self.fail(f"step {t} cell {k}: pointer {ptr:04b}, expected {want_ptr:04b}")
        self.checked_steps += 1

    def check_rel(self, job, t):
        if job.range_step is not None and t >= job.range_step:
            return
        rel_bus = int(self.dut.arr_rel.value)
        for k, cell in enumerate(job.expected(t)):
            if cell is None or cell[0] == NEG:
                continue
            if field(rel_bus, k, 20) != cell[0] % (1 << 20):
                self.fail(f"step {t} cell {k}: 20-bit residue {field(rel_bus, k, 20)}, "
                          f"expected {cell[0] % (1 << 20)}")

    async def run(self, jobs):
        dut = self.dut
        rng = self.rng
        pending = list(jobs)
        current = None
        step = 0
        shadow = None
        last_adv = None
        copies_mask = (1 << len(dut.arr_move_cur_copy)) - 1
        cycles = 0
        while current is not None or pending or shadow is not None:
            await FallingEdge(dut.clk)
            cycles += 1
            if cycles > WATCHDOG_CYCLES:
                self.fail("watchdog")

            # results of the previous edge
            if last_adv is not None:
                self.check_step(*last_adv)
            if int(dut.arr_res_valid.value) and last_adv is not None:
                self.check_rel(*last_adv)

            if shadow is None and pending:
                shadow = {"job": pending.pop(0), "rows": 0, "syms": 0}
            shadow_done = False
            if shadow is not None:
                job = shadow["job"]
                need_rows = min(job.n, NUM_CELLS - job.center)
                need_syms = min(job.m, job.center + 1)
                shadow_done = shadow["rows"] == need_rows and shadow["syms"] == need_syms

            adv = current is not None and rng.random() >= self.stall_rate
            if current is None and rng.random() < self.idle_rate:
                shadow_done = False
            finishing = current is None or (adv and step == current.last)
            load = shadow_done and finishing

            # loop step of the current job
            row_busy = False
            sym_busy = False
            row_data = rng.getrandbits(ROW_BITS)
            sym_data = rng.randrange(SYMBOLS)
            if current is not None:
                job = current
                dut.arr_move_cur_copy.value = copies_mask * job.move[step]
                dut.arr_move_next_copy.value = copies_mask * job.move[step + 1]
                dut.arr_live.value = job.mask(step)
                if adv and step < job.last:
                    i0 = job.i0[step + 1]
                    j0 = step + 1 - i0
                    if job.move[step + 1] == DOWN and i0 + NUM_CELLS - 1 < job.n:
                        row_data = job.rows[i0 + NUM_CELLS - 1]
                        row_busy = True
                    if job.move[step + 1] == RIGHT and j0 < job.m:
                        sym_data = job.target[j0]
                        sym_busy = True

            # start band of the next job
            row_we = 0
            sym_we = 0
            if shadow is not None and not load:
                job = shadow["job"]
                if (not row_busy and shadow["rows"] < min(job.n, NUM_CELLS - job.center)
                        and rng.random() < self.shadow_rate):
                    row_we = 1
                    row_data = job.rows[shadow["rows"]]
                    dut.arr_shadow_row_idx.value = job.center + shadow["rows"]
                    shadow["rows"] += 1
                if (not sym_busy and shadow["syms"] < min(job.m, job.center + 1)
                        and rng.random() < self.shadow_rate):
                    sym_we = 1
                    sym_data = job.target[shadow["syms"]]
                    dut.arr_shadow_sym_idx.value = job.center - shadow["syms"]
                    shadow["syms"] += 1

            dut.arr_adv.value = int(adv)
            dut.arr_adv_copy.value = copies_mask * int(adv)
            dut.arr_pipe_adv.value = int(adv or current is None)
            dut.arr_load.value = int(load)
            dut.arr_load_copy.value = copies_mask * int(load)
            dut.arr_row_data.value = row_data
            dut.arr_sym_data.value = sym_data
            dut.arr_shadow_row_we.value = row_we
            dut.arr_shadow_sym_we.value = sym_we
            if load:
                dut.arr_load_center.value = shadow["job"].center
                dut.arr_load_local.value = int(shadow["job"].local)
                dut.arr_load_gap_open.value = shadow["job"].gap_open
                dut.arr_load_gap_extend.value = shadow["job"].gap_extend

            last_adv = (current, step) if adv else None
            if adv:
                step += 1
                if step > current.last:
                    current = None

            if load:
                current = shadow["job"]
                shadow = None
                step = 0

        for _ in range(3):
            await FallingEdge(dut.clk)
            if last_adv is not None:
                self.check_step(*last_adv)
                if int(dut.arr_res_valid.value):
                    self.check_rel(*last_adv)
                last_adv = None
            dut.arr_adv.value = 0
            dut.arr_adv_copy.value = 0
            dut.arr_load.value = 0
            dut.arr_load_copy.value = 0
            dut.arr_pipe_adv.value = 1
            dut.arr_shadow_row_we.value = 0
            dut.arr_shadow_sym_we.value = 0
        return cycles


async def run_jobs(dut, seed, count, max_len, local=False, stall_rate=0.1, idle_rate=0.05,
                   shadow_rate=0.7, wander=0.0, at_limit_rate=0.3):
    seed += SEED_OFFSET
    bench = Bench(dut, seed, stall_rate, idle_rate, shadow_rate)
    await bench.reset()
    rng = random.Random(seed * 7919)
    jobs = [Job(rng, max_len, local=local, at_limit=rng.random() < at_limit_rate, wander=wander)
            for _ in range(count)]
    cycles = await bench.run(jobs)
    skipped = sum(1 for job in jobs if job.range_step is not None)
    dut._log.info(f"seed {seed}: {count} jobs, {bench.checked_steps} steps, {bench.checked_cells} cells checked, "
                  f"{skipped} jobs left the range at some step ({bench.skipped_steps} steps skipped), "
                  f"{cycles} cycles")
    assert bench.checked_steps > 0


@cocotb.test()
async def test_global_static(dut):
    await run_jobs(dut, 11, 40, 200)


@cocotb.test()
async def test_global_back_to_back(dut):
    await run_jobs(dut, 12, 60, 120, stall_rate=0.0, idle_rate=0.0, shadow_rate=1.0)


@cocotb.test()
async def test_global_wander(dut):
    await run_jobs(dut, 13, 40, 200, wander=0.3)


@cocotb.test()
async def test_short_jobs(dut):
    await run_jobs(dut, 14, 120, 6, stall_rate=0.2)


@cocotb.test()
async def test_local(dut):
    await run_jobs(dut, 15, 40, 150, local=True, wander=0.1)
