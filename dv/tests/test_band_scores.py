import numpy as np

from driver import (GLOBAL, LOCAL, SEMI, dna_profile, model_align, model_checks, model_profile, mutate,
                    race_logic_profile, random_dna)
from env import DEFS, testcase
from test_features import protein_table
from test_profile_commit import MODES, finish, start

MODE_NAMES = {GLOBAL: "global", SEMI: "semi-global", LOCAL: "local"}
NEG = float("-inf")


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


@testcase(cycles=120_000)
async def test_long_gap_runs(env):
    rng = env.rng
    dna = dna_profile()
    host = await start(env, {0: dna}, sq_log2=4, cq_log2=4)
    jobs = []
    for qlen, tlen in ((1, 5849), (5849, 1), (3, 9000), (9000, 3)):
        query = random_dna(rng, qlen)
        target = random_dna(rng, tlen)
        jobs.append(host.job(0, query, target, mode=GLOBAL, cigar=True))
    await host.run(jobs, batch=4)
    await finish(env, host, jobs)

    # every job holds a gap run of more than 4,095 symbols
    stats = {}
    for job in jobs:
        check_invariants(env, job, dna, stats)
