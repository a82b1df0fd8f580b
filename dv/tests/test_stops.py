import random

from driver import GLOBAL, LOCAL, SEMI, Host, dna_profile, qreg
from env import DEFS, DESC_BYTES, testcase
from test_handback import PARKED_IN_FLIGHT, until
from test_map import bounded
from test_stress import Traffic, check_pins, everyone, related

# cycles from the CTRL write within which STATUS[2] or STATUS[3] must clear while every engine is parked
STOP_BOUND = 1000
# a hang is reported a little after the bound, so the register reads that follow the clear still fit
HANG_LIMIT = STOP_BOUND + 200
# cycles from the fetch of the stopped queue's jobs to the park of every engine
PARK_DELAYS = (40, 95, 150)
LANE_DELAYS = range(28, 53, 4)
# read latencies that bring queue 1's descriptors to the engines inside the stop window
LANE_LATENCIES = (12, 16, 20, 24)
AR_RATES = (0.03, 0.05, 0.07, 0.10)
RESET_ROUNDS = 16
# cycles after the first sequence read of a job at which its queue is reset, one per round
RESET_DELAYS = [6 + 13 * index for index in range(RESET_ROUNDS)]
# longer than any read or write the memory model holds open
QUIET = 400


class Read:
    __slots__ = ("presented", "addr", "accepted", "ident", "last")

    def __init__(self, presented, addr):
        self.presented = presented
        self.addr = addr
        self.accepted = None
        self.ident = None
        self.last = None


class PortWatch:
    # every AR and AW presentation on m_axi, and the handshake and last beat of each read
    def __init__(self, env):
        self.reads = []
        self.writes = []
        self.open = {}
        self.waiting = None
        self.aw_waiting = False
        port = env.port
        address = port.step_read_address
        data = port.step_read_data
        write = port.step_write_address

        def on_address(cycle):
            if port.sample("arvalid"):
                if self.waiting is None:
                    self.waiting = Read(cycle, port.sample("araddr"))
                    self.reads.append(self.waiting)
                if port.driven["arready"]:
                    read = self.waiting
                    read.accepted = cycle
                    read.ident = port.sample("arid")
                    self.open[read.ident] = read
                    self.waiting = None
            address(cycle)

        def on_data(cycle):
            if port.driven["rvalid"] and port.sample("rready") and port.driven["rlast"]:
                read = self.open.pop(port.driven["rid"], None)
                if read is not None:
                    read.last = cycle
            data(cycle)

        def on_write(cycle):
            if port.sample("awvalid"):
                if not self.aw_waiting:
                    self.writes.append((cycle, port.sample("awaddr")))
                self.aw_waiting = not port.driven["awready"]
            write(cycle)

        port.step_read_address = on_address
        port.step_read_data = on_data
        port.step_write_address = on_write

    def first(self, lo, hi, since):
        return next((read.presented for read in self.reads if read.presented >= since and lo <= read.addr < hi),
                    None)


class ArThrottle:
    # the memory accepts an AR in only a fraction of cycles
    def __init__(self, env, rate):
        self.rate = rate
        self.rng = random.Random(env.rng.getrandbits(32))
        port = env.port
        step = port.step_read_address

        def throttled(cycle):
            step(cycle)
            port.drive("arready", int(self.rng.random() < self.rate))

        port.step_read_address = throttled


def ring(queue):
    return queue.sq_base, queue.sq_base + DESC_BYTES * queue.sq_size


def in_job(job, addr):
    return any(lo <= addr < hi for lo, hi in job.blocks)


def last_write(lite, offset, since, bit):
    return min(cycle for cycle, addr, value in lite.writes
               if cycle >= since and addr == offset and value >> bit & 1)


async def start_queues(env, queues):
    host = Host(env)
    await host.commit(0, dna_profile())
    for index, (sq_log2, cq_log2) in queues.items():
        await host.setup_queue(index, sq_log2=sq_log2, cq_log2=cq_log2)
    return host, Traffic(env, host), env.watch_lite()


async def in_flight(host, index):
    return (await host.queue_status(index)) >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F


async def fetched(env, host, index, what, limit=5000):
    queue = host.queues[index]
    await bounded(env, host.poll(qreg(index, DEFS.QREG_SQ_HEAD), lambda value: value & 0xFFFF == queue.tail),
                  what, limit)


async def stop_queue(env, host, lite, index, abort, interval=16, limit=HANG_LIMIT):
    # abort or reset, with the cycles of the CTRL write and of the STATUS read that saw the bit clear
    mark = env.cycle
    status = qreg(index, DEFS.QREG_STATUS)
    control = qreg(index, DEFS.QREG_CTRL)
    name = "abort" if abort else "reset"
    traffic = env.port.reads_issued + env.port.writes_issued

    async def aborted():
        await host.set_ctrl(index, enable=True, abort=True)
        await host.wait_status_clear(index, DEFS.QSTAT_ABORT_BUSY, interval=interval)
        return []

    task = env.start_task(aborted() if abort else host.reset_queue(index, interval=interval))
    await until(env, lambda: task.done() or env.cycle > mark + limit, f"the queue {index} {name}")
    if not task.done():
        task.cancel()
        seen = await host.queue_status(index)
        parked = await host.read(DEFS.REG_ENG_STATUS)
        moved = env.port.reads_issued + env.port.writes_issued - traffic
        env.fail(f"queue {index} {name} not done {limit} cycles after the request, STATUS reads {seen:#x}, "
                 f"ENG_STATUS {parked:#x}, {moved} m_axi bursts since the request")
    squashed = task.result()
    bit = DEFS.QCTRL_ABORT if abort else DEFS.QCTRL_RESET
    request = last_write(lite, control, mark, bit)
    polls = sorted(cycle for cycle, addr in lite.reads if cycle >= request and addr == status)
    clear = polls[-1] if abort else polls[-2]
    env.log.info("queue %d %s requested at cycle %d, STATUS read clear at cycle %d", index, name, request, clear)
    return squashed, request, clear


@testcase(cycles=60_000, jitter=4)
async def test_stop_behind_cigar_job(env):
    rng = env.rng
    host, traffic, lite = await start_queues(env, {0: (4, 4), 1: (4, 4)})
    watch = PortWatch(env)
    engines = sorted(rng.sample(range(env.num_engines), 2))
    await host.park(everyone(env) & ~(1 << engines[0]) & ~(1 << engines[1]))
    lo, hi = ring(host.queues[1])
    rounds = []

    for abort in (True, False):
        name = "abort" if abort else "reset"
        for delay in LANE_DELAYS:
            for latency in LANE_LATENCIES:
                env.port.read_latency = latency
                lead = host.job(0, *related(rng, rng.randint(40, 60), 0.1), mode=GLOBAL, cigar=True, isolate=True)
                victims = [host.job(1, *related(rng, rng.randint(15, 25), 0.1), mode=GLOBAL, isolate=True)
                           for _ in range(3)]
                for job in victims:
                    job.accept = (DEFS.ST_ABORTED,)
                mark = env.cycle
                await host.submit(lead)
                await host.run(victims, batch=3)
                await until(env, lambda: watch.first(lo, hi, mark) is not None,
                            "the first descriptor read of queue 1")
                first = watch.first(lo, hi, mark)
                await until(env, lambda: env.cycle >= first + delay, "the stop time")
                env.log.info("%s of queue 1 %d cycles after its first descriptor read at cycle %d, read latency %d",
                             name, delay, first, latency)

                squashed, request, clear = await stop_queue(env, host, lite, 1, abort)
                if abort:
                    await bounded(env, host.wait_jobs(victims), "the completions of the aborted jobs", 2000)
                    aborted = sum(job.entry["status"] == DEFS.ST_ABORTED for job in victims)
                    outcome = f"{aborted} of 3 aborted"
                else:
                    traffic.close(host.queues[1], squashed, request, clear)
                    outcome = f"{len(squashed)} squashed"
                    await host.set_ctrl(1, enable=True)
                await host.wait_jobs([lead])
                env.check(lead.entry["status"] == DEFS.ST_OK,
                          f"the CIGAR job of queue 0 completed {lead.entry['status']:#x}")
                starts = [next((str(read.presented - request) for read in watch.reads
                                if read.presented >= mark and in_job(job, read.addr)), "none") for job in victims]
                env.log.info("%s, first sequence reads of queue 1 at %s cycles from the request", outcome,
                             ", ".join(starts))
                rounds.append(f"{name}_{delay}_{latency}")

    await host.park(0)
    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    print("STOP_BEHIND_CIGAR " + " ".join(rounds))


async def waiting_behind_running(env, host, delay):
    rng = env.rng
    engine = rng.randrange(env.num_engines)
    await host.park(everyone(env) & ~(1 << engine))
    other = host.job(1, *related(rng, rng.randint(150, 300), 0.1), mode=GLOBAL)
    await host.submit(other)
    await env.cycles(20)
    victims = [host.job(0, *related(rng, rng.randint(10, 60), 0.1), mode=rng.choice((GLOBAL, SEMI, LOCAL)))
               for _ in range(3)]
    await host.run(victims, batch=3)
    await fetched(env, host, 0, "the fetch of queue 0's three jobs")
    await env.cycles(delay)
    await host.park(everyone(env))
    await env.cycles(50)
    return [other], victims


async def waiting_behind_unbound(env, host, delay):
    rng = env.rng
    await host.park(everyone(env))
    other = host.job(1, *related(rng, rng.randint(150, 300), 0.1), mode=GLOBAL)
    await host.submit(other)
    status = qreg(1, DEFS.QREG_STATUS)
    await bounded(env, host.poll(status, lambda value: value >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F == 1),
                  "queue 1's job in flight", 2000)
    victims = [host.job(0, *related(rng, rng.randint(10, 60), 0.1), mode=rng.choice((GLOBAL, SEMI, LOCAL)))
               for _ in range(2)]
    await host.run(victims, batch=2)
    await fetched(env, host, 0, "the fetch of queue 0's two jobs")
    return [other], victims


async def waiting_behind_full(env, host, delay):
    rng = env.rng
    await host.park(everyone(env))
    others = [host.job(1, *related(rng, rng.randint(20, 80), 0.1), mode=GLOBAL)
              for _ in range(PARKED_IN_FLIGHT + 2)]
    await host.run(others, batch=len(others))
    await bounded(env, host.poll(qreg(1, DEFS.QREG_STATUS),
                                 lambda value: value >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F == PARKED_IN_FLIGHT),
                  f"{PARKED_IN_FLIGHT} jobs of queue 1 in flight", 5000)
    victims = [host.job(0, *related(rng, rng.randint(10, 60), 0.1), mode=GLOBAL) for _ in range(2)]
    await host.run(victims, batch=2)
    await env.cycles(200)
    held = await in_flight(host, 0)
    env.check(held == 0, f"queue 0 holds {held} jobs in flight while {PARKED_IN_FLIGHT} jobs of queue 1 wait")
    return others, victims


@testcase(cycles=60_000)
async def test_stop_with_engines_parked(env):
    host, traffic, lite = await start_queues(env, {0: (4, 4), 1: (5, 5)})
    cases = [("behind a running job", waiting_behind_running, delay) for delay in PARK_DELAYS]
    cases += [("behind an unbound job", waiting_behind_unbound, 0),
              ("behind full waiting places", waiting_behind_full, 0)]
    figures = []

    for label, prepare, delay in cases:
        for abort in (True, False):
            name = "abort" if abort else "reset"
            others, victims = await prepare(env, host, delay)
            for job in victims:
                job.accept = (DEFS.ST_ABORTED,)
            held = await in_flight(host, 0)
            squashed, request, clear = await stop_queue(env, host, lite, 0, abort)
            parked = await host.read(DEFS.REG_ENG_STATUS)
            env.check(parked & everyone(env) == everyone(env),
                      f"ENG_STATUS reads {parked:#x} with every engine parked")
            env.check(clear - request <= STOP_BOUND, f"queue 0 {name} {label} with every engine parked: STATUS read "
                      f"clear {clear - request} cycles after the request, more than {STOP_BOUND}")
            if abort:
                # fetched jobs complete now, and the rest once an engine frees a place
                taken = victims if label != "behind full waiting places" else []
                await bounded(env, host.wait_jobs(taken), "the completions of the aborted jobs", 500)
                wrong = [job.entry["status"] for job in taken
                         if job.complete_cycle > request and job.entry["status"] != DEFS.ST_ABORTED]
                env.check(not wrong, f"jobs aborted with every engine parked completed {wrong}")
            else:
                traffic.close(host.queues[0], squashed, request, clear)
                await host.set_ctrl(0, enable=True)
            figures.append(f"{name}_{label.split()[-2]}_{delay}={clear - request}")
            env.log.info("queue 0 %s %s with %d of its jobs in flight ended %d cycles after the request", name, label,
                         held, clear - request)

            await host.park(0)
            await host.wait_jobs(others)
            wrong = [job.entry["status"] for job in others if job.entry["status"] != DEFS.ST_OK]
            env.check(not wrong, f"jobs of queue 1 completed {wrong}")
            await host.wait_idle()

    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    print("STOP_PARKED " + " ".join(figures))


@testcase(cycles=30_000, read_latency=10, jitter=50, backpressure=0.05)
async def test_reset_waits_for_reads(env):
    rng = env.rng
    host, traffic, lite = await start_queues(env, {0: (4, 4)})
    engine = rng.randrange(env.num_engines)
    await host.park(everyone(env) & ~(1 << engine))
    throttle = ArThrottle(env, AR_RATES[0])
    watch = PortWatch(env)

    for index, delay in enumerate(RESET_DELAYS):
        throttle.rate = AR_RATES[index % len(AR_RATES)]
        job = host.job(0, *related(rng, rng.randint(1500, 2500), 0.05), mode=rng.choice((GLOBAL, SEMI, LOCAL)),
                       cigar=rng.random() < 0.5, isolate=True)
        mark = env.cycle
        await host.submit(job)
        await until(env, lambda: any(read.presented >= mark and in_job(job, read.addr) for read in watch.reads),
                    "the job's first sequence read")
        await env.cycles(delay)
        squashed, request, clear = await stop_queue(env, host, lite, 0, False, interval=0)
        env.check(job in squashed, f"the job completed before the reset at cycle {request}")
        traffic.close(host.queues[0], squashed, request, clear)
        after = min(cycle for cycle, _ in lite.reads if cycle > clear)

        # reads open across the whole STATUS read that saw the bit clear
        open_reads = [read for read in watch.reads
                      if read.presented <= clear and (read.last is None or read.last >= after)]
        if open_reads:
            await until(env, lambda: all(read.last is not None for read in open_reads), "the open reads' last beats")
            read = open_reads[0]
            what = "the job's sequences" if in_job(job, read.addr) else f"{read.addr:#x}"
            env.fail(f"reset requested at cycle {request}, a read of {what} presented on AR at cycle "
                     f"{read.presented}, STATUS[3] read clear at cycle {clear}, the AR accepted at cycle "
                     f"{read.accepted} and its last beat at cycle {read.last}")
        await env.cycles(QUIET)
        late_reads = [read.presented for read in watch.reads if read.presented > clear]
        late_writes = [cycle for cycle, _ in watch.writes if cycle > clear]
        env.check(not late_reads, f"AR presented at cycle {late_reads[0] if late_reads else 0} after STATUS[3] "
                  f"read clear at cycle {clear}")
        env.check(not late_writes, f"AW presented at cycle {late_writes[0] if late_writes else 0} after STATUS[3] "
                  f"read clear at cycle {clear}")
        host.forbid(job)
        env.log.info("reset %d cycles after the first sequence read, AR accepted in %d%% of cycles, STATUS read clear "
                     "%d cycles after the request", delay, round(100 * throttle.rate), clear - request)
        await host.set_ctrl(0, enable=True)

    throttle.rate = 1.0
    last = host.job(0, *related(rng, rng.randint(100, 300), 0.1), cigar=True)
    await host.submit(last)
    await host.park(0)
    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    print(f"RESET_READS rounds={len(RESET_DELAYS)}")
