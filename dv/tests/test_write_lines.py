import numpy as np

from driver import GLOBAL, Host, Queue, dna_profile, model_align, mutate, random_dna
from env import DEFS, DESC_BYTES, ENTRY_BYTES, Memory, testcase

MB = 1 << 20
LINE = 1 << 17
FOUR_GB = 1 << 32
# bit 63 set, and the 4 GB line at base + 8 MB carries from bit 32 up to bit 38
HIGH_BASE = 0xC5A0_0040_0000_0000 - 8 * MB
# sequences, descriptors and rings of the allocator live above the placed rings and buffers
PLACED_TOP = 9 * MB

# completion rings: log2 entries and entries below the line
RINGS = ((2, 1), (3, 7), (2, 2), (3, 1), (4, 15), (2, 3), (3, 4), (4, 8))

# CIGAR buffers: words at or above the line and words of room, from the CIGAR's length
LINE_CASES = (
    lambda words: (1, words),
    lambda words: (words - 1, words),
    lambda words: (words // 2, words + 5),
    lambda words: (0, words + 3),
    lambda words: (words, words + 4),
    lambda words: (words // 3, words + 300 * 1024 // 4),
    lambda words: ((words - 2) // 2, words - 2),
)
FOUR_GB_CASES = (
    lambda words: (1, words),
    lambda words: (words // 2, words + MB // 2),
    lambda words: (words - 1, words),
    lambda words: (0, words + 3),
    lambda words: (words, words + 4),
)
LINE_SLOTS = tuple(MB + MB // 2 * index for index in range(len(LINE_CASES)))


def move_memory(env, base):
    memory = Memory(env.rng, base=base)
    env.memory = memory
    env.port.memory = memory


def four_gb_line(env):
    memory = env.memory
    line = memory.base + 8 * MB
    env.check(line % FOUR_GB == 0, f"host memory at {memory.base:#x} has no 4 GB line at its middle")
    return line


async def ring_at(host, index, cq_base, cq_log2, sq_log2=3):
    memory = host.memory
    sq_base = memory.alloc(DESC_BYTES << sq_log2, align=DESC_BYTES)
    memory.fill(cq_base, ENTRY_BYTES << cq_log2)
    queue = Queue(index, sq_base, sq_log2, cq_base, cq_log2)
    host.queues[index] = queue
    for offset, value in ((DEFS.QREG_SQ_BASE_LO, sq_base), (DEFS.QREG_SQ_BASE_HI, sq_base >> 32),
                          (DEFS.QREG_CQ_BASE_LO, cq_base), (DEFS.QREG_CQ_BASE_HI, cq_base >> 32),
                          (DEFS.QREG_SIZE, sq_log2 | cq_log2 << 8)):
        await host.write_queue(index, offset, value)
    await host.set_ctrl(index)
    queue.consumer = host.spawn(host.consume(queue))
    return queue


def snapshot(memory):
    return np.frombuffer(bytes(memory.data), dtype=np.uint8).copy()


def check_image(env, host, before, allowed):
    # every byte that changed lies in a ring or in the CIGAR words that the model places
    memory = host.memory
    changed = before != np.frombuffer(bytes(memory.data), dtype=np.uint8)
    for queue in host.queues.values():
        allowed = allowed + [(queue.sq_base, queue.sq_base + DESC_BYTES * queue.sq_size),
                             (queue.cq_base, queue.cq_base + ENTRY_BYTES * queue.cq_size)]
    for lo, hi in allowed:
        lo, hi = max(lo, memory.base), min(hi, memory.base + len(changed))
        if lo < hi:
            changed[lo - memory.base:hi - memory.base] = False
    stray = np.flatnonzero(changed)
    if stray.size:
        env.fail(f"{stray.size} bytes of host memory changed outside the rings and CIGAR words, the first at "
                 f"{memory.base + int(stray[0]):#x}")


def pair(rng, low, high):
    query = random_dna(rng, rng.randint(low, high))
    return query, mutate(rng, query, 0.08)


async def ring_lines(env):
    rng = env.rng
    memory = env.memory
    memory.next = memory.base + PLACED_TOP
    host = Host(env)
    await host.commit(0, dna_profile(band_width=env.num_cells))

    # queue 7 straddles the 4 GB line, the others a 128 KB line each
    lines = [memory.base + MB * (index + 1) for index in range(DEFS.NUM_QUEUES)]
    env.check(lines[-1] == four_gb_line(env) and all(line % LINE == 0 for line in lines),
              "ring lines off their boundaries")
    for index, ((cq_log2, below), line) in enumerate(zip(RINGS, lines)):
        await ring_at(host, index, line - ENTRY_BYTES * below, cq_log2)

    # each ring crosses its line twice, once in each phase
    feeds = {}
    for index, (cq_log2, below) in enumerate(RINGS):
        count = (1 << cq_log2) + below + 1
        feeds[index] = [host.job(index, *pair(rng, 8, 48)) for _ in range(count)]
    before = snapshot(memory)

    async def feed(jobs):
        position = 0
        while position < len(jobs):
            batch = jobs[position:position + rng.randint(1, 3)]
            await host.run(batch, batch=len(batch))
            position += len(batch)
            await env.cycles(rng.choice((0, 20, 100)))

    feeders = [host.spawn(feed(jobs)) for jobs in feeds.values()]
    for feeder in feeders:
        await feeder
    await host.finish()
    for index, (cq_log2, below) in enumerate(RINGS):
        queue = host.queues[index]
        env.check(queue.written > (1 << cq_log2) + below, f"queue {index} wrote {queue.written} completions, "
                  "too few to cross its line twice")
    check_image(env, host, before, [])
    await host.check_cells()


def cigar_job(env, host, profile, line, case):
    rng = env.rng
    while True:
        query, target = pair(rng, 60, 200)
        result = model_align.align(query, target, profile, GLOBAL, cigar=True, num_cells=env.num_cells)
        words = len(result.cigar_words)
        if result.status == DEFS.ST_OK and words >= 4:
            break
    above, room = case(words)
    end = line + 4 * above
    job = host.job(0, query, target, cigar=True, raddr=end - 4 * room, rsize=4 * room + rng.randrange(4))
    # the words that land, the tail alone after an overflow
    job.placed = (end - 4 * min(words, room), end)
    return job


def check_layout(env, jobs):
    spans = sorted((job.raddr, job.raddr + 4 * (job.rsize // 4)) for job in jobs)
    base = env.memory.base
    env.check(spans[0][0] >= base + 4096 and spans[-1][1] <= base + PLACED_TOP,
              "a CIGAR buffer lies outside the placed area")
    for (_, end), (start, _) in zip(spans, spans[1:]):
        env.check(end <= start, f"CIGAR buffers overlap at {start:#x}")


async def cigar_lines(env):
    memory = env.memory
    memory.next = memory.base + PLACED_TOP
    profile = dna_profile(band_width=env.num_cells)
    host = Host(env)
    await host.commit(0, profile)
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    top = four_gb_line(env)

    # one buffer across the 4 GB line and one of each kind across 128 KB lines, side by side
    groups = []
    for group, four_gb_case in enumerate(FOUR_GB_CASES):
        jobs = [cigar_job(env, host, profile, top, four_gb_case)]
        for slot, offset in enumerate(LINE_SLOTS):
            case = LINE_CASES[(group + slot) % len(LINE_CASES)]
            jobs.append(cigar_job(env, host, profile, memory.base + offset, case))
        check_layout(env, jobs)
        groups.append(jobs)

    # a buffer of 4 GB - 4 bytes that starts below host memory, alone because it covers every other one
    huge = cigar_job(env, host, profile, top, lambda words: (words // 2, FOUR_GB // 4 - 1))
    groups.append([huge])
    before = snapshot(memory)

    for jobs in groups:
        await host.run(jobs, batch=len(jobs))
        await host.wait_idle()
    await host.finish()

    jobs = [job for group in groups for job in group]
    statuses = {job.entry["status"] for job in jobs}
    env.check(DEFS.ST_CIGAR_OVERFLOW in statuses and DEFS.ST_OK in statuses,
              f"statuses {sorted(statuses)} miss a CIGAR overflow or a complete CIGAR")
    engines = {job.entry["engine"] for job in jobs}
    env.check(engines == set(range(env.num_engines)), f"CIGAR jobs ran on engines {sorted(engines)} only")
    check_image(env, host, before, [job.placed for job in jobs])
    await host.check_cells()


@testcase(cycles=60_000)
async def test_ring_lines(env):
    await ring_lines(env)


@testcase(cycles=60_000)
async def test_ring_lines_high(env):
    move_memory(env, HIGH_BASE)
    await ring_lines(env)


@testcase(cycles=60_000)
async def test_cigar_lines(env):
    await cigar_lines(env)


@testcase(cycles=60_000)
async def test_cigar_lines_high(env):
    move_memory(env, HIGH_BASE)
    await cigar_lines(env)
