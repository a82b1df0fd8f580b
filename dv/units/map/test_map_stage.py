import cocotb
import numpy as np

from cln_model import mapping, profile, seq
from cln_model.defs import (ST_ABORTED, ST_BAD_BUFFER, ST_BAD_INDEX, ST_BELOW_MIN, ST_CIGAR_OVERFLOW, ST_END_UNREACHABLE,
                            ST_OK, ST_SEQ_READ_ERR, ST_UNSUPPORTED, ST_WRITE_ERR)
from map_bench import BKT, HDR, POS, SEED, Bench, Index

FOUR_GB = 1 << 32
# abort of a job in its sort to the completion: the table's sampling of the mark, the sort's cancel and drain,
# the end of the back context and the completion offer
ABORT_IN_SORT_CYCLES = 24


def repeated_reference(bench, copies=3, segment=400, flank=3000):
    """A random reference that holds a segment several times, so a read of the segment keeps several chains."""
    rng = bench.np_rng
    unit = seq.random_dna(rng, segment)
    parts = [seq.random_dna(rng, flank)]
    for copy in range(copies):
        piece = unit.copy()
        piece[rng.integers(0, segment, size=copy * 2)] = rng.integers(0, 4, size=copy * 2)
        parts += [piece, seq.random_dna(rng, flank)]
    return np.concatenate(parts).astype(np.uint8), flank


def random_read(bench, index, length, **options):
    rng = bench.rng
    minus = rng.random() < 0.5
    return index.sample(rng, length, minus=minus, edits=rng.randint(0, 3), **options)


@cocotb.test()
async def test_random_reads(dut):
    """Reads on both strands, in both encodings at every offset, near the reference ends and past 4 GB."""
    bench = Bench(dut, 1)
    await bench.start()
    rng = bench.rng
    low = Index(bench, 12000)
    high = Index(bench, 9000, four_bit=True, ref_addr=FOUR_GB - 2000)
    for number in range(14):
        index = (low, high)[number % 2]
        length = rng.randint(60, 260)
        start = {0: 0, 1: len(index.reference) - length}.get(number % 5)
        read = random_read(bench, index, length, start=start)
        qenc = rng.randrange(2)
        header = index.header(chains=rng.randint(1, 4), margin=rng.choice((0, 5, 16, 32)),
                              min_score=rng.randint(15, 40), min_anchors=rng.randint(1, 4))
        raddr = bench.alloc(2000, near=3 * FOUR_GB - 96 if number == 3 else None)
        bench.job(index, read, header, qenc=qenc, qoff=rng.randrange(4), cigar=rng.random() < 0.7, raddr=raddr,
                  rsize=rng.choice((None, 64 * header.chains + 4 * header.chains * 90 + rng.randrange(4))),
                  slot=rng.randrange(8), copy=rng.randrange(2))
    # reads that map nowhere, one shorter than k, one of a single symbol and one with runs of N
    bench.job(low, seq.random_dna(bench.np_rng, 200), low.header())
    bench.job(low, low.sample(rng, 9), low.header())
    bench.job(high, high.sample(rng, 1), high.header(), qenc=1)
    with_n = high.sample(rng, 220)
    with_n[40:43] = seq.N
    with_n[150] = seq.N
    bench.job(high, with_n, high.header(chains=3), qenc=1, qoff=1)
    await bench.drain(150_000)
    chains = sum(job.chains for job in bench.jobs)
    minus = sum(chain.strand for job in bench.jobs if job.result for chain in job.result.chains)
    clipped = sum(1 for job in bench.jobs if job.cpl and job.cpl["flags"] & 0x40)
    dut._log.info(f"{len(bench.jobs)} jobs, {chains} chains ({minus} minus strand), {clipped} clipped, "
                  f"{bench.overlap_cycles} cycles with both contexts busy, {bench.cycle} cycles")
    assert chains >= 12 and minus >= 3 and clipped >= 1, "reads gave too few chains to check"
    assert bench.overlap_cycles > 0, "the contexts never overlapped"


@cocotb.test()
async def test_extension_statuses(dut):
    """Statuses that stay in the record, statuses that end the map job, and the best score over OK ones."""
    bench = Bench(dut, 2)
    await bench.start()
    rng = bench.rng
    reference, flank = repeated_reference(bench)
    index = Index(bench, reference=reference)
    plans = [
        [(ST_BELOW_MIN, 0), (ST_OK, 50), (ST_CIGAR_OVERFLOW, 0)],
        [(ST_OK, 10), (ST_WRITE_ERR, 0), (ST_OK, 99)],
        [(ST_SEQ_READ_ERR, 0), (ST_OK, 99), (ST_OK, 99)],
        [(ST_OK, 12), (ST_OK, 11), (ST_UNSUPPORTED, 0)],
        [(ST_END_UNREACHABLE, 0), (ST_OK, 7), (ST_OK, 99)],
        [(ST_BELOW_MIN, 0), (ST_CIGAR_OVERFLOW, 0), (ST_END_UNREACHABLE, 0)],
    ]
    for plan in plans:
        read = index.sample(rng, 250, minus=rng.random() < 0.5, start=flank + 50 + rng.randrange(50))
        bench.job(index, read, index.header(chains=3, min_score=40),
                  plan=lambda job, number, plan=plan: plan[number])
    await bench.drain(60_000)
    for job in bench.jobs:
        assert job.chains == 3, f"job {job.number} keeps {job.chains} chains"


@cocotb.test()
async def test_header_checks(dut):
    """Each header range, the margin against the band width of the pinned copy, buffer sizes and read errors."""
    bench = Bench(dut, 3)
    await bench.start()
    rng = bench.rng
    index = Index(bench, 6000)
    bench.band_width[3][1] = 20
    bad = [dict(ref_len=0), dict(k=9), dict(k=29), dict(w=0), dict(w=33), dict(bits=7), dict(bits=29),
           dict(k=10, bits=21), dict(repeat_limit=0), dict(max_dist=0), dict(min_anchors=0), dict(chains=0),
           dict(chains=5), dict(margin=33)]
    for fields in bad:
        bench.job(index, index.sample(rng, 50), index.header(**fields))
    read = index.sample(rng, 120)
    bench.job(index, read, index.header(margin=32, chains=1))
    bench.job(index, read, index.header(margin=11), slot=3, copy=1)
    bench.job(index, read, index.header(margin=10, chains=1), slot=3, copy=1)
    bench.job(index, read, index.header(margin=11), slot=3, copy=0)
    # buffers at and below the size that records and shares need
    for chains, cigar, rsize in ((2, False, 127), (2, False, 128), (3, True, 3 * 68 - 4), (3, True, 3 * 68),
                                 (4, True, 4 * 68 + 3), (1, False, 64)):
        bench.job(index, read, index.header(chains=chains), cigar=cigar, rsize=rsize)
    # a range fault beats a buffer fault, and a header read error beats both
    bench.job(index, read, index.header(chains=5), rsize=64)
    header_error = bench.job(index, read, index.header(chains=0), rsize=64)
    bench.error_fn = lambda request: 1 if request.owner is header_error and request.client == HDR else None
    await bench.drain(40_000)
    statuses = [job.cpl["status"] for job in bench.jobs]
    assert statuses[:len(bad)] == [ST_BAD_INDEX] * len(bad), statuses
    assert ST_BAD_BUFFER in statuses and statuses.count(ST_OK) >= 5, statuses


@cocotb.test()
async def test_read_errors(dut):
    """Errors in the read fetch, the bucket reads and the position reads, alone and together."""
    bench = Bench(dut, 4)
    await bench.start()
    rng = bench.rng
    index = Index(bench, 8000)
    cases = {}
    for name in ("seed_first", "seed_last", "bucket", "position", "seed_and_bucket", "clean"):
        read = index.sample(rng, 200, minus=rng.random() < 0.5)
        cases[name] = bench.job(index, read, index.header(), qenc=1 if name == "seed_last" else 0)

    def error(request):
        job = request.owner
        if job is cases["seed_first"] and request.client == SEED:
            return 0
        if job is cases["seed_last"] and request.client == SEED:
            return -(-request.length // 32) - 1
        if job is cases["bucket"] and request.client == BKT:
            return 0
        if job is cases["position"] and request.client == POS:
            return 0
        if job is cases["seed_and_bucket"] and request.client in (SEED, BKT):
            return 0
        return None

    bench.error_fn = error
    await bench.drain(40_000)
    for name, job in cases.items():
        dut._log.info(f"{name}: status {job.cpl['status']:#x}")
    assert cases["seed_first"].seq_error and cases["bucket"].index_error and cases["position"].index_error
    assert cases["clean"].cpl["status"] == ST_OK


async def kill_in_phases(dut, seed, squash):
    bench = Bench(dut, seed)
    await bench.start()
    rng = bench.rng
    reference, flank = repeated_reference(bench)
    index = Index(bench, reference=reference)
    bench.ext_delay = lambda: rng.randint(150, 300)
    victims = {}
    hold = {"until": 0}
    for phase in ("wait", "header", "seed", "back", "offer", "ext", "ext_wait"):
        # a job ahead of each victim keeps the front context and the extension port busy
        read = index.sample(rng, 300, start=flank + 40)
        bench.job(index, read, index.header(chains=3, min_score=40))
        read = index.sample(rng, 250, minus=rng.random() < 0.5, start=flank + 60)
        victim = bench.job(index, read, index.header(chains=3, min_score=40))
        victims[phase] = victim

        def trigger(job, phase=phase):
            if bench.phase(job) == phase:
                bench.kill(job, squash=squash)
                job.trigger = None
                # an offer met by a kill is held back from the dispatcher until it is withdrawn
                if phase == "offer":
                    hold["until"] = bench.cycle + 20

        victim.trigger = trigger
    bench.intake_rate = 1.0
    # the extension port stalls now and then for long, so a victim waits behind another job's offer
    ext_stall = {"left": 0}

    def stall_ext():
        if bench.cycle < hold["until"]:
            return True
        if ext_stall["left"] == 0 and rng.random() < 0.01:
            ext_stall["left"] = rng.randint(50, 150)
        if ext_stall["left"]:
            ext_stall["left"] -= 1
        return ext_stall["left"] != 0

    bench.ext_hold = stall_ext
    await bench.drain(120_000)
    for phase, job in victims.items():
        kill = job.squash_cycle if squash else job.abort_cycle
        dut._log.info(f"{phase}: killed at {kill}, completed at {job.cpl_cycle}, {len(job.exts)} extensions")
        assert kill is not None, f"no victim reached phase {phase}"
    assert not victims["offer"].exts, "the offer of a killed map job was taken"


@cocotb.test()
async def test_abort_phases(dut):
    """Abort while waiting, in the header read, the seeding, the back context, an extension and between them."""
    await kill_in_phases(dut, 5, squash=False)


@cocotb.test()
async def test_squash_phases(dut):
    """Queue reset in the same phases, with the completion still offered for the writer to drop."""
    await kill_in_phases(dut, 6, squash=True)


@cocotb.test()
async def test_table_full(dut):
    """Eight map jobs hold the table while their extensions run long, and the intake waits for a free entry."""
    bench = Bench(dut, 7)
    await bench.start()
    rng = bench.rng
    index = Index(bench, 8000)
    bench.intake_rate = 1.0
    bench.ext_delay = lambda: rng.randint(400, 700)
    full = {"cycles": 0}
    for _ in range(14):
        bench.job(index, random_read(bench, index, rng.randint(100, 200)), index.header(chains=1))

    def until():
        if not int(dut.map_ready.value):
            full["cycles"] += 1
        return bench.idle()

    await bench.run(until, 60_000)
    await bench.drain(1000)
    dut._log.info(f"table full for {full['cycles']} cycles, contexts overlapped {bench.overlap_cycles} cycles")
    assert full["cycles"] > 0, "the table never filled"


@cocotb.test()
async def test_truncated_anchors(dut):
    """A read of a tandem repeat makes more than 4,096 hits, and the first 4,096 are kept."""
    bench = Bench(dut, 8)
    await bench.start()
    rng = bench.rng
    unit = seq.random_dna(bench.np_rng, 60)
    reference = np.concatenate([seq.random_dna(bench.np_rng, 500), np.tile(unit, 120),
                                seq.random_dna(bench.np_rng, 500)]).astype(np.uint8)
    index = Index(bench, reference=reference)
    read = index.sample(rng, 300, start=800)
    job = bench.job(index, read, index.header(repeat_limit=65535, chains=2))
    await bench.drain(150_000)
    assert job.result.truncated and len(job.result.anchors_arrival) == 4096, "the read did not overflow the store"


@cocotb.test()
async def test_model_completion(dut):
    """Extensions answered with the model's own results give the model's map completion."""
    bench = Bench(dut, 9)
    await bench.start()
    rng = bench.rng
    index = Index(bench, 8000)
    scoring = profile.dna_profile(2, -4, 4, 2, band_width=64)
    models = []
    for number in range(6):
        read = random_read(bench, index, rng.randint(100, 200))
        job = bench.job(index, read, index.header(chains=rng.randint(1, 3)), qenc=number % 2,
                        qoff=rng.randrange(4), cigar=number % 3 != 0)
        model = mapping.expected_map_job(job.desc, job.header, job.read, index.reference, index.bucket_table,
                                         index.position_table, scoring, 5, 0, 0)
        job.plan = lambda job, chain, model=model: (model.extensions[chain].completion["status"],
                                                    model.extensions[chain].completion["score"])
        models.append((job, model))
    await bench.drain(30_000)
    for job, model in models:
        want = mapping.completion_fields(model.completion)
        assert job.cpl == want, f"job {job.number} completion {job.cpl}, model {want}"
        halves = [int.from_bytes(data[:32], "little") for _, data in model.records]
        assert halves == [half for _, _, half in job.expected_exts], f"job {job.number} records differ"


@cocotb.test()
async def test_index_limits(dut):
    """k and w at their limits, few and many bucket bits, and an index whose buckets are shuffled."""
    bench = Bench(dut, 10)
    await bench.start()
    rng = bench.rng
    for k, w, bits, order in ((10, 1, 8, None), (28, 32, 16, "reverse"), (12, 5, 20, bench.np_rng)):
        index = Index(bench, 5000, k=k, w=w, bits=bits, order=order)
        for _ in range(3):
            read = random_read(bench, index, rng.randint(120, 300))
            bench.job(index, read, index.header(chains=rng.randint(1, 4), repeat_limit=rng.choice((1, 3, 1000))),
                      qenc=rng.randrange(2), qoff=rng.randrange(4))
    await bench.drain(60_000)
    assert sum(job.chains for job in bench.jobs) >= 6, "the limits kept too few chains"


@cocotb.test()
async def test_random_kills(dut):
    """Aborts and queue resets at random cycles of map jobs whose extensions end with random statuses."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = bench.rng
    reference, flank = repeated_reference(bench)
    index = Index(bench, reference=reference)
    bench.ext_delay = lambda: rng.randint(5, 120)
    statuses = [ST_OK] * 6 + [ST_BELOW_MIN, ST_CIGAR_OVERFLOW, ST_END_UNREACHABLE, ST_SEQ_READ_ERR, ST_WRITE_ERR,
                              ST_UNSUPPORTED]
    for _ in range(24):
        if rng.random() < 0.5:
            read = index.sample(rng, 250, minus=rng.random() < 0.5, start=flank + rng.randrange(100))
        else:
            read = random_read(bench, index, rng.randint(80, 250))
        job = bench.job(index, read, index.header(chains=rng.randint(1, 3), min_score=40),
                        plan=lambda job, number: (rng.choice(statuses), rng.randint(0, 500)))
        if rng.random() < 0.5:
            def trigger(job, delay=rng.randint(0, 2500), squash=rng.random() < 0.4):
                if bench.cycle - job.intake_cycle >= delay:
                    bench.kill(job, squash=squash)
                    job.trigger = None

            job.trigger = trigger
    await bench.drain(100_000)
    aborted = sum(1 for job in bench.jobs if job.cpl["status"] == ST_ABORTED)
    late = sum(1 for job in bench.jobs if job.killed and not job.kill_counts)
    dut._log.info(f"{aborted} jobs aborted, {late} kills after the completion was offered, {bench.cycle} cycles")
    assert aborted >= 5, f"only {aborted} jobs aborted"


@cocotb.test()
async def test_abort_in_sort(dut):
    """An abort while a sort of 4,096 anchors runs ends the map job within a bound far below the sort."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = bench.rng
    unit = seq.random_dna(bench.np_rng, 60)
    reference = np.concatenate([seq.random_dna(bench.np_rng, 500), np.tile(unit, 120),
                                seq.random_dna(bench.np_rng, 500)]).astype(np.uint8)
    index = Index(bench, reference=reference)
    plain = Index(bench, 8000)
    read = index.sample(rng, 300, start=800)
    victim = bench.job(index, read, index.header(repeat_limit=65535, chains=2))
    # jobs behind the victim run their sorts after the cancel
    after = [bench.job(plain, random_read(bench, plain, rng.randint(150, 250)), plain.header(chains=2))
             for _ in range(3)]
    sort_seen = {"first": None}

    def trigger(job):
        ctx = dut.u_ctx
        if bench.back_tag() != job.tag or int(ctx.map_back_state_q.value) != 1:
            return
        if sort_seen["first"] is None:
            sort_seen["first"] = bench.cycle
            sort_seen["anchors"] = int(dut.map_sort_count.value)
        # in the second merge pass
        if int(dut.u_sort.sort_state_q.value) == 2 and bench.cycle - sort_seen["first"] >= 2 * 4096 + 2000:
            bench.kill(job)
            job.trigger = None

    victim.trigger = trigger
    await bench.drain(150_000)
    assert victim.abort_cycle is not None, "the victim never reached its sort"
    cycles = victim.cpl_cycle - victim.abort_cycle
    dut._log.info(f"abort {victim.abort_cycle - sort_seen['first']} cycles into the sort of "
                  f"{sort_seen['anchors']} anchors, completion {cycles} cycles after the abort")
    assert sort_seen["anchors"] == 4096, "the victim's sort is not full"
    assert victim.cpl["status"] == ST_ABORTED
    assert cycles <= ABORT_IN_SORT_CYCLES, f"completion {cycles} cycles after the abort"
    assert all(job.cpl["status"] == ST_OK for job in after), "a job after the cancel failed"
