import cocotb
from cocotb.triggers import RisingEdge

from driver import Host, dna_profile, mutate, qreg, random_dna
from env import DEFS, DESC_BYTES, ENTRY_BYTES, testcase
from test_features import fit


def related(rng, length, rate=0.05):
    query = random_dna(rng, length)
    return query, (mutate(rng, query, rate) + random_dna(rng, length))[:length]


async def watch_b(env, seen):
    edge = RisingEdge(env.dut.clk)
    while True:
        await edge
        if int(env.dut.s_axil_bvalid.value):
            seen.append(env.cycle)


async def split_write(env, host, offset, value, held):
    # one channel of the write is held back, so the other handshake arrives alone
    responses = []
    watcher = env.start_task(watch_b(env, responses))
    held.pause = True
    write = env.start_task(host.write(offset, value))
    await env.cycles(40)
    env.check(not responses, f"s_axil_bvalid asserted with only one half of the write to {offset:#05x} sent")
    seen = await host.read(offset)
    held.pause = False
    await write
    watcher.cancel()
    return seen


@testcase(cycles=20_000)
async def test_lite_split_write(env):
    host = Host(env)
    channels = env.axil.write_if
    first, second = DEFS.REG_PROF_ADDR_LO, DEFS.REG_PROF_ADDR_HI

    # address ahead of data
    await host.write(second, 0x0BADF00D)
    await host.write(first, 0x12345678)
    seen = await split_write(env, host, first, 0x9ABCDEF0, channels.w_channel)
    env.check(seen == 0x12345678, f"PROF_ADDR_LO reads {seen:#x} before the write data arrived")
    env.check(await host.read(first) == 0x9ABCDEF0, "PROF_ADDR_LO lost a write whose data came late")
    env.check(await host.read(second) == 0x0BADF00D, "PROF_ADDR_HI changed by a write to PROF_ADDR_LO")

    # data ahead of address
    await host.write(first, 0x13572468)
    seen = await split_write(env, host, second, 0x2468ACE0, channels.aw_channel)
    env.check(seen == 0x0BADF00D, f"PROF_ADDR_HI reads {seen:#x} before the write address arrived")
    env.check(await host.read(second) == 0x2468ACE0, "PROF_ADDR_HI lost a write whose address came late")
    env.check(await host.read(first) == 0x13572468, "PROF_ADDR_LO changed by a write to PROF_ADDR_HI")


@testcase(cycles=40_000)
async def test_queue_state_after_reset(env):
    rng = env.rng
    for _ in range(3):
        env.dut.rst_n.value = 0
        await env.cycles(rng.randint(1, 8))
        env.dut.rst_n.value = 1
        reads = [cocotb.start_soon(env.axil.read(qreg(queue, DEFS.QREG_STATUS), 4))
                 for queue in range(DEFS.NUM_QUEUES)]
        for queue, read in enumerate(reads):
            response = await read
            value = int.from_bytes(response.data, "little")
            env.check(value == 1 << DEFS.QSTAT_IDLE, f"queue {queue} STATUS reads {value:#x} right after reset")

    # a queue set up and rung at once fetches its descriptors
    host = Host(env)
    await host.setup_queue(rng.randrange(DEFS.NUM_QUEUES), sq_log2=2, cq_log2=2)
    queue = next(iter(host.queues))
    jobs = [host.job(queue, *related(rng, 30)) for _ in range(2)]
    await host.run(jobs, batch=2)
    await host.finish()


@testcase(cycles=60_000)
async def test_fetch_ahead(env):
    rng = env.rng
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    count = 2 * env.num_engines
    jobs = [host.job(0, *related(rng, 1500)) for _ in range(count)]
    await host.run(jobs, batch=count)

    # tags and credits allow every descriptor to be fetched while the first jobs still run
    while (await host.read_queue(0, DEFS.QREG_SQ_HEAD)) != count:
        env.check(not host.completed, f"a job completed before all {count} descriptors were fetched")
        await env.cycles(16)
    status = await host.queue_status(0)
    in_flight = status >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F
    env.check(in_flight == count, f"STATUS counts {in_flight} jobs in flight, {count} were fetched")
    env.check(not host.completed, "a job completed before the in-flight count was read")
    await host.finish()


async def raw_queue_reset(env, host, queue, limit=2000):
    await host.write_queue(queue, DEFS.QREG_CTRL, 1 << DEFS.QCTRL_RESET)
    start = env.cycle
    while (await host.queue_status(queue)) >> DEFS.QSTAT_RESET_BUSY & 1:
        env.check(env.cycle - start < limit, f"queue {queue} reset not done within {limit} cycles")
        await env.cycles(8)
    status = await host.queue_status(queue)
    env.check(status == 1 << DEFS.QSTAT_IDLE, f"queue {queue} STATUS reads {status:#x} after a queue reset")


@testcase(cycles=40_000)
async def test_idle_queue_reset(env):
    rng = env.rng
    host = Host(env)
    await host.commit(0, dna_profile())

    # queues that were never set up, twice in a row
    for queue in (5, 5, 7):
        await raw_queue_reset(env, host, queue)

    # an enabled queue with no job, then the same queue after its jobs completed
    await host.setup_queue(2, sq_log2=3, cq_log2=3)
    await host.reset_queue(2, weight=1)
    await host.set_ctrl(2, enable=True)
    jobs = [host.job(2, *related(rng, 40)) for _ in range(3)]
    await host.run(jobs, batch=3)
    await host.wait_jobs(jobs)
    await host.reset_queue(2, weight=1)

    # the queue runs again
    await host.write_queue(2, DEFS.QREG_SIZE, 3 | 3 << 8)
    await host.set_ctrl(2, enable=True)
    jobs = [host.job(2, *related(rng, 40)) for _ in range(3)]
    await host.run(jobs, batch=3)
    await host.finish()


@testcase(cycles=80_000)
async def test_long_reverse_query(env):
    rng = env.rng
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    jobs = []
    for length in (300, 700, 1300, 2100):
        for qenc in (0, 1):
            query, target = related(rng, length + rng.randrange(40))
            jobs.append(host.job(0, query, target, qrc=True, qenc=qenc, qskew=rng.randrange(32)))
    rng.shuffle(jobs)
    await host.run(jobs, batch=4)
    await host.finish()
    await host.check_cells()


@testcase(cycles=40_000)
async def test_generation_before_commit_result(env):
    # jobs that pin a new generation complete before the host reads the result of its commit
    rng = env.rng
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    before = host.active_gen[0]
    profile = dna_profile(3, -3, 3, 1)
    await host.start_commit(0, profile)
    jobs = []
    for _ in range(6):
        jobs.append(await host.submit(host.job(0, *related(rng, rng.randint(20, 80)))))
        await env.cycles(rng.randint(20, 60))
    await env.cycles(1500)
    late = await host.submit(host.job(0, *related(rng, 60)))
    await host.wait_jobs(jobs + [late])

    result, slot, gen = await host.wait_commit()
    env.check((result, slot, gen) == (DEFS.PRES_DONE, 0, before + 1),
              f"commit ended with result {result} slot {slot} generation {gen}")
    host.activate(0, gen, profile)
    env.check(late.entry["gen"] == gen, f"a job bound long after the commit pinned generation {late.entry['gen']}")
    pinned = [job.entry["gen"] for job in jobs + [late]]
    env.log.info("generations pinned before the commit result was read: %s", pinned)
    await host.finish()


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
