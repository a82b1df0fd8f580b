import cocotb

from cln_model import mapping
from map_chain_bench import Bench, Params, locus_anchors, noise_anchors


def random_set(rng, loci, noise, r_max=2_000_000, q_max=3000, step=(8, 40), indel=3):
    anchors = []
    for _ in range(loci):
        strand = rng.randint(0, 1)
        anchors += locus_anchors(rng, strand, rng.randint(0, r_max), rng.randint(0, q_max // 2),
                                 rng.randint(2, 60), step=step, indel=indel, qlen=q_max)
    return anchors + noise_anchors(rng, noise, r_max, q_max)


def tied_anchors(anchors, f, params):
    """Anchors whose best candidate score above k is reached by more than one candidate."""
    tied = 0
    for i, a in enumerate(anchors):
        scores = []
        for j in range(max(0, i - 64), i):
            b = anchors[j]
            dr, dq = a.r - b.r, a.q - b.q
            g = abs(dr - dq)
            if a.strand == b.strand and 0 < dr <= params.max_dist and 0 < dq <= params.max_dist \
                    and g <= params.max_gap:
                scores.append(f[j] + min(dq, dr, params.k) - mapping.gap_cost(g, params.wlin, params.wlog))
        if scores and max(scores) > params.k and scores.count(max(scores)) > 1:
            tied += 1
    return tied


def stopped(chains, f, anchors):
    """Chains whose walk stopped before a used anchor, so their score is not f of their end."""
    ends = {(a.strand, a.r, a.q): i for i, a in enumerate(anchors)}
    return [c for c in chains if c.score != f[ends[(c.strand, c.r1, c.q1)]]]


@cocotb.test()
async def test_random_sets(dut):
    bench = Bench(dut, 101)
    await bench.start()
    rng = bench.rng
    stops = 0
    for case in range(10):
        anchors = random_set(rng, rng.randint(1, 12), rng.randint(0, 120))
        params = Params(k=rng.randint(10, 28), max_dist=rng.choice((500, 2000, 5000, 65535)),
                        max_gap=rng.choice((5, 50, 500)), wlin=rng.randint(0, 255), wlog=rng.randint(0, 255),
                        chains=rng.randint(1, 4), min_score=rng.randint(-50, 200), min_anchors=rng.randint(1, 6),
                        margin=rng.randint(0, 300))
        f, _, chains, _, _ = await bench.check_both(anchors, params, f"case {case}")
        stops += len(stopped(chains, f, mapping.sort_anchors(anchors)))
    dut._log.info(f"{stops} kept chains stopped before a used anchor")


@cocotb.test()
async def test_zero_and_one_anchor(dut):
    bench = Bench(dut, 102)
    await bench.start()
    await bench.check_both([], Params(qlen=100, ref_len=1000), "no anchor")
    for strand in (0, 1):
        anchor = mapping.Anchor(strand, 500, 40)
        _, _, chains, _, _ = await bench.check_both([anchor], Params(min_anchors=1, min_score=15, k=15),
                                                    f"one anchor, strand {strand}")
        assert len(chains) == 1 and chains[0].score == 15, f"{chains}"
        _, _, chains, _, _ = await bench.check_both([anchor], Params(min_anchors=1, min_score=16, k=15),
                                                    f"one anchor below the minimum, strand {strand}")
        assert not chains
    # a second job without anchors, after jobs with one
    await bench.check_both([], Params(qlen=1, ref_len=1), "no anchor again")


@cocotb.test()
async def test_full_store(dut):
    bench = Bench(dut, 103)
    # chains taken at once, so the picker's cycles are its own
    bench.ready_stall = 0.0
    await bench.start()
    rng = bench.rng
    anchors = random_set(rng, 90, 800, r_max=5_000_000, q_max=60000)
    while len(anchors) < mapping.ANCHORS_MAX:
        anchors += noise_anchors(rng, mapping.ANCHORS_MAX - len(anchors), 5_000_000, 60000)
    assert len(anchors) >= mapping.ANCHORS_MAX
    params = Params(k=19, max_dist=5000, max_gap=500, wlin=80, wlog=20, chains=4, min_score=20, min_anchors=2)
    _, _, chains, _, cycles = await bench.check_both(anchors, params, "4,096 anchors")
    assert len(chains) == 4
    dut._log.info(f"chainer: {cycles} cycles for 4,096 anchors, {cycles / 4096:.3f} cycles per anchor")
    dut._log.info(f"picker: {bench.pick_cycles[-1][1]} cycles for 4,096 anchors and 4 chains")
    assert cycles <= 4 * 4096 + 40, f"chainer takes {cycles} cycles for 4,096 anchors"

    # one chain through every anchor, the longest walk
    anchors = [mapping.Anchor(1, 7_000_000 + 16 * i, 5 + 15 * i) for i in range(mapping.ANCHORS_MAX)]
    params = Params(k=15, max_dist=100, max_gap=10, chains=2, min_score=0, min_anchors=255, margin=0)
    _, _, chains, windows, _ = await bench.check_both(anchors, params, "one chain of 4,096 anchors")
    assert [c.anchors for c in chains] == [4096] and windows[0].clip_end, f"{chains} {windows}"
    dut._log.info(f"picker: {bench.pick_cycles[-1][1]} cycles for one chain of 4,096 anchors")


@cocotb.test()
async def test_distance_and_gap_limits(dut):
    bench = Bench(dut, 104)
    await bench.start()
    rng = bench.rng
    # max gap 0 keeps exact diagonals only
    anchors = []
    for strand in (0, 1):
        anchors += locus_anchors(rng, strand, 10_000 * (strand + 1), 5, 30, step=(5, 20), indel=1)
    await bench.check_both(anchors, Params(max_gap=0, min_anchors=1), "max gap 0")

    # distances at the limit and one above it, on r and on q
    for max_dist in (1, 17, 1000, 65535):
        anchors = []
        for strand in (0, 1):
            base_r, base_q = 100_000 * (strand + 1), 0
            for dr, dq in ((max_dist, max_dist), (max_dist + 1, max_dist), (max_dist, max_dist + 1),
                           (max_dist - 1, max_dist - 1)):
                if dr < 1 or dq < 1 or base_q + dq > 65535:
                    continue
                anchors.append(mapping.Anchor(strand, base_r, base_q))
                anchors.append(mapping.Anchor(strand, base_r + dr, base_q + dq))
                base_r += 300_000
        params = Params(max_dist=max_dist, max_gap=65535, wlin=0, wlog=0, k=10, min_anchors=1, min_score=-32768)
        await bench.check_both(anchors, params, f"max distance {max_dist}")

    # reference distances above 16 bits and across the strand boundary
    anchors = [mapping.Anchor(0, 5, 10), mapping.Anchor(0, 5 + 65536 + 3, 13), mapping.Anchor(0, (1 << 32) - 3, 20),
               mapping.Anchor(1, 0, 30), mapping.Anchor(1, 40, 70), mapping.Anchor(1, (1 << 32) - 2, 90)]
    await bench.check_both(anchors, Params(max_dist=65535, max_gap=65535, wlin=0, wlog=0, min_anchors=1,
                                           ref_len=(1 << 32) - 1), "wide distances")
    # a score equal to k leaves an anchor without a predecessor, one above k links it
    anchors = [mapping.Anchor(0, 1000, 100), mapping.Anchor(0, 1010, 105), mapping.Anchor(0, 2000, 300),
               mapping.Anchor(0, 2009, 305)]
    f, pred, _, _, _ = await bench.check_both(anchors, Params(k=12, max_dist=100, max_gap=100, wlin=64, wlog=0,
                                                              min_anchors=1), "scores at k")
    assert pred == [-1, -1, -1, 2] and f[1] == 12, f"{f} {pred}"
    # equal r or equal q is never a candidate
    anchors = [mapping.Anchor(0, 100, 10), mapping.Anchor(0, 100, 30), mapping.Anchor(0, 120, 30),
               mapping.Anchor(0, 140, 50)]
    await bench.check_both(anchors, Params(min_anchors=1), "equal positions")


@cocotb.test()
async def test_weights(dut):
    bench = Bench(dut, 105)
    await bench.start()
    rng = bench.rng
    for wlin, wlog in ((0, 0), (255, 255), (0, 255), (255, 0), (1, 1)):
        anchors = random_set(rng, 8, 60, r_max=200_000, q_max=20000, step=(20, 400), indel=300)
        params = Params(k=rng.randint(10, 28), max_dist=65535, max_gap=65535, wlin=wlin, wlog=wlog,
                        min_score=-1000, min_anchors=1)
        await bench.check_both(anchors, params, f"weights {wlin}, {wlog}")


@cocotb.test()
async def test_ties(dut):
    bench = Bench(dut, 106)
    await bench.start()
    # equal sc from several candidates: anchors on a grid give many equal scores with zero weights
    anchors = [mapping.Anchor(0, 1000 + 20 * x, 100 + 20 * y) for x in range(6) for y in range(6)]
    params = Params(k=12, max_dist=200, max_gap=200, wlin=0, wlog=0, min_anchors=1, min_score=0)
    f, pred, _, _, _ = await bench.check_both(anchors, params, "grid")
    assert tied_anchors(mapping.sort_anchors(anchors), f, params) >= 10
    # isolated anchors all end a chain with f = k, so the lowest indices are tried first
    anchors = [mapping.Anchor(i % 2, 10_000 * i, 7 * i) for i in range(40)]
    _, _, chains, _, _ = await bench.check_both(anchors, Params(k=14, max_dist=100, min_anchors=1,
                                                                min_score=14), "isolated")
    assert len(chains) == 4
    # a later candidate with an equal score beats an earlier one
    anchors = [mapping.Anchor(0, 100, 10), mapping.Anchor(0, 110, 20), mapping.Anchor(0, 120, 30),
               mapping.Anchor(0, 200, 35)]
    await bench.check_both(anchors, Params(k=10, max_dist=1000, max_gap=1000, wlin=0, wlog=0, min_anchors=1),
                           "equal candidates")


@cocotb.test()
async def test_used_stop(dut):
    bench = Bench(dut, 107)
    await bench.start()
    rng = bench.rng
    # a trunk that two branches name, loaded as dp words so the walk order is exact
    anchors = [mapping.Anchor(0, 100 + 10 * i, 10 * i) for i in range(12)]
    f = [20, 40, 60, 80, 100, 120, 140, 150, 90, 160, 20, 130]
    pred = [-1, 0, 1, 2, 3, 4, 5, 6, 3, 8, -1, 5]
    params = Params(chains=4, min_score=-100, min_anchors=1).fit(anchors)
    await bench.load_anchors(anchors)
    await bench.load_dp(f, pred)
    chains, _ = await bench.check_pick(anchors, f, pred, params, "trunk and branches")
    assert any(c.score != f[[a.r for a in anchors].index(c.r1)] for c in chains), f"no stopped walk in {chains}"
    # negative chain scores after a stop, with a signed minimum
    f = [20, 60, 100, 140, 30, 200, 25]
    pred = [-1, 0, 1, 2, 3, 3, 3]
    anchors = anchors[:7]
    for min_score in (-32768, -110, -109, 0, 60, 61):
        params = Params(chains=4, min_score=min_score, min_anchors=1).fit(anchors)
        await bench.load_dp(f, pred)
        await bench.check_pick(anchors, f, pred, params, f"negative scores, minimum {min_score}")
    # random forests of predecessors, more than 16 ends
    for case in range(6):
        count = rng.randint(20, 300)
        anchors = mapping.sort_anchors(noise_anchors(rng, count, 1_000_000, 5000))
        pred = []
        for i, anchor in enumerate(anchors):
            same = [j for j in range(max(0, i - 64), i) if anchors[j].strand == anchor.strand]
            pred.append(rng.choice(same) if same and rng.random() < 0.85 else -1)
        f = [rng.randint(10, 3000) for _ in range(count)]
        params = Params(chains=rng.randint(1, 4), min_score=rng.randint(-3000, 1000),
                        min_anchors=rng.randint(1, 8)).fit(anchors)
        await bench.load_anchors(anchors)
        await bench.load_dp(f, pred)
        await bench.check_pick(anchors, f, pred, params, f"forest {case}")


@cocotb.test()
async def test_minimums(dut):
    bench = Bench(dut, 108)
    await bench.start()
    rng = bench.rng
    anchors = []
    for index, length in enumerate((2, 4, 8, 16, 30)):
        anchors += locus_anchors(rng, index % 2, 50_000 * (index + 1), 100, length, step=(20, 20), indel=0)
    sorted_anchors = mapping.sort_anchors(anchors)
    f, _ = mapping.chain_dp(sorted_anchors, 15, 5000, 500, 80, 20)
    scores = sorted(set(f))
    every = len(mapping.pick_chains(sorted_anchors, f, mapping.chain_dp(sorted_anchors, 15, 5000, 500, 80, 20)[1],
                                    4, -32768, 1))
    dropped = {"anchors": 0, "score": 0}
    for min_anchors in (1, 4, 5, 16, 17, 31, 255):
        params = Params(k=15, chains=4, min_score=-32768, min_anchors=min_anchors)
        _, _, chains, _, _ = await bench.check_both(anchors, params, f"minimum anchors {min_anchors}")
        assert all(c.anchors >= min_anchors for c in chains)
        dropped["anchors"] += len(chains) < every
    for min_score in (scores[-1], scores[-1] + 1, scores[len(scores) // 2], 32767, -32768):
        params = Params(k=15, chains=4, min_score=min_score, min_anchors=1)
        _, _, chains, _, _ = await bench.check_both(anchors, params, f"minimum score {min_score}")
        dropped["score"] += len(chains) < every
    assert all(dropped.values()), f"no chain dropped by a minimum: {dropped}"


@cocotb.test()
async def test_windows(dut):
    bench = Bench(dut, 109)
    await bench.start()
    rng = bench.rng
    seen = []
    # chains near the reference start on both strands, clipped with and without a query offset
    for strand in (0, 1):
        for r, q, margin in ((5, 40, 0), (50, 40, 20), (40, 40, 0), (3, 0, 10), (0, 0, 0), (100, 20, 100)):
            anchors = locus_anchors(rng, strand, r, q, 4, step=(10, 10), indel=0)
            params = Params(margin=margin, min_anchors=1, min_score=-32768, qlen=q + 400, ref_len=10_000)
            _, _, _, windows, _ = await bench.check_both(anchors, params, f"start r {r} q {q} strand {strand}")
            seen += windows
    # chains near the reference end
    for strand in (0, 1):
        for tail, margin in ((0, 0), (5, 30), (400, 0), (400, 50)):
            anchors = locus_anchors(rng, strand, 9000, 100, 5, step=(10, 10), indel=0)
            ref_len = anchors[-1].r + 1 + tail
            params = Params(margin=margin, min_anchors=1, min_score=-32768, qlen=anchors[-1].q + 201,
                            ref_len=ref_len)
            _, _, _, windows, _ = await bench.check_both(anchors, params, f"end tail {tail} strand {strand}")
            seen += windows
    # unclipped windows of 65,535 symbols and one more, which the limit clips, and a reference of 2^32 - 1
    for strand in (0, 1):
        for span in (65455, 65456, 65536, 130_000):
            anchors = [mapping.Anchor(strand, 1_000_000, 30), mapping.Anchor(strand, 1_000_000 + span // 2, 40),
                       mapping.Anchor(strand, 1_000_000 + span, 50)]
            params = Params(max_dist=65535, max_gap=65535, wlin=0, wlog=0, margin=10, min_anchors=1,
                            min_score=-32768, qlen=80, ref_len=(1 << 32) - 1 if span > 100_000 else 2_000_000)
            _, _, _, windows, _ = await bench.check_both(anchors, params, f"span {span} strand {strand}")
            seen += windows
    anchors = [mapping.Anchor(1, (1 << 32) - 3, 1000), mapping.Anchor(1, (1 << 32) - 2, 1001)]
    _, _, _, windows, _ = await bench.check_both(anchors, Params(margin=500, min_anchors=1, qlen=65535,
                                                                 ref_len=(1 << 32) - 1), "last reference symbols")
    seen += windows
    kinds = {
        "start clip with a query offset": any(w.clip_start and w.qoff for w in seen),
        "start clip without a query offset": any(w.clip_start and not w.qoff for w in seen),
        "no clip": any(not w.clip_start and not w.clip_end for w in seen),
        "end clip": any(w.clip_end and w.tlen < 65535 for w in seen),
        "65,535 symbols unclipped": any(w.tlen == 65535 and not w.clip_end for w in seen),
        "65,535 symbols clipped": any(w.tlen == 65535 and w.clip_end for w in seen),
    }
    missing = [kind for kind, hit in kinds.items() if not hit]
    assert not missing, f"no window of kind {missing}"




@cocotb.test()
async def test_gap_cost_range(dut):
    bench = Bench(dut, 111)
    await bench.start()
    # with both weights at 255, beta(g) passes 2^17 near g = 32,385 and 2^18 near g = 65,281, and a chain of
    # 40 anchors before the gap gives f(j) = 600, so a cost taken modulo 2^17 would link across the gap
    gaps = list(range(32_370, 32_520, 10)) + list(range(65_270, 65_420, 25)) + [1, 1000, 20_000, 40_000, 65_500]
    anchors = []
    for index, gap in enumerate(gaps):
        strand, r, q = index % 2, 200_000 * (index + 1), 100 + index
        anchors += [mapping.Anchor(strand, r + 20 * step, q + 20 * step) for step in range(40)]
        anchors.append(mapping.Anchor(strand, r + 800 + gap, q + 800))
        # a second candidate at a small gap
        anchors.append(mapping.Anchor(strand, r + 802 + gap, q + 803))
    for wlin, wlog in ((255, 255), (255, 0), (200, 100), (1, 1)):
        params = Params(k=15, max_dist=65535, max_gap=65535, wlin=wlin, wlog=wlog, min_anchors=1,
                        min_score=-32768)
        await bench.check_both(anchors, params, f"wide gaps, weights {wlin}, {wlog}")



@cocotb.test()
async def test_reference_halves(dut):
    bench = Bench(dut, 112)
    await bench.start()
    # pairs whose r straddle a multiple of 2^16, at distances around 2^16, and near 2^32
    pairs = []
    for base in (1 << 16, 5 << 16, 0xFFFF << 16):
        for before, after in ((6, 4), (1, 0), (1, 65534), (1, 65535), (2, 65534), (40_000, 25_535),
                              (40_000, 25_536), (65_535, 0), (65_535, 1), (65_536, 0), (3, 65_536)):
            if base + after < 1 << 32:
                pairs.append((base - before, base + after))
    anchors = []
    for index, (r_before, r_after) in enumerate(pairs):
        strand, q = index % 2, 10 * index
        anchors += [mapping.Anchor(strand, r_before, q), mapping.Anchor(strand, r_after, q + 5)]
    params = Params(k=12, max_dist=65535, max_gap=65535, wlin=0, wlog=0, min_anchors=1, min_score=-32768,
                    ref_len=(1 << 32) - 1)
    f, pred, _, _, _ = await bench.check_both(anchors, params, "reference halves")
    assert sum(p >= 0 for p in pred) >= 10, f"only {sum(p >= 0 for p in pred)} links"


async def check_cancel(bench, anchors, params, cancel_at, label, hold_done=0):
    """Runs a job with a cancel and checks its dp words against the model. Returns the cycles of the writes
    by index and the first cycle of the done."""
    f, pred = mapping.chain_dp(anchors, params.k, params.max_dist, params.max_gap, params.wlin, params.wlog)
    await bench.load_anchors(anchors)
    words, done = await bench.run_chain_cancel(len(anchors), params, cancel_at, hold_done)
    wrong = [(i, mapping.unpack_dp_word(data), (f[i], pred[i])) for i, (data, _) in words.items()
             if mapping.unpack_dp_word(data) != (f[i], pred[i])]
    assert not wrong, f"{label}: {len(wrong)} dp words differ, first (index, seen, expected) {wrong[:4]}"
    return {i: cycle for i, (_, cycle) in words.items()}, done


@cocotb.test()
async def test_cancel(dut):
    bench = Bench(dut, 110)
    await bench.start()
    rng = bench.rng
    params = Params(k=15, max_dist=5000, max_gap=500, wlin=80, wlog=20, min_anchors=1, min_score=0)
    anchors = mapping.sort_anchors(random_set(rng, 6, 200))
    count = len(anchors)

    # the same job without a cancel gives the cycle of every write and of the done
    times, normal = await check_cancel(bench, anchors, params, None, "no cancel")
    assert sorted(times) == list(range(count)) and normal == 4 * count + 16, f"done in cycle {normal}"

    def check(label, cancel_at, seen, done):
        # the writes up to the cycle of the pulse happen, none after, and the done follows in the next cycle
        expected = sorted(i for i, cycle in times.items() if cycle <= cancel_at)
        assert sorted(seen) == expected, f"{label}: words {sorted(seen)[-3:]} expected {expected[-3:]}"
        assert done == min(cancel_at + 1, normal), f"{label}: done in cycle {done}"

    # in the start cycle, twice in a row, the second with the done held
    for hold_done in (0, 3):
        seen, done = await check_cancel(bench, anchors, params, 0, "start cycle", hold_done)
        check("start cycle", 0, seen, done)

    # in mid-run, at every phase, around the first write and in the drain
    for cancel_at in (1, 2, 3, 4, 5, 6, 7, 8, min(times.values()) - 1, min(times.values()),
                      2 * count + 1, 2 * count + 2, 2 * count + 3, 2 * count + 4, 4 * count, 4 * count + 8):
        seen, done = await check_cancel(bench, anchors, params, cancel_at, f"cancel in cycle {cancel_at}")
        check(f"cancel in cycle {cancel_at}", cancel_at, seen, done)

    # right before the done, and while the done waits for its ready
    for cancel_at in (normal - 3, normal - 2, normal - 1):
        seen, done = await check_cancel(bench, anchors, params, cancel_at, f"cancel in cycle {cancel_at}")
        check(f"cancel in cycle {cancel_at}", cancel_at, seen, done)
    seen, done = await check_cancel(bench, anchors, params, normal + 2, "cancel while the done waits", hold_done=5)
    assert len(seen) == count and done == normal, f"done waiting: {len(seen)} words, done in cycle {done}"

    # a job without anchors, cancelled in its start cycle
    seen, done = await check_cancel(bench, [], params, 0, "no anchor")
    assert not seen and done == 1, f"no anchor: done in cycle {done}"

    # normal jobs after a cancel match the model
    await bench.check_both(anchors, params, "after a cancel")
    await check_cancel(bench, anchors, params, 2 * count, "cancel in mid-run again")
    full = mapping.sort_anchors(random_set(rng, 10, 400))
    await bench.check_both(full, Params(k=19, max_gap=50, wlin=30, wlog=9, min_anchors=2, min_score=20),
                           "second job after a cancel")
