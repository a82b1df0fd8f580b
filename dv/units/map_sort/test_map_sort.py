import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from cln_model import mapping

WORDS = 4096
KEY_BITS = 49
KEY_MASK = (1 << KEY_BITS) - 1
TAG_LSB = KEY_BITS
# cycles of the scan and at most of each merge pass beyond one per anchor
SCAN_OVERHEAD = 4
PASS_OVERHEAD = 16
# cycles from a cancel to the done handshake
CANCEL_CYCLES = 6


def anchor_word(strand, r, q, tag=0):
    return tag << TAG_LSB | strand << 48 | r << 16 | q


def tagged(words):
    """Number the words in bits [63:49], which the sort carries, so that their order shows the sort's stability."""
    return [tag << TAG_LSB | word & KEY_MASK for tag, word in enumerate(words)]


def runs_of(words):
    runs = []
    for word in words:
        if runs and word & KEY_MASK >= runs[-1][-1] & KEY_MASK:
            runs[-1].append(word)
        else:
            runs.append([word])
    return runs


def merge(left, right):
    out = []
    i = j = 0
    while i < len(left) and j < len(right):
        if left[i] & KEY_MASK <= right[j] & KEY_MASK:
            out.append(left[i])
            i += 1
        else:
            out.append(right[j])
            j += 1
    return out + left[i:] + right[j:]


def natural_passes(words):
    """Merge passes of a natural merge sort that merges pairs of maximal runs until one run is left."""
    passes = 0
    runs = runs_of(words)
    while len(runs) > 1:
        merged = []
        for index in range(0, len(runs), 2):
            merged += merge(runs[index], runs[index + 1]) if index + 1 < len(runs) else runs[index]
        runs = runs_of(merged)
        passes += 1
    return passes


class Bench:

    def __init__(self, dut, seed, limit):
        self.dut = dut
        self.rng = random.Random(seed)
        self.limit = limit
        self.cycle = 0
        self.banks = [[self.rng.getrandbits(64) for _ in range(WORDS)] for _ in range(2)]
        self.pending = None
        self.count = 0
        self.pass_writes = []
        self.quiet = False
        self.result = []

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        dut.rst_n.value = 0
        dut.map_sort_start_valid.value = 0
        dut.map_sort_count.value = 0
        dut.map_sort_cancel.value = 0
        dut.map_sort_done_ready.value = 0
        dut.map_sort_rd_data.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def step(self):
        """One cycle of the two banks, sampled in mid-cycle, with read data one cycle after the read."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle <= self.limit, f"watchdog at cycle {self.cycle}"

        # data of the previous cycle's read, anything when there was none
        data = self.pending if self.pending is not None else self.rng.getrandbits(64)
        dut.map_sort_rd_data.value = data
        self.pending = None

        if self.quiet:
            assert not int(dut.sort_rd_en.value), f"read of word {int(dut.sort_rd_addr.value)} after the cancel"
            assert not int(dut.sort_wr_en.value), f"write of word {int(dut.sort_wr_addr.value)} after the cancel"

        if int(dut.sort_rd_en.value):
            sel = int(dut.sort_rd_sel.value)
            addr = int(dut.sort_rd_addr.value)
            assert addr < self.count, f"read of bank {sel} word {addr} of {self.count}"
            self.pending = self.banks[sel][addr]
        if int(dut.sort_wr_en.value):
            sel = int(dut.sort_wr_sel.value)
            addr = int(dut.sort_wr_addr.value)
            assert addr < self.count, f"write of bank {sel} word {addr} of {self.count}"
            if addr == 0:
                self.pass_writes.append((sel, []))
            assert self.pass_writes, f"write of word {addr} before word 0"
            assert sel == self.pass_writes[-1][0], f"write of bank {sel} in a pass that writes the other"
            self.pass_writes[-1][1].append(addr)
            self.banks[sel][addr] = int(dut.sort_wr_data.value)

    async def sort(self, words, done_delay=0, label=""):
        dut = self.dut
        count = len(words)
        self.count = count
        self.pass_writes = []
        for index, word in enumerate(words):
            self.banks[0][index] = word

        # start handshake
        dut.map_sort_count.value = count
        dut.map_sort_start_valid.value = 1
        while True:
            ready = int(dut.sort_start_ready.value)
            await self.step()
            if ready:
                break
        dut.map_sort_start_valid.value = 0
        start = self.cycle - 1

        # done handshake, held off for done_delay cycles
        while not int(dut.sort_done_valid.value):
            await self.step()
        cycles = self.cycle - start
        sel = int(dut.sort_done_sel.value)
        for _ in range(done_delay):
            await self.step()
            assert int(dut.sort_done_valid.value) and int(dut.sort_done_sel.value) == sel, "done not held"
        dut.map_sort_done_ready.value = 1
        await self.step()
        dut.map_sort_done_ready.value = 0
        assert int(dut.sort_start_ready.value), "not idle after the done handshake"

        # result against a stable sort of the same words
        want = sorted(words, key=lambda word: word & KEY_MASK)
        got = self.banks[sel][:count]
        self.result = got
        if got != want:
            first = next(index for index in range(count) if got[index] != want[index])
            raise AssertionError(f"{label}: word {first} of {count} in bank {sel} is {got[first]:#018x}, "
                                 f"expected {want[first]:#018x}")

        # passes, each writes every word once into the bank the previous pass read
        passes = natural_passes(words)
        assert len(self.pass_writes) == passes, f"{label}: {len(self.pass_writes)} passes, expected {passes}"
        for number, (bank, addrs) in enumerate(self.pass_writes):
            assert bank == (number + 1) % 2, f"{label}: pass {number + 1} wrote bank {bank}"
            assert addrs == list(range(count)), f"{label}: pass {number + 1} wrote words out of order"
        assert sel == passes % 2, f"{label}: result in bank {sel} after {passes} passes"

        if count > 1:
            per_anchor = cycles / ((passes + 1) * count)
            overhead = (cycles - (passes + 1) * count - SCAN_OVERHEAD) / passes if passes else 0.0
            dut._log.info(f"{label}: {count} anchors, scan and {passes} passes in {cycles} cycles, "
                          f"{per_anchor:.3f} cycles per anchor per pass, {overhead:.2f} cycles beyond one per "
                          f"anchor per merge pass")
            limit = count + SCAN_OVERHEAD + passes * (count + PASS_OVERHEAD)
            assert cycles <= limit, f"{label}: {cycles} cycles, limit {limit}"
        else:
            dut._log.info(f"{label}: {count} anchors in {cycles} cycles")
            assert cycles == 1, f"{label}: {cycles} cycles"
        return cycles


    async def cancelled(self, words, at, label=""):
        """Start a sort and cancel it in the cycle `at` cycles after the start handshake, 0 for the start cycle."""
        dut = self.dut
        count = len(words)
        self.count = count
        for index, word in enumerate(words):
            self.banks[0][index] = word
        before = [list(bank[:count]) for bank in self.banks]

        assert int(dut.sort_start_ready.value), f"{label}: sort not idle"
        dut.map_sort_count.value = count
        dut.map_sort_start_valid.value = 1
        dut.map_sort_cancel.value = int(at == 0)
        self.quiet = at == 0
        await self.step()
        dut.map_sort_start_valid.value = 0
        if at > 0:
            for _ in range(at - 1):
                assert not int(dut.sort_done_valid.value), f"{label}: done before the cancel"
                await self.step()
            assert not int(dut.sort_done_valid.value), f"{label}: done before the cancel"
            dut.map_sort_cancel.value = 1
            self.quiet = True
            await self.step()
        dut.map_sort_cancel.value = 0

        # done handshake within the bound, without a bank access
        cycles = 1
        while not int(dut.sort_done_valid.value):
            await self.step()
            cycles += 1
            assert cycles <= CANCEL_CYCLES, f"{label}: no done {CANCEL_CYCLES} cycles after the cancel"
        dut.map_sort_done_ready.value = 1
        await self.step()
        dut.map_sort_done_ready.value = 0
        self.quiet = False
        assert int(dut.sort_start_ready.value), f"{label}: not idle after the done handshake"
        dut._log.info(f"{label}: cancel {at} cycles after the start, done {cycles} cycles later")
        if at == 0:
            assert [bank[:count] for bank in self.banks] == before, f"{label}: a bank changed"
        return cycles


def random_words(rng, count, strands=2, r_range=1 << 32, q_range=1 << 16):
    return [anchor_word(rng.randrange(strands), rng.randrange(r_range), rng.randrange(q_range)) for _ in range(count)]


@cocotb.test()
async def test_small_counts(dut):
    bench = Bench(dut, 1, 20_000)
    await bench.start()
    rng = bench.rng
    cases = [
        ("none", []),
        ("one", [anchor_word(1, 7, 3)]),
        ("two in order", [anchor_word(0, 5, 1), anchor_word(0, 5, 2)]),
        ("two reversed", [anchor_word(1, 5, 1), anchor_word(0, 9, 9)]),
        ("two equal", [anchor_word(0, 5, 1), anchor_word(0, 5, 1)]),
        ("three", [anchor_word(0, 3, 0), anchor_word(0, 1, 0), anchor_word(0, 2, 0)]),
    ]
    for count in (3, 4, 5, 63, 64, 65, 127, 128, 129):
        cases.append((f"random {count}", random_words(rng, count, r_range=16, q_range=4)))
    for label, words in cases:
        await bench.sort(tagged(words), done_delay=rng.choice((0, 0, 3)), label=label)


@cocotb.test()
async def test_sorted(dut):
    bench = Bench(dut, 2, 20_000)
    await bench.start()
    words = sorted(random_words(bench.rng, WORDS), key=lambda word: word & KEY_MASK)
    cycles = await bench.sort(tagged(words), label="sorted")
    assert cycles == WORDS + SCAN_OVERHEAD, f"{cycles} cycles"


@cocotb.test()
async def test_reversed(dut):
    bench = Bench(dut, 3, 70_000)
    await bench.start()
    words = sorted(random_words(bench.rng, WORDS), key=lambda word: -(word & KEY_MASK))
    await bench.sort(tagged(words), label="reversed")


@cocotb.test()
async def test_equal_keys(dut):
    bench = Bench(dut, 4, 80_000)
    await bench.start()
    rng = bench.rng
    await bench.sort(tagged([anchor_word(1, 1234, 56)] * WORDS), label="all equal")
    # few distinct keys, so that most merges compare equal keys
    await bench.sort(tagged(random_words(rng, 3000, r_range=3, q_range=2)), label="few keys")


@cocotb.test()
async def test_random_full(dut):
    bench = Bench(dut, 5, 70_000)
    await bench.start()
    await bench.sort(tagged(random_words(bench.rng, WORDS)), label="random")


@cocotb.test()
async def test_short_runs(dut):
    bench = Bench(dut, 6, 70_000)
    await bench.start()
    rng = bench.rng
    words = []
    while len(words) < WORDS:
        length = min(rng.choice((1, 1, 2, 3, 4, 8)), WORDS - len(words))
        words += sorted(random_words(rng, length, r_range=1 << 12), key=lambda word: word & KEY_MASK)
    await bench.sort(tagged(words), label="short runs")


@cocotb.test()
async def test_mixed_runs(dut):
    bench = Bench(dut, 9, 70_000)
    await bench.start()
    rng = bench.rng
    # long runs beside single words, so that one stream of a merge runs far ahead of the other
    words = []
    while len(words) < WORDS:
        length = min(rng.choice((1, 1, 2, 300, 1000)), WORDS - len(words))
        words += sorted(random_words(rng, length), key=lambda word: word & KEY_MASK)
    await bench.sort(tagged(words), label="mixed runs")


@cocotb.test()
async def test_single_fields(dut):
    bench = Bench(dut, 7, 60_000)
    await bench.start()
    rng = bench.rng
    count = 600
    r, q = rng.getrandbits(32), rng.getrandbits(16)
    strand_only = [anchor_word(rng.randrange(2), r, q) for _ in range(count)]
    r_only = [anchor_word(1, rng.choice((0, 1, r, (1 << 32) - 1, rng.getrandbits(32))), q) for _ in range(count)]
    q_only = [anchor_word(0, r, rng.choice((0, 1, q, (1 << 16) - 1, rng.getrandbits(16)))) for _ in range(count)]
    # each field above the next, a lower field never outweighs a higher one
    mixed = [anchor_word(rng.randrange(2), rng.choice((5, 6)), rng.choice((0, (1 << 16) - 1))) for _ in range(count)]
    for label, words in (("strand", strand_only), ("r", r_only), ("q", q_only), ("fields", mixed)):
        await bench.sort(tagged(words), label=label)


@cocotb.test()
async def test_back_to_back(dut):
    bench = Bench(dut, 8, 60_000)
    await bench.start()
    rng = bench.rng
    for number in range(40):
        count = rng.choice((0, 1, 2, rng.randint(2, 40), rng.randint(40, 400)))
        kind = rng.randrange(3)
        words = random_words(rng, count, r_range=rng.choice((4, 1 << 32)))
        if kind == 1:
            words.sort(key=lambda word: word & KEY_MASK)
        elif kind == 2:
            words.sort(key=lambda word: word & KEY_MASK, reverse=True)
        await bench.sort(tagged(words), done_delay=rng.choice((0, 1, 5)), label=f"job {number}")




def model_order(words):
    """Keys of the words in the order of the reference model's sort."""
    anchors = [mapping.unpack_anchor_word(word) for word in words]
    return [mapping.anchor_word(anchor) for anchor in mapping.sort_anchors(anchors)]


async def sort_after_cancel(bench, words, label):
    await bench.sort(tagged(words), label=label)
    got = [word & KEY_MASK for word in bench.result]
    assert got == model_order(words), f"{label}: order differs from the model"


@cocotb.test()
async def test_cancel_mid_pass(dut):
    bench = Bench(dut, 10, 100_000)
    await bench.start()
    rng = bench.rng
    words = random_words(rng, 1500)
    full = await bench.sort(tagged(words), label="reference run")
    # in the scan, early and late in merge passes, including cycles where both prefetch buffers are full
    for at in (1, 2, 3, 100, 1510, 1530, 1600, 3000, full // 2, full - 40):
        await bench.cancelled(tagged(words), at, label=f"cancel at {at}")
        await sort_after_cancel(bench, random_words(rng, rng.randint(2, 300)), label=f"after cancel at {at}")
    await sort_after_cancel(bench, words, label="after the cancels")


@cocotb.test()
async def test_cancel_at_start(dut):
    bench = Bench(dut, 11, 20_000)
    await bench.start()
    rng = bench.rng
    for count in (0, 1, 2, 64, 700):
        words = random_words(rng, count)
        await bench.cancelled(tagged(words), 0, label=f"cancel at the start of {count}")
        await sort_after_cancel(bench, random_words(rng, rng.randint(2, 200)), label=f"after {count}")


@cocotb.test()
async def test_cancel_before_done(dut):
    bench = Bench(dut, 12, 60_000)
    await bench.start()
    rng = bench.rng
    cases = [
        ("sorted", sorted(random_words(rng, 500), key=lambda word: word & KEY_MASK)),
        ("random", random_words(rng, 500)),
        ("two runs", sorted(random_words(rng, 300), key=lambda word: word & KEY_MASK) * 2),
    ]
    for label, words in cases:
        full = await bench.sort(tagged(words), label=f"{label} reference run")
        # the last cycle before done, in which the last pass ends
        await bench.cancelled(tagged(words), full - 1, label=f"{label} cancel before done")
        await sort_after_cancel(bench, random_words(rng, 400), label=f"after {label}")
