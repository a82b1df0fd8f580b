from driver import GLOBAL, GO, LOCAL, SEMI, PROFILE_RESULTS, Host, dna_profile, mutate, random_dna
from env import DEFS, testcase
from test_backpressure import Holds, wait_until

MODES = (GLOBAL, SEMI, LOCAL)


class CommitHost(Host):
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


async def start(env, profiles, queues=(0,), **options):
    host = CommitHost(env)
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


def prof_result(value):
    return value & 1, (value >> 4) & 0xF, (value >> 8) & 0x7, value >> 16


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
