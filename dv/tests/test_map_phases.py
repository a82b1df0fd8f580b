from driver import SEMI, dna_profile
from env import DEFS, DESC_BYTES, status_name, testcase
from test_features import extension_pair
from test_map import (HDR, Index, Phases, default_profile, make_reference, pair_read, read_error_rounds, run_all,
                      sample_read, setup, span_lines, statuses, until, write_error_rounds)


@testcase(cycles=80_000)
async def test_map_read_decerr(env):
    await read_error_rounds(env, DEFS.RESP_DECERR)


@testcase(cycles=100_000)
async def test_map_write_decerr(env):
    await write_error_rounds(env, DEFS.RESP_DECERR)


@testcase(cycles=40_000)
async def test_map_extension_read_errors(env):
    rng = env.rng
    host, log = await setup(env, {0: (4, 4)})
    reference, starts = make_reference(rng, 12_000, copies=((900, 2),))
    index = Index(host, reference)
    port = env.port

    # the read's second fetch, by the first extension, after the seeding has read it once
    for resp in (DEFS.RESP_DECERR, DEFS.RESP_SLVERR):
        job = host.map_job(0, index, pair_read(env, index, starts, 400), isolate=True)
        job.forced = DEFS.ST_SEQ_READ_ERR
        job.failed_chain = 0
        phases = Phases(env, host, log, job)
        hits = port.read_error_hits
        await host.submit(job)
        await phases.wait(phases.looked_up, "the lookup")
        env.check(not phases.extending(), "the extension read the read before the error was placed")
        port.read_errors[:] = [(job.qaddr, job.qaddr + job.qbytes, resp)]
        await host.wait_jobs([job])
        port.read_errors.clear()
        env.check(port.read_error_hits > hits, "no read of the extension met the error")
        follow = host.map_job(0, index, sample_read(rng, reference, 300))
        await host.submit(follow)
        await host.wait_jobs([follow])
        env.check(follow.entry["status"] == DEFS.ST_OK, f"the map job after an extension read error completed "
                  f"{status_name(follow.entry['status'])}")
    await host.finish()


# bucket table, position table and header offsets from a 128-byte boundary
TABLE_SKEWS = ((1, 61, 100), (4, 3, 5), (35, 126, 63))


@testcase(cycles=20_000)
async def test_map_table_alignment(env):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    reference, _ = make_reference(rng, 8000)
    jobs = []
    for skews in TABLE_SKEWS:
        index = Index(host, reference, skews=skews)
        header = index.header
        env.check((header.bucket_addr % 128, header.pos_addr % 128, index.header_addr % 128) == skews,
                  f"tables placed at {header.bucket_addr:#x} and {header.pos_addr:#x}, header at "
                  f"{index.header_addr:#x}")
        for minus in (False, True):
            jobs.append(host.map_job(0, index, sample_read(rng, reference, 200, minus=minus)))
    await run_all(host, jobs, batch=3)
    await host.finish()
    kept = [job.entry["words"] for job in jobs]
    env.check(all(kept), f"a read kept no chain at unaligned tables ({kept})")
    env.log.info("unaligned tables %s, chains %s", statuses(jobs), kept)


@testcase(cycles=60_000, read_latency=200, write_latency=200, backpressure=0.1)
async def test_map_limit_throughput(env):
    rng = env.rng
    host, log = await setup(env, {0: (5, 5), 1: (5, 5)}, profiles={0: default_profile(), 1: dna_profile()})
    reference, _ = make_reference(rng, 8000)
    index = Index(host, reference)
    header = index.header_addr
    log.held = [(header, header + HDR)]
    queue = host.queues[0]
    start = env.cycle
    jobs = [host.map_job(0, index, sample_read(rng, reference, rng.randint(100, 250))) for _ in range(12)]
    await host.run(jobs, batch=len(jobs))
    ninth = span_lines(queue.sq_base + DESC_BYTES * jobs[DEFS.MAP_JOBS].index, DESC_BYTES)
    await until(env, lambda: log.delivered(ninth, start), "the descriptor read past the limit of eight map jobs")

    # the throughput workload on another queue while eight map jobs hold their tags
    pairs = [extension_pair(rng, 250, 400, 0.05) for _ in range(12)]
    others = [host.job(1, query, target, slot=1, mode=SEMI, cigar=True) for query, target in pairs]
    await host.run(others, batch=8)
    await host.wait_jobs(others)
    head = await host.read_queue(0, DEFS.QREG_SQ_HEAD) & 0xFFFF
    env.check(head == jobs[DEFS.MAP_JOBS].index, f"SQ_HEAD reads {head} with eight map jobs held, expected "
              f"{jobs[DEFS.MAP_JOBS].index}")
    env.check(all(job.entry is None for job in jobs), "a map job completed while every header read was held")
    refetches = len(log.beats.get(min(ninth), ()))

    # more host work while the held map jobs drain and the dropped descriptor is fetched again
    more = [host.job(1, query, target, slot=1, mode=SEMI, cigar=True) for query, target in pairs[:6]]
    log.held = []
    await host.run(more, batch=6)
    await host.wait_jobs(jobs + more)
    await host.finish()
    again = len(log.beats.get(min(ninth), ())) - refetches
    env.check(again >= 1, "the dropped map descriptor was never read again")
    env.check(all(job.entry["status"] == DEFS.ST_OK for job in jobs + others + more),
              f"map jobs {statuses(jobs)}, host jobs {statuses(others + more)}")
