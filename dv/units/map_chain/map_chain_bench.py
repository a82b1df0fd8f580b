import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from cln_model import mapping

ANCHORS_MAX = mapping.ANCHORS_MAX
WATCHDOG_CYCLES = 400_000


class Params:
    def __init__(self, k=15, max_dist=5000, max_gap=500, wlin=80, wlog=20, chains=4, min_score=40,
                 min_anchors=3, qlen=None, margin=20, ref_len=None):
        self.k = k
        self.max_dist = max_dist
        self.max_gap = max_gap
        self.wlin = wlin
        self.wlog = wlog
        self.chains = chains
        self.min_score = min_score
        self.min_anchors = min_anchors
        self.qlen = qlen
        self.margin = margin
        self.ref_len = ref_len

    def fit(self, anchors):
        # the read covers every anchor's q', and the reference every r
        if self.qlen is None:
            self.qlen = min(65535, max((a.q for a in anchors), default=0) + 1 + random.randint(0, 300))
        if self.ref_len is None:
            self.ref_len = min((1 << 32) - 1, max((a.r for a in anchors), default=0) + 1 + random.randint(0, 5000))
        return self


def locus_anchors(rng, strand, r, q, count, step=(8, 40), indel=3, qlen=65535):
    """Anchors along one diagonal with small indels, as a mapped read gives."""
    anchors = []
    for _ in range(count):
        if q >= qlen or not 0 <= r < (1 << 32):
            break
        anchors.append(mapping.Anchor(strand, r, q))
        move = rng.randint(*step)
        r += move + rng.randint(-indel, indel)
        q += move
    return anchors


def noise_anchors(rng, count, r_max, q_max):
    return [mapping.Anchor(rng.randint(0, 1), rng.randint(0, r_max), rng.randint(0, q_max)) for _ in range(count)]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        random.seed(seed)
        self.cycle = 0
        self.chain_cycles = []
        self.pick_cycles = []
        self.ready_stall = 0.3

    async def start(self):
        dut = self.dut
        inputs = ("tb_anc_wr_en", "tb_anc_wr_addr", "tb_anc_wr_data", "tb_dp_wr_en", "tb_dp_wr_addr",
                  "tb_dp_wr_data", "map_chain_start_valid", "map_chain_count", "map_chain_k",
                  "map_chain_maxdist", "map_chain_maxgap", "map_chain_wlin", "map_chain_wlog", "map_chain_cancel",
                  "map_chain_done_ready", "map_pick_start_valid", "map_pick_count", "map_pick_chains",
                  "map_pick_min_score", "map_pick_min_anchors", "map_pick_qlen", "map_pick_margin",
                  "map_pick_reflen", "map_pick_chain_ready", "map_pick_done_ready")
        for name in inputs:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def tick(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, f"watchdog at cycle {self.cycle}"

    async def load_anchors(self, anchors):
        dut = self.dut
        for index, anchor in enumerate(anchors):
            dut.tb_anc_wr_en.value = 1
            dut.tb_anc_wr_addr.value = index
            dut.tb_anc_wr_data.value = mapping.anchor_word(anchor)
            await self.tick()
        dut.tb_anc_wr_en.value = 0

    async def load_dp(self, f, pred):
        dut = self.dut
        for index, (value, before) in enumerate(zip(f, pred)):
            dut.tb_dp_wr_en.value = 1
            dut.tb_dp_wr_addr.value = index
            dut.tb_dp_wr_data.value = mapping.dp_word(value, before)
            await self.tick()
        dut.tb_dp_wr_en.value = 0

    async def run_chain(self, count, params, done_stall=0.3):
        """Starts the chainer and returns its dp words by index and its cycles from start to done."""
        dut = self.dut
        dut.map_chain_count.value = count
        dut.map_chain_k.value = params.k
        dut.map_chain_maxdist.value = params.max_dist
        dut.map_chain_maxgap.value = params.max_gap
        dut.map_chain_wlin.value = params.wlin
        dut.map_chain_wlog.value = params.wlog
        dut.map_chain_start_valid.value = 1
        limit = self.cycle + 8 * count + 200
        while not int(dut.chain_start_ready.value):
            await self.tick()
            assert self.cycle < limit, "chainer never took its start"
        await self.tick()
        dut.map_chain_start_valid.value = 0
        start = self.cycle
        done = None
        words = {}
        while True:
            if int(dut.chain_wr_en.value):
                address = int(dut.chain_wr_addr.value)
                assert address not in words, f"dp word {address} written twice"
                words[address] = int(dut.chain_wr_data.value)
            if int(dut.chain_done_valid.value):
                done = self.cycle if done is None else done
                ready = self.rng.random() >= done_stall
                dut.map_chain_done_ready.value = int(ready)
                if ready:
                    await self.tick()
                    dut.map_chain_done_ready.value = 0
                    break
            await self.tick()
            assert self.cycle < limit, f"chainer not done after {self.cycle - start} cycles, {len(words)} words"
        assert sorted(words) == list(range(count)), f"dp words written {len(words)} of {count}"
        self.chain_cycles.append((count, done - start))
        return [mapping.unpack_dp_word(words[index]) for index in range(count)], done - start

    async def run_pick(self, count, params):
        """Starts the picker and returns its chains, each a (Chain, Window) pair, and the done count."""
        dut = self.dut
        dut.map_pick_count.value = count
        dut.map_pick_chains.value = params.chains
        dut.map_pick_min_score.value = params.min_score & 0xFFFF
        dut.map_pick_min_anchors.value = params.min_anchors
        dut.map_pick_qlen.value = params.qlen
        dut.map_pick_margin.value = params.margin
        dut.map_pick_reflen.value = params.ref_len
        dut.map_pick_start_valid.value = 1
        limit = self.cycle + 8 * count + 2000
        while not int(dut.pick_start_ready.value):
            await self.tick()
            assert self.cycle < limit, "picker never took its start"
        await self.tick()
        dut.map_pick_start_valid.value = 0
        start = self.cycle
        chains = []
        while True:
            ready = self.rng.random() >= self.ready_stall
            dut.map_pick_chain_ready.value = int(ready)
            dut.map_pick_done_ready.value = int(ready)
            if ready and int(dut.pick_chain_valid.value):
                chains.append(self.sample_chain())
            if ready and int(dut.pick_done_valid.value):
                kept = int(dut.pick_done_chains.value)
                self.pick_cycles.append((count, self.cycle - start))
                await self.tick()
                dut.map_pick_chain_ready.value = 0
                dut.map_pick_done_ready.value = 0
                return chains, kept
            await self.tick()
            assert self.cycle < limit, f"picker not done, {len(chains)} chains so far"

    def sample_chain(self):
        dut = self.dut
        score = int(dut.pick_chain_score.value)
        if score >> 20:
            score -= 1 << 21
        chain = mapping.Chain(int(dut.pick_chain_strand.value), int(dut.pick_chain_r0.value),
                              int(dut.pick_chain_q0.value), int(dut.pick_chain_r1.value),
                              int(dut.pick_chain_q1.value), score, int(dut.pick_chain_anchors.value))
        window = mapping.Window(int(dut.pick_chain_ws.value), int(dut.pick_chain_tlen.value),
                                int(dut.pick_chain_qoff.value), bool(int(dut.pick_chain_clip_start.value)),
                                bool(int(dut.pick_chain_clip_end.value)))
        return chain, window

    async def check_chain(self, anchors, params, label=""):
        """Loads sorted anchors, runs the chainer and checks every f and predecessor against the model."""
        f, pred = mapping.chain_dp(anchors, params.k, params.max_dist, params.max_gap, params.wlin, params.wlog)
        await self.load_anchors(anchors)
        words, cycles = await self.run_chain(len(anchors), params)
        wrong = [(i, words[i], (f[i], pred[i])) for i in range(len(anchors)) if words[i] != (f[i], pred[i])]
        assert not wrong, f"{label}: {len(wrong)} dp words differ, first (index, seen, expected) {wrong[:4]}"
        return f, pred, cycles

    async def check_pick(self, anchors, f, pred, params, label=""):
        """Runs the picker on the loaded banks and checks the chains and windows against the model."""
        expected = mapping.pick_chains(anchors, f, pred, params.chains, params.min_score, params.min_anchors)
        windows = [mapping.extension_window(chain, params.qlen, params.margin, params.ref_len)
                   for chain in expected]
        seen, kept = await self.run_pick(len(anchors), params)
        assert kept == len(seen), f"{label}: done reports {kept} chains, {len(seen)} offered"
        assert [chain for chain, _ in seen] == expected, f"{label}: chains {seen} expected {expected}"
        assert [window for _, window in seen] == windows, f"{label}: windows {seen} expected {windows}"
        return expected, windows

    async def check_both(self, anchors, params, label=""):
        anchors = mapping.sort_anchors(anchors)[:ANCHORS_MAX]
        params.fit(anchors)
        f, pred, cycles = await self.check_chain(anchors, params, label)
        chains, windows = await self.check_pick(anchors, f, pred, params, label)
        return f, pred, chains, windows, cycles

    async def run_chain_cancel(self, count, params, cancel_at, hold_done=0):
        """Starts the chainer and pulses its cancel in cycle cancel_at, cycle 0 being that of the start
        handshake, or never for None. Returns the dp words written, each with the cycle of its write, and the
        first cycle of chain_done_valid."""
        dut = self.dut
        dut.map_chain_count.value = count
        dut.map_chain_k.value = params.k
        dut.map_chain_maxdist.value = params.max_dist
        dut.map_chain_maxgap.value = params.max_gap
        dut.map_chain_wlin.value = params.wlin
        dut.map_chain_wlog.value = params.wlog
        dut.map_chain_start_valid.value = 1
        limit = self.cycle + 8 * count + 200
        while not int(dut.chain_start_ready.value):
            await self.tick()
            assert self.cycle < limit, "chainer never took its start"
        dut.map_chain_cancel.value = int(cancel_at == 0)
        await self.tick()
        dut.map_chain_start_valid.value = 0
        dut.map_chain_cancel.value = 0
        start = self.cycle
        done = None
        words = {}
        reads_after = writes_after = 0
        while True:
            now = self.cycle - start + 1
            # the pulse of cycle now is sampled at the edge that ends it
            cancelled = cancel_at is not None and now > cancel_at
            dut.map_chain_cancel.value = int(now == cancel_at)
            if int(dut.chain_wr_en.value):
                address = int(dut.chain_wr_addr.value)
                assert address not in words, f"dp word {address} written twice"
                words[address] = (int(dut.chain_wr_data.value), now)
                writes_after += cancelled
            reads_after += cancelled and int(dut.chain_rd_en.value)
            if int(dut.chain_done_valid.value):
                done = now if done is None else done
                ready = now >= done + hold_done
                dut.map_chain_done_ready.value = int(ready)
                if ready:
                    await self.tick()
                    dut.map_chain_done_ready.value = 0
                    dut.map_chain_cancel.value = 0
                    break
            await self.tick()
            assert self.cycle < limit, f"chainer not done after {self.cycle - start} cycles, {len(words)} words"
        assert not writes_after, f"{writes_after} dp words written after the cancel"
        assert not reads_after, f"{reads_after} anchor reads after the cancel"
        return words, done
