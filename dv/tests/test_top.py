import cocotb

from driver import (GLOBAL, GO, Host, dna_profile, model_align, model_checks, model_profile, model_seq,
                    mutate, qreg, race_logic_profile, random_dna)
from env import DEFS, DESC_BYTES, testcase

WORKED_QUERY = "ACTGAGA"
WORKED_TARGET = "GATTCGA"
WORKED_SCORE = -10


def build_word(env):
    build = env.build
    return (int(build["traceback"]) | int(build["protein"]) << 1 | int(build["adaptive"]) << 2
            | env.num_engines << 8 | env.num_cells << 16)


# release 1.1, as the register map states
VERSION = 0x0001_0002


def reset_values(env):
    values = {
        DEFS.REG_VERSION: VERSION,
        DEFS.REG_BUILD: build_word(env),
        DEFS.REG_IRQ_STATUS: 0,
        DEFS.REG_IRQ_ENABLE: 0,
        DEFS.REG_PROF_ADDR_LO: 0,
        DEFS.REG_PROF_ADDR_HI: 0,
        DEFS.REG_PROF_STATUS: 0,
        DEFS.REG_ENG_PARK: 0,
        DEFS.REG_ENG_STATUS: 0,
        DEFS.REG_CELLS_LO: 0,
        DEFS.REG_CELLS_HI: 0,
    }
    for slot in range(DEFS.NUM_SLOTS):
        values[DEFS.REG_PROF_SLOT + 4 * slot] = 0
        values[DEFS.REG_PROF_PINS + 4 * slot] = 0
    for queue in range(DEFS.NUM_QUEUES):
        for offset in (DEFS.QREG_SQ_BASE_LO, DEFS.QREG_SQ_BASE_HI, DEFS.QREG_CQ_BASE_LO,
                       DEFS.QREG_CQ_BASE_HI, DEFS.QREG_SIZE, DEFS.QREG_SQ_TAIL, DEFS.QREG_SQ_HEAD,
                       DEFS.QREG_CQ_HEAD, DEFS.QREG_CTRL, DEFS.QREG_COAL, DEFS.QREG_COUNT):
            values[qreg(queue, offset)] = 0
        values[qreg(queue, DEFS.QREG_CQ_TAIL)] = 1 << 31
        values[qreg(queue, DEFS.QREG_STATUS)] = 1 << DEFS.QSTAT_IDLE
    for offset in (0x008, 0x00C, 0x018, 0x01C, 0x080, 0x0FC, 0x134, 0x13C, 0x300, 0x7F0, 0xFFC):
        values[offset] = 0
    return values


async def check_reset_values(env, host):
    for offset, expected in reset_values(env).items():
        seen = await host.read(offset)
        env.check(seen == expected, f"register {offset:#05x} reads {seen:#x} after reset, expected "
                  f"{expected:#x}")


async def single_queue(env, profile=None, slot=0, **options):
    host = Host(env)
    await host.commit(slot, profile or dna_profile())
    await host.setup_queue(0, **options)
    return host


@testcase(cycles=60_000)
async def test_registers(env):
    host = Host(env)
    await check_reset_values(env, host)

    masks = {
        DEFS.REG_IRQ_ENABLE: 0x7FF,
        DEFS.REG_PROF_ADDR_LO: 0xFFFFFFFF,
        DEFS.REG_PROF_ADDR_HI: 0xFFFFFFFF,
    }
    queue = env.rng.randrange(DEFS.NUM_QUEUES)
    masks.update({
        qreg(queue, DEFS.QREG_SQ_BASE_LO): 0xFFFFFFC0,
        qreg(queue, DEFS.QREG_SQ_BASE_HI): 0xFFFFFFFF,
        qreg(queue, DEFS.QREG_CQ_BASE_LO): 0xFFFFFFE0,
        qreg(queue, DEFS.QREG_CQ_BASE_HI): 0xFFFFFFFF,
        qreg(queue, DEFS.QREG_SIZE): 0x0F0F,
        qreg(queue, DEFS.QREG_COAL): 0xFFFFFFFF,
    })
    for offset, mask in masks.items():
        for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0):
            await host.write(offset, pattern)
            seen = await host.read(offset)
            env.check(seen == pattern & mask, f"register {offset:#05x} reads {seen:#x} after writing "
                      f"{pattern:#x}")

    # byte strobes
    coal = qreg(queue, DEFS.QREG_COAL)
    await host.write(coal, 0x11223344)
    await host.write_bytes(coal + 1, b"\xab")
    await host.write_bytes(coal + 3, b"\xcd")
    seen = await host.read(coal)
    env.check(seen == 0xCD22AB44, f"COAL reads {seen:#x} after byte writes")
    await host.write(coal, 0)

    # control without abort or reset
    ctrl = qreg(queue, DEFS.QREG_CTRL)
    await host.write(ctrl, 0xFFFFFFF2)
    seen = await host.read(ctrl)
    env.check(seen == 0xFF02, f"CTRL reads {seen:#x} after writing drain and weight")
    await host.write(ctrl, 0)

    # read-only registers ignore writes
    for offset in (DEFS.REG_VERSION, DEFS.REG_BUILD, DEFS.REG_PROF_STATUS, DEFS.REG_CELLS_LO,
                   qreg(queue, DEFS.QREG_SQ_HEAD), qreg(queue, DEFS.QREG_CQ_TAIL),
                   qreg(queue, DEFS.QREG_STATUS), qreg(queue, DEFS.QREG_COUNT)):
        await host.write(offset, 0x5A5A5A5A)
    await check_reset_values(env, host)

    # bases and size hold while the queue is enabled
    await host.write(qreg(queue, DEFS.QREG_SQ_BASE_LO), 0x1000)
    await host.write(qreg(queue, DEFS.QREG_SIZE), 0x0303)
    await host.write(ctrl, 1 << DEFS.QCTRL_ENABLE)
    await host.write(qreg(queue, DEFS.QREG_SQ_BASE_LO), 0x2000)
    await host.write(qreg(queue, DEFS.QREG_SIZE), 0x0505)
    env.check(await host.read(qreg(queue, DEFS.QREG_SQ_BASE_LO)) == 0x1000,
              "SQ_BASE_LO changed while the queue was enabled")
    env.check(await host.read(qreg(queue, DEFS.QREG_SIZE)) == 0x0303,
              "SIZE changed while the queue was enabled")
    await host.write(ctrl, 0)
    await host.write(qreg(queue, DEFS.QREG_SIZE), 0x0505)
    env.check(await host.read(qreg(queue, DEFS.QREG_SIZE)) == 0x0505,
              "SIZE ignored a write while the queue was disabled and idle")
    await host.write(qreg(queue, DEFS.QREG_SIZE), 0)
    await host.write(qreg(queue, DEFS.QREG_SQ_BASE_LO), 0)

    await env.cycles(64)
    env.check(env.port.first_request is None, "m_axi issued a request with no queue or commit active")


@testcase(cycles=150_000)
async def test_worked_example(env):
    profile = race_logic_profile()
    query = list(model_seq.from_string(WORKED_QUERY))
    target = list(model_seq.from_string(WORKED_TARGET))
    model = model_align.align(query, target, profile, GLOBAL)
    lcs = model_checks.lcs(query, target)
    env.check(model.score == WORKED_SCORE, f"model scores the worked example {model.score}")
    env.check(lcs - len(query) - len(target) == WORKED_SCORE, f"lcs of the worked example is {lcs}")

    host = await single_queue(env, profile)
    example = host.job(0, query, target)
    await host.submit(example)
    await host.wait_idle()
    env.check(example.entry["score"] == WORKED_SCORE,
              f"worked example scored {example.entry['score']}")

    # under this profile every global score is lcs - n - m while the band holds the path
    jobs = []
    for _ in range(24):
        query = random_dna(env.rng, env.rng.randint(1, 30))
        target = random_dna(env.rng, env.rng.randint(1, 30))
        jobs.append(host.job(0, query, target))
    await host.run(jobs, batch=4)
    await host.wait_idle()
    for job in jobs:
        expected = model_checks.lcs(job.query, job.target) - len(job.query) - len(job.target)
        env.check(job.entry["score"] == expected,
                  f"{len(job.query)}x{len(job.target)} scored {job.entry['score']}, lcs gives {expected}")

    # affine scores against a full-matrix gotoh where the band covers every cell
    affine = dna_profile(match=3, mismatch=-5, gap_open=6, gap_extend=1)
    await host.commit(1, affine)
    jobs = []
    for _ in range(16):
        query = random_dna(env.rng, env.rng.randint(1, 30))
        target = mutate(env.rng, query, 0.2)[:30]
        jobs.append(host.job(0, query, target, slot=1))
    await host.run(jobs, batch=3)
    await host.finish()
    for job in jobs:
        expected = model_checks.gotoh(job.query, job.target, affine, GLOBAL)[0]
        env.check(job.entry["score"] == expected,
                  f"{len(job.query)}x{len(job.target)} scored {job.entry['score']}, gotoh gives {expected}")
    await host.check_cells()


@testcase(cycles=250_000)
async def test_directed_lengths(env):
    host = await single_queue(env, sq_log2=5, cq_log2=5)
    rng = env.rng
    shapes = [(1, 1), (1, 64), (64, 1), (1, 200), (63, 63), (63, 80), (64, 64), (64, 100), (65, 65),
              (65, 40), (129, 129), (129, 64), (128, 130), (200, 3), (3, 200), (32, 96), (96, 32)]
    jobs = []
    for qlen, tlen in shapes:
        query = random_dna(rng, qlen)
        target = mutate(rng, query, 0.1)[:tlen] if qlen >= tlen else random_dna(rng, tlen)
        target += random_dna(rng, tlen - len(target))
        jobs.append(host.job(0, query, target))
    for job in jobs:
        await host.submit(job)
    await host.wait_idle()

    # a few thousand symbols
    query = random_dna(rng, 2500)
    target = mutate(rng, query, 0.03)
    await host.submit(host.job(0, query, target))
    await host.finish()
    await host.check_cells()


@testcase(cycles=200_000)
async def test_encodings(env):
    host = await single_queue(env, sq_log2=6, cq_log2=6)
    rng = env.rng
    jobs = []
    for qenc in (0, 1):
        for tenc in (0, 1):
            for qoff in range(2 if qenc else 4):
                for qrc in (False, True):
                    length = rng.randint(1, 90)
                    query = random_dna(rng, length, n_rate=0.1 if qenc else 0.0)
                    target = mutate(rng, query, 0.1)
                    if tenc:
                        target = [4 if rng.random() < 0.05 else symbol for symbol in target]
                    else:
                        target = [symbol if symbol < 4 else rng.randrange(4) for symbol in target]
                    jobs.append(host.job(0, query, target, qenc=qenc, tenc=tenc, qoff=qoff, qrc=qrc,
                                         qskew=rng.randrange(32), tskew=rng.randrange(32)))
    for toff in range(4):
        query = random_dna(rng, 70)
        jobs.append(host.job(0, query, mutate(rng, query), qenc=0, tenc=0, toff=toff, qskew=31,
                             tskew=31 - toff))

    # a sequence across the 4 GB line
    query = random_dna(rng, 200)
    crossing = host.job(0, query, mutate(rng, query), qenc=0, tenc=1, qoff=0, toff=0, place=False)
    qaddr = 0x5_0000_0000 - 23
    taddr = 0x5_0000_0000 + 4096 - 40
    host.memory.write(qaddr, bytes(model_seq.encode_2bit(crossing.query)))
    host.memory.write(taddr, bytes(model_seq.encode_4bit(crossing.target)))
    crossing.patch(qaddr=qaddr, taddr=taddr)
    jobs.append(crossing)

    rng.shuffle(jobs)
    await host.run(jobs, batch=5)
    await host.finish()
    await host.check_cells()


async def random_traffic(env, host, jobs_per_queue, max_length, slots):
    rng = env.rng
    queues = list(range(DEFS.NUM_QUEUES))
    for index in queues:
        await host.setup_queue(index, sq_log2=rng.randint(2, 6), cq_log2=rng.randint(2, 6),
                               weight=rng.randrange(256), head_batch=rng.choice((1, 1, 2, 4)),
                               head_delay=rng.choice((0, 0, 50)))

    async def feed(index, jobs):
        position = 0
        while position < len(jobs):
            batch = jobs[position:position + rng.randint(1, 4)]
            for job in batch:
                await host.submit(job, doorbell=False)
            await host.doorbell(index)
            position += len(batch)
            await env.cycles(rng.choice((0, 0, 20, 200)))

    feeders = []
    for index in queues:
        jobs = []
        for _ in range(jobs_per_queue):
            length = rng.choice((rng.randint(1, 16), rng.randint(1, max_length), rng.randint(50, 70)))
            query = random_dna(rng, length, n_rate=rng.choice((0.0, 0.0, 0.05)))
            target = mutate(rng, query, rng.choice((0.02, 0.1, 0.3)))
            if rng.random() < 0.2:
                target = random_dna(rng, rng.randint(1, max_length))
            jobs.append(host.job(index, query, target, slot=rng.choice(slots), qrc=rng.random() < 0.3))
        feeders.append(host.spawn(feed(index, jobs)))
    for feeder in feeders:
        await feeder
    await host.finish()
    await host.check_cells()


async def commit_random_profiles(env, host):
    rng = env.rng
    slots = []
    widths = [64, 1, 2, 17, 33, 63]
    for slot in rng.sample(range(DEFS.NUM_SLOTS), 4):
        profile = dna_profile(match=rng.randint(1, 5), mismatch=-rng.randint(1, 8),
                              gap_open=rng.randint(0, 12), gap_extend=rng.randint(1, 4),
                              band_width=widths.pop(0) if widths else rng.randint(1, 64),
                              n_score=rng.randint(-3, 0))
        await host.commit(slot, profile)
        slots.append(slot)
    return slots


@testcase(cycles=100_000, read_latency=100, write_latency=200)
async def test_random_global(env):
    host = Host(env)
    slots = await commit_random_profiles(env, host)
    await random_traffic(env, host, jobs_per_queue=14, max_length=260, slots=slots)


@testcase(cycles=300_000, read_latency=60, write_latency=60, backpressure=0.3, interleave=True)
async def test_read_interleave(env):
    host = Host(env)
    slots = await commit_random_profiles(env, host)
    await random_traffic(env, host, jobs_per_queue=5, max_length=150, slots=slots)


@testcase(cycles=120_000)
async def test_bad_descriptors(env):
    host = await single_queue(env, sq_log2=5, cq_log2=5)
    rng = env.rng
    empty = 5

    def bad(**options):
        query = random_dna(rng, 40)
        job = host.job(0, query, mutate(rng, query), isolate=True, **options)
        return job

    cases = [
        bad(ctrl=3, protein=True),
        bad(ctrl=3, qlen=0),
        bad(protein=True, qrc=True),
        bad(qlen=0),
        bad(tlen=0),
        bad(qlen=DEFS.MAX_LEN + 1),
        bad(tlen=0xFFFFFFFF),
        bad(qlen=0, slot=empty),
        bad(slot=empty),
        bad(slot=empty, cigar=True, raddr=host.memory.alloc(64) + 2, rsize=64),
        bad(cigar=True, raddr=host.memory.alloc(64) + 1, rsize=64),
        bad(cigar=True, raddr=host.memory.alloc(64), rsize=3),
        bad(cigar=True, raddr=host.memory.alloc(64), rsize=0),
        bad(ctrl=3, raddr=host.memory.alloc(128, align=32) + 16, rsize=128),
        bad(ctrl=3, raddr=host.memory.alloc(128, align=32), rsize=63),
    ]
    expected = [DEFS.ST_BAD_MODE, DEFS.ST_BAD_LENGTH, DEFS.ST_BAD_MODE, DEFS.ST_BAD_LENGTH,
                DEFS.ST_BAD_LENGTH, DEFS.ST_BAD_LENGTH, DEFS.ST_BAD_LENGTH, DEFS.ST_BAD_LENGTH,
                DEFS.ST_BAD_PROFILE, DEFS.ST_BAD_PROFILE, DEFS.ST_BAD_BUFFER, DEFS.ST_BAD_BUFFER,
                DEFS.ST_BAD_BUFFER, DEFS.ST_BAD_BUFFER, DEFS.ST_BAD_BUFFER]
    for job in cases:
        host.forbid(job)
    good = []
    jobs = []
    for job in cases:
        query = random_dna(rng, rng.randint(1, 80))
        good.append(host.job(0, query, mutate(rng, query)))
        jobs += [job, good[-1]]
    await host.run(jobs, batch=3)
    await host.finish()
    for job, status in zip(cases, expected):
        env.check(job.entry["status"] == status, f"bad descriptor {job.packed} completed with "
                  f"{job.entry['status']:#x}, the check order gives {status:#x}")
    await host.check_cells()


@testcase(cycles=100_000)
async def test_descriptor_read_error(env):
    host = await single_queue(env, sq_log2=3, cq_log2=3)
    rng = env.rng
    queue = host.queues[0]

    async def good_jobs(count):
        jobs = []
        for _ in range(count):
            query = random_dna(rng, rng.randint(1, 100))
            jobs.append(host.job(0, query, mutate(rng, query)))
        await host.run(jobs)
        await host.wait_idle()

    await good_jobs(3)
    query = random_dna(rng, 50)
    victim = host.job(0, query, mutate(rng, query), isolate=True)
    victim.desc_error = True
    host.forbid(victim)
    slot_addr = queue.sq_base + DESC_BYTES * queue.tail
    env.port.read_errors.append((slot_addr, slot_addr + DESC_BYTES))
    await host.submit(victim)
    await host.wait_idle()
    env.port.read_errors.clear()
    env.check(env.port.read_error_hits > 0, "the descriptor read never hit the injected error")
    entry = victim.entry
    env.check(entry["status"] == DEFS.ST_DESC_READ_ERR and entry["cookie"] == 0
              and entry["sqidx"] == victim.index,
              f"descriptor read error completed with status {entry['status']:#x} cookie "
              f"{entry['cookie']:#x} index {entry['sqidx']}")

    await good_jobs(4)
    await host.finish()
    await host.check_cells()


@testcase(cycles=120_000)
async def test_sequence_read_error(env):
    host = await single_queue(env, sq_log2=4, cq_log2=4)
    rng = env.rng
    jobs = []
    victims = []
    for side in ("query", "target", "query"):
        query = random_dna(rng, rng.randint(80, 300))
        victim = host.job(0, query, mutate(rng, query), isolate=True)
        addr, size = (victim.qaddr, victim.qbytes) if side == "query" else (victim.taddr, victim.tbytes)
        error = addr + rng.randrange(size)
        env.port.read_errors.append((error, error + 1))
        victim.seq_error = (side, error - addr)
        host.mark_error(victim, side, error - addr)
        victims.append(victim)
        for _ in range(2):
            query = random_dna(rng, rng.randint(1, 120))
            jobs.append(host.job(0, query, mutate(rng, query)))
        jobs.append(victim)
    await host.run(jobs, batch=2)
    await host.finish()
    env.check(env.port.read_error_hits >= len(victims), "a sequence read never hit its injected error")
    for victim in victims:
        env.check(victim.entry["status"] == DEFS.ST_SEQ_READ_ERR,
                  f"{victim.seq_error} read error completed with {victim.entry['status']:#x}")


@testcase(cycles=100_000)
async def test_profile_commit_errors(env):
    host = Host(env)
    await host.write(DEFS.REG_IRQ_ENABLE, 1 << DEFS.IRQ_COMMIT_DONE | 1 << DEFS.IRQ_COMMIT_FAIL)
    base = dna_profile()
    await host.commit(0, base)
    env.check(int(env.dut.irq.value) == 1, "irq low after a commit with its cause enabled")
    status = await host.read(DEFS.REG_IRQ_STATUS)
    env.check(status == 1 << DEFS.IRQ_COMMIT_DONE, f"IRQ_STATUS reads {status:#x} after a commit")
    await host.write(DEFS.REG_IRQ_STATUS, status)
    await env.cycles(2)
    env.check(int(env.dut.irq.value) == 0, "irq still high after IRQ_STATUS was cleared")

    # range check and band width
    at_limit = dna_profile(match=99, mismatch=-100, gap_open=10, gap_extend=4)
    over_limit = dna_profile(match=100, mismatch=-100, gap_open=10, gap_extend=4)
    wide_table = dna_profile(match=2, mismatch=-4, gap_open=4, gap_extend=2, fill=-127)
    hidden = dna_profile(match=2, mismatch=-4, gap_open=4, gap_extend=2)
    hidden.table[31, 31] = 127
    hidden.table[20, 7] = -128
    for profile, expect in ((over_limit, "REJECTED"), (hidden, "REJECTED"),
                            (dna_profile(band_width=0), "REJECTED"),
                            (dna_profile(band_width=env.num_cells + 1), "REJECTED"),
                            (at_limit, "DONE"), (wide_table, "DONE")):
        env.check(model_profile.check_profile(profile, env.num_cells) == expect,
                  f"the model does not give {expect} for a range-check case")
        await host.commit(1, profile, expect=expect, skew=env.rng.randrange(32))
        status = await host.read(DEFS.REG_IRQ_STATUS)
        cause = DEFS.IRQ_COMMIT_DONE if expect == "DONE" else DEFS.IRQ_COMMIT_FAIL
        env.check(status == 1 << cause, f"IRQ_STATUS reads {status:#x} after a commit that ended {expect}")
        await host.write(DEFS.REG_IRQ_STATUS, status)

    # a second command while a commit is running
    await host.start_commit(2, base)
    await host.write(DEFS.REG_PROF_CMD, GO | 3)
    status = await host.read(DEFS.REG_PROF_STATUS)
    env.check(status & 1 and (status >> 4) & 0xF == DEFS.PRES_BUSY and (status >> 8) & 7 == 3,
              f"PROF_STATUS reads {status:#x} after a command during a commit")
    result, slot, gen = await host.wait_commit()
    env.check((result, slot, gen) == (DEFS.PRES_DONE, 2, 1),
              f"first commit ended with result {result} slot {slot} generation {gen}")
    host.activate(2, 1, base)
    env.check(await host.read(DEFS.REG_PROF_SLOT + 12) == 0, "the refused commit touched slot 3")

    # jobs see the profiles the commits left active
    await host.setup_queue(0)
    jobs = []
    for slot in (0, 1, 2):
        query = random_dna(env.rng, 60)
        jobs.append(host.job(0, query, mutate(env.rng, query), slot=slot))
    await host.run(jobs)
    await host.finish()

    # the status read right after a commit ends already holds its result
    for attempt in range(8):
        slot = 5 + attempt % 3
        await host.start_commit(slot, base)
        await env.cycles(env.rng.randrange(8))
        first = await host.poll(DEFS.REG_PROF_STATUS, lambda value: not value & 1, interval=0)
        await env.cycles(8)
        settled = await host.read(DEFS.REG_PROF_STATUS)
        env.check(first == settled, f"PROF_STATUS read {first:#x} when the commit to slot {slot} ended and "
                  f"{settled:#x} eight cycles later")
        host.activate(slot, settled >> 16, base)


@testcase(cycles=80_000)
async def test_profile_read_error(env):
    host = Host(env)
    base = dna_profile()
    await host.commit(4, base)
    image = dna_profile(match=5).to_image()
    addr = env.memory.alloc(len(image), align=64)
    env.port.read_errors.append((addr + 500, addr + 501))
    env.memory.write(addr, image)
    await host.write(DEFS.REG_PROF_ADDR_LO, addr)
    await host.write(DEFS.REG_PROF_ADDR_HI, addr >> 32)
    await host.write(DEFS.REG_PROF_CMD, GO | 4)
    result, slot, gen = await host.wait_commit()
    env.check(result == DEFS.PRES_READ_ERR and slot == 4, f"commit over a read error ended {result}")
    env.check(await host.read(DEFS.REG_PROF_SLOT + 16) & 0xFFFF == 1, "read error changed the slot")
    status = await host.read(DEFS.REG_IRQ_STATUS)
    env.check(status >> DEFS.IRQ_COMMIT_FAIL & 1, f"IRQ_STATUS reads {status:#x} after a failed commit")


@testcase(cycles=200_000)
async def test_reset_mid_traffic(env):
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.commit(6, race_logic_profile())
    for index in (0, 3):
        await host.setup_queue(index, sq_log2=5, cq_log2=5)
    await host.write(DEFS.REG_IRQ_ENABLE, 0x7FF)
    rng = env.rng
    jobs = []
    for _ in range(40):
        query = random_dna(rng, rng.randint(40, 400))
        jobs.append(host.job(rng.choice((0, 3)), query, mutate(rng, query), slot=rng.choice((0, 6))))
    for job in jobs:
        await host.submit(job)
    while len(host.completed) < 6:
        await env.cycles(16)
    await env.cycles(rng.randrange(200))
    host.stop()
    await env.axil.wait()
    env.check(host.pending > 0, "traffic ended before the reset")
    env.log.info("reset with %d jobs outstanding", host.pending)

    # reset, then an access in the first cycle after release
    lite = env.watch_lite()
    await env.cycles(1)
    env.dut.rst_n.value = 0
    await env.cycles(rng.randint(1, 6))
    env.dut.rst_n.value = 1
    lite.first_arvalid = None
    probe = qreg(3, DEFS.QREG_SQ_BASE_LO)
    first = cocotb.start_soon(env.axil.read(probe, 4))
    await env.cycles(1)
    response = await first
    env.check(lite.first_arvalid == env.reset_release + 1,
              f"probe presented in cycle {lite.first_arvalid}, reset released in {env.reset_release}")
    accepted = next(cycle for cycle, addr in lite.reads if cycle >= lite.first_arvalid)
    env.check(accepted - lite.first_arvalid <= 3, f"probe accepted {accepted - lite.first_arvalid} cycles "
              "after it was presented")
    value = int.from_bytes(response.data, "little")
    env.check(value == 0 and response.resp == 0, f"SQ_BASE_LO reads {value:#x} right after reset")

    host = Host(env)
    await check_reset_values(env, host)
    await env.cycles(300)
    env.check(env.port.idle(), "m_axi active after reset with nothing enabled")

    # normal operation afterwards
    await host.commit(0, dna_profile(match=1, mismatch=-3, gap_open=5, gap_extend=2))
    await host.setup_queue(3, sq_log2=3, cq_log2=3)
    jobs = []
    for _ in range(12):
        query = random_dna(rng, rng.randint(1, 200))
        jobs.append(host.job(3, query, mutate(rng, query)))
    await host.run(jobs, batch=2)
    await host.finish()
    await host.check_cells()


@testcase(cycles=40_000, read_latency=100, write_latency=100, backpressure=0.0, jitter=0)
async def test_latency(env):
    host = await single_queue(env)
    lite = env.watch_lite()
    query = random_dna(env.rng, 64)
    target = (mutate(env.rng, query, 0.1) + random_dna(env.rng, 64))[:64]
    job = host.job(0, query, target, qenc=0, tenc=0, qoff=0, toff=0, qskew=0, tskew=0)
    await env.cycles(100)
    await host.submit(job)
    await host.finish()
    doorbell = qreg(0, DEFS.QREG_SQ_TAIL)
    accepted = [cycle for cycle, addr, _ in lite.writes if addr == doorbell]
    latency = job.entry_cycle - accepted[-1]
    print(f"LATENCY doorbell_to_completion_cycles={latency} target=500")
    env.check(latency <= 500, f"doorbell to completion took {latency} cycles")
