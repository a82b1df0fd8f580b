from driver import LOCAL, SEMI, Host, dna_profile, model_seq, mutate, random_dna
from env import BEAT_BYTES, DEFS, DESC_BYTES, testcase
from test_backpressure import Holds, fit


def symbol_byte(job, side, symbol):
    length = len(job.query if side == "query" else job.target)
    four_bit = (job.qenc if side == "query" else job.tenc) == 1
    offset = job.qoff if side == "query" else job.toff
    return int(model_seq.symbol_bytes(length, four_bit=four_bit, offset=offset, protein=job.protein)[symbol])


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
