import random

from cocotb.triggers import RisingEdge

from driver import GLOBAL, LOCAL, SEMI, Host, dna_profile, qreg
from env import DEFS, DESC_BYTES, testcase
from test_handback import PARKED_IN_FLIGHT, until
from test_map import HDR, Index, bounded, make_reference, sample_read
from test_map import setup as map_setup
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
# cycles after the first AR presentation of a map job's phase at which its queue is reset
MAP_PHASES = ("descriptor", "header", "sequence", "bucket", "position", "reference")
MAP_DELAYS = (0, 6, 40)
# the reset waits for reads that queue for the throttled AR channel behind those of the other queues
MAP_RESET_LIMIT = 8000
# keeps every other job's reads off the lines of the reset queue's index
SPACER = 256
SWEEP_LATENCIES = (40, 80)
SWEEP_LEAD = 50
SWEEP_VICTIM = 20
# the first queue 1 job taken by an idle band, and the one taken behind the CIGAR job
TAKE_PLACES = {"idle": "on the idle band", "behind": "behind the CIGAR job"}
# cycles from a band's take of a queue 1 job to the kill at that band
TAKE_OFFSETS = range(-3, 6)
SWEEP_ROUNDS = 2 * len(TAKE_OFFSETS)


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


class Offer:
    __slots__ = ("cycle", "engine", "tag", "ready", "taken")

    def __init__(self, cycle, engine, tag):
        self.cycle = cycle
        self.engine = engine
        self.tag = tag
        self.ready = None
        self.taken = None


class BandTakes:
    # job offers and takes between lane and band, and the kill marks at the band, on the given engines
    def __init__(self, env, engines):
        self.env = env
        self.offers = []
        self.kills = []
        self.bands = {engine: env.dut.g_engine[engine].u_engine.u_band for engine in engines}
        env.start_task(self.watch())

    async def watch(self):
        env = self.env
        edge = RisingEdge(env.dut.clk)
        offered = dict.fromkeys(self.bands)
        waiting = {engine: [] for engine in self.bands}
        marked = dict.fromkeys(self.bands, 0)
        while True:
            await edge
            for engine, band in self.bands.items():
                valid = int(band.lane_job_valid.value)
                tag = int(band.lane_job_tag.value) if valid else None
                if valid and tag != offered[engine]:
                    offer = Offer(env.cycle, engine, tag)
                    self.offers.append(offer)
                    waiting[engine].append(offer)
                offered[engine] = tag

                # a withdrawn offer keeps the cycle at which the band would have taken it
                if int(band.band_job_ready.value):
                    for offer in waiting[engine]:
                        offer.ready = env.cycle
                        if valid and offer.tag == tag:
                            offer.taken = env.cycle
                    waiting[engine] = []

                kill = int(band.eng_tag_kill.value)
                if kill & ~marked[engine]:
                    self.kills.append((env.cycle, engine, kill & ~marked[engine]))
                marked[engine] = kill

    def first_take(self, since):
        taken = [offer for offer in self.offers if offer.cycle >= since and offer.taken is not None]
        return min(taken, key=lambda offer: offer.taken, default=None)

    def next_offer(self, engine, since):
        return next((offer for offer in self.offers if offer.engine == engine and offer.cycle > since), None)

    def kill(self, engine, tag, since):
        return next((cycle for cycle, where, mask in self.kills
                     if cycle >= since and where == engine and mask >> tag & 1), None)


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


def sweep_layout(rng):
    qenc, tenc = rng.randrange(2), rng.randrange(2)
    return {"qenc": qenc, "tenc": tenc, "qoff": rng.randrange(2 if qenc else 4),
            "toff": rng.randrange(2 if tenc else 4), "qskew": rng.randrange(32), "tskew": rng.randrange(32)}


class SweepRound:
    # one CIGAR job of queue 0 and three jobs of queue 1, with the takes of the first queue 1 job on each band
    def __init__(self, env, host, watch, bands, lead, victims):
        self.watch = watch
        self.bands = bands
        self.lead = lead
        self.victims = victims
        self.mark = env.cycle
        self.ring = ring(host.queues[1])

    def first_read(self):
        return self.watch.first(*self.ring, self.mark)

    def lead_take(self):
        return self.bands.first_take(self.mark)

    def idle_offer(self):
        # the band without the CIGAR job takes its first queue 1 job as it is offered
        lead = self.lead_take()
        if lead is None:
            return None
        return next((offer for offer in self.bands.offers
                     if offer.cycle >= self.mark and offer.engine != lead.engine), None)

    def behind_offer(self):
        lead = self.lead_take()
        return None if lead is None else self.bands.next_offer(lead.engine, lead.taken)

    def anchor(self, place):
        if place == "idle":
            return self.first_read()
        lead = self.lead_take()
        return None if lead is None else lead.taken

    def offer(self, place):
        return self.idle_offer() if place == "idle" else self.behind_offer()


@testcase(cycles=80_000, backpressure=0.0, jitter=0, reorder=False)
async def test_stop_sweep_around_take(env):
    rng = env.rng
    host, traffic, lite = await start_queues(env, {0: (4, 4), 1: (4, 4)})
    watch = PortWatch(env)
    engines = sorted(rng.sample(range(env.num_engines), 2))
    await host.park(everyone(env) & ~(1 << engines[0]) & ~(1 << engines[1]))
    bands = BandTakes(env, engines)
    lag = {True: 0, False: 0}
    missing = []
    figures = []

    for latency in SWEEP_LATENCIES:
        env.port.read_latency = latency
        # the same sequences and layout in every round of a latency, so each take falls at the same cycle
        lead_pair = related(rng, SWEEP_LEAD, 0.1)
        victim_pairs = [related(rng, SWEEP_VICTIM, 0.1) for _ in range(3)]
        layout = sweep_layout(rng)

        async def start_round():
            lead = host.job(0, *lead_pair, mode=GLOBAL, cigar=True, isolate=True, **layout)
            victims = [host.job(1, *pair, mode=GLOBAL, isolate=True, **layout) for pair in victim_pairs]
            sweep = SweepRound(env, host, watch, bands, lead, victims)
            await host.submit(lead)
            await host.run(victims, batch=len(victims))
            await until(env, lambda: sweep.first_read() is not None, "the first descriptor read of queue 1")
            return sweep

        # a round without a stop times both takes from their anchors
        sweep = await start_round()
        await host.wait_jobs([sweep.lead] + sweep.victims)
        spans = {}
        for place in TAKE_PLACES:
            offer = sweep.offer(place)
            env.check(offer is not None and offer.taken is not None,
                      f"no queue 1 job was taken {TAKE_PLACES[place]} at read latency {latency}")
            spans[place] = offer.taken - sweep.anchor(place)
        env.log.info("read latency %d, takes %s cycles from their anchors", latency, spans)

        for place, label in TAKE_PLACES.items():
            for abort in (True, False):
                name = "abort" if abort else "reset"
                seen = set()
                for _ in range(SWEEP_ROUNDS):
                    target = next((offset for offset in TAKE_OFFSETS if offset not in seen), None)
                    if target is None:
                        break
                    sweep = await start_round()
                    for job in sweep.victims:
                        job.accept = (DEFS.ST_ABORTED,)
                    await until(env, lambda: sweep.anchor(place) is not None, f"the anchor of the take {label}")
                    stop = sweep.anchor(place) + spans[place] + target - lag[abort]
                    await until(env, lambda: env.cycle >= stop, "the stop time")
                    start = env.cycle
                    squashed, request, clear = await stop_queue(env, host, lite, 1, abort)
                    await until(env, lambda: sweep.lead_take() is not None, "the take of the CIGAR job")
                    lead = sweep.lead_take()
                    other = next(engine for engine in engines if engine != lead.engine)
                    engine = other if place == "idle" else lead.engine
                    offer = sweep.offer(place)

                    # an offer withdrawn, or never made, because of the kill is timed from its anchor
                    predicted = sweep.anchor(place) + spans[place]
                    if offer is not None:
                        await until(env, lambda: offer.ready is not None, f"the band's readiness {label}")
                    take = predicted if offer is None else offer.ready
                    kill = bands.kill(engine, offer.tag, sweep.mark) if offer is not None else next(
                        (cycle for cycle, where, _ in bands.kills if cycle >= sweep.mark and where == engine), None)
                    env.check(kill is not None, f"no kill reached engine {engine} after the {name} requested at "
                              f"cycle {request}")
                    env.check(offer is not None or kill < predicted, f"no queue 1 job was offered {label}, although "
                              f"the kill came at cycle {kill}, after the take was due at cycle {predicted}")
                    if take != predicted:
                        env.log.info("the take %s moved from %d to %d cycles after its anchor", label,
                                     spans[place], take - sweep.anchor(place))
                        spans[place] = take - sweep.anchor(place)
                    lag[abort] = kill - start
                    seen.add(kill - take)

                    if abort:
                        await bounded(env, host.wait_jobs(sweep.victims), "the completions of the aborted jobs", 2000)
                        aborted = sum(job.entry["status"] == DEFS.ST_ABORTED for job in sweep.victims)
                        env.check(aborted, f"no queue 1 job ended ABORTED after the abort requested at cycle "
                                  f"{request}, with the kill {kill - take} cycles from the take {label}")
                        outcome = f"{aborted} of 3 aborted"
                    else:
                        traffic.close(host.queues[1], squashed, request, clear)
                        outcome = f"{len(squashed)} squashed"
                        await host.set_ctrl(1, enable=True)
                    await host.wait_jobs([sweep.lead])
                    env.check(sweep.lead.entry["status"] == DEFS.ST_OK,
                              f"the CIGAR job of queue 0 completed {sweep.lead.entry['status']:#x}")
                    state = "not offered" if offer is None else "taken" if offer.taken is not None else "withdrawn"
                    env.log.info("%s at read latency %d, kill %d cycles from the take %s (%s), %s", name, latency,
                                 kill - take, label, state, outcome)
                gaps = [offset for offset in TAKE_OFFSETS if offset not in seen]
                missing += [f"{name}_{place}_{latency}_{offset}" for offset in gaps]
                figures.append(f"{name}_{place}_{latency}=" + ",".join(str(offset) for offset in sorted(seen)))

    env.check(not missing, f"the kill never fell at {', '.join(missing)} cycles from its take")
    await host.park(0)
    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    print("STOP_SWEEP " + " ".join(figures))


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


def burst_blocks(lo, hi):
    return lo & ~127, (hi + 127) & ~127


@testcase(cycles=80_000, read_latency=10, jitter=50, backpressure=0.05)
async def test_reset_waits_for_map_reads(env):
    rng = env.rng
    host, _ = await map_setup(env, {0: (4, 4), 1: (4, 4), 2: (4, 4)})
    traffic = Traffic(env, host)
    lite = env.watch_lite()
    index = Index(host, make_reference(rng, 12_000)[0])
    host.memory.alloc(SPACER)
    other = Index(host, make_reference(rng, 8000)[0])
    throttle = ArThrottle(env, AR_RATES[0])
    watch = PortWatch(env)
    ring_lo, ring_hi = ring(host.queues[0])
    index_lo, index_hi = burst_blocks(index.ref_bytes[0], index.header_addr + HDR)
    rounds = [(phase, delay) for delay in MAP_DELAYS for phase in MAP_PHASES]
    held = dict.fromkeys(MAP_PHASES, (0, 0))
    crossing = 0

    for number, (phase, delay) in enumerate(rounds):
        throttle.rate = AR_RATES[number % len(AR_RATES)]
        others = [host.job(1, *related(rng, rng.randint(60, 200), 0.1), mode=rng.choice((GLOBAL, SEMI, LOCAL)),
                           cigar=rng.random() < 0.5),
                  host.map_job(2, other, sample_read(rng, other.reference, rng.randint(100, 250)),
                               cigar=rng.random() < 0.5)]
        victims = []
        headers = []
        for _ in range(2):
            header = index.place_header(isolate=True)
            headers.append(index.last_block)
            victims.append(host.map_job(0, index, sample_read(rng, index.reference, rng.randint(120, 250)),
                                        cigar=rng.random() < 0.5, header_addr=header, isolate=True))
        owned = [(ring_lo, ring_hi), (index_lo, index_hi)] + headers + [job.blocks[0] for job in victims]
        lo, hi = {"descriptor": (ring_lo, ring_hi), "header": headers[0], "sequence": victims[0].blocks[0],
                  "bucket": index.tables[0], "position": index.tables[1], "reference": index.ref_bytes}[phase]

        mark = env.cycle
        for job in others:
            await host.submit(job)
        await host.run(victims, batch=len(victims))
        await until(env, lambda: watch.first(lo, hi, mark) is not None, f"the first {phase} read of the map job")
        await env.cycles(delay)
        squashed, request, clear = await stop_queue(env, host, lite, 0, False, interval=0, limit=MAP_RESET_LIMIT)
        crossing += sum(job.entry is None or job.complete_cycle > request for job in others)
        done = [job for job in victims if job not in squashed]
        env.check(not done, f"a map job completed before the reset at cycle {request} in its {phase} phase")
        traffic.close(host.queues[0], squashed, request, clear)
        after = min(cycle for cycle, _ in lite.reads if cycle > clear)

        # reads of the squashed jobs open across the whole STATUS read that saw the bit clear
        def ours(read):
            return any(start <= read.addr < end for start, end in owned)

        open_reads = [read for read in watch.reads if ours(read) and read.presented <= clear
                      and (read.last is None or read.last >= after)]
        if open_reads:
            await until(env, lambda: all(read.last is not None for read in open_reads), "the open reads' last beats")
            read = open_reads[0]
            env.fail(f"reset in the {phase} phase requested at cycle {request}, a read of {read.addr:#x} presented "
                     f"on AR at cycle {read.presented}, STATUS[3] read clear at cycle {clear}, the AR accepted at "
                     f"cycle {read.accepted} and its last beat at cycle {read.last}, {len(open_reads)} reads open")
        waiting = sum(ours(read) and read.presented <= request and (read.accepted is None or read.accepted > request)
                      for read in watch.reads)
        flying = sum(ours(read) and read.accepted is not None and read.accepted <= request
                     and (read.last is None or read.last > request) for read in watch.reads)
        held[phase] = (held[phase][0] + waiting, held[phase][1] + flying)
        await env.cycles(QUIET)
        late_reads = [read for read in watch.reads if ours(read) and read.presented > clear]
        env.check(not late_reads, f"a read of {late_reads[0].addr if late_reads else 0:#x} for a squashed map job "
                  f"presented at cycle {late_reads[0].presented if late_reads else 0} after STATUS[3] read clear at "
                  f"cycle {clear}")
        late_writes = [burst for job in victims for burst in traffic.writes_to(job.raddr, job.raddr + job.rsize)
                       if burst.first_cycle > clear]
        env.check(not late_writes, f"a write to {late_writes[0].addr if late_writes else 0:#x} in a squashed map "
                  f"job's buffer after STATUS[3] read clear at cycle {clear}")
        for job in victims:
            host.forbid(job)
        env.port.forbidden.extend(headers)
        env.log.info("reset %d cycles after the map job's first %s read, AR accepted in %d%% of cycles, %d reads "
                     "waiting on AR and %d in flight at the request, STATUS read clear %d cycles after it", delay,
                     phase, round(100 * throttle.rate), waiting, flying, clear - request)

        # the other queues' jobs finish at full speed
        throttle.rate = 1.0
        await host.set_ctrl(0, enable=True)
        await host.wait_jobs(others)

    env.check(crossing, "no job of queues 1 and 2 was in flight across a reset of queue 0")
    last = host.map_job(0, index, sample_read(rng, index.reference, 200))
    await host.submit(last)
    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    print(f"RESET_MAP_READS crossing={crossing} "
          + " ".join(f"{phase}={waiting}/{flying}" for phase, (waiting, flying) in held.items()))
