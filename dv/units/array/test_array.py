import itertools
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

NUM_CELLS = 64
SYMBOLS = 32
ENTRY_BITS = 8
ROW_BITS = SYMBOLS * ENTRY_BITS
PTR_BITS = 8
RIGHT, DOWN = 0, 1
RANGE_LIMIT = 255
NEG = float("-inf")
SRC_DIAG, SRC_INS, SRC_DEL, SRC_ZERO = 0, 1, 2, 3
# two-piece pointer sources, in the tie order of the candidates
SRC2_DIAG, SRC2_INS1, SRC2_INS2, SRC2_DEL1, SRC2_DEL2, SRC2_ZERO = 0, 1, 2, 3, 4, 5
WATCHDOG_CYCLES = 400000
SEED_OFFSET = int(os.environ.get("CLN_SEED_OFFSET", "0"))
MODES = ("global", "semi", "local")
GAP_SHAPES = ("random", "long_cheap", "equal", "same_open", "same_extend", "free_extend", "dominant",
              "max_open", "zero_open")


def draw_pieces(rng, shape):
    """Gap pieces (o1, e1, o2, e2) of one shape, accepted when 4 * max(O1, O2) <= 255."""
    while True:
        o1, e1 = rng.randint(0, 40), rng.randint(0, 15)
        o2, e2 = rng.randint(0, 40), rng.randint(0, 15)
        if shape == "long_cheap":
            # the usual two-piece profile: a cheap short gap and a costly open with a cheaper extend
            o1, e1 = rng.randint(0, 12), rng.randint(1, 8)
            o2, e2 = o1 + rng.randint(4, 45), rng.randint(0, e1 - 1)
        elif shape == "equal":
            o2, e2 = o1, e1
        elif shape == "same_open":
            e2 = rng.randint(0, 15)
            o2 = o1 + e1 - e2
        elif shape == "same_extend":
            e2 = e1
        elif shape == "free_extend":
            e2 = 0
        elif shape == "dominant":
            o2, e2 = rng.randint(0, o1), rng.randint(0, e1)
        elif shape == "max_open":
            e1 = rng.randint(0, 63)
            o1 = 63 - e1
            e2 = rng.randint(0, 63)
            o2 = rng.randint(0, 63 - e2)
        elif shape == "zero_open":
            o1 = 0
        if o2 < 0 or 4 * max(o1 + e1, o2 + e2) > RANGE_LIMIT:
            continue
        if rng.random() < 0.5:
            o1, e1, o2, e2 = o2, e2, o1, e1
        return o1, e1, o2, e2


class Job:
    def __init__(self, rng, max_len, local=False, at_limit=False, wander=0.0, two=None, mode=None,
                 shape=None, width=None, lengths=None, long_indels=False, tiles=None, garbage=None):
        """A job of the array. two=None keeps the 1.0 stimulus of the original tests (a single-piece job whose
        second piece is not drawn), two=False is a single-piece job among two-piece ones, two=True a two-piece
        job. garbage gives the second piece that the load offers to a single-piece job."""
        self.mode = mode or ("local" if local else "global")
        self.local = self.mode == "local"
        self.two = bool(two)
        if two is None:
            while True:
                self.gap_extend = rng.randint(0, 12)
                self.gap_open = rng.randint(0, 30)
                if 4 * (self.gap_open + self.gap_extend) <= RANGE_LIMIT:
                    break
            self.gap_open2, self.gap_extend2 = 0, 0
            self.shape = "single"
        else:
            self.shape = shape or rng.choice(GAP_SHAPES)
            o1, e1, o2, e2 = draw_pieces(rng, self.shape)
            self.gap_open, self.gap_extend = o1, e1
            if self.two:
                self.gap_open2, self.gap_extend2 = o2, e2
            else:
                self.shape = "single"
                self.gap_open2, self.gap_extend2 = garbage if garbage is not None else (o2, e2)
        big = self.gap_open + self.gap_extend
        if self.two:
            big = max(big, self.gap_open2 + self.gap_extend2)
        budget = RANGE_LIMIT - 4 * big
        if not at_limit:
            budget = rng.randint(0, budget)
        self.at_limit = at_limit
        high = rng.randint(max(0, budget - 128), min(127, budget))
        low = high - budget
        self.table = [[rng.randint(low, high) for _ in range(SYMBOLS)] for _ in range(SYMBOLS)]
        self.table[rng.randrange(SYMBOLS)][rng.randrange(SYMBOLS)] = high
        self.table[rng.randrange(SYMBOLS)][rng.randrange(SYMBOLS)] = low
        if rng.random() < 0.6:
            for symbol in range(SYMBOLS):
                self.table[symbol][symbol] = high
        self.width = width if width is not None else rng.choice([1, 2, 3, 5, 16, 33, 63, 64, rng.randint(1, 64)])
        self.center = self.width // 2
        alphabet = rng.choice([4, 5, SYMBOLS])
        if lengths is not None:
            self.n, self.m = lengths
        elif rng.random() < 0.15:
            self.n = rng.randint(1, 3)
            self.m = rng.randint(1, 3)
        else:
            self.n = rng.randint(max(1, max_len // 3), max_len)
            self.m = rng.choice([rng.randint(1, max_len), max(1, self.n + rng.randint(-8, 8))])
        self.target = [rng.randrange(alphabet) for _ in range(self.m)]
        if lengths is not None and min(lengths) < 8:
            self.query = [rng.randrange(alphabet) for _ in range(self.n)]
        elif long_indels and rng.random() < 0.8:
            self.query = mutate_long(rng, self.target, alphabet, self.n)
        elif rng.random() < 0.7:
            self.query = mutate(rng, self.target, alphabet, self.n)
        else:
            self.query = [rng.randrange(alphabet) for _ in range(self.n)]
        self.n = len(self.query)
        self.rows = [row_bits(self.table[symbol]) for symbol in self.query]
        self.last = self.n + self.m - 2
        self.plan_moves(rng, wander)
        if two is None:
            self.evaluate()
        else:
            self.evaluate_two()
            if not self.two:
                # the two-piece reference with one piece must be the 1.0 reference, cell for cell
                steps, violations = self.steps, self.violations
                self.evaluate()
                if steps != self.steps:
                    raise AssertionError(f"two-piece reference with one piece differs from the 1.0 reference "
                                         f"({self.describe()})")
                self.violations = violations
        self.plan_tiles(rng, tiles)

    def describe(self):
        pieces = f"o1 {self.gap_open} e1 {self.gap_extend}"
        if self.two:
            pieces += f" o2 {self.gap_open2} e2 {self.gap_extend2}"
        flat = [entry for row in self.table for entry in row]
        spread = max(max(flat), 0) - min(min(flat), 0)
        return (f"{self.mode} {'two-piece' if self.two else 'single-piece'} {self.shape}, {pieces}, S {spread}, "
                f"width {self.width}, N {self.n}, M {self.m}")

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

    def plan_tiles(self, rng, tiles):
        """Checkpoint plan: the forward pass saves the state before the first step of every tile (and before
        one step inside it), and the backward pass restores the tiles from the last one down to tile 0 and
        recomputes each to its end."""
        self.saves = set()
        self.restores = []
        if tiles is None:
            return
        size = tiles if isinstance(tiles, int) else rng.randint(1, max(1, self.last))
        starts = list(range(0, self.last + 1, size))
        for start in starts:
            self.saves.add(start)
            inner = rng.randint(start, min(start + size - 1, self.last))
            self.saves.add(inner)
        for start in reversed(starts):
            end = min(start + size - 1, self.last)
            if start == starts[-1] and rng.random() < 0.5:
                # the tile holding the result ends at the result step
                end = rng.randint(start, end)
            self.restores.append((start, end))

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
        self.violations = []

    def evaluate_two(self):
        """Two-piece reference, written from the recurrence of doc/algorithm.rst (Two-piece gaps):

            Ip(i,j) = max(H(i-1,j) - Op, Ip(i-1,j) - Xp)     p = 1, 2
            Dp(i,j) = max(H(i,j-1) - Op, Dp(i,j-1) - Xp)
            H(i,j)  = max(H(i-1,j-1) + s, I1, I2, D1, D2)

        with the first candidate of diagonal, I1, I2, D1, D2 taking ties and opening winning over extending.
        A single-piece job has the first piece only, and its candidates diagonal, I, D keep the 1.0 codes.
        Every pair of values that the recurrence compares, and every pair of neighbouring H, is recorded when
        it differs by more than 255."""
        pieces = [(self.gap_open + self.gap_extend, self.gap_extend)]
        if self.two:
            pieces.append((self.gap_open2 + self.gap_extend2, self.gap_extend2))
        count = len(pieces)
        none = (NEG,) * count
        # H, the insertion states and the deletion states of every cell
        cells = {(-1, -1): (0, none, none)}
        self.steps = {}
        self.range_step = None
        self.violations = []

        for t in range(-1, self.last + 1):
            out = []
            for k in range(NUM_CELLS):
                i = self.i0[t] + k
                j = t - i
                if not self.live(t, k):
                    out.append(None)
                    continue

                def check(what, a, b):
                    if a != NEG and b != NEG and abs(a - b) > RANGE_LIMIT:
                        if self.range_step is None:
                            self.range_step = t
                        self.violations.append((t, k, i, j, what, a, b))

                up_h, up_ins, _ = cells.get((i - 1, j), (NEG, none, none))
                left_h, _, left_del = cells.get((i, j - 1), (NEG, none, none))
                diag_cell = cells.get((i - 1, j - 1))
                diag = NEG if diag_cell is None else diag_cell[0] + self.table[self.query[i]][self.target[j]]
                ins, ins_opened, dels, del_opened = [], [], [], []
                for p, (open_cost, extend_cost) in enumerate(pieces):
                    for source_h, states, value, opened, name in ((up_h, up_ins, ins, ins_opened, "I"),
                                                                  (left_h, left_del, dels, del_opened, "D")):
                        start = source_h - open_cost
                        grow = states[p] - extend_cost
                        check(f"{name}{p + 1} open/extend", start, grow)
                        best = max(start, grow)
                        value.append(best)
                        opened.append(best != NEG and start >= grow)
                candidates = [diag] + ins + dels
                names = ["diag"] + [f"I{p + 1}" for p in range(count)] + [f"D{p + 1}" for p in range(count)]
                for (name_a, a), (name_b, b) in itertools.combinations(zip(names, candidates), 2):
                    check(f"{name_a}/{name_b}", a, b)
                h = max(candidates)
                source = candidates.index(h)
                if self.local and h <= 0:
                    h = 0
                    source = SRC2_ZERO if self.two else SRC_ZERO
                check("H/up H", h, up_h)
                check("H/left H", h, left_h)
                if diag_cell is not None:
                    check("H/diagonal H", h, diag_cell[0])
                cells[(i, j)] = (h, tuple(ins), tuple(dels))
                if self.two:
                    ptr = source | ins_opened[0] << 3 | ins_opened[1] << 4 | del_opened[0] << 5 | del_opened[1] << 6
                else:
                    ptr = source | del_opened[0] << 2 | ins_opened[0] << 3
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


def mutate_long(rng, source, alphabet, length):
    """Copies with long insertions and deletions, so that both gap pieces take part."""
    out = []
    index = 0
    while index < len(source):
        roll = rng.random()
        if roll < 0.03:
            index += rng.randint(1, 30)
        elif roll < 0.06:
            out += [rng.randrange(alphabet) for _ in range(rng.randint(1, 30))]
        elif roll < 0.12:
            out.append(rng.randrange(alphabet))
            index += 1
        else:
            out.append(source[index])
            index += 1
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
        self.saved = 0
        self.restored = 0
        self.recomputed_steps = 0
        self.second_piece_saved = 0
        self.backward_cycles = 0

    def fail(self, text):
        raise AssertionError(f"{text} (seed {self.seed})")

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        await self.pulse_reset()

    async def pulse_reset(self):
        dut = self.dut
        for name in ("arr_adv", "arr_load", "arr_adv_copy", "arr_load_copy",
                     "arr_restore_copy", "arr_fill_copy", "arr_pipe_adv", "arr_move_cur_copy", "arr_move_next_copy",
                     "arr_load_local", "arr_load_gap_open", "arr_load_gap_extend", "arr_load_center", "arr_live",
                     "arr_row_data", "arr_sym_data", "arr_shadow_row_we", "arr_shadow_row_idx",
                     "arr_shadow_sym_we", "arr_shadow_sym_idx", "arr_restore", "arr_restore_first", "arr_fill",
                     "arr_ckpt_in", "arr_load_gap_two", "arr_load_gap_open2", "arr_load_gap_extend2"):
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
            ptr = field(ptr_bus, k, PTR_BITS)
            if cell is None:
                if hv or ptr:
                    self.fail(f"step {t} cell {k}: not live but valid {hv} pointer {ptr}")
                continue
            h, want_ptr = cell
            if h == NEG:
                if hv:
                    self.fail(f"step {t} cell {k}: expected minus infinity ({job.describe()})")
            else:
                if not hv:
                    self.fail(f"step {t} cell {k}: expected H {h}, got invalid ({job.describe()})")
                if field(h_bus, k, 9) != h % 512:
                    self.fail(f"step {t} cell {k}: H residue {field(h_bus, k, 9)}, expected {h % 512} ({h}) "
                              f"({job.describe()})")
                self.checked_cells += 1
            if ptr != want_ptr:
                self.fail(f"step {t} cell {k}: pointer {ptr:08b}, expected {want_ptr:08b} ({job.describe()})")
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

    def save_or_compare(self, job, t, ckpts):
        """The state before step t: saved in the forward pass, and equal to it, bit for bit, when a recompute
        from an earlier checkpoint reaches step t again."""
        if t not in job.saves:
            return
        state = int(self.dut.arr_ckpt.value)
        if t not in ckpts:
            ckpts[t] = state
            self.saved += 1
            self.second_piece_saved += count_second_piece(state)
        else:
            cells = ckpt_diff(ckpts[t], state, live=[job.live(t, k) for k in range(NUM_CELLS)])
            if cells:
                self.fail(f"recomputed state before step {t} differs from the saved checkpoint in cells {cells} "
                          f"({job.describe()})")

    def drive_step(self, job, step, adv, rng):
        """Moves and live cells of step `step`, and the row or symbol that the advance into the next step takes."""
        dut = self.dut
        copies_mask = (1 << len(dut.arr_move_cur_copy)) - 1
        row_data = rng.getrandbits(ROW_BITS)
        sym_data = rng.randrange(SYMBOLS)
        row_busy = False
        sym_busy = False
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
        return row_data, sym_data, row_busy, sym_busy

    def set_enables(self, adv=0, load=0, restore=0, fill=0, pipe=1):
        dut = self.dut
        copies_mask = (1 << len(dut.arr_move_cur_copy)) - 1
        dut.arr_adv.value = int(adv)
        dut.arr_adv_copy.value = copies_mask * int(adv)
        dut.arr_pipe_adv.value = int(pipe)
        dut.arr_load.value = int(load)
        dut.arr_load_copy.value = copies_mask * int(load)
        dut.arr_restore.value = int(restore)
        dut.arr_restore_copy.value = copies_mask * int(restore)
        dut.arr_fill.value = int(fill)
        dut.arr_fill_copy.value = copies_mask * int(fill)

    async def backward(self, job, ckpts, last_adv):
        """Backward pass of a tiled job: restore each tile's checkpoint, check that the cells hold it bit for
        bit, fill the start band through the row and symbol shift, and recompute the tile."""
        dut = self.dut
        rng = self.rng
        for start, end in job.restores:
            await FallingEdge(dut.clk)
            self.backward_cycles += 1
            if last_adv is not None:
                self.check_step(*last_adv)
                last_adv = None
            self.set_enables(restore=1)
            dut.arr_shadow_row_we.value = 0
            dut.arr_shadow_sym_we.value = 0
            dut.arr_ckpt_in.value = ckpts[start]
            dut.arr_restore_first.value = int(start == 0)
            self.restored += 1

            i0 = job.i0[start]
            j0 = start - i0
            for index in range(NUM_CELLS):
                await FallingEdge(dut.clk)
                self.backward_cycles += 1
                if index == 0 and int(dut.arr_ckpt.value) != ckpts[start]:
                    self.fail(f"restored state before step {start} differs from its checkpoint in cells "
                              f"{ckpt_diff(ckpts[start], int(dut.arr_ckpt.value))} ({job.describe()})")
                self.set_enables(fill=1)
                dut.arr_restore_first.value = 0
                dut.arr_ckpt_in.value = rng.getrandbits(len(dut.arr_ckpt_in))
                row = i0 + index
                sym = j0 - (NUM_CELLS - 1) + index
                dut.arr_row_data.value = job.rows[row] if 0 <= row < job.n else rng.getrandbits(ROW_BITS)
                dut.arr_sym_data.value = job.target[sym] if 0 <= sym < job.m else rng.randrange(SYMBOLS)

            step = start
            while step <= end:
                await FallingEdge(dut.clk)
                self.backward_cycles += 1
                if self.backward_cycles > WATCHDOG_CYCLES:
                    self.fail("watchdog in the backward pass")
                if last_adv is not None:
                    self.check_step(*last_adv)
                    if int(dut.arr_res_valid.value):
                        self.check_rel(*last_adv)
                self.save_or_compare(job, step, ckpts)
                adv = rng.random() >= self.stall_rate
                row_data, sym_data, _, _ = self.drive_step(job, step, adv, rng)
                self.set_enables(adv=adv, pipe=adv)
                dut.arr_row_data.value = row_data
                dut.arr_sym_data.value = sym_data
                last_adv = (job, step) if adv else None
                if adv:
                    step += 1
                    self.recomputed_steps += 1
        return last_adv

    async def run(self, jobs):
        dut = self.dut
        rng = self.rng
        aux = random.Random(self.seed * 31 + 7)
        pending = list(jobs)
        current = None
        step = 0
        shadow = None
        last_adv = None
        ckpts = {}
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
            if current is not None and current.saves:
                self.save_or_compare(current, step, ckpts)

            # the band takes no start band while a tiled job runs
            tiled = current is not None and bool(current.restores)
            if shadow is None and pending and not tiled:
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
            finishing = current is None or (adv and step == current.last and not tiled)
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
            if shadow is not None and not load and not tiled:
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
                dut.arr_load_gap_two.value = int(shadow["job"].two)
                dut.arr_load_gap_open2.value = shadow["job"].gap_open2
                dut.arr_load_gap_extend2.value = shadow["job"].gap_extend2
            else:
                # the load fields are read only with the load
                dut.arr_load_gap_two.value = aux.getrandbits(1)
                dut.arr_load_gap_open2.value = aux.getrandbits(8)
                dut.arr_load_gap_extend2.value = aux.getrandbits(8)

            last_adv = (current, step) if adv else None
            if adv:
                step += 1
                if step > current.last:
                    if current.restores:
                        # the last advance of the backward pass is on the next edge, and the loop drives the
                        # enables again at the falling edge after it
                        last_adv = await self.backward(current, ckpts, last_adv)
                        ckpts = {}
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


CELL_CKPT_BITS = 96
# fields of a cell's checkpoint word, (lsb, width, the valid bit that makes it meaningful)
CKPT_FIELDS = {
    "h": (0, 9, 9), "hv": (9, 1, None), "i1": (10, 9, 19), "i1v": (19, 1, None), "d1": (20, 9, 29),
    "d1v": (29, 1, None), "diag": (30, 9, 39), "diag_v": (39, 1, None), "diag_small": (40, 1, 39),
    "src_h": (41, 9, 9), "src_rel": (50, 24, 9), "src_low": (74, 1, 9), "src_near": (75, 1, 9),
    "i2": (76, 9, 85), "i2v": (85, 1, None), "d2": (86, 9, 95), "d2v": (95, 1, None),
}


def count_second_piece(state):
    """Valid I2 and D2 states in a checkpoint."""
    count = 0
    for k in range(NUM_CELLS):
        word = field(state, k, CELL_CKPT_BITS)
        count += (word >> CKPT_FIELDS["i2v"][0] & 1) + (word >> CKPT_FIELDS["d2v"][0] & 1)
    return count


def meaningful_bits(word, live):
    """A cell word with every value that no later step reads cleared: a value whose valid bit is clear, and
    the diagonal term of a cell that is not live in the step. The band fills rows and symbols outside the
    matrix with whatever the streams hold, so those may differ between a forward pass and a recompute."""
    out = 0
    for name, (lsb, width, valid) in CKPT_FIELDS.items():
        if name.startswith("diag") and name != "diag_v" and not live:
            continue
        if valid is None or word >> valid & 1:
            out |= word & (((1 << width) - 1) << lsb)
    return out


def ckpt_diff(want, got, live=None):
    """Cells whose checkpoint words differ, every bit of them, or only the meaningful bits when the live
    cells of the step are given."""
    cells = []
    for k in range(NUM_CELLS):
        a, b = field(want, k, CELL_CKPT_BITS), field(got, k, CELL_CKPT_BITS)
        if live is not None:
            a, b = meaningful_bits(a, live[k]), meaningful_bits(b, live[k])
        if a != b:
            names = [name for name, (lsb, width, _) in CKPT_FIELDS.items()
                     if (a ^ b) >> lsb & ((1 << width) - 1)]
            cells.append((k, names))
    return cells[:8]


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


def range_report(jobs):
    """Every compared difference of an accepted profile stays within 255. A job that leaves the range would be
    a fault of the range check in the specification, so the test fails with the stimulus and the pair."""
    lines = []
    for job in jobs:
        if job.violations:
            t, k, i, j, what, a, b = job.violations[0]
            lines.append(f"{job.describe()}: {len(job.violations)} compares beyond 255, first at step {t} cell {k} "
                         f"({i}, {j}), {what}: {a} against {b}, difference {a - b}; table {job.table}, "
                         f"query {job.query}, target {job.target}, moves {[job.move[t] for t in sorted(job.move)]}")
    return lines


async def run_two(dut, seed, jobs_of, stall_rate=0.1, idle_rate=0.05, shadow_rate=0.7, need_second=True):
    """Runs two-piece and mixed jobs. jobs_of(rng) builds the job list."""
    seed += SEED_OFFSET
    bench = Bench(dut, seed, stall_rate, idle_rate, shadow_rate)
    await bench.reset()
    rng = random.Random(seed * 7919)
    jobs = jobs_of(rng)
    faults = range_report(jobs)
    for line in faults:
        dut._log.error(f"range fault: {line}")
    assert not faults, f"{len(faults)} jobs leave the range of 255 (seed {seed})"
    cycles = await bench.run(jobs)
    two = sum(1 for job in jobs if job.two)
    limit = sum(1 for job in jobs if job.at_limit)
    # how often the second piece decides a value or a pointer, so that a run proves something about it
    second = sum(1 for job in jobs if job.two for t in job.steps if t >= 0 for cell in job.steps[t]
                 if cell is not None and (cell[1] & 7 in (SRC2_INS2, SRC2_DEL2)))
    dut._log.info(f"seed {seed}: {len(jobs)} jobs ({two} two-piece, {limit} at the range limit), "
                  f"{bench.checked_steps} steps, {bench.checked_cells} cells checked, {second} cells take I2 or D2, "
                  f"{bench.saved} checkpoints saved ({bench.second_piece_saved} valid I2 or D2 states in them), "
                  f"{bench.restored} restored, {bench.recomputed_steps} steps recomputed, "
                  f"{cycles + bench.backward_cycles} cycles")
    assert bench.checked_steps > 0
    assert bench.skipped_steps == 0
    if need_second and two:
        assert second > 0, "no cell took the second gap piece"
    return bench, jobs


def two_job(rng, max_len, **options):
    """A job of the two-piece tests, two-piece unless two=False. Each option left out is drawn."""
    drawn = {"two": lambda: True, "mode": lambda: rng.choice(MODES), "at_limit": lambda: rng.random() < 0.4,
             "long_indels": lambda: rng.random() < 0.6}
    for name, draw in drawn.items():
        if name not in options:
            options[name] = draw()
    if options["two"] is False and "garbage" not in options:
        # the load offers a second piece, which a single-piece job ignores
        options["garbage"] = (rng.randrange(256), rng.randrange(256))
    return Job(rng, max_len, **options)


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


@cocotb.test()
async def test_two_piece_global(dut):
    await run_two(dut, 21, lambda rng: [two_job(rng, 200, mode="global") for _ in range(30)])


@cocotb.test()
async def test_two_piece_semi_wander(dut):
    # semi-global jobs carry gap costs on the edges as global ones do, and the band wanders as under steering
    await run_two(dut, 22, lambda rng: [two_job(rng, 200, mode="semi", wander=0.3) for _ in range(30)])


@cocotb.test()
async def test_two_piece_local(dut):
    await run_two(dut, 23, lambda rng: [two_job(rng, 200, mode="local", wander=0.1) for _ in range(30)])


@cocotb.test()
async def test_two_piece_widths(dut):
    # every band width from 1 to 64, each mode and static or wandering moves
    await run_two(dut, 24, lambda rng: [two_job(rng, 90, width=width, wander=rng.choice([0.0, 0.3]))
                                        for width in range(1, NUM_CELLS + 1)])


@cocotb.test()
async def test_two_piece_at_limit(dut):
    # S + 4 max(O1, O2) = 255 for every job, over every shape of the two pieces
    def jobs_of(rng):
        return [two_job(rng, 180, at_limit=True, shape=shape, wander=rng.choice([0.0, 0.2]))
                for shape in GAP_SHAPES for _ in range(4)]
    await run_two(dut, 25, jobs_of)


@cocotb.test()
async def test_two_piece_edge_slides(dut):
    # a short query against a long target keeps row -1 in the band, and the reverse keeps column -1, for
    # hundreds of steps, so the edge gaps run long on both pieces
    def jobs_of(rng):
        jobs = []
        for index in range(16):
            short = rng.randint(1, 4)
            long = rng.randint(250, 600)
            lengths = (short, long) if index % 2 == 0 else (long, short)
            width = rng.choice([NUM_CELLS, NUM_CELLS, rng.randint(2 * short + 2, NUM_CELLS)])
            jobs.append(two_job(rng, 0, lengths=lengths, width=width, mode=MODES[index // 2 % 3],
                                shape=rng.choice(["long_cheap", "free_extend", "same_open", "random"]),
                                at_limit=index % 4 < 2))
        return jobs
    await run_two(dut, 26, jobs_of)


@cocotb.test()
async def test_two_piece_checkpoint(dut):
    # tiled jobs of both models: the forward pass saves the state before every tile, the backward pass
    # restores each one (tile 0 through the restore of the first step), checks it bit for bit, fills the
    # start band and recomputes the tile, and every recomputed row and saved state equals the forward one
    def jobs_of(rng):
        jobs = []
        for index in range(14):
            two = index % 4 != 3
            jobs.append(two_job(rng, 160, two=two, tiles=rng.randint(8, 120), wander=rng.choice([0.0, 0.3])))
        return jobs
    bench, _ = await run_two(dut, 27, jobs_of)
    assert bench.restored > 0 and bench.second_piece_saved > 0


@cocotb.test()
async def test_two_piece_checkpoint_edges(dut):
    # checkpoints taken while row -1 or column -1 is in the band, and of short jobs with a tile per step
    def jobs_of(rng):
        jobs = []
        for index in range(8):
            short = rng.randint(1, 3)
            long = rng.randint(150, 300)
            lengths = (short, long) if index % 2 == 0 else (long, short)
            jobs.append(two_job(rng, 0, lengths=lengths, width=NUM_CELLS, mode=MODES[index % 3],
                                shape="long_cheap", tiles=rng.randint(20, 90)))
        for _ in range(12):
            jobs.append(two_job(rng, 6, tiles=1, two=rng.random() < 0.7))
        return jobs
    bench, _ = await run_two(dut, 28, jobs_of)
    assert bench.restored > 0 and bench.second_piece_saved > 0


@cocotb.test()
async def test_switch_models_back_to_back(dut):
    # single-piece and two-piece jobs back to back, so that every load switches the model on the step of the
    # job before. A single-piece job is checked against the 1.0 reference, with its pointer in the low half,
    # and its load offers a second piece that the array must ignore.
    def jobs_of(rng):
        return [two_job(rng, 120, two=(index % 2 == 0) != (rng.random() < 0.2), wander=rng.choice([0.0, 0.3]))
                for index in range(50)]
    await run_two(dut, 29, jobs_of, stall_rate=0.0, idle_rate=0.0, shadow_rate=1.0)


@cocotb.test()
async def test_two_piece_short_jobs(dut):
    await run_two(dut, 30, lambda rng: [two_job(rng, 6, two=rng.random() < 0.8, long_indels=False)
                                        for _ in range(120)], stall_rate=0.2, need_second=False)


@cocotb.test()
async def test_two_piece_equal_pieces(dut):
    # a two-piece job whose pieces are equal scores as its single-piece twin, and its ties go to I1 and D1
    def jobs_of(rng):
        jobs = []
        for _ in range(12):
            state = rng.getstate()
            twin = two_job(rng, 150, shape="equal", two=True)
            rng.setstate(state)
            single = two_job(rng, 150, shape="equal", two=False, garbage=(twin.gap_open2, twin.gap_extend2))
            for t in single.steps:
                for one, two in zip(single.steps[t], twin.steps[t]):
                    if one is None or two is None:
                        assert one is None and two is None
                        continue
                    assert one[0] == two[0], "equal pieces change H in the reference"
                    assert two[1] & 7 not in (SRC2_INS2, SRC2_DEL2), "equal pieces take the second one"
            jobs += [twin, single]
        return jobs
    await run_two(dut, 31, jobs_of, need_second=False)


def valid_cells(state, names):
    """Cells of a checkpoint with any of the named valid bits set, and those bits."""
    cells = []
    for k in range(NUM_CELLS):
        word = field(state, k, CELL_CKPT_BITS)
        set_names = [name for name in names if word >> CKPT_FIELDS[name][0] & 1]
        if set_names:
            cells.append((k, set_names))
    return cells


@cocotb.test()
async def test_reset_checkpoint(dut):
    # the cells' valid bits at the checkpoint output after reset, before any load, step or restore, and again
    # after a reset in the middle of a two-piece job
    bench = Bench(dut, 32 + SEED_OFFSET, 0.0, 0.0, 1.0)
    names = ("hv", "i1v", "d1v", "i2v", "d2v", "diag_v")

    async def check_cleared(when):
        for _ in range(4):
            cells = valid_cells(int(dut.arr_ckpt.value), names)
            assert not cells, f"valid bits set {when}, in cells {cells[:8]} (seed {bench.seed})"
            await FallingEdge(dut.clk)

    await bench.reset()
    await check_cleared("after reset")

    rng = random.Random(bench.seed * 7919)
    job = two_job(rng, 0, lengths=(300, 300), width=NUM_CELLS, mode="global", shape="long_cheap")
    task = cocotb.start_soon(bench.run([job]))
    await ClockCycles(dut.clk, 200)
    await FallingEdge(dut.clk)
    assert not task.done(), "the job ended before the second reset"
    task.cancel()

    # every bit must be set somewhere, or the second check proves nothing
    seen = {name for _, set_names in valid_cells(int(dut.arr_ckpt.value), names) for name in set_names}
    assert seen == set(names), f"only {sorted(seen)} set before the second reset (seed {bench.seed})"

    await bench.pulse_reset()
    await check_cleared("after a reset in the middle of a job")
