import random

from cocotb.triggers import Lock

from driver import GLOBAL, LOCAL, SEMI, Host, dna_profile, qreg
from env import DEFS, ENTRY_BYTES, testcase
from test_map import REC, Index, MapHost, MapJob, make_reference, sample_read, statuses
from test_stops import ArThrottle, PortWatch, ring, stop_queue
from test_stress import Traffic, check_pins, everyone, related

# one storm per seed, each ending with every job complete
ROUND_SEEDS = (0x51A7E, 0x2C0DE, 0x7B1D5)
STORM_CYCLES = 9000
QUEUES = (0, 1, 2, 3)
# these queues also submit map jobs, each against its own index so that its reads can be told apart
MAP_QUEUES = (2, 3)
READ_LATENCIES = (24, 60, 100, 160, 240)
AR_RATES = (0.25, 0.5, 0.8, 1.0)
JITTER = 16
BACKPRESSURE = 0.1
WRITE_LATENCY = 100
KILL_BOUND = 64
READ_SLOTS = 32
# With every engine parked a stop waits only for memory. The read DMA holds at most 32 bursts, so the reads
# of the stopped jobs wait for at most two sets of 32 AR acceptances (taken at twice their mean at the lowest
# rate), two read latencies and their 256 beats. The completion entries of at most 32 tags and one write
# latency follow, after the 64 cycles of a kill or hand-back.
STOP_BOUND = round(KILL_BOUND
                   + 2 * (2 * READ_SLOTS / min(AR_RATES) + max(READ_LATENCIES) + JITTER)
                   + 2 * READ_SLOTS * 4 / (1 - BACKPRESSURE)
                   + READ_SLOTS / (1 - BACKPRESSURE) + WRITE_LATENCY)
PARK_SLACK = 32
# cycles between an AXI4-Lite read's address handshake and the sample it returns
LITE_SLACK = 8
HANG_LIMIT = 20_000
DRAIN_LIMIT = 40_000
PROFILES = {0: dna_profile(),
            1: dna_profile(match=1, mismatch=-3, gap_open=5, gap_extend=2, band_width=48)}
# an aborted job may complete from the dispatcher, so its entry need not name the engine that held it
ANY_ENGINE = (DEFS.ST_ABORTED,)


class StormHost(MapHost):
    async def reset_queue(self, index, weight=1, interval=16):
        squashed = await Host.reset_queue(self, index, weight, interval)
        for job in squashed:
            job.squash_cycle = self.env.cycle
        return squashed


class Stop:
    def __init__(self, queue, abort, squashed, request, clear, last_busy):
        self.queue = queue
        self.abort = abort
        self.squashed = squashed
        self.request = request
        self.clear = clear
        self.last_busy = last_busy
        self.parked = False


class Park:
    def __init__(self, mask, request, unset, unpark):
        self.mask = mask
        self.request = request
        self.unset = unset
        self.unpark = unpark


def place_index(host, rng):
    # spacers of whole 128-byte blocks keep every other buffer out of the bursts that read the index
    memory = host.memory
    lo = memory.alloc(128, align=128) + 128
    index = Index(host, make_reference(rng, 6000)[0], k=13, w=8, chains=2, margin=8)
    hi = memory.alloc(128, align=128)
    return index, (lo, hi)


def inside(ranges, addr):
    return any(lo <= addr < hi for lo, hi in ranges)


def touches(ranges, burst):
    return any(lo < end and start < hi for start, end in burst.byte_ranges() for lo, hi in ranges)


class Storm:
    def __init__(self, env, host, traffic, lite, watch, throttle, indexes, seed):
        self.env = env
        self.host = host
        self.traffic = traffic
        self.lite = lite
        self.watch = watch
        self.throttle = throttle
        self.indexes = indexes
        self.seed = seed
        self.rng = random.Random(seed)
        host.rng = self.rng
        self.locks = {queue: Lock() for queue in QUEUES}
        self.busy = {queue: False for queue in QUEUES}
        self.enabled = {queue: True for queue in QUEUES}
        self.raging = True
        self.all_parked = False
        self.jobs = []
        self.stops = []
        self.parks = []
        self.full_parks = []
        self.tasks = []

    # traffic
    def make_job(self, queue):
        rng = self.rng
        host = self.host
        if queue in MAP_QUEUES and rng.random() < 0.3:
            index = self.indexes[queue][0]
            read = sample_read(rng, index.reference, rng.randint(100, 300))
            return host.map_job(queue, index, read, cigar=rng.random() < 0.6, slot=rng.randrange(2), isolate=True)
        length = rng.randint(500, 900) if rng.random() < 0.12 else rng.randint(10, 250)
        query, target = related(rng, length, rng.choice((0.03, 0.1, 0.25)))
        return host.job(queue, query, target, slot=rng.randrange(2), mode=rng.choice((GLOBAL, SEMI, LOCAL)),
                        cigar=rng.random() < 0.5, isolate=True)

    async def feed(self, queue):
        rng = self.rng
        ring_state = self.host.queues[queue]
        while self.raging:
            await self.env.cycles(rng.randint(20, 400))
            if self.busy[queue] or ring_state.pending > ring_state.sq_size - 6:
                continue
            async with self.locks[queue]:
                batch = [self.make_job(queue) for _ in range(rng.randint(1, 4))]
                for job in batch:
                    await self.host.submit(job, doorbell=False)
                await self.host.doorbell(queue)
                self.jobs += batch

    async def weather(self):
        rng = self.rng
        while self.raging:
            self.env.port.read_latency = rng.choice(READ_LATENCIES)
            self.throttle.rate = rng.choice(AR_RATES)
            await self.env.cycles(rng.randint(300, 1500))

    # parking
    async def parking(self):
        env = self.env
        host = self.host
        rng = self.rng
        while self.raging:
            await env.cycles(rng.randint(100, 800))
            full = rng.random() < 0.35
            if full:
                mask = everyone(env)
            else:
                engines = rng.sample(range(env.num_engines), rng.choice((1, 1, 2)))
                mask = sum(1 << engine for engine in engines)
            await host.write(DEFS.REG_ENG_PARK, mask)
            request = max(cycle for cycle, addr, _ in self.lite.writes if addr == DEFS.REG_ENG_PARK)
            unset = {}
            while True:
                issued = env.cycle
                value = await host.read(DEFS.REG_ENG_STATUS)
                for engine in range(env.num_engines):
                    if mask >> engine & 1 and not value >> engine & 1:
                        unset[engine] = issued
                if value & mask == mask:
                    break
                if env.cycle > request + HANG_LIMIT:
                    env.fail(f"park of engines {mask:#x} requested at cycle {request} not shown after "
                             f"{HANG_LIMIT} cycles, ENG_STATUS reads {value:#x}")
                await env.cycles(2)
            shown = issued
            if full:
                self.all_parked = True
            hold = env.cycle + (rng.randint(800, 2500) if full else rng.randint(150, 900))
            while self.raging and env.cycle < hold:
                await env.cycles(16)
            self.all_parked = False
            await host.write(DEFS.REG_ENG_PARK, 0)
            unpark = max(cycle for cycle, addr, _ in self.lite.writes if addr == DEFS.REG_ENG_PARK)
            self.parks.append(Park(mask, request, unset, unpark))
            if full:
                self.full_parks.append((shown, unpark))

    # queue stops
    async def unabort(self, queue, mark):
        # a CTRL write without the abort bit while the abort runs
        control = qreg(queue, DEFS.QREG_CTRL)
        while not any(cycle >= mark and addr == control and value >> DEFS.QCTRL_ABORT & 1
                      for cycle, addr, value in self.lite.writes):
            await self.env.cycles(1)
        await self.env.cycles(self.rng.randint(0, 80))
        await self.host.set_ctrl(queue, enable=True)

    async def stop(self, queue, abort):
        env = self.env
        host = self.host
        rng = self.rng
        self.busy[queue] = True
        async with self.locks[queue]:
            state = host.queues[queue]
            if abort:
                for jobs in state.jobs.values():
                    for job in jobs:
                        job.accept = (DEFS.ST_ABORTED,)
                if rng.random() < 0.5:
                    self.tasks.append(env.start_task(self.unabort(queue, env.cycle)))
            squashed, request, clear = await stop_queue(env, host, self.lite, queue, abort, interval=2,
                                                        limit=HANG_LIMIT)
            status = qreg(queue, DEFS.QREG_STATUS)
            last_busy = max((cycle for cycle, addr in self.lite.reads if addr == status and request <= cycle < clear),
                            default=None)
            self.stops.append(Stop(queue, abort, squashed, request, clear, last_busy))
            if abort:
                self.enabled[queue] = True
            else:
                self.enabled[queue] = False
                self.traffic.close(state, squashed, request, clear)
                for job in squashed:
                    host.forbid(job)
                await env.cycles(rng.randint(300, 900))
                if rng.random() < 0.6:
                    await host.set_ctrl(queue, enable=True)
                    self.enabled[queue] = True
        self.busy[queue] = False

    async def toggle(self, queue):
        self.busy[queue] = True
        async with self.locks[queue]:
            self.enabled[queue] = not self.enabled[queue]
            await self.host.set_ctrl(queue, enable=self.enabled[queue])
        self.busy[queue] = False

    async def drive(self):
        rng = self.rng
        env = self.env
        while self.raging:
            await env.cycles(rng.randint(150, 800))
            idle = [queue for queue in QUEUES if not self.busy[queue]]
            if not idle:
                continue
            queue = rng.choice(idle)
            roll = rng.random() * (0.75 if self.all_parked else 1.0)
            if roll < 0.38:
                self.tasks.append(env.start_task(self.stop(queue, abort=True)))
            elif roll < 0.7:
                self.tasks.append(env.start_task(self.stop(queue, abort=False)))
            else:
                self.tasks.append(env.start_task(self.toggle(queue)))

    async def run(self):
        env = self.env
        host = self.host
        mark = env.cycle
        workers = [env.start_task(self.feed(queue)) for queue in QUEUES]
        workers += [env.start_task(self.weather()), env.start_task(self.parking()), env.start_task(self.drive())]
        await env.cycles(STORM_CYCLES)
        self.raging = False
        for task in workers:
            await task
        while self.tasks:
            await self.tasks.pop()
        env.log.info("round %#x storm over at cycle %d with %d jobs outstanding", self.seed, env.cycle, host.pending)

        # quiet memory, every engine back and every queue enabled
        self.throttle.rate = 1.0
        env.port.read_latency = 100
        await host.write(DEFS.REG_ENG_PARK, 0)
        for queue in QUEUES:
            if not self.enabled[queue]:
                await host.set_ctrl(queue, enable=True)
        task = env.start_task(host.wait_idle())
        limit = env.cycle + DRAIN_LIMIT
        while not task.done():
            if env.cycle > limit:
                env.fail(f"round {self.seed:#x}: jobs outstanding {DRAIN_LIMIT} cycles after the storm ended")
            await env.cycles(16)

        for stop in self.stops:
            stop.parked = any(shown < stop.request and unpark > stop.clear for shown, unpark in self.full_parks)
        faults = self.check_aborts() + self.check_resets() + self.check_bounds() + self.check_parks()
        for fault in faults:
            env.log.error("round %#x: %s", self.seed, fault)
        env.check(not faults, f"round {self.seed:#x}: {len(faults)} faults, the first: {faults[0] if faults else ''}")
        for slot in PROFILES:
            await check_pins(env, host, slot, 0, f"after round {self.seed:#x}")
        for queue in QUEUES:
            value = await host.queue_status(queue)
            env.check(value == 1 << DEFS.QSTAT_IDLE, f"queue {queue} STATUS reads {value:#x} after round "
                      f"{self.seed:#x}")
        return env.cycle - mark

    # checks after the round
    def entry_bursts(self):
        return {entry["cookie"]: burst for burst in self.traffic.bursts for _, entry in burst.entries}

    def check_aborts(self):
        faults = []
        bursts = self.entry_bursts()
        for job in self.jobs:
            if job.entry is None or job.entry["status"] != DEFS.ST_ABORTED:
                continue
            aborts = [stop for stop in self.stops
                      if stop.abort and stop.queue == job.queue and stop.request <= job.entry_cycle]
            if not aborts:
                faults.append(f"cookie {job.cookie:#x} of queue {job.queue} ABORTED at cycle {job.entry_cycle} "
                              "before any abort")
                continue
            stop = max(aborts, key=lambda item: item.request)
            answered = bursts[job.cookie].b_cycle
            if answered is None or answered > stop.clear:
                faults.append(f"queue {job.queue} abort requested at cycle {stop.request}, STATUS[2] read clear at "
                              f"cycle {stop.clear}, ABORTED entry of cookie {job.cookie:#x} written at cycle "
                              f"{job.entry_cycle} and answered at cycle {answered}")
        return faults

    def check_resets(self):
        faults = []
        watch = self.watch
        for stop in self.stops:
            if stop.abort:
                continue
            state = self.host.queues[stop.queue]
            control = qreg(stop.queue, DEFS.QREG_CTRL)
            reenable = min((cycle for cycle, addr, value in self.lite.writes
                            if addr == control and cycle > stop.clear and value >> DEFS.QCTRL_ENABLE & 1),
                           default=self.env.cycle)
            after = min((cycle for cycle, _ in self.lite.reads if cycle > stop.clear), default=self.env.cycle)
            blocks = [block for job in stop.squashed for block in job.blocks]
            quiet = [ring(state)]
            if any(isinstance(job, MapJob) for job in stop.squashed):
                quiet.append(self.indexes[stop.queue][1])
            completions = (state.cq_base, state.cq_base + ENTRY_BYTES * state.cq_size)
            buffers = [(job.raddr, job.raddr + job.rsize) if isinstance(job, MapJob)
                       else (job.raddr, job.raddr + 4 * (job.rsize // 4))
                       for job in stop.squashed if isinstance(job, MapJob) or job.cigar]
            name = (f"queue {stop.queue} reset requested at cycle {stop.request}, STATUS[3] read clear at cycle "
                    f"{stop.clear}")

            for read in watch.reads:
                ours = inside(blocks + quiet, read.addr)
                if ours and read.presented <= stop.clear and (read.last is None or read.last >= after):
                    faults.append(f"{name}, a read of {read.addr:#x} presented at cycle {read.presented}, accepted at "
                                  f"{read.accepted} and ended at {read.last}")
                late = inside(blocks, read.addr) or stop.clear < read.presented < reenable and ours
                if late and read.presented > stop.clear:
                    faults.append(f"{name}, a read of {read.addr:#x} of a squashed job presented at cycle "
                                  f"{read.presented}")
            for cycle, addr in watch.writes:
                if cycle > stop.clear and (inside(buffers, addr)
                                           or cycle < reenable and inside([completions], addr)):
                    faults.append(f"{name}, a write to {addr:#x} presented at cycle {cycle}")
            for burst in self.traffic.bursts:
                if burst.first_cycle <= stop.clear and touches(buffers + [completions], burst) and (
                        burst.b_cycle is None or burst.b_cycle > stop.clear):
                    faults.append(f"{name}, a write to {burst.addr:#x} issued at cycle {burst.first_cycle} answered "
                                  f"at cycle {burst.b_cycle}")
        return faults

    def check_bounds(self):
        faults = []
        for stop in self.stops:
            if stop.parked and stop.last_busy is not None and stop.last_busy > stop.request + STOP_BOUND:
                bit = 2 if stop.abort else 3
                faults.append(f"queue {stop.queue} {'abort' if stop.abort else 'reset'} with every engine parked, "
                              f"requested at cycle {stop.request}, STATUS[{bit}] still set in a read at cycle "
                              f"{stop.last_busy}, {stop.last_busy - stop.request} cycles later, bound {STOP_BOUND}")
        return faults

    def holders(self):
        # (engines, first read, cycle by which the engine had let go) of every job that may have held an engine.
        # A job leaves its engine before its completion entry or its chain record is written, and a squashed job
        # before its reset ends.
        env = self.env
        every = set(range(env.num_engines))
        found = []
        for job in self.jobs:
            entry = job.entry
            if entry is None:
                continue
            if isinstance(job, MapJob):
                if entry["status"] != DEFS.ST_OK:
                    found.append((every, job.submit_cycle, job.entry_cycle))
                    continue
                for chain in range(entry["words"]):
                    record = job.raddr + REC * chain
                    written = [burst.first_cycle for burst in self.traffic.writes_to(record, record + REC)]
                    engine = self.host.memory.read(record + REC - 1, 1)[0] & 3
                    found.append(({engine}, job.submit_cycle, max(written, default=job.entry_cycle)))
                continue
            first = self.traffic.first_read(job)
            if first is None:
                continue
            engines = every if entry["status"] in ANY_ENGINE else {entry["engine"]}
            found.append((engines, first, job.entry_cycle))
        for stop in self.stops:
            if not stop.abort:
                found.append((every, 0, stop.clear))
        return found

    def check_parks(self):
        faults = []
        holders = self.holders()
        for park in self.parks:
            for engine, unset in park.unset.items():
                ends = [end for engines, first, end in holders
                        if engine in engines and first < park.request <= end]
                bound = max([park.request] + ends) + PARK_SLACK + LITE_SLACK
                if unset > bound:
                    faults.append(f"park of engines {park.mask:#x} requested at cycle {park.request}, "
                                  f"ENG_STATUS[{engine}] clear in a read at cycle {unset}, bound {bound} from the "
                                  "jobs it held")
        return faults

    def summary(self):
        aborts = [stop for stop in self.stops if stop.abort]
        resets = [stop for stop in self.stops if not stop.abort]
        parked = [stop.clear - stop.request for stop in self.stops if stop.parked]
        spans = [stop.clear - stop.request for stop in self.stops]
        done = [job for job in self.jobs if job.entry is not None]
        pinned = [job for job in done if job.entry["status"] == DEFS.ST_ABORTED and job.entry["gen"]]
        return (f"seed={self.seed:#x} jobs={len(self.jobs)} aborts={len(aborts)} resets={len(resets)} "
                f"squashed={sum(len(stop.squashed) for stop in resets)} parks={len(self.parks)} "
                f"full_parks={len(self.full_parks)} parked_stops={len(parked)} "
                f"longest_parked_stop={max(parked, default=0)} longest_stop={max(spans, default=0)} "
                f"aborted_after_binding={len(pinned)} statuses={statuses(done)}")


@testcase(cycles=60_000, jitter=JITTER, backpressure=BACKPRESSURE, write_latency=WRITE_LATENCY)
async def test_stop_storm(env):
    host = StormHost(env)
    for slot, profile in PROFILES.items():
        await host.commit(slot, profile)
    for queue in QUEUES:
        await host.setup_queue(queue, sq_log2=4, cq_log2=4)
    traffic = Traffic(env, host)
    lite = env.watch_lite()
    throttle = ArThrottle(env, 1.0)
    watch = PortWatch(env)
    indexes = {queue: place_index(host, env.rng) for queue in MAP_QUEUES}
    parked = {True: 0, False: 0}

    for seed in ROUND_SEEDS:
        storm = Storm(env, host, traffic, lite, watch, throttle, indexes, seed)
        cycles = await storm.run()
        for stop in storm.stops:
            parked[stop.abort] += stop.parked
        env.log.info("round %s in %d cycles", storm.summary(), cycles)
        print(f"STOP_STORM {storm.summary()} cycles={cycles}")

    env.check(parked[True] and parked[False], f"{parked[True]} aborts and {parked[False]} resets met every engine "
              "parked")
    await host.finish()
    status = await host.read(DEFS.REG_ENG_STATUS)
    env.check(status == 0, f"ENG_STATUS reads {status:#x} with every engine unparked and idle")
