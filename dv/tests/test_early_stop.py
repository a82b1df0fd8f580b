import numpy as np

from driver import GLOBAL, LOCAL, SEMI, dna_profile, random_dna
from env import DEFS, testcase
from test_band_scores import MODE_NAMES, band_run, check_invariants
from test_profile_commit import finish, start

REJECTED = 1 << DEFS.FLAG_REJECTED
CLIPPED = 1 << DEFS.FLAG_CLIPPED
ZDROP = 1 << DEFS.FLAG_ZDROP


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
