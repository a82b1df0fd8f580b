import random

from cocotb.triggers import RisingEdge

from driver import GLOBAL, LOCAL, SEMI, Host, dna_profile, model_profile, mutate, random_dna
from env import BEAT_BYTES, DEFS, overlaps, testcase
from test_features import protein_table

HOLD_LIMIT = 3000


class Holds:
    # per-channel holds on the memory port, on top of its random backpressure
    def __init__(self, env):
        self.port = port = env.port
        self.read_address = False
        self.write_data = False
        self.write_response = False
        self.read_data = None
        self.response_filter = None
        self.read_responses = []
        self.held = {"ar": 0, "w": 0, "b": 0, "r": 0}
        self.step_read_address = port.step_read_address
        self.step_write_data = port.step_write_data
        self.step_write_response = port.step_write_response
        port.step_read_address = self.read_address_step
        port.step_read_data = self.read_data_step
        port.step_write_data = self.write_data_step
        port.step_write_response = self.write_response_step

    def release(self):
        self.read_address = self.write_data = self.write_response = False
        self.read_data = None
        self.response_filter = None

    def read_address_step(self, cycle):
        self.step_read_address(cycle)
        if self.read_address:
            if self.port.sample("arvalid"):
                self.held["ar"] += 1
            self.port.drive("arready", 0)

    def write_data_step(self, cycle):
        self.step_write_data(cycle)
        if self.write_data:
            if self.port.sample("wvalid"):
                self.held["w"] += 1
            self.port.drive("wready", 0)

    def read_data_step(self, cycle):
        port = self.port
        if port.driven["rvalid"]:
            if not port.sample("rready"):
                return
            burst = port.r_beat
            burst.sent += 1
            if burst.sent == burst.beats:
                port.reads.remove(burst)
                port.read_ids.discard(burst.ident)
                port.read_current = None
            port.r_beat = None

        if self.read_data is not None and self.read_data(port):
            self.held["r"] += 1
            port.drive("rvalid", 0)
            return
        burst = port.pick_read(cycle)
        if burst is None:
            port.drive("rvalid", 0)
            return
        addr = burst.first + BEAT_BYTES * burst.sent
        resp = DEFS.RESP_OKAY
        if overlaps(port.read_errors, addr, addr + BEAT_BYTES):
            resp = DEFS.RESP_SLVERR
        for lo, hi, code in self.read_responses:
            if lo < addr + BEAT_BYTES and addr < hi:
                resp = code
        if resp != DEFS.RESP_OKAY:
            port.read_error_hits += 1
        port.r_beat = burst
        port.read_current = burst
        port.drive("rid", burst.ident)
        port.handles["rdata"].value = int.from_bytes(port.memory.read(addr, BEAT_BYTES), "little")
        port.drive("rresp", resp)
        port.drive("rlast", int(burst.sent == burst.beats - 1))
        port.drive("rvalid", 1)

    def write_response_step(self, cycle):
        port = self.port
        waiting = port.writes and port.writes[0].ready <= cycle
        filtered = waiting and self.response_filter is not None and self.response_filter(port.writes[0])
        if not (self.write_response or filtered):
            self.step_write_response(cycle)
            return
        if port.driven["bvalid"]:
            if not port.sample("bready"):
                return
            burst = port.b_burst
            port.b_burst = None
            burst.b_cycle = cycle
            if port.response_hook:
                port.response_hook(burst)
        if waiting:
            self.held["b"] += 1
        port.drive("bvalid", 0)


async def toggle(env, holds, name, hold, free):
    rng = random.Random(env.rng.getrandbits(32))
    while True:
        await env.cycles(rng.randint(*free))
        setattr(holds, name, True)
        await env.cycles(rng.randint(*hold))
        setattr(holds, name, False)


def stretches(rng, busy, free):
    while True:
        for _ in range(rng.randint(*free)):
            yield False
        for _ in range(rng.randint(*busy)):
            yield True


async def watch_lite_responses(env, stalls):
    dut = env.dut
    held = {"b": None, "r": None}
    while True:
        await RisingEdge(dut.clk)
        if env.in_reset:
            held = {"b": None, "r": None}
            continue
        for channel, payload in (("b", ("bresp",)), ("r", ("rdata", "rresp"))):
            valid = int(getattr(dut, f"s_axil_{channel}valid").value)
            ready = int(getattr(dut, f"s_axil_{channel}ready").value)
            values = tuple(int(getattr(dut, f"s_axil_{name}").value) for name in payload)
            if held[channel] is not None:
                env.check(valid, f"s_axil_{channel}valid dropped before {channel}ready")
                env.check(values == held[channel], f"s_axil_{channel} payload changed while stalled")
            held[channel] = values if valid and not ready else None
            if valid and not ready:
                stalls[channel] += 1


def fit(rng, symbols, length):
    return (symbols + random_dna(rng, length))[:length]


async def run_queues(host, jobs, batch):
    for start in range(0, len(jobs), batch):
        group = jobs[start:start + batch]
        for job in group:
            await host.submit(job, doorbell=False)
        for queue in sorted({job.queue for job in group}):
            await host.doorbell(queue)


async def wait_until(env, condition, what, limit=20_000):
    for _ in range(limit):
        if condition():
            return
        await env.cycles(1)
    env.fail(f"{what} did not happen within {limit} cycles")


# register traffic, doorbells and commits with bready and rready held low
@testcase(cycles=250_000)
async def test_lite_response_backpressure(env):
    rng = env.rng
    stalls = {"b": 0, "r": 0}
    env.start_task(watch_lite_responses(env, stalls))
    env.axil.write_if.b_channel.set_pause_generator(stretches(random.Random(rng.getrandbits(32)), (1, 40),
                                                              (0, 12)))
    env.axil.read_if.r_channel.set_pause_generator(stretches(random.Random(rng.getrandbits(32)), (1, 40),
                                                             (0, 12)))
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.commit(1, dna_profile(match=1, mismatch=-3, gap_open=5, gap_extend=1))
    for index in (0, 1):
        await host.setup_queue(index, sq_log2=3, cq_log2=3, head_batch=2, coal=rng.randrange(1 << 16))

    # scratch registers of idle queues, each owned by one task
    fields = {DEFS.QREG_SQ_BASE_LO: 0xFFFFFFC0, DEFS.QREG_SQ_BASE_HI: 0xFFFFFFFF,
              DEFS.QREG_CQ_BASE_LO: 0xFFFFFFE0, DEFS.QREG_CQ_BASE_HI: 0xFFFFFFFF, DEFS.QREG_SIZE: 0xF0F,
              DEFS.QREG_COAL: 0xFFFFFFFF}

    async def scratch(queue, rounds):
        local = random.Random(rng.getrandbits(32))
        shadow = {offset: 0 for offset in fields}
        for _ in range(rounds):
            offset = local.choice(list(fields))
            value = local.getrandbits(32)
            shadow[offset] = value & fields[offset]
            await host.write_queue(queue, offset, value)
            for check in (offset, local.choice(list(fields))):
                seen = await host.read_queue(queue, check)
                env.check(seen == shadow[check], f"queue {queue} register {check:#04x} reads {seen:#x}, "
                          f"expected {shadow[check]:#x}")
            await env.cycles(local.randrange(40))

    async def commits():
        for number in range(4):
            await host.commit(2 + number % 2, dna_profile(match=2 + number, mismatch=-3, gap_open=3,
                                                          gap_extend=2))
            await env.cycles(rng.randrange(300))

    tasks = [host.spawn(scratch(queue, 40)) for queue in (5, 6, 7)]
    tasks.append(host.spawn(commits()))
    jobs = []
    for _ in range(24):
        query = random_dna(rng, rng.randint(20, 200))
        jobs.append(host.job(rng.choice((0, 1)), query, mutate(rng, query, 0.1), slot=rng.choice((0, 1)),
                             mode=rng.choice((GLOBAL, SEMI, LOCAL)), cigar=rng.random() < 0.5))
    await run_queues(host, jobs, batch=2)
    for task in tasks:
        await task
    await host.finish()
    await host.check_cells()
    env.log.info("s_axil stalls: %d B cycles, %d R cycles", stalls["b"], stalls["r"])
    env.check(stalls["b"] > 200 and stalls["r"] > 200, f"too few stalled responses {stalls}")


# long stretches without wready or bvalid while CIGAR words stream out
@testcase(cycles=80_000, backpressure=0.05)
async def test_cigar_write_backpressure(env):
    rng = env.rng
    holds = Holds(env)
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.commit(1, dna_profile(match=1, mismatch=-2, gap_open=2, gap_extend=1, band_width=32))
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    jobs = []
    query = random_dna(rng, 1400)
    jobs.append(host.job(0, query, fit(rng, mutate(rng, query, 0.08), 1400), cigar=True))
    for _ in range(8):
        length = rng.randint(200, 700)
        query = random_dna(rng, length)
        jobs.append(host.job(0, query, mutate(rng, query, 0.15), cigar=True, slot=rng.randrange(2),
                             mode=rng.choice((GLOBAL, SEMI, LOCAL))))
    env.summaries.append(lambda: "open: " + ", ".join(
        f"cookie {job.cookie:#x} {host.describe(job)} submitted in cycle {job.submit_cycle}"
        for job in jobs if not job.done.is_set()))
    toggles = [env.start_task(toggle(env, holds, "write_data", (300, 2500), (20, 400))),
               env.start_task(toggle(env, holds, "write_response", (200, 1500), (20, 400)))]
    await host.run(jobs, batch=3)
    await host.wait_idle()
    for task in toggles:
        task.cancel()
    holds.release()
    await host.finish()
    await host.check_cells()
    words = [job.entry["words"] for job in jobs]
    env.log.info("CIGAR words per job %s, held cycles %s", words, holds.held)
    env.check(all(job.entry["status"] == DEFS.ST_OK for job in jobs), "a CIGAR job did not complete OK")
    env.check(max(words) > 100 and holds.held["w"] > 2000 and holds.held["b"] > 1000,
              f"the holds never met a long CIGAR stream ({holds.held})")


# single-tile CIGAR jobs under the same holds
@testcase(cycles=150_000, backpressure=0.05)
async def test_cigar_write_backpressure_single_tile(env):
    rng = env.rng
    holds = Holds(env)
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.commit(1, dna_profile(match=1, mismatch=-2, gap_open=2, gap_extend=1, band_width=32))
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    jobs = []
    for _ in range(16):
        length = rng.randint(200, 500)
        query = random_dna(rng, length)
        jobs.append(host.job(0, query, fit(rng, mutate(rng, query, 0.15), length), cigar=True,
                             slot=rng.randrange(2), mode=rng.choice((GLOBAL, SEMI, LOCAL))))
    toggles = [env.start_task(toggle(env, holds, "write_data", (300, 2500), (20, 400))),
               env.start_task(toggle(env, holds, "write_response", (200, 1500), (20, 400)))]
    await host.run(jobs, batch=4)
    await host.wait_idle()
    for task in toggles:
        task.cancel()
    holds.release()
    await host.finish()
    await host.check_cells()
    words = [job.entry["words"] for job in jobs]
    env.log.info("CIGAR words per job %s, held cycles %s", words, holds.held)
    env.check(all(job.entry["status"] == DEFS.ST_OK for job in jobs), "a CIGAR job did not complete OK")
    env.check(sum(words) > 400 and holds.held["w"] > 2000 and holds.held["b"] > 1000,
              f"the holds never met a long CIGAR stream ({holds.held})")


# the walk of one tiled job is held until the next tiled job on the engine has ended its forward pass
@testcase(cycles=40_000, backpressure=0.0, jitter=0)
async def test_walk_held_past_next_forward_pass(env):
    rng = env.rng
    holds = Holds(env)
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    await host.park(((1 << env.num_engines) - 1) & ~1)
    query = random_dna(rng, 1400)
    first = host.job(0, query, fit(rng, mutate(rng, query, 0.08), 1400), cigar=True)
    query = random_dna(rng, 670)
    second = host.job(0, query, fit(rng, mutate(rng, query, 0.15), 670), cigar=True)
    await host.run([first, second], batch=2)

    # hold W from the end of the first job's backward pass to the last step of the second job, or for at most
    # HOLD_LIMIT cycles, so an engine that starts the second job only after the walk does not deadlock here
    band = env.dut.g_engine[0].u_engine.u_band
    await wait_until(env, lambda: int(band.band_bwd_end.value), "the first backward pass end")
    holds.write_data = True
    held = env.cycle
    while env.cycle - held < HOLD_LIMIT:
        await RisingEdge(env.dut.clk)
        if int(band.band_tok_valid.value) and int(band.band_tok_last.value):
            break
    env.log.info("W held from cycle %d to %d", held, env.cycle)
    holds.write_data = False
    await host.finish()
    env.check([job.entry["status"] for job in (first, second)] == [DEFS.ST_OK, DEFS.ST_OK],
              "a tiled CIGAR job did not complete OK")


# the image read and the table rows wait behind held read addresses and data
@testcase(cycles=250_000)
async def test_profile_read_stall(env):
    rng = env.rng
    holds = Holds(env)
    host = Host(env)
    table = protein_table(rng)
    profiles = {0: dna_profile(), 1: model_profile.protein_profile(table, 11, 1)}
    for slot, profile in profiles.items():
        await host.commit(slot, profile)
    for index in (0, 1):
        await host.setup_queue(index, sq_log2=4, cq_log2=4)

    def hold_all(port):
        return True

    async def hold_reads():
        local = random.Random(rng.getrandbits(32))
        while True:
            await env.cycles(local.randint(20, 300))
            holds.read_data = hold_all
            await env.cycles(local.randint(50, 600))
            holds.read_data = None

    async def commits():
        for number in range(6):
            slot = 2 + number % 4
            await host.commit(slot, dna_profile(match=1 + number % 3, mismatch=-3, gap_open=4, gap_extend=1))
            await env.cycles(rng.randrange(200))

    toggles = [env.start_task(toggle(env, holds, "read_address", (50, 500), (10, 200))),
               env.start_task(hold_reads())]
    committing = host.spawn(commits())
    jobs = []
    for _ in range(32):
        protein = env.build["protein"] and rng.random() < 0.5
        alphabet = 20 if protein else 4
        length = rng.randint(30, 250)
        query = [rng.randrange(alphabet) for _ in range(length)]
        jobs.append(host.job(rng.randrange(2), query, mutate(rng, query, 0.1, alphabet), slot=int(protein),
                             protein=protein, mode=rng.choice((GLOBAL, SEMI, LOCAL)), cigar=rng.random() < 0.3))
    await run_queues(host, jobs, batch=8)
    await committing
    await host.wait_idle()
    for task in toggles:
        task.cancel()
    holds.release()
    await host.finish()
    await host.check_cells()
    env.log.info("held cycles %s", holds.held)
    env.check(holds.held["ar"] > 500 and holds.held["r"] > 500, f"the holds met too few reads {holds.held}")
