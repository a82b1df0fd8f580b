import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from cln_model import mapping

ANCHORS_MAX = mapping.ANCHORS_MAX
PREDS = 64
WATCHDOG_CYCLES = 200_000

INPUTS = ("map_pick_start_valid", "map_pick_count", "map_pick_chains", "map_pick_min_score",
          "map_pick_min_anchors", "map_pick_qlen", "map_pick_margin", "map_pick_reflen", "map_pick_cancel",
          "map_pick_anc_rd_data", "map_pick_dp_rd_data", "map_pick_chain_ready", "map_pick_done_ready")


class Job:
    """Sorted anchors with their dp words, the selection parameters and the model's chains and windows."""

    def __init__(self, anchors, f, pred, chains=4, min_score=0, min_anchors=1, qlen=None, margin=20,
                 ref_len=None, rng=None):
        rng = rng or random.Random(0)
        self.anchors = anchors
        self.f = f
        self.pred = pred
        self.chains = chains
        self.min_score = min_score
        self.min_anchors = min_anchors
        self.margin = margin
        self.qlen = qlen if qlen is not None else min(
            65535, max((a.q for a in anchors), default=0) + 1 + rng.randint(0, 300))
        self.ref_len = ref_len if ref_len is not None else min(
            (1 << 32) - 1, max((a.r for a in anchors), default=0) + 1 + rng.randint(0, 5000))
        self.expected = mapping.pick_chains(anchors, f, pred, chains, min_score, min_anchors)
        self.windows = [mapping.extension_window(c, self.qlen, margin, self.ref_len) for c in self.expected]


def dp_job(anchors, k=15, max_dist=5000, max_gap=500, wlin=80, wlog=20, **fields):
    anchors = mapping.sort_anchors(anchors)[:ANCHORS_MAX]
    f, pred = mapping.chain_dp(anchors, k, max_dist, max_gap, wlin, wlog)
    return Job(anchors, f, pred, **fields)


def forest_job(rng, count, link=0.85, **fields):
    """Random predecessors within the 64 anchors before each, of the same strand, and random scores."""
    anchors = mapping.sort_anchors(noise_anchors(rng, count, 1_000_000, 5000))
    pred = []
    for i, anchor in enumerate(anchors):
        same = [j for j in range(max(0, i - PREDS), i) if anchors[j].strand == anchor.strand]
        pred.append(rng.choice(same) if same and rng.random() < link else -1)
    f = [rng.randint(10, 3000) for _ in range(count)]
    return Job(anchors, f, pred, rng=rng, **fields)


def locus_anchors(rng, strand, r, q, count, step=(8, 40), indel=3, qlen=65535):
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
        self.cycle = 0
        self.ready_stall = 0.3
        self.anc_bank = []
        self.dp_bank = []
        self.read_anc = None
        self.read_dp = None
        self.reads = 0
        self.cancelled = None

    async def start(self):
        dut = self.dut
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, 10, unit="ns").start()
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    def load(self, job):
        self.anc_bank = [mapping.anchor_word(a) for a in job.anchors]
        self.dp_bank = [mapping.dp_word(value, before) for value, before in zip(job.f, job.pred)]

    async def tick(self):
        """One cycle. The banks answer a read in the cycle after it and hold the word until the next read."""
        dut = self.dut
        anc_read = int(dut.pick_anc_rd_addr.value) if int(dut.pick_anc_rd_en.value) else None
        dp_read = int(dut.pick_dp_rd_addr.value) if int(dut.pick_dp_rd_en.value) else None
        self.reads += (anc_read is not None) + (dp_read is not None)
        await FallingEdge(dut.clk)
        self.cycle += 1
        assert self.cycle < WATCHDOG_CYCLES, f"watchdog at cycle {self.cycle}"
        if anc_read is not None:
            assert anc_read < len(self.anc_bank), f"anchor read {anc_read} of {len(self.anc_bank)}"
            dut.map_pick_anc_rd_data.value = self.anc_bank[anc_read]
        if dp_read is not None:
            assert dp_read < len(self.dp_bank), f"dp read {dp_read} of {len(self.dp_bank)}"
            dut.map_pick_dp_rd_data.value = self.dp_bank[dp_read]

    def busy_outputs(self):
        dut = self.dut
        return [name for name in ("pick_anc_rd_en", "pick_dp_rd_en", "pick_chain_valid")
                if int(getattr(dut, name).value)]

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

    async def run(self, job, cancel_at=None, ready=None, hold_done=0, cancel_offer=None):
        """Runs one job and returns its chains, the done count and the cycle of the done handshake.

        Cycles count from the start handshake (cycle 0). cancel_at is the cycle of a cancel pulse, ready(cycle)
        overrides the random chain ready, and hold_done keeps the done ready low for that many cycles of the
        offered done. cancel_offer = (n, take) holds chain n back for two cycles and cancels in its third
        offered cycle, with its ready high when take is set."""
        dut = self.dut
        self.load(job)
        dut.map_pick_count.value = len(job.anchors)
        dut.map_pick_chains.value = job.chains
        dut.map_pick_min_score.value = job.min_score & 0xFFFF
        dut.map_pick_min_anchors.value = job.min_anchors
        dut.map_pick_qlen.value = job.qlen
        dut.map_pick_margin.value = job.margin
        dut.map_pick_reflen.value = job.ref_len
        dut.map_pick_start_valid.value = 1
        limit = self.cycle + 8 * len(job.anchors) + 2000
        while not int(dut.pick_start_ready.value):
            await self.tick()
            assert self.cycle < limit, "picker never took its start"
        cycle = 0
        chains = []
        cancelled = None
        done_offered = 0
        held = 0
        while True:
            offered = cycle and int(dut.pick_chain_valid.value)
            take = ready(cycle) if ready else self.rng.random() >= self.ready_stall
            cancel = cancel_at == cycle
            if cancel_offer and offered and len(chains) == cancel_offer[0] and cancelled is None:
                held += 1
                take = held == 3 and cancel_offer[1]
                cancel = held == 3
            if cancel:
                cancelled = cycle
            dut.map_pick_cancel.value = int(cancel)
            dut.map_pick_chain_ready.value = int(take)
            done = int(dut.pick_done_valid.value) if cycle else 0
            if done:
                done_offered += 1
                # a cancel never meets the done handshake
                take = done_offered > hold_done and not cancel
            dut.map_pick_done_ready.value = int(take)
            if cancelled is not None and cycle > cancelled:
                busy = self.busy_outputs()
                assert not busy, f"{busy} high {cycle - cancelled} cycles after the cancel"
                assert done, f"no done {cycle - cancelled} cycles after the cancel"
            if take and offered:
                chains.append(self.sample_chain())
            if done and take:
                kept = int(dut.pick_done_chains.value)
                await self.tick()
                for name in ("map_pick_chain_ready", "map_pick_done_ready", "map_pick_cancel"):
                    getattr(dut, name).value = 0
                self.cancelled = cancelled
                return chains, kept, cycle
            await self.tick()
            if cycle == 0:
                dut.map_pick_start_valid.value = 0
            cycle += 1
            assert self.cycle < limit, f"picker not done, {len(chains)} chains so far"

    async def check(self, job, label="", **options):
        chains, kept, cycles = await self.run(job, **options)
        assert kept == len(chains), f"{label}: done reports {kept} chains, {len(chains)} taken"
        seen = [chain for chain, _ in chains]
        windows = [window for _, window in chains]
        if self.cancelled is None:
            assert seen == job.expected, f"{label}: chains {seen} expected {job.expected}"
            assert windows == job.windows, f"{label}: windows {windows} expected {job.windows}"
        else:
            # a cancelled job gives the first chains of the selection
            assert seen == job.expected[:len(seen)], f"{label}: chains {seen} expected {job.expected}"
            assert windows == job.windows[:len(seen)], f"{label}: windows {windows} expected {job.windows}"
        return seen, windows, cycles
