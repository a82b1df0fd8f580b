import cocotb

from cln_model import mapping
from map_pick_bench import ANCHORS_MAX, Bench, Job, dp_job, forest_job, locus_anchors, noise_anchors


def random_set(rng, loci, noise, r_max=2_000_000, q_max=3000):
    anchors = []
    for _ in range(loci):
        anchors += locus_anchors(rng, rng.randint(0, 1), rng.randint(0, r_max), rng.randint(0, q_max // 2),
                                 rng.randint(2, 60), qlen=q_max)
    return anchors + noise_anchors(rng, noise, r_max, q_max)


@cocotb.test()
async def test_random_jobs(dut):
    bench = Bench(dut, 201)
    await bench.start()
    rng = bench.rng
    kept = stopped = 0
    for case in range(8):
        job = dp_job(random_set(rng, rng.randint(1, 12), rng.randint(0, 150)), k=rng.randint(10, 28),
                     max_gap=rng.choice((50, 500)), chains=1 + case % 4, min_score=rng.randint(-50, 150),
                     min_anchors=rng.randint(1, 5), margin=rng.randint(0, 300), rng=rng)
        seen, _, _ = await bench.check(job, f"chained set {case}")
        kept += len(seen)
    for case in range(8):
        job = forest_job(rng, rng.randint(20, 400), chains=1 + case % 4, min_score=rng.randint(-3000, 1000),
                         min_anchors=rng.randint(1, 8), margin=rng.randint(0, 100))
        seen, _, _ = await bench.check(job, f"forest {case}")
        ends = {(a.strand, a.r, a.q): i for i, a in enumerate(job.anchors)}
        stopped += sum(c.score != job.f[ends[(c.strand, c.r1, c.q1)]] for c in seen)
        kept += len(seen)
    dut._log.info(f"{kept} chains kept, {stopped} of them stopped before a used anchor")
    assert stopped, "no walk stopped before a used anchor"


@cocotb.test()
async def test_chain_counts_and_minimums(dut):
    bench = Bench(dut, 202)
    await bench.start()
    rng = bench.rng
    anchors = []
    for index, length in enumerate((2, 4, 8, 16, 30, 45)):
        anchors += locus_anchors(rng, index % 2, 50_000 * (index + 1), 100, length, step=(20, 20), indel=0)
    anchors += noise_anchors(rng, 40, 400_000, 2000)
    every = dp_job(anchors, chains=4, min_score=-32768, min_anchors=1)
    scores = sorted(c.score for c in every.expected)
    for chains in range(5):
        seen, _, _ = await bench.check(dp_job(anchors, chains=chains, min_score=-32768, min_anchors=1),
                                       f"{chains} chains")
        assert len(seen) == min(chains, len(every.expected))
    dropped = set()
    for min_anchors in (1, 4, 5, 16, 17, 31, 46, 255):
        job = dp_job(anchors, chains=4, min_score=-32768, min_anchors=min_anchors)
        seen, _, _ = await bench.check(job, f"minimum anchors {min_anchors}")
        assert all(c.anchors >= min_anchors for c in seen)
        if len(seen) < len(every.expected):
            dropped.add("anchors")
    for min_score in (scores[0], scores[0] + 1, scores[-1], scores[-1] + 1, 32767, -32768, -1):
        job = dp_job(anchors, chains=4, min_score=min_score, min_anchors=1)
        seen, _, _ = await bench.check(job, f"minimum score {min_score}")
        assert all(c.score >= min_score for c in seen)
        if len(seen) < len(every.expected):
            dropped.add("score")
    assert dropped == {"anchors", "score"}, f"no chain dropped by a minimum: {dropped}"
    # negative scores after a stop against a signed minimum
    trunk = [mapping.Anchor(0, 100 + 10 * i, 10 * i) for i in range(7)]
    for min_score in (-32768, -110, -109, 0, 60, 61):
        job = Job(trunk, [20, 60, 100, 140, 30, 200, 25], [-1, 0, 1, 2, 3, 3, 3], min_score=min_score)
        await bench.check(job, f"negative scores, minimum {min_score}")
    # no anchor and one anchor
    await bench.check(Job([], [], [], qlen=100, ref_len=1000), "no anchor")
    seen, _, _ = await bench.check(Job([mapping.Anchor(1, 500, 40)], [15], [-1], min_score=15), "one anchor")
    assert len(seen) == 1


@cocotb.test()
async def test_windows(dut):
    bench = Bench(dut, 203)
    await bench.start()
    rng = bench.rng
    seen = []
    for strand in (0, 1):
        # near the reference start, with and without a query offset
        for r, q, margin in ((5, 40, 0), (50, 40, 20), (40, 40, 0), (3, 0, 10), (0, 0, 0), (100, 20, 100)):
            job = dp_job(locus_anchors(rng, strand, r, q, 4, step=(10, 10), indel=0), margin=margin,
                         min_score=-32768, qlen=q + 400, ref_len=10_000)
            seen += (await bench.check(job, f"start r {r} q {q} strand {strand}"))[1]
        # near the reference end
        for tail, margin in ((0, 0), (5, 30), (400, 0), (400, 50)):
            anchors = locus_anchors(rng, strand, 9000, 100, 5, step=(10, 10), indel=0)
            job = dp_job(anchors, margin=margin, min_score=-32768, qlen=anchors[-1].q + 201,
                         ref_len=anchors[-1].r + 1 + tail)
            seen += (await bench.check(job, f"end tail {tail} strand {strand}"))[1]
        # clipped at both ends, a short reference under a long read
        anchors = locus_anchors(rng, strand, 30, 200, 6, step=(20, 20), indel=0)
        job = dp_job(anchors, margin=10, min_score=-32768, qlen=2000, ref_len=anchors[-1].r + 40)
        seen += (await bench.check(job, f"both ends strand {strand}"))[1]
        # spans around the longest target, and the last symbols of a reference of 2^32 - 1
        for span in (65455, 65456, 65536, 130_000):
            anchors = [mapping.Anchor(strand, 1_000_000, 30), mapping.Anchor(strand, 1_000_000 + span // 2, 40),
                       mapping.Anchor(strand, 1_000_000 + span, 50)]
            job = Job(anchors, [15, 30, 45], [-1, 0, 1], min_score=-32768, margin=10, qlen=80,
                      ref_len=(1 << 32) - 1 if span > 100_000 else 2_000_000)
            seen += (await bench.check(job, f"span {span} strand {strand}"))[1]
        anchors = [mapping.Anchor(strand, (1 << 32) - 3, 1000), mapping.Anchor(strand, (1 << 32) - 2, 1001)]
        job = Job(anchors, [15, 16], [-1, 0], margin=500, qlen=65535, ref_len=(1 << 32) - 1)
        seen += (await bench.check(job, f"last reference symbols strand {strand}"))[1]
    kinds = {
        "start clip with a query offset": any(w.clip_start and w.qoff for w in seen),
        "start clip without a query offset": any(w.clip_start and not w.qoff for w in seen),
        "both clips": any(w.clip_start and w.clip_end for w in seen),
        "no clip": any(not w.clip_start and not w.clip_end for w in seen),
        "end clip": any(w.clip_end and w.tlen < 65535 for w in seen),
        "65,535 symbols unclipped": any(w.tlen == 65535 and not w.clip_end for w in seen),
        "65,535 symbols clipped": any(w.tlen == 65535 and w.clip_end for w in seen),
    }
    missing = [kind for kind, hit in kinds.items() if not hit]
    assert not missing, f"no window of kind {missing}"


@cocotb.test()
async def test_full_store(dut):
    bench = Bench(dut, 204)
    bench.ready_stall = 0.0
    await bench.start()
    rng = bench.rng
    # 4,096 anchors, every used mark word and the end window across the whole bank
    job = forest_job(rng, ANCHORS_MAX, link=0.97, chains=4, min_score=-32768, min_anchors=1)
    _, _, cycles = await bench.check(job, "forest of 4,096 anchors")
    dut._log.info(f"picker: {cycles} cycles for a forest of 4,096 anchors")
    # one chain through every anchor, the longest walk
    count = ANCHORS_MAX
    anchors = [mapping.Anchor(1, 7_000_000 + 16 * i, 5 + 15 * i) for i in range(count)]
    job = Job(anchors, [15 * (i + 1) for i in range(count)], [i - 1 for i in range(count)], chains=2,
              min_score=0, min_anchors=255, margin=0)
    seen, windows, cycles = await bench.check(job, "one chain of 4,096 anchors")
    assert [c.anchors for c in seen] == [count] and windows[0].clip_end, f"{seen} {windows}"
    dut._log.info(f"picker: {cycles} cycles for one chain of 4,096 anchors")


@cocotb.test()
async def test_cancel(dut):
    bench = Bench(dut, 205)
    await bench.start()
    rng = bench.rng
    always = lambda cycle: True  # noqa: E731
    job = dp_job(random_set(rng, 10, 200), chains=4, min_score=0, min_anchors=2, rng=rng)
    assert len(job.expected) == 4, f"{job.expected}"
    count = len(job.anchors)
    seen, _, cycles = await bench.check(job, "uncancelled", ready=always)

    # in the start cycle, in the scan, in the walks and windows, and in the cycle before the done
    for cancel_at in (0, 1, count // 2, count - 1, count + 3, count + 8, count + 20, cycles - 40, cycles - 10,
                      cycles - 1):
        reads = bench.reads
        seen, _, done = await bench.check(job, f"cancel at {cancel_at}", cancel_at=cancel_at, ready=always)
        assert done == cancel_at + 1, f"cancel at {cancel_at}: done at {done}"
        if cancel_at == 0:
            assert not seen and bench.reads == reads, f"{len(seen)} chains, {bench.reads - reads} reads"
        await bench.check(job, f"after a cancel at {cancel_at}", ready=always)

    # every cycle of the last walks, windows and offers
    for cancel_at in range(cycles - 48, cycles):
        _, _, done = await bench.check(job, f"cancel at {cancel_at}", cancel_at=cancel_at, ready=always)
        assert done == cancel_at + 1, f"cancel at {cancel_at}: done at {done}"
    await bench.check(job, "after the cancels of the last cycles", ready=always)

    # at an offer that was held back, withdrawn without ready and counted with it
    for index in range(4):
        for take in (False, True):
            seen, _, _ = await bench.check(job, f"cancel at offer {index}, ready {take}",
                                           cancel_offer=(index, take), ready=always)
            assert len(seen) == index + take, f"{len(seen)} chains"
            await bench.check(job, f"after a cancel at offer {index}", ready=always)

    # while the done handshake is offered and not taken
    seen, kept, done = await bench.run(job, cancel_at=cycles, ready=always, hold_done=3)
    assert [c for c, _ in seen] == job.expected and kept == 4, f"{seen} {kept}"
    await bench.check(job, "after a cancel at the offered done", ready=always)
    # random cancels under random backpressure, each followed by a normal job
    for case in range(6):
        job = forest_job(rng, rng.randint(50, 600), chains=rng.randint(1, 4), min_score=rng.randint(-500, 500))
        cancel_at = rng.randint(0, len(job.anchors) + 120)
        await bench.check(job, f"random cancel {case} at {cancel_at}", cancel_at=cancel_at)
        await bench.check(job, f"after random cancel {case}")
