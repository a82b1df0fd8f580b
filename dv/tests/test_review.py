import numpy as np

from driver import (GLOBAL, LOCAL, SEMI, GO, PROFILE_RESULTS, Host, dna_profile, model_align, model_checks,
                    model_profile, mutate, race_logic_profile, random_dna)
from env import BEAT_BYTES, DEFS, testcase

MODES = (GLOBAL, SEMI, LOCAL)
MODE_NAMES = {GLOBAL: "global", SEMI: "semi-global", LOCAL: "local"}
REJECTED = 1 << DEFS.FLAG_REJECTED
CLIPPED = 1 << DEFS.FLAG_CLIPPED
ZDROP = 1 << DEFS.FLAG_ZDROP
PARK_SLACK = 32
COMMITS = 200
PINNED_REFUSALS = 12
REFUSALS_PER_JOB = 3
UNPARK_WINDOW = 64
NEG = float("-inf")


class ReviewHost(Host):
    # a job may report the generation of a commit before the host has read the commit's result,
    # so that generation is taken as active from the first completion that carries it
    def __init__(self, env):
        super().__init__(env)
        self.commit_pending = None
        self.commit_results = {}

    def complete(self, queue, entry):
        if self.commit_pending is not None:
            slot, gen, profile = self.commit_pending
            job = self.match(queue, entry)
            if job is not None and job.slot == slot and entry["gen"] == gen and self.active_gen[slot] != gen:
                self.activate(slot, gen, profile)
        super().complete(queue, entry)

    async def tracked_commit(self, slot, profile):
        gen = self.active_gen[slot] % 0xFFFF + 1
        self.commit_pending = (slot, gen, profile)
        await self.start_commit(slot, profile)
        result, result_slot, result_gen = await self.wait_commit()
        self.commit_pending = None
        name = PROFILE_RESULTS.get(result, str(result))
        self.commit_results[name] = self.commit_results.get(name, 0) + 1
        self.env.check(result_slot == slot, f"commit to slot {slot} reported slot {result_slot}")
        if name == "DONE":
            self.env.check(result_gen == gen, f"commit to slot {slot} made generation {result_gen} active, "
                           f"expected {gen}")
            if self.active_gen[slot] != gen:
                self.activate(slot, gen, profile)
        else:
            self.env.check(self.active_gen[slot] != gen, f"a job of slot {slot} pinned generation {gen}, "
                           f"which the commit never made active (it ended {name})")
        return name

    async def copies(self, slot):
        state = await self.read(DEFS.REG_PROF_SLOT + 4 * slot)
        pins = await self.read(DEFS.REG_PROF_PINS + 4 * slot)
        active = state >> 16 & 1
        counts = (pins & 0x3F, pins >> 8 & 0x3F)
        return state & 0xFFFF, counts[active], counts[1 - active]


def protein_table(rng):
    table = np.array([[rng.randint(-4, 2) for _ in range(32)] for _ in range(32)])
    for symbol in range(32):
        table[symbol, symbol] = rng.randint(4, 11)
    return table


def band_run(job, profile):
    return model_align.align(job.query, job.target, profile, job.mode, protein=job.protein, trace=True)


def banded_score(query, target, profile, mode, tops):
    # the recurrence over the cells of the band only, walked by anti-diagonal
    n, m, w = len(query), len(target), profile.band_width
    table = np.asarray(profile.table).tolist()
    first = profile.gap_open + profile.gap_extend
    extend = profile.gap_extend
    local = mode == LOCAL
    h, ins, dele = {(-1, -1): 0}, {}, {}
    for step in range(-1, n + m - 1):
        for k in range(w):
            i = tops[step] + k
            j = step - i
            if not (-1 <= i < n and -1 <= j < m):
                continue
            gap_i = max(h.get((i - 1, j), NEG) - first, ins.get((i - 1, j), NEG) - extend)
            gap_d = max(h.get((i, j - 1), NEG) - first, dele.get((i, j - 1), NEG) - extend)
            diagonal = NEG
            if i >= 0 and j >= 0:
                diagonal = h.get((i - 1, j - 1), NEG) + table[query[i]][target[j]]
            value = max(diagonal, gap_i, gap_d)
            if local:
                value = max(value, 0)
            if value > NEG:
                h[(i, j)] = value
            if gap_i > NEG:
                ins[(i, j)] = gap_i
            if gap_d > NEG:
                dele[(i, j)] = gap_d
    if mode == GLOBAL:
        return h.get((n - 1, m - 1))
    if mode == SEMI:
        row = [h[(n - 1, j)] for j in range(m) if (n - 1, j) in h]
        return max(row) if row else None
    return max([0] + [value for (i, j), value in h.items() if i >= 0 and j >= 0])


def rejection_bounds(result, profile, n, m, protein=False):
    # R(t) and the best matrix value up to t, from the model's step trace
    symbols = 32 if protein else 5
    smax = max(int(np.asarray(profile.table)[:symbols, :symbols].max()), 0)
    bounds, best = {}, {}
    running = None
    for entry in result.trace:
        step = entry["step"]
        if step < 0:
            continue
        values = entry["H"][entry["matrix"]]
        if len(values):
            peak = int(values.max())
            bounds[step] = peak + smax * ((n + m - 2 - step) // 2)
            running = peak if running is None else max(running, peak)
        else:
            bounds[step] = None
        best[step] = running
    return bounds, best


def check_invariants(env, job, profile, stats):
    # band recomputation, banded against unbanded where the band holds an optimal path, and lcs
    entry = job.entry
    if entry["status"] not in (DEFS.ST_OK, DEFS.ST_BELOW_MIN) or entry["flags"]:
        return
    if job.mode != GLOBAL and profile.zdrop:
        return
    result = band_run(job, profile)
    if result.last_step != len(job.query) + len(job.target) - 2:
        return
    tops = {step["step"]: step["i0"] for step in result.trace}
    banded = banded_score(job.query, job.target, profile, job.mode, tops)
    label = f"{len(job.query)}x{len(job.target)} {MODE_NAMES[job.mode]}"
    env.check(banded == entry["score"],
              f"{label} scored {entry['score']}, the band recurrence gives {banded}")
    unbanded = model_checks.gotoh(job.query, job.target, profile, job.mode)[0]
    env.check(banded <= unbanded, f"{label} band score {banded} above the unbanded optimum {unbanded}")
    if banded == unbanded:
        stats["held"] = stats.get("held", 0) + 1
    else:
        stats["missed"] = stats.get("missed", 0) + 1
    if job.mode == GLOBAL and profile is stats.get("race_logic"):
        lcs = model_checks.lcs(job.query, job.target) - len(job.query) - len(job.target)
        env.check(unbanded == lcs, f"{label} unbanded score {unbanded}, lcs gives {lcs}")
        if banded == unbanded:
            stats["lcs"] = stats.get("lcs", 0) + 1


async def start(env, profiles, queues=(0,), **options):
    host = ReviewHost(env)
    for slot, profile in profiles.items():
        await host.commit(slot, profile)
    for index in queues:
        await host.setup_queue(index, **options)
    return host


async def finish(env, host, jobs):
    await host.finish()
    env.check(all(job.entry is not None for job in jobs), "a descriptor got no completion")
    env.check(len(host.completed) == len(jobs),
              f"{len(host.completed)} completions for {len(jobs)} descriptors")
    await host.check_cells()


@testcase(cycles=60_000)
async def test_rejection_two_steps(env):
    rng = env.rng
    profile = dna_profile(match=1, mismatch=-4, gap_open=6, gap_extend=1, min_score=95)
    host = await start(env, {0: profile})
    jobs = []
    for _ in range(3):
        sequence = random_dna(rng, 100)
        for mode in (GLOBAL, SEMI):
            jobs.append(host.job(0, sequence, sequence, mode=mode))

    # step 1 holds only gap cells, so a single-step bound would already fail there
    bounds, _ = rejection_bounds(band_run(jobs[0], profile), profile, 100, 100)
    env.check(bounds[1] < profile.min_score <= bounds[0], f"bounds R(0) {bounds[0]} and R(1) {bounds[1]} do "
              f"not straddle the minimum {profile.min_score}")

    await host.run(jobs, batch=2)
    await finish(env, host, jobs)
    stats = {}
    for job in jobs:
        entry = job.entry
        env.check((entry["status"], entry["score"], entry["flags"]) == (DEFS.ST_OK, 100, 0),
                  f"identical {MODE_NAMES[job.mode]} pair completed status {entry['status']:#x} score "
                  f"{entry['score']} flags {entry['flags']:#x}")
        check_invariants(env, job, profile, stats)
    env.check(stats.get("held") == len(jobs), f"band held the optimal path in {stats.get('held')} jobs")


@testcase(cycles=80_000)
async def test_rejection_after_qualifying(env):
    rng = env.rng
    profile = dna_profile(min_score=100)
    host = await start(env, {0: profile}, sq_log2=4, cq_log2=4)
    qualifying = []
    for _ in range(3):
        core = random_dna(rng, 100)
        qualifying.append(host.job(0, core, core + random_dna(rng, 300), mode=SEMI))
        qualifying.append(host.job(0, core + random_dna(rng, 100), core + random_dna(rng, 300), mode=LOCAL))
        flanked = random_dna(rng, 20) + core + random_dna(rng, 280)
        qualifying.append(host.job(0, random_dna(rng, 20) + core, flanked, mode=LOCAL))

    # unrelated pairs under the same profile are still rejected
    unrelated = [host.job(0, random_dna(rng, 150), random_dna(rng, 300), mode=mode) for mode in (SEMI, LOCAL)]

    # each qualifying job has two failing bounds after its best cell reached the minimum
    for job in qualifying:
        result = band_run(job, profile)
        bounds, best = rejection_bounds(result, profile, len(job.query), len(job.target))
        late = [step for step in range(1, result.last_step)
                if best[step] is not None and best[step] >= profile.min_score
                and bounds[step] is not None and bounds[step - 1] is not None
                and bounds[step] < profile.min_score and bounds[step - 1] < profile.min_score]
        env.check(late, f"{MODE_NAMES[job.mode]} job never has two failing bounds after it qualified")

    jobs = qualifying + unrelated
    await host.run(jobs, batch=3)
    await finish(env, host, jobs)
    for job in qualifying:
        entry = job.entry
        env.check(entry["status"] == DEFS.ST_OK and not entry["flags"] & REJECTED and entry["score"] >= 200,
                  f"{MODE_NAMES[job.mode]} job that qualified early completed status {entry['status']:#x} "
                  f"score {entry['score']} flags {entry['flags']:#x}")
    for job in unrelated:
        env.check(job.entry["flags"] & REJECTED, f"unrelated {MODE_NAMES[job.mode]} pair was not rejected")


@testcase(cycles=60_000)
async def test_zdrop_read_end(env):
    rng = env.rng
    profile = dna_profile(match=2, mismatch=-4, gap_open=4, gap_extend=2, band_width=64, zdrop=40)
    host = await start(env, {0: profile})
    reads = []
    for _ in range(3):
        # the adapter differs from every target symbol it can meet
        target = random_dna(rng, 220) + [rng.choice((0, 2)) for _ in range(180)]
        query = target[:220] + [rng.choice((1, 3)) for _ in range(30)]
        reads.append(host.job(0, query, target, mode=SEMI))
    others = []
    for _ in range(3):
        target = random_dna(rng, 400)
        others.append(host.job(0, target[:220] + random_dna(rng, 30), target, mode=SEMI))

    for job in reads:
        result = band_run(job, profile)
        touched = [step["step"] for step in result.trace if step["i0"] + profile.band_width - 1 >= 249]
        env.check(result.score == 440 and result.flags == CLIPPED | ZDROP and touched
                  and touched[0] < result.last_step,
                  f"the model gives {result.score} flags {result.flags:#x} for the read, ending at step "
                  f"{result.last_step}")

    jobs = reads + others
    await host.run(jobs, batch=2)
    await finish(env, host, jobs)
    for job in reads:
        entry = job.entry
        env.check((entry["score"], entry["qend"], entry["tend"]) == (440, 220, 220)
                  and entry["flags"] & CLIPPED, f"read with adapter completed score {entry['score']} end "
                  f"({entry['qend']}, {entry['tend']}) flags {entry['flags']:#x}")


@testcase(cycles=150_000)
async def test_corner_lengths(env):
    rng = env.rng
    dna = dna_profile()
    race_logic = race_logic_profile()
    protein = model_profile.protein_profile(protein_table(rng), 11, 1)
    host = await start(env, {0: dna, 1: race_logic, 2: protein}, sq_log2=5, cq_log2=5)
    slots = {0: dna, 1: race_logic, 2: protein}
    jobs = []
    for qlen in (1, 65, 129, 193):
        for tlen in (1, 64, 65, 400):
            base = random_dna(rng, max(qlen, tlen))
            query = mutate(rng, base, 0.05)[:qlen]
            query += random_dna(rng, qlen - len(query))
            target = mutate(rng, base, 0.05)[:tlen]
            target += random_dna(rng, tlen - len(target))
            for mode in MODES:
                jobs.append(host.job(0, query, target, mode=mode))
            jobs.append(host.job(0, query, target, mode=GLOBAL, slot=1))
    for tlen in (1, 64, 65, 400):
        target = [rng.randrange(32) for _ in range(tlen)]
        for mode in MODES:
            query = [rng.choice(target)] if mode != GLOBAL else [rng.randrange(32)]
            jobs.append(host.job(0, query, target, mode=mode, slot=2, protein=True))
    rng.shuffle(jobs)
    await host.run(jobs, batch=4)
    await finish(env, host, jobs)

    stats = {"race_logic": race_logic}
    for job in jobs:
        check_invariants(env, job, slots[job.slot], stats)
    env.log.info("band held the optimal path in %d jobs and missed it in %d, %d lcs checks",
                 stats.get("held", 0), stats.get("missed", 0), stats.get("lcs", 0))
    single = [job for job in jobs if len(job.query) == 1 or len(job.target) == 1]
    env.check(stats.get("held", 0) >= len(single), "the band missed the optimal path of a one-symbol job")


@testcase(cycles=150_000)
async def test_commit_pinned_slot(env):
    rng = env.rng
    slot = 3
    images = [dna_profile(), dna_profile(3, -3, 3, 1), dna_profile(1, -2, 2, 1)]
    host = await start(env, {slot: images[0], 0: dna_profile(1, -1, 1, 1)}, queues=(0, 1), sq_log2=5,
                       cq_log2=5)
    long_count = max(1, env.num_engines // 2)

    def short_jobs(count, queue):
        jobs = []
        for _ in range(count):
            query = random_dna(rng, rng.randint(1, 150))
            jobs.append(host.job(queue, query, mutate(rng, query, 0.1), slot=rng.choice((slot, slot, 0)),
                                 mode=rng.choice(MODES)))
        return jobs

    # generation 1, pinned by long jobs
    early = short_jobs(6, 1)
    await host.run(early, batch=3)
    await host.wait_jobs(early)

    # one long job per engine from engine 0 up, each started before the next is sent, because a lane
    # with room takes a second job behind its first
    everyone = (1 << env.num_engines) - 1
    long_jobs = []
    for engine in range(long_count):
        await host.write(DEFS.REG_ENG_PARK, everyone & ~(1 << engine))
        query = random_dna(rng, 3000)
        long_jobs.append(await host.submit(host.job(0, query, mutate(rng, query, 0.05), slot=slot)))
        await host.poll(DEFS.REG_ENG_STATUS, lambda value: value >> 8 + engine & 1)
        await env.cycles(600)
    await host.write(DEFS.REG_ENG_PARK, (1 << long_count) - 1)
    _, pins, _ = await host.copies(slot)
    env.check(pins == long_count, f"{pins} pins on slot {slot} with {long_count} long jobs running")

    # generation 2 leaves generation 1 in the shadow copy, still pinned
    await host.commit(slot, images[1])
    gen, active_pins, shadow_pins = await host.copies(slot)
    env.check((gen, shadow_pins) == (2, long_count), f"slot {slot} at generation {gen} with {shadow_pins} "
              f"pins on the shadow copy, expected generation 2 and {long_count}")

    # refused at once, and the image is never read
    image = images[2].to_image()
    addr = host.memory.alloc(len(image), align=64)
    host.memory.write(addr, image)
    env.port.forbidden.append((addr & ~127, addr + len(image)))
    await host.write(DEFS.REG_PROF_ADDR_LO, addr)
    await host.write(DEFS.REG_PROF_ADDR_HI, addr >> 32)
    await host.write(DEFS.REG_PROF_CMD, GO | slot)
    status = await host.read(DEFS.REG_PROF_STATUS)
    env.check(not status & 1 and (status >> 4 & 0xF, status >> 8 & 7) == (DEFS.PRES_BUSY, slot),
              f"PROF_STATUS reads {status:#x} right after a commit to a slot with a pinned shadow copy")
    state = await host.read(DEFS.REG_PROF_SLOT + 4 * slot)
    env.check(state & 0xFFFF == 2 and not state >> 17 & 1, f"PROF_SLOT[{slot}] reads {state:#x} after the "
              "refused commit")

    # traffic keeps running on the free engines, under generation 2
    during = short_jobs(12, 1)
    await host.run(during, batch=3)
    await host.wait_jobs(during)
    running = sum(1 for job in long_jobs if job.entry is None)
    env.check(running == long_count,
              f"only {running} of {long_count} long jobs still ran when the short jobs had finished")

    # once the pins drain the slot takes a commit again
    await host.wait_jobs(long_jobs)
    await host.poll(DEFS.REG_PROF_PINS + 4 * slot, lambda value: value == 0)
    await host.park(0)
    env.port.forbidden.clear()
    await host.commit(slot, images[2])
    late = short_jobs(8, 0)
    await host.run(late, batch=4)
    await finish(env, host, early + long_jobs + during + late)

    for group, gen in ((early, 1), (long_jobs, 1), (during, 2), (late, 3)):
        for job in group:
            expected = gen if job.slot == slot else 1
            env.check(job.entry["gen"] == expected, f"a slot {job.slot} job reports generation "
                      f"{job.entry['gen']}, expected {expected}")
    pins = [await host.read(DEFS.REG_PROF_PINS + 4 * index) for index in range(DEFS.NUM_SLOTS)]
    env.check(not any(pins), f"pins left after every job completed: {pins}")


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
    host = ReviewHost(env)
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
