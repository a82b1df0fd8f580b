from cocotb.triggers import RisingEdge

from driver import GLOBAL, LOCAL, SEMI, Host, dna_profile, mutate, random_dna
from env import BEAT_BYTES, DEFS, DESC_BYTES, testcase
from test_profile_commit import finish, start
from test_stress import everyone, related

# jobs in flight on one queue with every engine parked, the fetched jobs that wait for an engine in the
# Rings section of doc/interface.rst
PARKED_IN_FLIGHT = 19
# cycles after the bound job's first read at which the park is written
PARK_OFFSETS = range(0, 421, 30)
LONG = 1000
WAITING = {False: 3, True: 6}
SETTLE = 1500


class Read:
    __slots__ = ("issued", "answered", "lo", "hi", "burst")

    def __init__(self, issued, burst):
        self.issued = issued
        self.answered = None
        self.lo = burst.first
        self.hi = burst.first + BEAT_BYTES * burst.beats
        self.burst = burst


class ReadLog:
    # issue and last beat of every read burst on m_axi, by cycle
    def __init__(self, env):
        self.reads = []
        self.open = []
        port = env.port
        accept = port.accept_read
        step = port.step_read_data

        def accepted(cycle, payload):
            accept(cycle, payload)
            read = Read(cycle, port.reads[-1])
            self.reads.append(read)
            self.open.append(read)

        def stepped(cycle):
            step(cycle)
            if not self.open:
                return
            still = []
            for read in self.open:
                if read.burst in port.reads:
                    still.append(read)
                else:
                    read.answered = cycle
                    read.burst = None
            self.open = still

        port.accept_read = accepted
        port.step_read_data = stepped

    def of(self, job):
        return [read for read in self.reads if any(read.lo < hi and lo < read.hi for lo, hi in job.blocks)]

    def first(self, job, since=0):
        return min((read.issued for read in self.of(job) if read.issued >= since), default=None)

    def answered(self, job):
        return any(read.answered is not None for read in self.of(job))


async def until(env, condition, what, limit=50_000):
    edge = RisingEdge(env.dut.clk)
    for _ in range(limit):
        if condition():
            return
        await edge
    env.fail(f"{what} not seen within {limit} cycles")


def last_write(lite, offset):
    return max(cycle for cycle, addr, _ in lite.writes if addr == offset)


def park_round(env, reads, engine, other, request, unpark, ahead, bound, waiting):
    round_jobs = ahead + [bound] + waiting
    engines = {job.entry["engine"] for job in round_jobs}
    env.check(engines <= {engine, other}, f"jobs ran on engines {sorted(engines)} with only {engine} and {other} "
              "unparked")
    for job in ahead:
        env.check(job.entry["engine"] == engine and job.entry_cycle > request,
                  f"the long job on engine {engine} ran on engine {job.entry['engine']} and completed at cycle "
                  f"{job.entry_cycle}, so it was not running at the park at cycle {request}")

    # reads of the bound job issued by the parked engine, and those answered once other jobs could bind to it
    old = [read for read in reads.of(bound) if read.issued < request]
    flying = [read for read in old if read.answered is None or read.answered > request]
    again = bool(old) and any(read.lo == old[0].lo and read.issued > request for read in reads.of(bound))

    # a job whose reads had none answered, or that waited behind a running job, had not started
    unstarted = bool(old) and (bool(ahead) or len(flying) == len(old))
    env.check(again or not unstarted, f"the job bound to engine {engine} had not started at the park at cycle "
              f"{request}, but its sequences were not read again")
    after = [job for job in waiting if job.entry["engine"] == engine]
    answers = [env.cycle if read.answered is None else read.answered for read in flying]
    stale = [cycle for cycle in answers if cycle > unpark] if after else []
    firsts = [reads.first(job, request) for job in after]
    next_read = min((cycle for cycle in firsts if cycle is not None), default=None)
    return {"flying": len(flying), "again": again, "stale": len(stale),
            "last_stale": max(stale, default=None), "next_read": next_read,
            "overlap": bool(stale) and next_read is not None and next_read < max(stale)}


@testcase(cycles=200_000, read_latency=200, write_latency=200, backpressure=0.1)
async def test_park_handback_reads_in_flight(env):
    rng = env.rng
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.setup_queue(0, sq_log2=5, cq_log2=5)
    lite = env.watch_lite()
    reads = ReadLog(env)
    all_engines = everyone(env)
    jobs = []
    rounds = []

    for offset in PARK_OFFSETS:
        for with_long in (False, True):
            # behind a long job the parked engine is the lower one, so that it is the first choice for new jobs.
            # An idle parked engine is the higher one, so that the waiting jobs fill the lower engine first and
            # the jobs after them reach the parked engine while reads of the handed-back job may be in flight.
            if with_long:
                engine = rng.randrange(env.num_engines - 1)
                other = rng.randrange(engine + 1, env.num_engines)
            else:
                engine = rng.randrange(1, env.num_engines)
                other = rng.randrange(engine)
            await host.park(all_engines & ~(1 << engine))

            ahead = []
            if with_long:
                ahead = [host.job(0, *related(rng, LONG), isolate=True)]
                await host.submit(ahead[0])
                await until(env, lambda: reads.answered(ahead[0]), "the long job's first read answered")

            bound = host.job(0, *related(rng, rng.randint(150, 300), 0.1), mode=rng.choice((GLOBAL, SEMI, LOCAL)),
                             cigar=True, isolate=True)
            waiting = [host.job(0, *related(rng, rng.randint(80, 250), 0.1), cigar=rng.random() < 0.5,
                                isolate=True) for _ in range(WAITING[with_long])]
            await host.run([bound] + waiting, batch=1 + len(waiting))
            await until(env, lambda: reads.of(bound), "the bound job's first read")
            await env.cycles(offset)

            # park and unpark at once
            await host.write(DEFS.REG_ENG_PARK, all_engines & ~(1 << other))
            request = last_write(lite, DEFS.REG_ENG_PARK)
            await host.write(DEFS.REG_ENG_PARK, all_engines & ~(1 << other) & ~(1 << engine))
            unpark = last_write(lite, DEFS.REG_ENG_PARK)

            round_jobs = ahead + [bound] + waiting
            await host.wait_jobs(round_jobs)
            jobs += round_jobs
            result = park_round(env, reads, engine, other, request, unpark, ahead, bound, waiting)
            rounds.append(result)
            later = sum(1 for job in waiting if job.entry["engine"] == engine)
            env.log.info("park of engine %d %s %d cycles after the bound job's first read: %d of its reads in "
                         "flight, %d answered after the unpark %d cycles later, the last at cycle %s, the first of "
                         "%d later jobs on engine %d read at cycle %s, the bound job ran on engine %d and was %sread "
                         "again", engine, "behind a long job" if with_long else "idle", offset, result["flying"],
                         result["stale"], unpark - request, result["last_stale"], later, engine, result["next_read"],
                         bound.entry["engine"], "" if result["again"] else "not ")

    await host.park(0)
    await host.finish()
    env.check(all(job.entry is not None for job in jobs), "a descriptor got no completion")
    env.check(len(host.completed) == len(jobs), f"{len(host.completed)} completions for {len(jobs)} descriptors")
    await host.check_cells()

    flying = sum(1 for result in rounds if result["flying"])
    again = sum(1 for result in rounds if result["again"])
    overlap = sum(1 for result in rounds if result["overlap"])
    print(f"HANDBACK parks={len(rounds)} with_reads_in_flight={flying} read_again={again} "
          f"next_job_read_before_stale_answer={overlap}")
    env.check(overlap, f"in none of {len(rounds)} parks did another job on the parked engine begin reading before a "
              "read of the handed-back job was answered")


@testcase(cycles=120_000)
async def test_parked_queue_in_flight(env):
    rng = env.rng
    host = Host(env)
    await host.commit(0, dna_profile())
    ring = await host.setup_queue(0, sq_log2=6, cq_log2=6)
    reads = ReadLog(env)
    await host.park(everyone(env))

    jobs = [host.job(0, *related(rng, rng.randint(60, 200), 0.1), cigar=rng.random() < 0.5)
            for _ in range(DEFS.NUM_TAGS + 8)]
    await host.run(jobs, batch=len(jobs))

    # wait until neither the jobs in flight nor SQ_HEAD move
    state = None
    since = env.cycle
    while env.cycle - since < SETTLE:
        held = (await host.queue_status(0)) >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F
        head = await host.read_queue(0, DEFS.QREG_SQ_HEAD) & 0xFFFF
        if (held, head) != state:
            state = (held, head)
            since = env.cycle
        await env.cycles(50)
    held, head = state
    early = len(host.completed)
    answered = [(read.lo, read.hi) for read in reads.reads if read.answered is not None]
    slots = [ring.sq_base + DESC_BYTES * index for index in range(len(jobs))]
    arrived = sum(1 for slot in slots if any(lo <= slot and slot + DESC_BYTES <= hi for lo, hi in answered))
    env.log.info("with every engine parked %d of %d jobs in flight, SQ_HEAD at %d and %d descriptors answered on m_axi",
                 held, len(jobs), head, arrived)

    await host.park(0)
    await host.finish()
    env.check(all(job.entry is not None for job in jobs), "a descriptor got no completion")
    env.check(len(host.completed) == len(jobs), f"{len(host.completed)} completions for {len(jobs)} descriptors")
    env.check(not early, f"{early} jobs completed with every engine parked")
    env.check(held == PARKED_IN_FLIGHT, f"with every engine parked the queue held {held} of {len(jobs)} jobs in "
              f"flight, expected {PARKED_IN_FLIGHT}")


@testcase(cycles=150_000)
async def test_park_handback_keeps_pin(env):
    rng = env.rng
    slot = 2
    host = await start(env, {0: dna_profile(), slot: dna_profile(3, -3, 3, 1)}, queues=(0,), sq_log2=4,
                       cq_log2=4)
    engine = rng.randrange(env.num_engines)
    everyone = (1 << env.num_engines) - 1
    await host.park(everyone & ~(1 << engine))

    # a long job runs on the only free engine and a short one is bound behind it
    query = random_dna(rng, 3000)
    long_job = host.job(0, query, mutate(rng, query, 0.05), slot=0)
    await host.submit(long_job)
    await host.poll(DEFS.REG_ENG_STATUS, lambda value: value >> 8 + engine & 1)
    query = random_dna(rng, 120)
    bound = host.job(0, query, mutate(rng, query, 0.1), slot=slot)
    await host.submit(bound)
    await host.poll(DEFS.REG_PROF_PINS + 4 * slot, lambda value: (value & 0x3F) + (value >> 8 & 0x3F) == 1)
    _, old_copy_pins, _ = await host.copies(slot)
    env.check(old_copy_pins == 1, "the bound job's pin is not on the active copy")
    old_copy = await host.read(DEFS.REG_PROF_SLOT + 4 * slot) >> 16 & 1

    # the commit moves the pinned copy to the shadow, then the park hands the job back
    await host.commit(slot, dna_profile(1, -2, 2, 1))
    await host.write(DEFS.REG_ENG_PARK, 1 << engine)
    query = random_dna(rng, 80)
    after = host.job(0, query, mutate(rng, query, 0.1), slot=slot)
    await host.submit(after)
    await host.wait_jobs([bound, after])
    long_done = long_job.entry is not None
    await host.poll(DEFS.REG_PROF_PINS + 4 * slot, lambda value: value >> 8 * old_copy & 0x3F == 0)
    await host.poll(DEFS.REG_ENG_STATUS, lambda value: value & 1 << engine)
    env.check(after.entry["gen"] == 2,
              f"a job bound after the commit reports generation {after.entry['gen']}")
    seen = (f"the job bound behind the long job on engine {engine} ran on engine {bound.entry['engine']} "
            f"under generation {bound.entry['gen']}, and the long job was "
            f"{'already complete' if long_done else 'still running'}")
    env.check(bound.entry["gen"] == 1, seen + ", it pinned generation 1")
    env.check(bound.entry["engine"] != engine and not long_done, seen)
    await host.park(0)
    await finish(env, host, [long_job, bound, after])
