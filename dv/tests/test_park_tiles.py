from cocotb.triggers import RisingEdge

from driver import dna_profile, mutate, qreg, random_dna
from env import DEFS, testcase
from test_stress import ABORT_BOUND, check_pins, everyone, fit, related, reset_queue, start, wait_for

# cycles after its running job has left the engine within which ENG_STATUS shows a parked engine
PARK_BOUND = 32
TILE = 1024


class TileWatch:
    # step tokens, stream items taken, tile ends and backward pass ends of one engine, by cycle
    def __init__(self, env, engine):
        self.env = env
        self.engine = engine
        self.firsts = []
        self.lasts = []
        self.items = []
        self.tile_ends = []
        self.pass_ends = []
        self.task = env.start_task(self.watch())

    async def watch(self):
        env = self.env
        band = env.dut.g_engine[self.engine].u_engine.u_band
        edge = RisingEdge(env.dut.clk)
        while True:
            await edge
            cycle = env.cycle
            if int(band.band_tok_valid.value):
                if int(band.band_tok_first.value):
                    self.firsts.append(cycle)
                if int(band.band_tok_last.value):
                    self.lasts.append(cycle)
            rows = int(band.lane_qrow_valid.value) and int(band.band_qrow_ready.value)
            symbols = int(band.lane_tsym_valid.value) and int(band.band_tsym_ready.value)
            if rows or symbols:
                self.items.append(cycle)
            if int(band.tb_row_last.value):
                self.tile_ends.append(cycle)
            if int(band.band_bwd_end.value):
                self.pass_ends.append(cycle)

    @staticmethod
    def after(cycles, since):
        return next((cycle for cycle in cycles if cycle > since), None)

    @staticmethod
    def between(cycles, lo, hi):
        return [cycle for cycle in cycles if lo < cycle <= hi]


class EngineLog:
    # bindings, result offers and results taken on every engine port, by cycle
    def __init__(self, env):
        self.env = env
        self.binds = []
        self.offers = []
        self.taken = []
        self.reads = []
        port = env.port
        accept = port.accept_read

        def watched(cycle, payload):
            self.reads.append((cycle, payload[1]))
            accept(cycle, payload)

        port.accept_read = watched
        self.task = env.start_task(self.watch())

    async def watch(self):
        env = self.env
        dut = env.dut
        edge = RisingEdge(dut.clk)
        offered = [None] * env.num_engines
        while True:
            await edge
            cycle = env.cycle
            valid = int(dut.disp_job_valid.value) & int(dut.eng_job_ready.value)
            if valid:
                self.binds.append((cycle, valid.bit_length() - 1, int(dut.disp_job_tag.value)))
            results = int(dut.eng_res_valid.value)
            if not results and not any(tag is not None for tag in offered):
                continue
            ready = int(dut.wr_res_ready.value)
            tags = int(dut.eng_res_tag.value)
            for engine in range(env.num_engines):
                tag = tags >> 5 * engine & 0x1F if results >> engine & 1 else None
                if tag is not None and tag != offered[engine]:
                    self.offers.append((cycle, engine, tag))
                if tag is not None and ready >> engine & 1:
                    self.taken.append((cycle, engine, tag))
                    tag = None
                offered[engine] = tag

    def bound(self, engine, since, until=None):
        return [tag for cycle, where, tag in self.binds
                if where == engine and cycle >= since and (until is None or cycle <= until)]

    def rebound(self, tag, since):
        return [where for cycle, where, seen in self.binds if seen == tag and cycle > since]

    def offer(self, engine, tag, since):
        return min((cycle for cycle, where, seen in self.offers if where == engine and seen == tag and cycle >= since),
                   default=None)

    def take(self, engine, tag, since):
        return min((cycle for cycle, where, seen in self.taken if where == engine and seen == tag and cycle >= since),
                   default=None)

    def reads_of(self, job, since):
        return [cycle for cycle, addr in self.reads
                if cycle > since and any(lo <= addr < hi for lo, hi in job.blocks)]


def tiled_job(host, rng, queue, tiles, isolate=False):
    # a global CIGAR job whose last step lies in its top tile
    last = rng.randint(TILE * (tiles - 1) + 60, TILE * tiles - 60)
    qlen = rng.randint(last // 2 - 50, last // 2 + 50)
    target = random_dna(rng, last + 2 - qlen)
    query = fit(rng, mutate(rng, target, 0.04), qlen)
    job = host.job(queue, query, target, cigar=True, isolate=isolate)
    job.tiles = (len(query) + len(target) - 2) // TILE + 1
    return job


def short_job(host, rng, queue, cigar):
    query, target = related(rng, rng.randint(60, 200), 0.1)
    return host.job(queue, query, target, cigar=cigar)


def lite_write(lite, offset, since):
    return min(cycle for cycle, addr, _ in lite.writes if cycle >= since and addr == offset)


async def until(env, condition, what, limit=100_000):
    # checked every cycle, for triggers that must land on a given cycle
    edge = RisingEdge(env.dut.clk)
    for _ in range(limit):
        if condition():
            return
        await edge
    env.fail(f"{what} not seen within {limit} cycles")


async def start_on(env, host, log, watch, engine, job, park):
    # binds the job to the engine alone and waits for its step 0
    mark = env.cycle
    await host.write(DEFS.REG_ENG_PARK, park & ~(1 << engine))
    await host.submit(job)
    await wait_for(env, lambda: log.bound(engine, mark), f"engine {engine} taking a job")
    tag = log.bound(engine, mark)[0]
    await wait_for(env, lambda: watch.after(watch.firsts, mark) is not None, f"step 0 on engine {engine}")
    return tag, watch.after(watch.firsts, mark)


async def park_round(env, host, log, lite, watch, engine, job, trigger, what):
    # a tiled job running on the engine, short jobs bound behind it, and a park that meets the job
    rng = env.rng
    all_engines = everyone(env)
    tag, first = await start_on(env, host, log, watch, engine, job, all_engines)
    behind = [short_job(host, rng, 0, cigar=bool(index % 2)) for index in range(2)]
    for other in behind:
        await host.submit(other)
    await wait_for(env, lambda: len(log.bound(engine, first)) >= 1, f"a job bound behind the tiled job on engine "
                   f"{engine}", limit=20_000)

    await trigger(first)
    env.check(job.entry is None, f"the tiled job completed before the park {what}")
    mark = env.cycle
    await host.write(DEFS.REG_ENG_PARK, 1 << engine)
    request = lite_write(lite, DEFS.REG_ENG_PARK, mark)
    held = log.bound(engine, first, request)

    # every read of ENG_STATUS, with the cycle it was issued
    reads = []
    while True:
        issued = env.cycle
        value = await host.read(DEFS.REG_ENG_STATUS)
        reads.append((issued, env.cycle, value >> engine & 1))
        if value >> engine & 1:
            break
        env.check(env.cycle - request < 100_000, f"engine {engine} not parked 100,000 cycles after the request")
        # back to back once the job has left, so the bound is measured to a few cycles
        if log.take(engine, tag, first) is None:
            await env.cycles(16)
    await host.wait_jobs([job] + behind)

    left = log.take(engine, tag, first)
    env.check(left is not None, f"engine {engine} never handed over the result of its tiled job")
    deadline = max(left, request) + PARK_BOUND
    late = [issued for issued, _, parked in reads if not parked and issued > deadline]
    env.check(not late, f"ENG_STATUS read at cycle {late[-1] if late else 0} shows engine {engine} unparked, the "
              f"tiled job left it at cycle {left}, so the bit was due by cycle {deadline}")
    early = [done for _, done, parked in reads if parked and done < left]
    env.check(not early, f"ENG_STATUS shows engine {engine} parked at cycle {early[0] if early else 0} while it held "
              f"its tiled job until cycle {left}")
    seen = reads[-1][1] - left

    env.check(job.entry["status"] == DEFS.ST_OK and job.entry["engine"] == engine,
              f"the tiled job completed {job.entry['status']:#x} on engine {job.entry['engine']}")
    for other in behind:
        env.check(other.entry["status"] == DEFS.ST_OK and other.entry["engine"] != engine,
                  f"a job behind the tiled job completed {other.entry['status']:#x} on engine "
                  f"{other.entry['engine']}, which was parked")
    for handed in held:
        env.check(any(where != engine for where in log.rebound(handed, request)),
                  f"tag {handed}, bound behind the tiled job on engine {engine}, was never bound to another engine")
    env.check(held, f"no job was bound behind the tiled job on engine {engine} when the park came")
    await host.write(DEFS.REG_ENG_PARK, 0)
    return request, left, seen, len(held)


@testcase(cycles=250_000)
async def test_park_backward_pass(env):
    rng = env.rng
    profiles = {0: dna_profile()}
    host, traffic, lite = await start(env, profiles, {0: (4, 4)})
    log = EngineLog(env)
    engine = rng.randrange(env.num_engines)
    watch = TileWatch(env, engine)
    figures = []

    # the top tile of a global job is kept, so the backward pass starts below it: in the recompute of the tile
    # below the kept tile, in the recompute of a middle tile and of tile 0, and in the group refill that comes
    # first in a job beyond the checkpoint store whose kept tile opens a group
    for size, tile_ends, wait in ((3, 0, (50, 400)), (4, 1, (50, 400)), (4, 2, (50, 400)), (33, 0, (1500, 3000))):
        job = tiled_job(host, rng, 0, size)
        env.check(job.tiles == size, f"the tiled job spans {job.tiles} tiles, {size} intended")
        state = {}

        async def trigger(first, tile_ends=tile_ends, wait=wait, state=state):
            await until(env, lambda: watch.after(watch.lasts, first) is not None, "the last forward step")
            last = watch.after(watch.lasts, first)
            await until(env, lambda: watch.after(watch.items, last) is not None, "the first recomputed item")
            recompute = watch.after(watch.items, last)
            await until(env, lambda: len(watch.between(watch.tile_ends, last, env.cycle)) >= tile_ends,
                        f"{tile_ends} recomputed tiles")
            await env.cycles(rng.randint(*wait))
            state.update(last=last, recompute=recompute)

        request, left, seen, held = await park_round(env, host, log, lite, watch, engine, job, trigger,
                                                     f"after {tile_ends} recomputed tiles")
        ends = watch.between(watch.pass_ends, state["last"], left)
        env.check(ends and ends[0] > request, f"the park at cycle {request} came after the backward pass ended")
        tiles = len(watch.between(watch.tile_ends, state["last"], request))
        env.check(tiles == tile_ends, f"the park came after {tiles} recomputed tiles, {tile_ends} intended")
        if size > 32:
            recent = watch.between(watch.items, request - 200, request)
            env.check(recent, f"engine {engine} took no stream item in the 200 cycles before the park in the refill")
        figures.append(f"tiles_{size}_{tile_ends}={left - request}+{seen}")
        env.log.info("park %d cycles after the first recomputed item, %d tiles recomputed: the job left engine %d "
                     "%d cycles after the request and ENG_STATUS showed it parked %d cycles later, %d jobs handed "
                     "back", request - state["recompute"], tiles, engine, left - request, seen, held)

    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    print("PARK_BACKWARD " + " ".join(figures))


@testcase(cycles=150_000)
async def test_park_at_rewind(env):
    rng = env.rng
    profiles = {0: dna_profile()}
    host, traffic, lite = await start(env, profiles, {0: (4, 4)})
    log = EngineLog(env)
    engine = rng.randrange(env.num_engines)
    watch = TileWatch(env, engine)
    inside = []
    offsets = []

    # the park write issued a few cycles apart across the end of the forward pass and the first rewind
    for delay in range(0, 48, 4):
        job = tiled_job(host, rng, 0, 2)
        env.check(job.tiles == 2, f"the tiled job spans {job.tiles} tiles")
        state = {}

        async def trigger(first, delay=delay, state=state):
            await until(env, lambda: watch.after(watch.lasts, first) is not None, "the last forward step")
            state["last"] = watch.after(watch.lasts, first)
            await env.cycles(delay)

        request, left, seen, held = await park_round(env, host, log, lite, watch, engine, job, trigger,
                                                     f"{delay} cycles after the forward pass")
        last = state["last"]
        recompute = watch.after(watch.items, last)
        env.check(recompute is not None and recompute < left, "the tiled job recomputed nothing")
        offsets.append(request - last)
        if request < recompute:
            inside.append(request - last)
        env.log.info("park %d cycles after the last forward step and %d before the first recomputed item: the job "
                     "left %d cycles after the request, ENG_STATUS %d cycles later, %d jobs handed back",
                     request - last, recompute - request, left - request, seen, held)

    env.check(len(inside) == len(offsets), f"parks {offsets} cycles after the last forward step, of which only "
              f"{inside} came before the first recomputed item")
    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")


def phase_triggers(env, watch, delay=0):
    rng = env.rng

    async def forward(first):
        delay = rng.randint(300, 1200)
        await until(env, lambda: env.cycle >= first + delay, "the forward pass")

    async def rewind(first):
        await until(env, lambda: watch.after(watch.lasts, first) is not None, "the last forward step")
        await env.cycles(delay)

    async def backward(first):
        await until(env, lambda: watch.after(watch.lasts, first) is not None, "the last forward step")
        last = watch.after(watch.lasts, first)
        await until(env, lambda: watch.after(watch.items, last) is not None, "the first recomputed item")
        await env.cycles(rng.randint(100, 600))

    # the kept top tile opens a group, so the backward pass starts with the refill of the group below
    async def refill(first):
        await until(env, lambda: watch.after(watch.lasts, first) is not None, "the last forward step")
        last = watch.after(watch.lasts, first)
        await until(env, lambda: watch.after(watch.items, last) is not None, "the first refill item")
        await env.cycles(rng.randint(1500, 3000))

    return {"forward": forward, "rewind": rewind, "backward": backward, "refill": refill}


def check_phase(env, watch, engine, phase, first, request):
    # where the request met the job, from what the band had done by then
    last = watch.after(watch.lasts, first)
    if last is not None and last > request:
        last = None
    items = watch.between(watch.items, last, request) if last is not None else []
    tiles = watch.between(watch.tile_ends, last, request) if last is not None else []
    ended = watch.between(watch.pass_ends, last, request) if last is not None else []
    seen = {"forward": last is None,
            "rewind": last is not None and not items,
            "backward": last is not None and bool(items) and not tiles and not ended,
            "refill": bool(items) and not tiles and not ended}[phase]
    env.check(seen, f"the request at cycle {request} missed the {phase} phase (last forward step {last}, "
              f"{len(items)} items and {len(tiles)} tile ends after it)")
    if phase in ("backward", "refill"):
        recent = watch.between(watch.items, request - 200, request)
        env.check(recent, f"engine {engine} took no stream item in the 200 cycles before the {phase} request")
    return request - last if last is not None else request - first


def read_text(log, job, since, request):
    text = []
    for cycle, addr in log.reads:
        for name, base, size in (("query", job.qaddr, job.qbytes), ("target", job.taddr, job.tbytes)):
            if cycle > since and base & ~127 <= addr < base + size:
                text.append(f"{cycle - request:+d} {name} byte {addr - base:+d}")
    return ", ".join(text)


async def kill_round(env, host, log, lite, traffic, watches, engines, phase, abort, delay=0):
    # a tiled job of queue 2 stopped in the given phase while a tiled job of queue 0 runs on an engine that is
    # parked and unparked around the request
    rng = env.rng
    all_engines = everyone(env)
    engine, other_engine = engines
    watch = watches[engine]
    tiles, other_tiles = {"refill": (33, 20), "rewind": (2, 3)}.get(phase, (3, 4))
    other = tiled_job(host, rng, 0, other_tiles)
    victim = tiled_job(host, rng, 2, tiles, isolate=True)
    env.check(victim.tiles == tiles, f"the victim spans {victim.tiles} tiles, {tiles} intended")
    victim.accept = (DEFS.ST_ABORTED,)
    await start_on(env, host, log, watches[other_engine], other_engine, other, all_engines)
    tag, first = await start_on(env, host, log, watch, engine, victim, all_engines)
    behind = short_job(host, rng, 0, cigar=True)
    await host.submit(behind)
    await wait_for(env, lambda: log.bound(engine, first), f"a job bound behind the victim on engine {engine}")

    await host.write(DEFS.REG_ENG_PARK, 1 << other_engine)
    status = await host.read(DEFS.REG_ENG_STATUS)
    env.check(not status >> other_engine & 1 and status >> 8 + other_engine & 1,
              f"ENG_STATUS reads {status:#x} with engine {other_engine} parked while it runs a tiled job")

    await phase_triggers(env, watch, delay)[phase](first)
    env.check(victim.entry is None and other.entry is None, f"a tiled job completed before the {phase} request")
    mark = env.cycle
    control = qreg(2, DEFS.QREG_CTRL)
    if abort:
        await host.abort_queue(2)
        request = lite_write(lite, control, mark)
    else:
        squashed, request, ack = await reset_queue(env, host, traffic, lite, 2)
        env.check(victim in squashed and victim.entry is None, "the reset did not squash the victim")
    offset = check_phase(env, watch, engine, phase, first, request)

    await wait_for(env, lambda: log.offer(engine, tag, request) is not None,
                   f"engine {engine} handing over the victim's result")
    offer = log.offer(engine, tag, request)
    await host.write(DEFS.REG_ENG_PARK, 0)
    env.check(offer - request <= ABORT_BOUND, f"engine {engine} offered the victim's result {offer - request} cycles "
              f"after the request in its {phase} phase, more than {ABORT_BOUND}")
    stepped = watch.between(watch.items, request + ABORT_BOUND, offer)
    env.check(not stepped, f"engine {engine} took a stream item for the victim at cycle "
              f"{stepped[0] if stepped else 0}, more than {ABORT_BOUND} cycles after the request")

    # reads issued after a refetch has returned are seen only a read latency later
    await until(env, lambda: env.cycle > request + ABORT_BOUND + 2 * env.port.read_latency + 100, "the reads")
    reads = log.reads_of(victim, request + ABORT_BOUND)
    if reads:
        last = watch.after(watch.lasts, first)
        env.log.info("reads of the victim by cycle after the request: %s",
                     read_text(log, victim, request - 200 if last is None else min(last, request), request))
    if not abort:
        after = log.reads_of(victim, ack)
        env.check(not after, f"a read of the victim's sequences issued at cycle {after[0] if after else 0}, after "
                  f"STATUS[3] cleared at cycle {ack}")
    env.check(not reads, f"a read of the victim's sequences issued at cycle {reads[0] if reads else 0}, more than "
              f"{ABORT_BOUND} cycles after the request at cycle {request}")
    env.port.forbidden.extend(victim.blocks)

    if abort:
        await host.wait_jobs([victim])
        env.check(victim.entry["status"] == DEFS.ST_ABORTED, f"the victim completed {victim.entry['status']:#x}")
    else:
        await host.set_ctrl(2, enable=True)
    await host.wait_jobs([behind, other])
    env.check(behind.entry["status"] == DEFS.ST_OK and behind.entry["engine"] == engine,
              f"the job behind the victim completed {behind.entry['status']:#x} on engine {behind.entry['engine']}")
    env.check(other.entry["status"] == DEFS.ST_OK and other.entry["engine"] == other_engine,
              f"the tiled job of queue 0 completed {other.entry['status']:#x} on engine {other.entry['engine']}")
    env.log.info("%s in the %s phase (%d cycles in): result offered after %d cycles", "abort" if abort else "reset",
                 phase, offset, offer - request)
    return f"{phase}_{offset}={offer - request}"


async def kill_rounds(env, abort, rounds):
    rng = env.rng
    profiles = {0: dna_profile()}
    host, traffic, lite = await start(env, profiles, {0: (4, 4), 2: (4, 4)})
    log = EngineLog(env)
    engines = rng.sample(range(env.num_engines), 2)
    watches = {engine: TileWatch(env, engine) for engine in engines}
    figures = []
    for phase, delay in rounds:
        figures.append(await kill_round(env, host, log, lite, traffic, watches, engines, phase, abort, delay))

    # the queue runs again
    again = [short_job(host, rng, 2, cigar=True), tiled_job(host, rng, 2, 2)]
    await host.run(again, batch=2)
    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    return figures


PHASES = [("forward", 0), ("backward", 0), ("refill", 0)]
# CTRL writes issued a few cycles apart across the end of the forward pass and the first rewind
REWINDS = [("rewind", delay) for delay in range(0, 48, 4)]


@testcase(cycles=200_000)
async def test_abort_tiled(env):
    figures = await kill_rounds(env, True, PHASES)
    print("ABORT_TILED " + " ".join(figures))


@testcase(cycles=200_000)
async def test_reset_tiled(env):
    figures = await kill_rounds(env, False, PHASES)
    print("RESET_TILED " + " ".join(figures))


@testcase(cycles=150_000)
async def test_abort_at_rewind(env):
    figures = await kill_rounds(env, True, REWINDS)
    print("ABORT_REWIND " + " ".join(figures))


@testcase(cycles=150_000)
async def test_reset_at_rewind(env):
    figures = await kill_rounds(env, False, REWINDS)
    print("RESET_REWIND " + " ".join(figures))
