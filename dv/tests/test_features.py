import numpy as np

from driver import (GLOBAL, LOCAL, SEMI, Host, dna_profile, model_profile, mutate, qreg, random_dna)
from env import DEFS, ENTRY_BYTES, testcase


def protein_table(rng):
    table = np.array([[rng.randint(-4, 2) for _ in range(32)] for _ in range(32)])
    for symbol in range(32):
        table[symbol, symbol] = rng.randint(4, 11)
    return table


def extension_pair(rng, qlen, tlen, rate=0.05, alphabet=4):
    target = [rng.randrange(alphabet) for _ in range(tlen)]
    query = mutate(rng, target[:qlen], rate, alphabet)[:qlen]
    query += [rng.randrange(alphabet) for _ in range(qlen - len(query))]
    return query, target


def local_pair(rng, length, flank, rate=0.05):
    core = random_dna(rng, length)
    query = random_dna(rng, rng.randint(0, flank)) + core + random_dna(rng, rng.randint(0, flank))
    target = random_dna(rng, rng.randint(0, flank)) + mutate(rng, core, rate) + random_dna(rng, flank)
    return query, target


async def setup(env, profiles, queues=(0,), **options):
    host = Host(env)
    for slot, profile in profiles.items():
        await host.commit(slot, profile)
    for index in queues:
        await host.setup_queue(index, **options)
    return host


async def run_jobs(host, jobs, batch=3):
    await host.run(jobs, batch=batch)
    await host.finish()


@testcase(cycles=300_000)
async def test_semiglobal(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(), 1: dna_profile(3, -2, 2, 1, band_width=31)},
                       sq_log2=6, cq_log2=6)
    jobs = []
    for _ in range(40):
        query, target = extension_pair(rng, rng.randint(1, 200), rng.randint(1, 320), rng.choice((0.02, 0.1)))
        jobs.append(host.job(0, query, target, mode=SEMI, slot=rng.randrange(2)))
    await run_jobs(host, jobs)
    await host.check_cells()


@testcase(cycles=300_000)
async def test_local(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(), 2: dna_profile(1, -1, 1, 1, band_width=20)},
                       sq_log2=6, cq_log2=6)
    jobs = []
    for _ in range(36):
        query, target = local_pair(rng, rng.randint(1, 120), 60, rng.choice((0.0, 0.1)))
        jobs.append(host.job(0, query, target, mode=LOCAL, slot=rng.choice((0, 2))))
    jobs.append(host.job(0, [0] * 40, [1] * 50, mode=LOCAL))
    await run_jobs(host, jobs)
    zero = [job for job in jobs if job.query == [0] * 40]
    for job in zero:
        env.check(job.entry["score"] == 0 and job.entry["qend"] == 0 and job.entry["tend"] == 0,
                  "an unrelated local pair did not report an empty alignment")
    await host.check_cells()


@testcase(cycles=300_000)
async def test_zdrop(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(zdrop=30), 1: dna_profile(zdrop=1), 3: dna_profile(zdrop=200)},
                       sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(24):
        prefix = random_dna(rng, rng.randint(20, 120))
        query = prefix + random_dna(rng, rng.randint(50, 300))
        target = mutate(rng, prefix, 0.03) + random_dna(rng, rng.randint(50, 300))
        jobs.append(host.job(0, query, target, mode=rng.choice((SEMI, LOCAL)), slot=rng.choice((0, 1, 3))))
    await run_jobs(host, jobs)
    stopped = [job for job in jobs if job.entry["flags"] >> DEFS.FLAG_ZDROP & 1]
    env.check(stopped, "no job ended by Z-drop")
    await host.check_cells()


@testcase(cycles=300_000)
async def test_early_rejection(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(min_score=60), 1: dna_profile(min_score=-50),
                             2: dna_profile(min_score=10, zdrop=40)}, sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(30):
        length = rng.randint(20, 400)
        query = random_dna(rng, length)
        target = mutate(rng, query, 0.05) if rng.random() < 0.4 else random_dna(rng, rng.randint(20, 400))
        jobs.append(host.job(0, query, target, mode=rng.choice((GLOBAL, SEMI, LOCAL)), slot=rng.randrange(3)))
    await run_jobs(host, jobs)
    rejected = [job for job in jobs if job.entry["flags"] >> DEFS.FLAG_REJECTED & 1]
    below = [job for job in jobs if job.entry["status"] == DEFS.ST_BELOW_MIN]
    env.check(rejected and len(below) > len(rejected), "rejection and plain BELOW_MIN were not both seen")
    await host.check_cells()


@testcase(cycles=300_000)
async def test_cigar(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(), 4: dna_profile(2, -3, 5, 1, band_width=40)},
                       sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(30):
        query = random_dna(rng, rng.randint(1, 300), n_rate=0.02)
        target = mutate(rng, query, rng.choice((0.01, 0.1, 0.2)))
        jobs.append(host.job(0, query, target, slot=rng.choice((0, 4)), cigar=True))

    # too small for the alignment
    overflow = []
    for words in (1, 2, 3):
        query = random_dna(rng, 100)
        target = mutate(rng, query, 0.2)
        raddr = host.memory.alloc(64, align=4)
        job = host.job(0, query, target, cigar=True, raddr=raddr, rsize=4 * words + rng.randrange(4))
        job.writes_allowed = False
        overflow.append(job)
    await run_jobs(host, jobs + overflow)
    for job in overflow if env.build["traceback"] else ():
        env.check(job.entry["status"] == DEFS.ST_CIGAR_OVERFLOW,
                  f"a CIGAR of {job.entry['words']} words in {job.rsize} bytes completed "
                  f"{job.entry['status']:#x}")
    await host.check_cells()


@testcase(cycles=300_000)
async def test_cigar_modes(env):
    rng = env.rng
    table = protein_table(rng)
    host = await setup(env, {0: dna_profile(), 1: dna_profile(zdrop=30), 2: dna_profile(min_score=40),
                             3: dna_profile(adaptive=True, band_width=24),
                             4: model_profile.protein_profile(table, 11, 1)}, sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(30):
        slot = rng.randrange(5)
        mode = rng.choice((GLOBAL, SEMI, LOCAL))
        if slot == 4:
            query, target = extension_pair(rng, rng.randint(1, 150), rng.randint(1, 200), 0.1, 20)
        elif mode == LOCAL:
            query, target = local_pair(rng, rng.randint(1, 120), 60, 0.05)
        else:
            query, target = extension_pair(rng, rng.randint(1, 200), rng.randint(1, 260), 0.05)
        jobs.append(host.job(0, query, target, mode=mode, slot=slot, cigar=True, protein=slot == 4))
    jobs.append(host.job(0, [0] * 40, [1] * 50, mode=LOCAL, cigar=True))
    await run_jobs(host, jobs)
    await host.check_cells()


@testcase(cycles=300_000)
async def test_tiled_cigar(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, sq_log2=3, cq_log2=3)
    jobs = []
    for mode in (GLOBAL, SEMI, LOCAL, GLOBAL):
        query = random_dna(rng, rng.randint(600, 900))
        target = mutate(rng, query, 0.04)
        jobs.append(host.job(0, query, target, mode=mode, cigar=True))
    await run_jobs(host, jobs, batch=2)
    await host.check_cells()


@testcase(cycles=150_000)
async def test_cigar_write_error(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, sq_log2=3, cq_log2=3)
    jobs = []
    victims = []
    for index in range(6):
        query = random_dna(rng, rng.randint(20, 150))
        job = host.job(0, query, mutate(rng, query, 0.1), cigar=True)
        if index % 2:
            env.port.write_errors.append((job.raddr, job.raddr + job.rsize))
            job.accept = (DEFS.ST_WRITE_ERR,)
            victims.append(job)
        jobs.append(job)
    await run_jobs(host, jobs, batch=1)
    for job in victims:
        env.check(job.entry["status"] == DEFS.ST_WRITE_ERR, f"CIGAR write error completed "
                  f"{job.entry['status']:#x}")


@testcase(cycles=300_000)
async def test_adaptive_banding(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(adaptive=True, band_width=16),
                             1: dna_profile(adaptive=True), 2: dna_profile(band_width=16)},
                       sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(24):
        core = random_dna(rng, rng.randint(100, 300))
        cut = rng.randint(10, len(core) - 10)
        gap = rng.randint(5, 40)
        target = core[:cut] + random_dna(rng, gap) + core[cut:]
        query = mutate(rng, core, 0.02)
        if rng.random() < 0.5:
            query, target = target, query
        jobs.append(host.job(0, query, target, mode=rng.choice((GLOBAL, SEMI, LOCAL)), slot=rng.randrange(3)))
    await run_jobs(host, jobs)
    await host.check_cells()


@testcase(cycles=300_000)
async def test_protein(env):
    rng = env.rng
    table = protein_table(rng)
    profile = model_profile.protein_profile(table, 11, 1)
    host = await setup(env, {0: profile, 1: dna_profile()}, sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(24):
        alphabet = rng.choice((20, 32))
        query, target = extension_pair(rng, rng.randint(1, 200), rng.randint(1, 250), 0.1, alphabet)
        jobs.append(host.job(0, query, target, protein=True, mode=rng.choice((GLOBAL, SEMI, LOCAL))))
    query = random_dna(rng, 80)
    jobs.append(host.job(0, query, mutate(rng, query), slot=1))
    await run_jobs(host, jobs)
    await host.check_cells()


@testcase(cycles=600_000)
async def test_commit_under_traffic(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 1), sq_log2=5, cq_log2=5)

    # busy while running jobs pin the shadow copy
    long_jobs = []
    for _ in range(env.num_engines):
        query = random_dna(rng, 2500)
        long_jobs.append(host.job(0, query, mutate(rng, query, 0.05)))
    await host.run(long_jobs, batch=env.num_engines)
    await host.poll(DEFS.REG_PROF_PINS,
                    lambda value: (value & 0x3F) + (value >> 8 & 0x3F) == len(long_jobs))
    await host.commit(0, dna_profile(3, -3, 3, 1))
    shadow = 1 - (await host.read(DEFS.REG_PROF_SLOT) >> 16 & 1)
    pins = await host.read(DEFS.REG_PROF_PINS) >> 8 * shadow & 0x3F
    env.check(pins == env.num_engines, f"{pins} pins on the shadow copy with every long job bound")
    await host.commit(0, dna_profile(1, -1, 1, 1), expect="BUSY")
    await host.wait_jobs(long_jobs)
    await env.cycles(200)
    await host.commit(0, dna_profile(1, -1, 1, 1))
    for job in long_jobs:
        env.check(job.entry["gen"] == 1, f"a job bound before the swap reports generation {job.entry['gen']}")

    # commits racing a stream of jobs
    async def feed(index):
        for _ in range(40):
            query = random_dna(rng, rng.randint(1, 250))
            await host.submit(host.job(index, query, mutate(rng, query, 0.1), slot=0))
            await env.cycles(rng.randrange(150))

    feeders = [host.spawn(feed(index)) for index in (0, 1)]
    commits = 0
    while not all(feeder.done() for feeder in feeders):
        profile = dna_profile(rng.randint(1, 4), -rng.randint(1, 5), rng.randint(0, 6), rng.randint(1, 3),
                              band_width=rng.choice((64, 48, 32)))
        await host.start_commit(0, profile)
        result, slot, gen = await host.wait_commit()
        if result == DEFS.PRES_DONE:
            env.check(gen == host.active_gen[0] % 0xFFFF + 1, f"commit made generation {gen} active")
            host.activate(0, gen, profile)
            commits += 1
        else:
            env.check(result == DEFS.PRES_BUSY, f"commit under traffic ended with result {result}")
        await env.cycles(rng.randrange(400))
    await host.finish()
    env.check(commits >= 3, f"only {commits} commits succeeded under traffic")
    pins = [await host.read(DEFS.REG_PROF_PINS + 4 * slot) for slot in range(DEFS.NUM_SLOTS)]
    env.check(not any(pins), f"pins left after every job completed: {pins}")


@testcase(cycles=300_000)
async def test_park(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, sq_log2=5, cq_log2=5)
    parked = 0b0011 if env.num_engines > 2 else 0b01
    await host.park(parked)
    jobs = []
    for _ in range(16):
        query = random_dna(rng, rng.randint(50, 300))
        jobs.append(host.job(0, query, mutate(rng, query)))
    await host.run(jobs, batch=4)
    await host.wait_idle()
    engines = {job.entry["engine"] for job in jobs}
    env.check(not engines & {engine for engine in range(4) if parked >> engine & 1},
              f"parked engines ran jobs: {sorted(engines)}")

    # park while jobs wait for engines
    await host.park(0)
    jobs = []
    for _ in range(20):
        query = random_dna(rng, rng.randint(200, 600))
        jobs.append(host.job(0, query, mutate(rng, query)))
    await host.run(jobs, batch=20)
    await env.cycles(rng.randint(50, 400))
    others = (1 << env.num_engines) - 2
    await host.park(others)
    jobs = []
    for _ in range(8):
        query = random_dna(rng, rng.randint(20, 100))
        jobs.append(host.job(0, query, mutate(rng, query)))
    await host.run(jobs, batch=8)
    await host.wait_idle()
    engines = sorted({job.entry["engine"] for job in jobs})
    env.check(engines == [0], f"jobs fetched after the park ran on engines {engines}")

    await host.park(0)
    query = random_dna(rng, 100)
    last = host.job(0, query, mutate(rng, query))
    await host.submit(last)
    await host.finish()
    env.check(last.entry["engine"] == 0, f"with every engine free a job ran on engine {last.entry['engine']}")


@testcase(cycles=300_000)
async def test_queue_abort(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 1), sq_log2=5, cq_log2=5)
    victims = []
    others = []
    for _ in range(24):
        query = random_dna(rng, rng.randint(200, 800))
        job = host.job(1, query, mutate(rng, query))
        job.accept = (DEFS.ST_ABORTED,)
        victims.append(job)
        query = random_dna(rng, rng.randint(20, 200))
        others.append(host.job(0, query, mutate(rng, query)))
    await host.run(victims, batch=24)
    await host.run(others, batch=6)
    await env.cycles(rng.randint(200, 1500))
    await host.abort_queue(1)
    await host.finish()
    aborted = [job for job in victims if job.entry["status"] == DEFS.ST_ABORTED]
    env.check(aborted, "abort ended no job")
    env.check(all(job.entry["status"] == DEFS.ST_OK for job in others), "abort touched another queue")


@testcase(cycles=300_000)
async def test_queue_reset(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 2), sq_log2=5, cq_log2=4)
    victims = []
    others = []
    for _ in range(20):
        query = random_dna(rng, rng.randint(100, 700))
        victims.append(host.job(2, query, mutate(rng, query)))
        query = random_dna(rng, rng.randint(20, 200))
        others.append(host.job(0, query, mutate(rng, query)))
    await host.run(victims, batch=20)
    await host.run(others, batch=5)
    await env.cycles(rng.randint(200, 1500))
    squashed = await host.reset_queue(2)
    env.log.info("queue reset squashed %d jobs", len(squashed))
    await host.write_queue(2, DEFS.QREG_SIZE, 5 | 4 << 8)
    await host.set_ctrl(2, enable=True)
    again = []
    for _ in range(12):
        query = random_dna(rng, rng.randint(20, 200))
        again.append(host.job(2, query, mutate(rng, query)))
    await host.run(again, batch=3)
    await host.finish()
    pins = await host.read(DEFS.REG_PROF_PINS)
    env.check(pins == 0, f"PROF_PINS[0] reads {pins:#x} after the queue reset")


@testcase(cycles=200_000)
async def test_drain(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, sq_log2=6, cq_log2=6)
    jobs = []
    for _ in range(40):
        query = random_dna(rng, rng.randint(100, 400))
        jobs.append(host.job(0, query, mutate(rng, query)))
    await host.run(jobs, batch=40)
    await env.cycles(rng.randint(100, 800))
    await host.set_ctrl(0, enable=True, drain=True)

    # descriptors already asked for may still land after the drain, the in-flight count covers them
    in_flight = (await host.queue_status(0)) >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F
    done = sum(1 for job in jobs if job.entry is not None)
    await host.poll(qreg(0, DEFS.QREG_STATUS), lambda value: value >> DEFS.QSTAT_IDLE & 1)
    head = await host.read_queue(0, DEFS.QREG_SQ_HEAD)
    finished = sum(1 for job in jobs if job.entry is not None)
    env.check(head <= done + in_flight, f"SQ_HEAD reached {head} while draining, {done} jobs were done and "
              f"{in_flight} in flight when the drain was set")
    env.check(finished == head, f"{finished} jobs done when the drained queue went idle at SQ_HEAD {head}")
    env.check(finished < len(jobs), "drain came after every job")
    await env.cycles(500)
    env.check(await host.read_queue(0, DEFS.QREG_SQ_HEAD) == head, "SQ_HEAD moved on an idle drained queue")
    await host.set_ctrl(0, enable=True)
    await host.finish()


@testcase(cycles=200_000, backpressure=0.0, jitter=0)
async def test_interrupt_coalescing(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 5), sq_log2=4, cq_log2=4)
    await host.write(DEFS.REG_IRQ_STATUS, 0x7FF)
    await host.write(DEFS.REG_IRQ_ENABLE, 1 | 1 << 5)
    await host.write_queue(0, DEFS.QREG_COAL, 3)

    async def one(index):
        query = random_dna(rng, rng.randint(10, 60))
        job = await host.submit(host.job(index, query, mutate(rng, query)))
        await job.done.wait()
        await env.cycles(env.port.write_latency + 20)
        return job

    for count in (1, 2):
        await one(0)
        status = await host.read(DEFS.REG_IRQ_STATUS)
        env.check(status == 0, f"IRQ_STATUS reads {status:#x} after {count} of 3 completions")
    await one(0)
    status = await host.read(DEFS.REG_IRQ_STATUS)
    env.check(status == 1, f"IRQ_STATUS reads {status:#x} after 3 of 3 completions")
    env.check(int(env.dut.irq.value) == 1, "irq low with an enabled cause set")
    await host.write(DEFS.REG_IRQ_STATUS, 1)
    await env.cycles(2)
    env.check(int(env.dut.irq.value) == 0, "irq high after the cause was cleared")

    # timer
    timer = 700
    await host.write_queue(5, DEFS.QREG_COAL, 200 | timer << 8)
    env.watch_irq = True
    job = await one(5)
    while not env.irq_cycles:
        await env.cycles(16)
    delay = env.irq_cycles[0] - job.entry_cycle
    env.check(timer <= delay <= timer + env.port.write_latency + 40,
              f"timer cause after {delay} cycles for a {timer}-cycle timer")
    count = await host.read_queue(5, DEFS.QREG_COUNT)
    env.check(count == 1, f"COUNT reads {count} after one completion")
    await host.write(DEFS.REG_IRQ_STATUS, 1 << 5)

    # threshold 0 counts as 1
    await host.write_queue(0, DEFS.QREG_COAL, 0)
    await one(0)
    status = await host.read(DEFS.REG_IRQ_STATUS)
    env.check(status == 1, f"IRQ_STATUS reads {status:#x} with threshold 0")
    await host.finish()


@testcase(cycles=200_000)
async def test_fatal_queue(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 2), sq_log2=4, cq_log2=4)
    queue = host.queues[2]
    env.port.write_errors.append((queue.cq_base, queue.cq_base + ENTRY_BYTES))
    await host.write(DEFS.REG_IRQ_ENABLE, 1 << DEFS.IRQ_FATAL)
    jobs = []
    for _ in range(6):
        query = random_dna(rng, rng.randint(300, 500))
        jobs.append(host.job(2, query, mutate(rng, query)))
    await host.run(jobs[:3], batch=3)
    await host.poll(qreg(2, DEFS.QREG_STATUS), lambda value: value >> DEFS.QSTAT_FATAL & 1)
    status = await host.read(DEFS.REG_IRQ_STATUS)
    env.check(status >> DEFS.IRQ_FATAL & 1, f"IRQ_STATUS reads {status:#x} with a fatal queue")
    head = await host.read_queue(2, DEFS.QREG_SQ_HEAD)
    await host.run(jobs[3:], batch=3)
    await env.cycles(2000)
    env.check(await host.read_queue(2, DEFS.QREG_SQ_HEAD) == head, "a fatal queue kept fetching")
    env.port.write_errors.clear()
    await host.reset_queue(2)
    await host.set_ctrl(2, enable=True)
    status = await host.queue_status(2)
    env.check(not status >> DEFS.QSTAT_FATAL & 1, "queue reset left the fatal bit set")
    query = random_dna(rng, 100)
    await host.submit(host.job(2, query, mutate(rng, query)))
    await host.finish()


@testcase(cycles=900_000, read_latency=200, write_latency=200, backpressure=0.1)
async def test_throughput(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 1, 2, 3), sq_log2=6, cq_log2=6)
    lite = env.watch_lite()
    pairs = [extension_pair(rng, 250, 400, 0.05) for _ in range(40)]
    placed = [host.job(0, query, target, mode=SEMI, cigar=True) for query, target in pairs]
    jobs = []
    for index in range(400):
        first = placed[index % len(placed)]
        jobs.append(host.job(index % 4, first.query, first.target, mode=SEMI, cigar=True, like=first))

    async def feed(index):
        await host.run([job for job in jobs if job.queue == index], batch=8)

    start = env.cycle
    feeders = [host.spawn(feed(index)) for index in range(4)]
    for feeder in feeders:
        await feeder
    await host.wait_idle()
    doorbells = {qreg(index, DEFS.QREG_SQ_TAIL) for index in range(4)}
    first = min(cycle for cycle, addr, _ in lite.writes if cycle >= start and addr in doorbells)
    last = max(job.entry_cycle for job in jobs)
    cycles = last - first
    cells = await host.check_cells()
    peak = env.num_cells * env.num_engines
    fraction = cells / (cycles * peak)
    line = f"THROUGHPUT cell_updates={cells} cycles={cycles} fraction_of_peak={fraction:.3f} target=0.80"
    print(line)
    await host.finish()
    env.check(fraction >= 0.80, f"throughput {fraction:.3f} of peak")
