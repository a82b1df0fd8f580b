from cocotb.triggers import RisingEdge

from driver import (GLOBAL, SEMI, Host, dna_profile, model_align, model_profile, model_seq, mutate, qreg,
                    race_logic_profile, random_dna)
from env import BEAT_BYTES, DEFS, ENTRY_BYTES, testcase
from test_band_scores import check_invariants
from test_profile_commit import MODES, CommitHost, finish

# cycles after the CTRL write in which a completion already on its way may still be issued
RESET_SLACK = 16
# cycles after the CTRL write within which an engine reports a running job of an aborted queue
ABORT_BOUND = 64
# cycles from a job's first read to its step 0, with room for the start band
START_WAIT = 300
CIGAR_RUNNING = 3000
WALK_RUN = 1
HOLD_LATENCY = 3000
LONG = 1100
PARK_SLACK = 32
COMMITS = 200
PINNED_REFUSALS = 12
REFUSALS_PER_JOB = 3
UNPARK_WINDOW = 64


def fit(rng, symbols, length):
    return (symbols + random_dna(rng, length))[:length]


def related(rng, length, rate=0.05):
    query = random_dna(rng, length)
    return query, fit(rng, mutate(rng, query, rate), length)


def overlaps(ranges, lo, hi):
    return any(start < hi and lo < end for start, end in ranges)


def sequence_lines(job):
    lines = set()
    for addr, size in ((job.qaddr, job.qbytes), (job.taddr, job.tbytes)):
        lines.update(range(addr & ~(BEAT_BYTES - 1), addr + size, BEAT_BYTES))
    return lines


class Traffic:
    # every write burst, every read beat by its 32-byte line, and lines that fail once read again
    def __init__(self, env, host):
        self.env = env
        self.host = host
        self.bursts = []
        self.beats = {}
        self.rearmed = set()
        self.closed = []
        port = env.port
        previous = port.write_hook

        def on_write(burst):
            self.bursts.append(burst)
            self.check_closed(burst, entries=False)
            previous(burst)
            self.check_closed(burst, entries=True)

        port.write_hook = on_write
        memory = port.memory
        traffic = self

        class Watched:
            def __getattr__(self, name):
                return getattr(memory, name)

            def read(self, addr, length):
                traffic.on_beat(addr)
                return memory.read(addr, length)

        port.memory = Watched()
        self.aw_held = False
        step = port.step_write_address

        def held_step(cycle):
            step(cycle)
            if self.aw_held:
                port.drive("awready", 0)

        port.step_write_address = held_step

    def on_beat(self, addr):
        line = addr & ~(BEAT_BYTES - 1)
        self.beats.setdefault(line, []).append(self.env.cycle)
        if line in self.rearmed and len(self.beats[line]) == 2:
            self.env.port.read_errors.append((line, line + BEAT_BYTES))

    def fail_on_reread(self, addr):
        line = addr & ~(BEAT_BYTES - 1)
        self.rearmed.add(line)
        return line

    def reread(self, job, steps):
        # a line of the job read again after its forward pass could have ended, which only a tile refetch does
        first = self.first_read(job)
        if first is None:
            return None
        again = [cycle for line in sequence_lines(job) for cycle in self.beats.get(line, ())[1:]
                 if cycle >= first + steps]
        return min(again, default=None)

    def first_read(self, job):
        cycles = [self.beats[line][0] for line in sequence_lines(job) if line in self.beats]
        return min(cycles) if cycles else None

    def writes_to(self, lo, hi):
        return [burst for burst in self.bursts if overlaps(burst.byte_ranges(), lo, hi)]

    def close(self, queue, jobs, request, ack):
        # nothing of the squashed jobs may be written once the reset is acknowledged
        ranges = [(job.raddr, job.raddr + 4 * (job.rsize // 4)) for job in jobs if job.cigar]
        cookies = {job.cookie for job in jobs}
        record = (queue.index, request, ack, ranges, cookies)
        self.closed.append(record)
        for burst in self.bursts:
            self.check_burst(burst, record)

    def check_closed(self, burst, entries):
        for record in self.closed:
            self.check_burst(burst, record, entries)

    def check_burst(self, burst, record, entries=True):
        index, request, ack, ranges, cookies = record
        late = burst.first_cycle > ack
        if late and any(overlaps(ranges, lo, hi) for lo, hi in burst.byte_ranges()):
            self.env.fail(f"write to {burst.addr:#x} at cycle {burst.first_cycle} reaches the buffer of a job "
                          f"squashed by the reset of queue {index}, acknowledged at cycle {ack}")
        for queue, entry in burst.entries if entries else ():
            if queue.index == index and entry["cookie"] in cookies and burst.first_cycle > request + RESET_SLACK:
                self.env.fail(f"queue {index} completion for cookie {entry['cookie']:#x} issued at cycle "
                              f"{burst.first_cycle}, after the queue reset requested at cycle {request}")


async def start(env, profiles, queues, **options):
    host = Host(env)
    for slot, profile in profiles.items():
        await host.commit(slot, profile)
    for index, sizes in queues.items():
        await host.setup_queue(index, sq_log2=sizes[0], cq_log2=sizes[1], **options)
    return host, Traffic(env, host), env.watch_lite()


def everyone(env):
    return (1 << env.num_engines) - 1


async def wait_for(env, condition, what, limit=50_000):
    waited = 0
    while not condition():
        if waited >= limit:
            env.fail(f"{what} not seen within {limit} cycles")
        await env.cycles(4)
        waited += 4


async def poll(env, host, offset, done, what, limit=20_000):
    end = env.cycle + limit
    while not done(await host.read(offset)):
        if env.cycle > end:
            env.fail(f"{what} not seen within {limit} cycles")
        await env.cycles(16)


async def reset_queue(env, host, traffic, lite, index, release=None):
    # reset request and acknowledgement as seen on the register port
    queue = host.queues[index]
    mark = env.cycle
    control = qreg(index, DEFS.QREG_CTRL)
    status = qreg(index, DEFS.QREG_STATUS)

    async def released():
        await wait_for(env, lambda: any(cycle >= mark and addr == control for cycle, addr, _ in lite.writes),
                       "the reset request")
        release()

    if release is not None:
        env.start_task(released())
    squashed = await host.reset_queue(index)
    request = min(cycle for cycle, addr, value in lite.writes
                  if cycle >= mark and addr == control and value >> DEFS.QCTRL_RESET & 1)
    polls = sorted(cycle for cycle, addr in lite.reads if cycle >= request and addr == status)
    ack = polls[-2]
    traffic.close(queue, squashed, request, ack)
    env.log.info("queue %d reset squashed %d jobs, acknowledged %d cycles after the request", index,
                 len(squashed), ack - request)
    return squashed, request, ack


async def pins(host, slot):
    value = await host.read(DEFS.REG_PROF_PINS + 4 * slot)
    return (value & 0x3F) + (value >> 8 & 0x3F)


async def check_pins(env, host, slot, expected, when):
    seen = await pins(host, slot)
    env.check(seen == expected, f"PROF_PINS[{slot}] counts {seen} pins {when}, expected {expected}")


async def run_checked(env, host, jobs, profiles):
    await host.run(jobs, batch=len(jobs))
    await host.wait_jobs(jobs)
    stats = {"race_logic": profiles.get(1)}
    for job in jobs:
        check_invariants(env, job, profiles[job.slot], stats)
    return stats


def followers(host, rng, queue, long_slot=0):
    jobs = [host.job(queue, *related(rng, LONG, 0.04), slot=long_slot, cigar=True)]
    for slot in (0, 1):
        query, target = related(rng, rng.randint(100, 300), 0.1)
        jobs.append(host.job(queue, query, target, slot=slot, cigar=True))
    return jobs


@testcase(cycles=250_000)
async def test_backward_pass_end(env):
    rng = env.rng
    profiles = {0: dna_profile(), 1: race_logic_profile()}
    host, traffic, lite = await start(env, profiles, {0: (4, 4)})
    engine = rng.randrange(env.num_engines)
    await host.park(everyone(env) & ~(1 << engine))
    checked = []
    stats = {}

    def refetched(job):
        return traffic.reread(job, 2 * LONG - 1) is not None or job.entry is not None

    async def victim(prepare):
        job = host.job(0, *related(rng, LONG, 0.04), cigar=True, isolate=True)
        tiles = model_align.align(job.query, job.target, profiles[0], GLOBAL).tiles
        env.check(tiles == 3, f"the victim spans {tiles} tiles")
        await prepare(job)
        return job

    async def then_followers(victim_job, expected):
        if expected is not None:
            env.check(victim_job.entry["status"] == expected, f"a 3-tile CIGAR job ended in its backward pass "
                      f"completed {victim_job.entry['status']:#x}, expected {expected:#x}")
        jobs = followers(host, rng, 0)
        for key, value in (await run_checked(env, host, jobs, profiles)).items():
            if key != "race_logic":
                stats[key] = stats.get(key, 0) + value
        for job in jobs:
            env.check(job.entry["engine"] == engine and job.entry["status"] == DEFS.ST_OK,
                      f"a follower completed {job.entry['status']:#x} on engine {job.entry['engine']}")
        checked.extend(jobs)

    # write error on the CIGAR beats
    async def write_error(job):
        env.port.write_errors.append((job.raddr, job.raddr + job.rsize))
        job.accept = (DEFS.ST_WRITE_ERR,)
        await host.submit(job)
        await job.done.wait()
        env.port.write_errors.clear()

    job = await victim(write_error)
    await then_followers(job, DEFS.ST_WRITE_ERR)

    # read error on a tile refetch only, in the middle of tile 1
    async def refetch_error(job):
        byte = int(model_seq.symbol_bytes(LONG, four_bit=job.tenc == 1, offset=job.toff, protein=False)[600])
        line = traffic.fail_on_reread(job.taddr + byte)
        host.mark_error(job, "target", byte)
        # the walk of the kept tile may already have written words, and the buffer of such a job is undefined
        job.accept = (DEFS.ST_SEQ_READ_ERR,)
        await host.submit(job)
        await job.done.wait()
        reads = traffic.beats.get(line, [])
        env.check(len(reads) > 1 and reads[1] >= traffic.first_read(job) + 2 * LONG - 1,
                  f"the target line {line:#x} was read at cycles {reads}, never again after the forward pass")

    hits = env.port.read_error_hits
    job = await victim(refetch_error)
    env.check(env.port.read_error_hits > hits, "no refetch of the target line answered with the injected error")
    await then_followers(job, DEFS.ST_SEQ_READ_ERR)
    env.port.read_errors.clear()

    # queue abort in the backward pass
    async def abort(job):
        job.accept = (DEFS.ST_ABORTED,)
        await host.submit(job)
        await wait_for(env, lambda: refetched(job), "a tile refetch")
        env.check(job.entry is None, "the victim completed before its backward pass")
        await env.cycles(rng.randint(100, 600))
        await host.abort_queue(0)
        await job.done.wait()

    job = await victim(abort)
    await then_followers(job, DEFS.ST_ABORTED)

    # queue reset in the backward pass
    job = host.job(0, *related(rng, LONG, 0.04), cigar=True, isolate=True)
    await host.submit(job)
    await wait_for(env, lambda: refetched(job), "a tile refetch")
    env.check(job.entry is None, "the victim completed before its backward pass")
    await env.cycles(rng.randint(100, 600))
    squashed, _, _ = await reset_queue(env, host, traffic, lite, 0)
    env.check(job in squashed and job.entry is None, "the reset job was not squashed")
    await check_pins(env, host, 0, 0, "after the queue reset")
    await host.set_ctrl(0, enable=True)
    await then_followers(job, None)

    await host.park(0)
    await host.finish()
    for slot in profiles:
        await check_pins(env, host, slot, 0, "with every job complete")
    env.log.info("%d followers exact, band held the optimal path in %d", len(checked), stats.get("held", 0))


async def first_step(env, engine, limit=20_000):
    band = env.dut.g_engine[engine].u_engine.u_band
    edge = RisingEdge(env.dut.clk)
    for _ in range(limit):
        await edge
        if int(band.band_tok_valid.value) and int(band.band_tok_first.value):
            return
    env.fail(f"engine {engine} did not start a job within {limit} cycles")


@testcase(cycles=200_000, read_latency=200, backpressure=0.1)
async def test_refetch_with_prefetch(env):
    rng = env.rng
    profiles = {0: dna_profile(), 1: race_logic_profile(), 3: dna_profile(3, -3, 3, 1)}
    host, traffic, lite = await start(env, profiles, {0: (4, 4), 1: (5, 5)})
    all_engines = everyone(env)

    # a long CIGAR job on every engine, each started before the next is sent, because a park hands back a
    # job that has not started
    long_jobs = []
    for engine in range(env.num_engines):
        await host.write(DEFS.REG_ENG_PARK, all_engines & ~(1 << engine))
        slot = engine % 2
        job = host.job(0, *related(rng, LONG, 0.04), slot=slot, cigar=True)
        started = env.start_task(first_step(env, engine))
        long_jobs.append(await host.submit(job))
        await started
    await host.write(DEFS.REG_ENG_PARK, 0)

    # a short job bound behind each, seen by its pin, as every engine has one context left
    bound = []
    for engine in range(env.num_engines):
        query, target = related(rng, rng.randint(60, 200), 0.1)
        bound.append(await host.submit(host.job(0, query, target, slot=3, cigar=rng.random() < 0.5)))
    await poll(env, host, DEFS.REG_PROF_PINS + 4 * 3,
               lambda value: (value & 0x3F) + (value >> 8 & 0x3F) >= len(bound),
               "a short job bound behind every long job")
    running = sum(1 for job in long_jobs if job.entry is None)
    env.check(running == env.num_engines, f"only {running} long jobs still ran when the bound jobs were placed")

    # descriptor fetches and commits go on while the long jobs run
    state = {"stop": False, "commits": 0, "fetched": 0, "last": env.cycle, "done": 0}
    traffic_jobs = []

    async def feed():
        while not state["stop"] and len(traffic_jobs) < 12:
            query, target = related(rng, rng.randint(20, 120), 0.1)
            job = host.job(1, query, target, slot=rng.choice((0, 1)), cigar=rng.random() < 0.5)
            traffic_jobs.append(job)
            await host.submit(job)
            await env.cycles(rng.randint(200, 600))

    async def commit():
        while not state["stop"]:
            await host.commit(5, dna_profile(rng.randint(1, 4), -rng.randint(1, 5), 3, 1))
            state["commits"] += 1
            await env.cycles(rng.randint(100, 400))

    async def watchdog():
        while True:
            await env.cycles(256)
            if len(host.completed) != state["done"]:
                state["done"] = len(host.completed)
                state["last"] = env.cycle
            elif host.pending and env.cycle - state["last"] > 30_000:
                env.fail(f"no completion for {env.cycle - state['last']} cycles with {host.pending} jobs "
                         "outstanding")

    guard = host.spawn(watchdog())
    feeder = host.spawn(feed())
    committer = host.spawn(commit())
    window = env.cycle
    commits = state["commits"]
    while any(job.entry is None for job in long_jobs):
        await env.cycles(256)
    ring = host.queues[1]
    fetched = len({(line - ring.sq_base) // 64 for line, cycles in traffic.beats.items()
                   if ring.sq_base <= line < ring.sq_base + 64 * ring.sq_size
                   and any(window <= cycle <= env.cycle for cycle in cycles)})
    committed = state["commits"] - commits
    state["stop"] = True
    await feeder
    await committer
    env.check(fetched >= 3 and committed >= 2, f"while the long jobs ran {fetched} descriptors were fetched and "
              f"{committed} commits completed")
    await host.finish()
    guard.cancel()

    stats = {"race_logic": profiles[1]}
    for job in long_jobs:
        env.check(job.entry["status"] == DEFS.ST_OK, f"a long CIGAR job completed {job.entry['status']:#x}")
    for job in long_jobs + bound + traffic_jobs:
        check_invariants(env, job, profiles[job.slot], stats)
    env.log.info("%d long, %d bound and %d other jobs exact, %d descriptors fetched and %d commits during the "
                 "long jobs", len(long_jobs), len(bound), len(traffic_jobs), fetched, committed)
    for slot in (0, 1, 3):
        await check_pins(env, host, slot, 0, "with every job complete")


@testcase(cycles=250_000)
async def test_queue_reset_every_stage(env):
    rng = env.rng
    victim_slot = 2
    profiles = {0: dna_profile(), 1: race_logic_profile(), victim_slot: dna_profile(3, -3, 3, 1)}
    host, traffic, lite = await start(env, profiles, {0: (4, 4), 1: (6, 6)})
    port = env.port
    all_engines = everyone(env)
    engine = rng.randrange(env.num_engines)
    others = all_engines & ~(1 << engine)
    durations = {}

    def short(queue, cigar=False, slot=None):
        query, target = related(rng, rng.randint(40, 200), 0.1)
        return host.job(queue, query, target, slot=victim_slot if slot is None else slot, cigar=cigar,
                        isolate=queue == 1)

    async def after_reset(stage, squashed, request, ack, alone=False):
        durations[stage] = ack - request
        for job in squashed:
            port.forbidden.extend(job.blocks)
        await check_pins(env, host, victim_slot, 0, f"after the reset with jobs {stage}")
        if alone:
            held = await host.read(DEFS.REG_ENG_STATUS) >> 8 & ~others & all_engines
            env.check(not held, f"ENG_STATUS shows engine {engine} still holding the job squashed while {stage}")
        await host.set_ctrl(1, enable=True)
        await run_checked(env, host, [short(1, cigar=True), short(1, slot=1)], profiles)

    async def background():
        jobs = [short(0, slot=0) for _ in range(2)]
        await host.run(jobs, batch=2)
        return jobs

    async def fetch_capacity():
        await host.park(all_engines)
        before = ring.tail
        probe = [short(1) for _ in range(DEFS.NUM_TAGS + 2)]
        await host.run(probe, batch=len(probe))
        await env.cycles(2000)
        held = (await host.queue_status(1)) >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F
        head = (await host.read_queue(1, DEFS.QREG_SQ_HEAD) - before) % ring.sq_size
        env.log.info("with every engine parked %d jobs in flight and %d descriptors arrived", held, head)
        await host.park(0)
        await host.wait_jobs(probe)
        return held

    ring = host.queues[1]
    capacity = await fetch_capacity()

    # descriptor read in flight
    background_jobs = await background()
    port.read_latency = HOLD_LATENCY
    lo, hi = ring.sq_base, ring.sq_base + 64 * ring.sq_size
    victims = [short(1) for _ in range(2)]
    await host.run(victims, batch=2)
    await wait_for(env, lambda: any(lo <= burst.first < hi for burst in port.reads), "a descriptor read")
    pending = [burst for burst in port.reads if lo <= burst.first < hi]
    finished = {}

    async def watch_reads():
        while len(finished) < len(pending):
            for burst in pending:
                if burst not in port.reads and burst not in finished:
                    finished[burst] = env.cycle
            await env.cycles(1)

    watcher = env.start_task(watch_reads())
    squashed, request, ack = await reset_queue(env, host, traffic, lite, 1)
    port.read_latency = 100
    env.check(len(finished) == len(pending) and max(finished.values()) <= ack,
              f"queue reset acknowledged at cycle {ack} with its descriptor read still outstanding")
    watcher.cancel()
    await after_reset("reading descriptors", squashed, request, ack)

    # waiting for an engine
    await host.wait_jobs(background_jobs)
    await host.park(all_engines)
    victims = [short(1) for _ in range(3)]
    await host.run(victims, batch=3)
    await poll(env, host, qreg(1, DEFS.QREG_SQ_HEAD), lambda value: value == ring.tail, "the descriptors arriving")
    squashed, request, ack = await reset_queue(env, host, traffic, lite, 1)
    await host.park(0)
    await after_reset("waiting for an engine", squashed, request, ack)

    # bound behind a long job of the other queue, not started
    await host.park(others)
    blocker = await host.submit(host.job(0, *related(rng, 2000, 0.05), slot=0))
    await poll(env, host, DEFS.REG_ENG_STATUS, lambda value: value >> 8 + engine & 1, "the long job bound")
    victim = await host.submit(short(1))
    await poll(env, host, DEFS.REG_PROF_PINS + 4 * victim_slot, lambda value: value & 0x3F or value >> 8 & 0x3F,
               "a job bound behind the long job")
    env.check(blocker.entry is None, "the long job finished before a job was bound behind it")
    squashed, request, ack = await reset_queue(env, host, traffic, lite, 1)
    await check_pins(env, host, victim_slot, 0, "after the reset with a bound job")
    await host.wait_jobs([blocker])
    await after_reset("bound", squashed, request, ack)

    # running
    victim = await host.submit(host.job(1, *related(rng, 2000, 0.05), slot=victim_slot, isolate=True))
    await wait_for(env, lambda: traffic.first_read(victim) is not None, "the running job's first read")
    await env.cycles(600)
    env.check(victim.entry is None, "the long job finished before the reset")
    squashed, request, ack = await reset_queue(env, host, traffic, lite, 1)
    await after_reset("running", squashed, request, ack, alone=True)

    # tracing, with the walk held by the write address channel
    traffic.aw_held = True
    query, target = related(rng, 500, 0.2)
    victim = await host.submit(host.job(1, query, target, slot=victim_slot, cigar=True, isolate=True))
    words = victim.outcome(1).completion["words"]
    env.check(words >= 60, f"the traced job has only {words} CIGAR words")
    await wait_for(env, lambda: traffic.first_read(victim) is not None, "the traced job's first read")
    await env.cycles(1500)
    env.check(not traffic.writes_to(victim.raddr, victim.raddr + victim.rsize),
              "the traced job wrote with the write address channel held")
    held = await host.read(DEFS.REG_ENG_STATUS) >> 8 + engine & 1
    env.check(held, f"engine {engine} no longer held the traced job when the walk was to be held")

    def release():
        traffic.aw_held = False

    squashed, request, ack = await reset_queue(env, host, traffic, lite, 1, release=release)
    traffic.aw_held = False
    await after_reset("tracing", squashed, request, ack, alone=True)

    # payload writes in flight
    port.write_latency = HOLD_LATENCY
    victim = await host.submit(short(1, cigar=True))
    buffer = (victim.raddr, victim.raddr + victim.rsize)
    await wait_for(env, lambda: traffic.writes_to(*buffer), "a CIGAR write")
    squashed, request, ack = await reset_queue(env, host, traffic, lite, 1)
    port.write_latency = 100
    payload = traffic.writes_to(*buffer)
    env.check(all(burst.b_cycle is not None and burst.b_cycle <= ack for burst in payload),
              f"queue reset acknowledged at cycle {ack} before the response of a CIGAR write issued before it")
    await after_reset("writing CIGAR words", squashed, request, ack)

    # completion write in flight
    port.write_latency = HOLD_LATENCY
    cq = (ring.cq_base, ring.cq_base + ENTRY_BYTES * ring.cq_size)
    before = len(traffic.writes_to(*cq))
    victim = await host.submit(short(1))
    await wait_for(env, lambda: len(traffic.writes_to(*cq)) > before, "a completion write")
    squashed, request, ack = await reset_queue(env, host, traffic, lite, 1)
    port.write_latency = 100
    entries = traffic.writes_to(*cq)[before:]
    env.check(all(burst.b_cycle is not None and burst.b_cycle <= ack for burst in entries),
              f"queue reset acknowledged at cycle {ack} before the response of a completion write")
    await after_reset("writing the completion", squashed, request, ack)

    # as many jobs are fetched with every engine parked as before any reset, so no tag was lost
    await host.wait_idle()
    held = await fetch_capacity()
    env.check(held == capacity, f"with every engine parked {held} jobs were fetched after the resets, "
              f"{capacity} before them")
    await host.park(0)
    await host.finish()
    for slot in profiles:
        await check_pins(env, host, slot, 0, "with every job complete")
    print("QUEUE_RESET " + " ".join(f"{stage.replace(' ', '_')}={cycles}" for stage, cycles in durations.items()))


class EnginePorts:
    # bindings and first result offers on every engine port, by cycle
    def __init__(self, env):
        self.env = env
        self.binds = []
        self.offers = []
        self.task = env.start_task(self.watch())

    async def watch(self):
        env = self.env
        dut = env.dut
        edge = RisingEdge(dut.clk)
        offered = [None] * env.num_engines
        while True:
            await edge
            valid = int(dut.disp_job_valid.value)
            if valid:
                self.binds.append((env.cycle, valid.bit_length() - 1, int(dut.disp_job_tag.value)))
            results = int(dut.eng_res_valid.value)
            tags = int(dut.eng_res_tag.value)
            for engine in range(env.num_engines):
                tag = tags >> 5 * engine & 0x1F if results >> engine & 1 else None
                if tag is not None and tag != offered[engine]:
                    self.offers.append((env.cycle, engine, tag))
                offered[engine] = tag

    def bound(self, engine, since):
        return [tag for cycle, where, tag in self.binds if where == engine and cycle >= since]

    def offer(self, engine, tag, since):
        return min((cycle for cycle, where, seen in self.offers if where == engine and seen == tag and cycle >= since),
                   default=None)

    def stop(self):
        self.task.cancel()


def walking(env, engine):
    return int(env.dut.g_engine[engine].u_engine.g_tb.u_tb.u_walk.walk_state_q.value) == WALK_RUN


async def abort_round(env, host, traffic, lite, running, others, extra=True, hold=False, queue=2):
    # one running job per engine, then jobs of another queue and of the aborted queue bound behind them
    all_engines = everyone(env)
    ports = EnginePorts(env)
    mark = env.cycle
    traffic.aw_held = hold
    for engine, job in enumerate(running):
        await host.write(DEFS.REG_ENG_PARK, all_engines & ~(1 << engine))
        await host.submit(job)
        await wait_for(env, lambda engine=engine: ports.bound(engine, mark), f"engine {engine} taking a job")
        # parking the engine before the job's step 0 would hand it back
        await wait_for(env, lambda job=job: traffic.first_read(job) is not None, "the running job's first read")
        await env.cycles(START_WAIT)
    tags = [ports.bound(engine, mark)[0] for engine in range(len(running))]
    await host.write(DEFS.REG_ENG_PARK, 0)
    for job in others:
        await host.submit(job)
    rng = env.rng
    extras = []
    if extra:
        for _ in range(len(running) + 1):
            query, target = related(rng, rng.randint(50, 200), 0.1)
            extras.append(await host.submit(host.job(queue, query, target)))
    await wait_for(env, lambda: all(traffic.first_read(job) is not None for job in running), "the first reads")
    if hold:
        await wait_for(env, lambda: all(walking(env, engine) for engine in range(len(running))), "every walk")
        await env.cycles(200)
        env.check(all(walking(env, engine) for engine in range(len(running))),
                  "a walk held by the write address channel ended before the abort")
    else:
        await env.cycles(400)
    shared = sum(len(ports.bound(engine, mark)) > 1 for engine in range(len(running)))
    for job in running + extras:
        job.accept = (DEFS.ST_ABORTED,)
    mark = env.cycle
    control = qreg(queue, DEFS.QREG_CTRL)
    releases = []

    async def released():
        # the write address channel stays held until every engine has given up its running job
        await wait_for(env, lambda: any(cycle >= mark and addr == control for cycle, addr, _ in lite.writes),
                       "the abort request")
        request = min(cycle for cycle, addr, _ in lite.writes if cycle >= mark and addr == control)
        for engine, tag in enumerate(tags):
            await wait_for(env, lambda engine=engine, tag=tag: ports.offer(engine, tag, request) is not None,
                           f"engine {engine} reporting its running job", limit=20_000)
            releases.append(ports.offer(engine, tag, request) - request)
        traffic.aw_held = False

    watcher = env.start_task(released())
    await host.abort_queue(queue)
    request = min(cycle for cycle, addr, value in lite.writes
                  if cycle >= mark and addr == control and value >> DEFS.QCTRL_ABORT & 1)
    idle = env.cycle
    await wait_for(env, lambda: len(releases) == len(tags), "every engine reporting its running job")
    watcher.cancel()
    jobs = running + extras
    await host.wait_jobs(jobs + others)
    ports.stop()
    for job in running:
        env.check(job.entry["status"] == DEFS.ST_ABORTED, f"a running {len(job.query)}x{len(job.target)} "
                  f"job completed {job.entry['status']:#x} after the abort")
    for job in others:
        env.check(job.entry["status"] == DEFS.ST_OK, f"a job of queue {job.queue} behind an aborted job "
                  f"completed {job.entry['status']:#x}")
    env.check(shared > 0, "no job was bound behind a running job before the abort")
    for engine, cycles in enumerate(releases):
        env.check(cycles <= ABORT_BOUND, f"engine {engine} reported its aborted job {cycles} cycles after the "
                  f"request, more than {ABORT_BOUND}")
    aborted = [job for job in jobs if job.entry["status"] == DEFS.ST_ABORTED]
    latest = max(job.entry_cycle for job in running) - request
    env.log.info("%d of %d engines held further jobs at the abort", shared, len(running))
    return jobs, aborted, max(releases), latest, idle - request


@testcase(cycles=200_000)
async def test_abort_running(env):
    rng = env.rng
    profiles = {0: dna_profile()}
    host, traffic, lite = await start(env, profiles, {2: (4, 4), 3: (4, 4)})
    figures = []

    def others(cigar=False):
        return [host.job(3, *related(rng, rng.randint(100, 300), 0.1), cigar=cigar)
                for _ in range(env.num_engines)]

    # score-only 20,000 x 20,000 jobs in their forward pass
    running = []
    for engine in range(env.num_engines):
        mode = (GLOBAL, SEMI)[engine % 2]
        running.append(host.job(2, *related(rng, 20_000 if engine < 2 else 4000, 0.03), mode=mode,
                                isolate=True))
    jobs, aborted, release, latency, busy = await abort_round(env, host, traffic, lite, running, others())
    figures.append(f"score_only_release={release} score_only_completion={latency} status_clear={busy}")
    print(f"ABORT score-only engine release {release} cycles, last ABORTED completion {latency} cycles after "
          f"the request, STATUS[2] clear within {busy} cycles, {len(aborted)} of {len(jobs)} jobs aborted")

    # CIGAR jobs in their forward pass, long enough to outlast the setup of every engine
    await host.set_ctrl(2, enable=True)
    running = [host.job(2, *related(rng, CIGAR_RUNNING, 0.1), cigar=True, isolate=True)
               for _ in range(env.num_engines)]
    jobs, aborted, release, latency, busy = await abort_round(env, host, traffic, lite, running, others(True))
    figures.append(f"cigar_release={release} cigar_completion={latency} status_clear={busy}")
    print(f"ABORT CIGAR engine release {release} cycles, last ABORTED completion {latency} cycles after the "
          f"request, STATUS[2] clear within {busy} cycles, {len(aborted)} of {len(jobs)} jobs aborted")

    # CIGAR jobs of 1,018 steps in their traceback walk, held by the write address channel
    await host.set_ctrl(2, enable=True)
    running = [host.job(2, *related(rng, 510, 0.1), cigar=True, isolate=True) for _ in range(env.num_engines)]
    jobs, aborted, release, latency, busy = await abort_round(env, host, traffic, lite, running, others(True),
                                                              extra=False, hold=True)
    figures.append(f"walk_release={release} walk_completion={latency} status_clear={busy}")
    print(f"ABORT walk engine release {release} cycles, last ABORTED completion {latency} cycles after the "
          f"request with the write address channel held until every engine released, STATUS[2] clear within "
          f"{busy} cycles")

    # the queue runs again
    await host.set_ctrl(2, enable=True)
    again = []
    for _ in range(3):
        query, target = related(rng, rng.randint(50, 300), 0.1)
        again.append(host.job(2, query, target, cigar=True))
    await run_checked(env, host, again, profiles)
    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    print("ABORT_LATENCY " + " ".join(figures))


def watch_read_data(env):
    # cycle of every read beat by its 32-byte line, to see when a job's first symbols arrived
    port = env.port
    arrivals = {}
    step = port.step_read_data

    def watched(cycle):
        if port.driven["rvalid"] and port.r_beat is not None and port.sample("rready"):
            burst = port.r_beat
            arrivals.setdefault(burst.first + BEAT_BYTES * burst.sent, []).append(cycle)
        step(cycle)

    port.step_read_data = watched
    return arrivals


def first_arrival(arrivals, addr, since):
    cycles = arrivals.get(addr & ~(BEAT_BYTES - 1), ())
    return min((cycle for cycle in cycles if cycle >= since), default=None)


def traffic_image(rng):
    return dna_profile(match=rng.randint(1, 5), mismatch=-rng.randint(1, 6), gap_open=rng.randint(0, 8),
                       gap_extend=rng.randint(1, 3), band_width=rng.choice((64, 64, 48, 33, 16, 1)),
                       n_score=rng.randint(-3, 0), adaptive=rng.random() < 0.3,
                       zdrop=rng.choice((0, 0, 0, 25)),
                       min_score=rng.choice((model_profile.MIN_SCORE_FLOOR,) * 3 + (30,)))


def failing_image(rng):
    kind = rng.randrange(3)
    if kind == 0:
        profile = dna_profile(match=rng.randint(120, 127), mismatch=-rng.randint(120, 128),
                              gap_open=rng.randint(4, 20), gap_extend=rng.randint(2, 6))
    elif kind == 1:
        # out-of-range entries outside the dna rows still fail the check
        profile = traffic_image(rng)
        profile.table[rng.randrange(5, 32), rng.randrange(5)] = 127
        profile.table[rng.randrange(5), rng.randrange(5, 32)] = -128
    else:
        profile = dna_profile(match=2, mismatch=-4, gap_open=rng.randint(50, 200),
                              gap_extend=rng.randint(20, 50))
    return profile


@testcase(cycles=600_000)
async def test_reconfiguration(env):
    rng = env.rng
    traffic_slots = list(range(DEFS.NUM_SLOTS - 1))
    long_slot = DEFS.NUM_SLOTS - 1
    host = CommitHost(env)
    for slot in traffic_slots + [long_slot]:
        await host.commit(slot, traffic_image(rng) if slot != long_slot else dna_profile())
    for index in range(DEFS.NUM_QUEUES):
        await host.setup_queue(index, sq_log2=rng.randint(3, 5), cq_log2=rng.randint(3, 5),
                               weight=rng.randint(1, 4), head_batch=rng.choice((1, 2)))
    lite = env.watch_lite()
    arrivals = watch_read_data(env)
    jobs = []
    state = {"stop": False}

    async def feed(index):
        while not state["stop"]:
            batch = []
            for _ in range(rng.randint(1, 4)):
                query = random_dna(rng, rng.randint(1, 150))
                if rng.random() < 0.8:
                    target = mutate(rng, query, rng.choice((0.02, 0.1, 0.3)))
                else:
                    target = random_dna(rng, rng.randint(1, 150))
                job = host.job(index, query, target, slot=rng.choice(traffic_slots), mode=rng.choice(MODES))
                jobs.append(job)
                batch.append(job)
                await host.submit(job, doorbell=False)
            await host.doorbell(index)
            await env.cycles(rng.randrange(300))

    # commits, with a long job of its own slot that keeps that slot's shadow copy pinned. Every long job takes
    # a commit that moves its copy to the shadow and then a few commits aimed at that pinned copy, and the
    # schedule keeps back enough of the 200 commits for the refusals still owed.
    counts = {"pinned_busy": 0}

    async def long_commit(job):
        failing = rng.random() < 0.3
        profile = failing_image(rng) if failing else traffic_image(rng)
        expected = model_profile.check_profile(profile, env.num_cells)
        result = await host.tracked_commit(long_slot, profile)
        if job.entry is None:
            env.check(result == "BUSY", f"commit to slot {long_slot}, whose shadow copy the long job pins, "
                      f"ended {result}")
            counts["pinned_busy"] += 1
        else:
            env.check(result in (expected, "BUSY"), f"commit to slot {long_slot} after its long job completed "
                      f"ended {result}, expected {expected} or BUSY")

    async def commits():
        long_job = None
        swapped = False
        aimed = 0
        issued = 0
        while issued < COMMITS:
            if long_job is None or long_job.entry is not None:
                query = random_dna(rng, 1200)
                long_job = host.job(rng.randrange(DEFS.NUM_QUEUES), query, mutate(rng, query, 0.05),
                                    slot=long_slot)
                jobs.append(long_job)
                await host.submit(long_job)
                swapped = False
                aimed = 0
            owed = max(0, PINNED_REFUSALS - counts["pinned_busy"])
            tight = COMMITS - issued <= owed + -(-owed // REFUSALS_PER_JOB)
            if not swapped:
                _, long_pins, _ = await host.copies(long_slot)
                if long_pins and long_job.entry is None:
                    # swap the long job's copy into the shadow
                    profile = dna_profile(rng.randint(1, 4), -rng.randint(1, 5), 3, 1)
                    result = await host.tracked_commit(long_slot, profile)
                    env.check(result == "DONE",
                              f"commit to slot {long_slot} with a free shadow copy ended {result}")
                    issued += 1
                    swapped = True
                    continue
                if tight:
                    await env.cycles(16)
                    continue
            elif aimed < REFUSALS_PER_JOB and long_job.entry is None and (tight or rng.random() < 0.5):
                await long_commit(long_job)
                issued += 1
                aimed += 1
                continue
            elif tight:
                await env.cycles(16)
                continue

            slot = rng.choice(traffic_slots)
            failing = rng.random() < 0.2
            profile = failing_image(rng) if failing else traffic_image(rng)
            expected = model_profile.check_profile(profile, env.num_cells)
            env.check(expected == ("REJECTED" if failing else "DONE"), "an image does not check as intended")
            _, _, shadow_pins = await host.copies(slot)
            result = await host.tracked_commit(slot, profile)
            issued += 1
            allowed = {expected, "BUSY"} if shadow_pins else {expected}
            env.check(result in allowed, f"commit to slot {slot} with {shadow_pins} pins on its shadow copy "
                      f"ended {result}, expected {' or '.join(sorted(allowed))}")
            await env.cycles(rng.randrange(200))
        counts["issued"] = issued

    # parks of random engines, timed from the ENG_PARK write to the ENG_STATUS read that shows them
    parks = []

    async def parking():
        everyone = (1 << env.num_engines) - 1
        for _ in range(50):
            await env.cycles(rng.randint(100, 1200))
            engines = rng.sample(range(env.num_engines), rng.choice((1, 1, 1, 2)))
            mask = sum(1 << engine for engine in engines) & everyone
            in_flight = [job for job in jobs if job.entry is None and job.index is not None]
            await host.write(DEFS.REG_ENG_PARK, mask)
            request = max(cycle for cycle, addr, _ in lite.writes if addr == DEFS.REG_ENG_PARK)
            await host.poll(DEFS.REG_ENG_STATUS, lambda value: value & mask == mask, interval=0)
            seen = max(cycle for cycle, addr in lite.reads if addr == DEFS.REG_ENG_STATUS)
            await env.cycles(rng.randrange(600))
            await host.write(DEFS.REG_ENG_PARK, 0)
            unpark = max(cycle for cycle, addr, _ in lite.writes if addr == DEFS.REG_ENG_PARK)
            parks.append((mask, request, seen, unpark, in_flight))
            await host.poll(DEFS.REG_ENG_STATUS, lambda value: not value & everyone, interval=0)

    feeders = [host.spawn(feed(index)) for index in range(DEFS.NUM_QUEUES)]
    committer = host.spawn(commits())
    parker = host.spawn(parking())
    await committer
    await parker
    state["stop"] = True
    for feeder in feeders:
        await feeder
    await finish(env, host, jobs)

    stats = {}
    for job in jobs[::8]:
        check_invariants(env, job, host.profiles[(job.slot, job.entry["gen"])], stats)
    results = host.commit_results
    env.log.info("%d jobs, commits %s with %d refused on a pinned shadow copy, band held the optimal path "
                 "in %d sampled jobs", len(jobs), results, counts["pinned_busy"], stats.get("held", 0))
    env.check(counts["issued"] == COMMITS, f"{counts['issued']} commits issued")
    mixed = results.get("REJECTED", 0) >= 20 and results.get("DONE", 0) >= 100 and counts["pinned_busy"] >= 10
    env.check(mixed, f"commit mix {results} with {counts['pinned_busy']} refusals on a pinned shadow copy")
    gens = {job.entry["gen"] for job in jobs}
    env.check(len(gens) > 20, f"jobs reported only {len(gens)} generations")
    pins = [await host.read(DEFS.REG_PROF_PINS + 4 * slot) for slot in range(DEFS.NUM_SLOTS)]
    env.check(not any(pins), f"pins left after every job completed: {pins}")
    status = await host.read(DEFS.REG_ENG_STATUS)
    env.check(status == 0, f"ENG_STATUS reads {status:#x} with every engine unparked and idle")

    # a park waits for the job running on its engine, whose remaining cycles are estimated as its step
    # count (N + M - 1 steps, fewer when it stopped early) plus the wait for its first symbols when they
    # arrived after the request, as if it started the moment they arrived. The jobs of a parked engine are
    # those it completed between the request and shortly after the unpark, because a job bound after the
    # unpark waits a memory round trip for its symbols. Any but the first of them had not started at the
    # request and should have been handed back.
    late = []
    kept = []
    worst = longest = None
    for mask, request, seen, unpark, in_flight in parks:
        held = sorted((job for job in in_flight if mask >> job.entry["engine"] & 1
                       and request <= job.entry_cycle <= unpark + UNPARK_WINDOW),
                      key=lambda job: job.entry_cycle)
        remaining = []
        for job in held:
            steps = job.outcome(job.entry["gen"]).result.last_step + 1
            arrived = [first_arrival(arrivals, addr, job.submit_cycle) for addr in (job.qaddr, job.taddr)]
            wait = max(0, max(arrived) - request) if None not in arrived else 0
            remaining.append(steps + wait)
        engines = [job.entry["engine"] for job in held]
        behind = [job for index, job in enumerate(held) if job.entry["engine"] in engines[:index]]
        bound = max(remaining, default=0) + PARK_SLACK
        serial = max((sum(cycles for cycles, engine in zip(remaining, engines) if engine == index)
                      for index in set(engines)), default=0) + PARK_SLACK
        took = seen - request
        if worst is None or took - bound > worst[0] - worst[1]:
            worst = (took, bound, mask)
        if longest is None or took > longest[0]:
            longest = (took, bound, mask)
        if took > bound:
            late.append(f"engines {mask:#x} at cycle {request} took {took} cycles for a bound of {bound}, "
                        f"{len(held)} jobs ran on them, {len(behind)} of them behind another, "
                        f"{'within' if took <= serial else 'beyond'} {serial} cycles for all of them in turn")
        if behind:
            kept.append(len(behind))
    print(f"PARK parks={len(parks)} longest={longest[0]} cycles of a bound of {longest[1]}, worst against "
          f"its bound {worst[0]} of {worst[1]} cycles, {len(kept)} parks kept {sum(kept)} bound jobs on "
          "their engines")
    for line in late:
        env.log.error("late park: %s", line)
    env.check(not late, f"{len(late)} of {len(parks)} parks took longer than their bound, and {len(kept)} "
              "kept jobs that had not started on their parked engines")
