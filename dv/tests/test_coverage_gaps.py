import random

from cocotb.triggers import RisingEdge

from driver import GLOBAL, GO, LOCAL, SEMI, Host, dna_profile, model_profile, model_seq, mutate, qreg, random_dna
from env import BEAT_BYTES, DEFS, DESC_BYTES, ENTRY_BYTES, overlaps, testcase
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


def symbol_byte(job, side, symbol):
    length = len(job.query if side == "query" else job.target)
    four_bit = (job.qenc if side == "query" else job.tenc) == 1
    offset = job.qoff if side == "query" else job.toff
    return int(model_seq.symbol_bytes(length, four_bit=four_bit, offset=offset, protein=job.protein)[symbol])


def fit(rng, symbols, length):
    return (symbols + random_dna(rng, length))[:length]


async def run_queues(host, jobs, batch):
    for start in range(0, len(jobs), batch):
        group = jobs[start:start + batch]
        for job in group:
            await host.submit(job, doorbell=False)
        for queue in sorted({job.queue for job in group}):
            await host.doorbell(queue)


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


# base and size writes are taken only while the queue is disabled and idle
@testcase(cycles=200_000)
async def test_ring_base_write_while_enabled(env):
    rng = env.rng
    host = Host(env)
    await host.commit(0, dna_profile())
    index = 2
    queue = await host.setup_queue(index, sq_log2=3, cq_log2=3)
    stray = env.memory.alloc(4096, align=4096)
    env.port.forbidden.append((stray, stray + 4096))

    def ring_registers():
        return {DEFS.QREG_SQ_BASE_LO: queue.sq_base & 0xFFFFFFC0, DEFS.QREG_SQ_BASE_HI: queue.sq_base >> 32,
                DEFS.QREG_CQ_BASE_LO: queue.cq_base & 0xFFFFFFE0, DEFS.QREG_CQ_BASE_HI: queue.cq_base >> 32,
                DEFS.QREG_SIZE: 3 | 3 << 8}

    async def check_ignored(when):
        writes = [(DEFS.QREG_SQ_BASE_HI, (queue.sq_base >> 32) ^ 0x5A),
                  (DEFS.QREG_CQ_BASE_LO, stray & 0xFFFFFFFF),
                  (DEFS.QREG_CQ_BASE_HI, (queue.cq_base >> 32) ^ 0x3C00),
                  (DEFS.QREG_SIZE, 1 | 12 << 8),
                  (DEFS.QREG_SQ_BASE_LO, stray & 0xFFFFFFFF)]
        rng.shuffle(writes)
        for offset, value in writes:
            await host.write_queue(index, offset, value)
        for offset, expected in ring_registers().items():
            seen = await host.read_queue(index, offset)
            env.check(seen == expected, f"queue {index} register {offset:#04x} reads {seen:#x} after a write "
                      f"while {when}, expected {expected:#x}")

    def batch(count, low, high):
        jobs = []
        for _ in range(count):
            query = random_dna(rng, rng.randint(low, high))
            jobs.append(host.job(index, query, fit(rng, mutate(rng, query, 0.05), len(query))))
        return jobs

    async def busy():
        return (await host.queue_status(index)) >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F

    # enabled and idle
    await check_ignored("enabled and idle")
    await host.run(batch(4, 20, 200), batch=2)
    await host.wait_idle()

    # enabled with jobs in flight
    long_jobs = batch(3, 1200, 1500)
    await host.run(long_jobs, batch=3)
    await host.poll(qreg(index, DEFS.QREG_SQ_HEAD), lambda value: value & 0xFFFF == queue.tail)
    env.check(await busy() > 0, "no job in flight before the writes")
    await check_ignored("enabled with jobs in flight")
    env.check(await busy() > 0, "the jobs ended before the writes were checked")
    await host.wait_idle()
    await check_ignored("enabled and idle after traffic")

    # disabled with jobs in flight
    long_jobs = batch(3, 1200, 1500)
    await host.run(long_jobs, batch=3)
    await host.poll(qreg(index, DEFS.QREG_SQ_HEAD), lambda value: value & 0xFFFF == queue.tail)
    await host.set_ctrl(index, enable=False)
    status = await host.queue_status(index)
    env.check(not status >> DEFS.QSTAT_IDLE & 1, f"queue STATUS reads {status:#x} with jobs in flight")
    await check_ignored("disabled with jobs in flight")
    await host.wait_idle()
    await host.poll(qreg(index, DEFS.QREG_STATUS), lambda value: value >> DEFS.QSTAT_IDLE & 1)

    # disabled and idle, so the rings move
    sq_base = env.memory.alloc(DESC_BYTES * queue.sq_size, align=DESC_BYTES)
    cq_base = env.memory.alloc(ENTRY_BYTES * queue.cq_size, align=ENTRY_BYTES)
    env.memory.write(cq_base, env.memory.read(queue.cq_base, ENTRY_BYTES * queue.cq_size))
    await host.write_queue(index, DEFS.QREG_SQ_BASE_LO, sq_base)
    await host.write_queue(index, DEFS.QREG_SQ_BASE_HI, sq_base >> 32)
    await host.write_queue(index, DEFS.QREG_CQ_BASE_LO, cq_base)
    await host.write_queue(index, DEFS.QREG_CQ_BASE_HI, cq_base >> 32)
    env.port.forbidden.append((queue.sq_base, queue.sq_base + DESC_BYTES * queue.sq_size))
    queue.sq_base = sq_base
    queue.cq_base = cq_base
    queue.ring.lo = cq_base
    queue.ring.hi = cq_base + ENTRY_BYTES * queue.cq_size
    for offset, expected in ring_registers().items():
        seen = await host.read_queue(index, offset)
        env.check(seen == expected, f"queue {index} register {offset:#04x} reads {seen:#x} after a write "
                  f"while disabled and idle, expected {expected:#x}")
    await host.set_ctrl(index, enable=True)
    await host.run(batch(10, 20, 300), batch=3)
    await host.finish()
    await host.check_cells()


# read errors in the start band of a job that waits behind a running job and of a job on an idle engine
@testcase(cycles=250_000)
async def test_start_band_read_error(env):
    rng = env.rng
    holds = Holds(env)
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.commit(1, dna_profile(match=1, mismatch=-3, gap_open=5, gap_extend=2, band_width=17))
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    # one engine takes every job, so each victim is bound behind the job before it
    others = ((1 << env.num_engines) - 1) & ~1
    await host.park(others)

    def victim(side, resp, **options):
        query = random_dna(rng, rng.randint(60, 300))
        job = host.job(0, query, mutate(rng, query, 0.1), isolate=True, **options)
        for name in (("query", "target") if side == "both" else (side,)):
            byte = symbol_byte(job, name, 0)
            addr = (job.qaddr if name == "query" else job.taddr) + byte
            holds.read_responses.append((addr, addr + 1, resp))
            host.mark_error(job, name, byte)
        return job

    def plain(length, **options):
        query = random_dna(rng, length)
        return host.job(0, query, fit(rng, mutate(rng, query, 0.05), length), **options)

    slverr = DEFS.RESP_SLVERR
    decerr = DEFS.RESP_DECERR
    behind = [
        (plain(1200), victim("query", slverr), plain(80)),
        (plain(1000, cigar=True), victim("target", decerr, cigar=True), plain(90, cigar=True)),
        (plain(900, mode=SEMI), victim("both", slverr, mode=SEMI, slot=1), plain(70, slot=1)),
        (plain(1100, mode=LOCAL), victim("query", decerr, mode=LOCAL, cigar=True), plain(60, mode=LOCAL)),
    ]
    victims = []
    for group in behind:
        await host.run(list(group), batch=3)
        victims.append(group[1])
        await host.wait_idle()

    # the victim is the first job of an idle engine
    for side, resp, options in (("target", slverr, {}), ("query", decerr, {"cigar": True}),
                                ("both", decerr, {"slot": 1, "mode": LOCAL})):
        job = victim(side, resp, **options)
        await host.run([job, plain(rng.randint(40, 120))], batch=2)
        victims.append(job)
        await host.wait_idle()

    await host.finish()
    env.check(env.port.read_error_hits >= len(victims), "a start band read never hit its injected error")
    for job in victims:
        env.check(job.entry["status"] == DEFS.ST_SEQ_READ_ERR and job.entry["engine"] == 0,
                  f"a start band read error completed {job.entry['status']:#x} on engine {job.entry['engine']}")


# the descriptor response error of one read never reaches the next
@testcase(cycles=200_000)
async def test_descriptor_error_register(env):
    rng = env.rng
    holds = Holds(env)
    host = Host(env)
    await host.commit(0, dna_profile())
    index = 1
    queue = await host.setup_queue(index, sq_log2=4, cq_log2=4)

    def good():
        query = random_dna(rng, rng.randint(10, 120))
        return host.job(index, query, mutate(rng, query))

    def bad(lo, hi, resp=DEFS.RESP_SLVERR, position=None):
        query = random_dna(rng, 60)
        job = host.job(index, query, mutate(rng, query), isolate=True)
        job.desc_error = True
        host.forbid(job)
        slot = (queue.tail if position is None else position) % queue.sq_size
        addr = queue.sq_base + DESC_BYTES * slot
        holds.read_responses.append((addr + lo, addr + hi, resp))
        return job

    async def run(jobs, batch):
        await host.run(jobs, batch=batch)
        await host.wait_idle()
        holds.read_responses.clear()

    def expect(jobs, statuses):
        for job, status in zip(jobs, statuses):
            env.check(job.entry["status"] == status, f"descriptor {job.index} completed "
                      f"{job.entry['status']:#x}, expected {status:#x}")

    # first descriptor after reset, then one error beat at a time
    first = good()
    await run([first], 1)
    expect([first], [DEFS.ST_OK])
    for lo, hi, resp in ((32, 33, DEFS.RESP_SLVERR), (0, 1, DEFS.RESP_DECERR), (0, DESC_BYTES, DEFS.RESP_SLVERR)):
        job = bad(lo, hi, resp)
        await run([job], 1)
        after = good()
        await run([after], 1)
        expect([job, after], [DEFS.ST_DESC_READ_ERR, DEFS.ST_OK])

    # one doorbell for several descriptors, so the reads may share bursts
    for pattern in ((0, 1, 0, 0), (1, 0, 1, 0), (0, 0, 0, 1), (1, 1, 0, 0)):
        jobs = []
        for position, failing in enumerate(pattern):
            if failing:
                lo = rng.choice((0, BEAT_BYTES))
                resp = rng.choice((DEFS.RESP_SLVERR, DEFS.RESP_DECERR))
                jobs.append(bad(lo, lo + 1, resp, position=queue.tail + position))
            else:
                jobs.append(good())
        await run(jobs, len(jobs))
        expect(jobs, [DEFS.ST_DESC_READ_ERR if failing else DEFS.ST_OK for failing in pattern])

    def hold_second_beat(addr):
        def held(port):
            burst = port.read_current
            return burst is not None and burst.first + BEAT_BYTES * burst.sent == addr + BEAT_BYTES
        return held

    async def wait_held():
        for _ in range(5000):
            if holds.held["r"]:
                return
            await env.cycles(1)
        env.fail("the descriptor read never reached its second beat")

    # a block reset between the failing beat and the next
    victim = bad(0, BEAT_BYTES)
    holds.read_data = hold_second_beat(queue.sq_base + DESC_BYTES * queue.tail)
    await host.submit(victim)
    await wait_held()
    host.stop()
    await env.axil.wait()
    env.dut.rst_n.value = 0
    await env.cycles(rng.randint(2, 6))
    env.dut.rst_n.value = 1
    await env.cycles(4)
    holds.release()
    holds.held["r"] = 0
    holds.read_responses.clear()

    host = Host(env)
    await host.commit(0, dna_profile())
    queue = await host.setup_queue(index, sq_log2=4, cq_log2=4)
    first = good()
    await run([first], 1)
    expect([first], [DEFS.ST_OK])

    # a failing first read after a block reset
    host.stop()
    await env.axil.wait()
    env.dut.rst_n.value = 0
    await env.cycles(rng.randint(2, 6))
    env.dut.rst_n.value = 1
    await env.cycles(4)
    host = Host(env)
    await host.commit(0, dna_profile())
    queue = await host.setup_queue(index, sq_log2=4, cq_log2=4)
    jobs = [bad(BEAT_BYTES, BEAT_BYTES + 1)]
    jobs.append(good())
    await run(jobs, 1)
    expect(jobs, [DEFS.ST_DESC_READ_ERR, DEFS.ST_OK])

    # a queue reset between the failing beat and the next
    victim = bad(0, BEAT_BYTES, DEFS.RESP_DECERR)
    holds.read_data = hold_second_beat(queue.sq_base + DESC_BYTES * queue.tail)
    await host.submit(victim)
    await wait_held()

    async def release():
        await env.cycles(200)
        holds.release()

    env.start_task(release())
    squashed = await host.reset_queue(index)
    env.check(victim in squashed, "the queue reset did not squash the descriptor being read")
    holds.read_responses.clear()
    await host.set_ctrl(index, enable=True)
    jobs = [good(), good()]
    await run(jobs, 2)
    expect(jobs, [DEFS.ST_OK, DEFS.ST_OK])
    await host.finish()
    env.log.info("%d descriptor beats answered with an error", env.port.read_error_hits)


def prof_result(value):
    return value & 1, (value >> 4) & 0xF, (value >> 8) & 0x7, value >> 16


async def wait_until(env, condition, what, limit=20_000):
    for _ in range(limit):
        if condition():
            return
        await env.cycles(1)
    env.fail(f"{what} did not happen within {limit} cycles")


async def at_cycle(env, cycle):
    if cycle > env.cycle:
        await env.cycles(cycle - env.cycle)


def commit_idle(value):
    return not value & 1


def command_cycle(env, lite, since, offset=DEFS.REG_PROF_CMD):
    cycles = [cycle for cycle, addr, _ in lite.writes if addr == offset and cycle >= since]
    env.check(cycles, f"write of {offset:#05x} not seen on s_axil")
    return cycles[0]


async def slot_gen(host, slot):
    return await host.read(DEFS.REG_PROF_SLOT + 4 * slot) & 0xFFFF


# a second command meets the result of a commit
@testcase(cycles=150_000, read_latency=40, write_latency=40, backpressure=0.0, jitter=0, reorder=False)
async def test_commit_meets_refusal(env):
    lite = env.watch_lite()
    host = Host(env)
    profile = dna_profile()
    await host.commit(0, profile)

    # the length of one commit, from its command to the first read that sees it done
    called = env.cycle
    await host.write(DEFS.REG_PROF_CMD, GO | 1)
    first = command_cycle(env, lite, called)
    lag = first - called
    status = await host.poll(DEFS.REG_PROF_STATUS, commit_idle, interval=0)
    length = env.cycle - first
    host.activate(1, status >> 16, profile)
    env.log.info("commit takes about %d cycles, command accepted %d cycles after the call", length, lag)

    outcomes = []
    problems = []
    for offset in range(length - 30, length + 10):
        one, two = (1, 2) if offset % 2 else (2, 1)
        called = env.cycle
        await host.write(DEFS.REG_PROF_CMD, GO | one)
        start = command_cycle(env, lite, called)
        await at_cycle(env, start + offset - lag)
        called = env.cycle
        await host.write(DEFS.REG_PROF_CMD, GO | two)
        second = command_cycle(env, lite, called)
        _, result, slot, gen = prof_result(await host.poll(DEFS.REG_PROF_STATUS, commit_idle, interval=0))
        gen_one = await slot_gen(host, one)
        gen_two = await slot_gen(host, two)
        expected_one = host.active_gen[one] % 0xFFFF + 1
        env.check(gen_one == expected_one, f"slot {one} at generation {gen_one} after its commit, expected "
                  f"{expected_one}")
        host.activate(one, gen_one, profile)
        if gen_two == host.active_gen[two]:
            outcomes.append((second - start, "BUSY"))
            if (result, slot, gen) != (DEFS.PRES_DONE, one, gen_one):
                problems.append(f"command to slot {two} {second - start} cycles after a commit to slot {one} was "
                                f"refused, and the first PROF_STATUS read with bit 0 clear gives result {result} "
                                f"slot {slot} generation {gen}, not DONE of slot {one} generation {gen_one}")
        else:
            expected_two = host.active_gen[two] % 0xFFFF + 1
            env.check(gen_two == expected_two, f"slot {two} at generation {gen_two}, expected {expected_two}")
            outcomes.append((second - start, "DONE"))
            env.check((result, slot, gen) == (DEFS.PRES_DONE, two, gen_two),
                      f"command to slot {two} {second - start} cycles after a commit to slot {one} ran, and "
                      f"PROF_STATUS gives result {result} slot {slot} generation {gen}")
            host.activate(two, gen_two, profile)
    env.log.info("second command: %s", ", ".join(f"{distance} {name}" for distance, name in outcomes))
    env.check({name for _, name in outcomes} == {"BUSY", "DONE"}, "the sweep missed the end of the commit")
    env.check(not problems, "; ".join(problems))


# a commit command meets the completion response that releases the only pin on the shadow copy
@testcase(cycles=150_000, read_latency=40, write_latency=40, backpressure=0.0, jitter=0, reorder=False)
async def test_commit_meets_unpin(env):
    rng = env.rng
    holds = Holds(env)
    lite = env.watch_lite()
    host = Host(env)
    profile = dna_profile()
    called = env.cycle
    await host.write(DEFS.REG_PROF_ADDR_LO, 0)
    lag = command_cycle(env, lite, called, DEFS.REG_PROF_ADDR_LO) - called
    await host.commit(3, profile)
    await host.setup_queue(0, sq_log2=3, cq_log2=3)
    outcomes = []
    for offset in list(range(-14, -4, 3)) + list(range(-4, 8)) + list(range(8, 30, 4)):
        query = random_dna(rng, rng.randint(60, 120))
        job = host.job(0, query, mutate(rng, query), slot=3)
        held = []

        def hold(burst, job=job, held=held):
            if any(entry["cookie"] == job.cookie for _, entry in burst.entries):
                if not held:
                    held.append(burst)
                return True
            return False

        holds.response_filter = hold
        await host.submit(job)
        await wait_until(env, lambda: held, "the completion write")
        pins = await host.read(DEFS.REG_PROF_PINS + 12)
        env.check(pins in (1, 1 << 8), f"PROF_PINS[3] reads {pins:#x} with one job holding a pin")
        await host.commit(3, profile)
        release = env.cycle + 20

        async def let_go(release=release):
            await at_cycle(env, release)
            holds.response_filter = None

        env.start_task(let_go())
        await at_cycle(env, release + offset - lag)
        called = env.cycle
        await host.write(DEFS.REG_PROF_CMD, GO | 3)
        command = command_cycle(env, lite, called)
        _, result, slot, gen = prof_result(await host.poll(DEFS.REG_PROF_STATUS, commit_idle, interval=0))
        await job.done.wait()
        response = held[0].b_cycle
        env.check(response is not None, "the held completion write was never answered")
        distance = command - response
        env.check(slot == 3 and result in (DEFS.PRES_BUSY, DEFS.PRES_DONE),
                  f"command to slot 3 ended with result {result} on slot {slot}")
        outcomes.append((distance, "BUSY" if result == DEFS.PRES_BUSY else "DONE"))
        if result == DEFS.PRES_DONE:
            expected = host.active_gen[3] % 0xFFFF + 1
            env.check(gen == expected, f"commit made generation {gen} active, expected {expected}")
            host.activate(3, gen, profile)
        env.check(await slot_gen(host, 3) == host.active_gen[3], "PROF_SLOT[3] disagrees with the last result")
        env.check(result == DEFS.PRES_BUSY or distance > -8,
                  f"command {-distance} cycles before the response that unpins the shadow copy was taken")
        env.check(result == DEFS.PRES_DONE or distance < 24,
                  f"command {distance} cycles after the response that unpins the shadow copy was refused")
        pins = await host.read(DEFS.REG_PROF_PINS + 12)
        env.check(pins == 0, f"PROF_PINS[3] reads {pins:#x} after the job completed")
    env.log.info("command against unpin: %s", ", ".join(f"{distance} {name}" for distance, name in outcomes))
    env.check({name for _, name in outcomes} == {"BUSY", "DONE"}, "the sweep missed the unpin")
    await host.finish()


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
