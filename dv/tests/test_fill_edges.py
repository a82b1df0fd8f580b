from driver import GLOBAL, LOCAL, SEMI, dna_profile, mutate, random_dna
from env import testcase
from test_features import fit, model_result, run_twins, setup


@testcase(cycles=150_000)
async def test_fill_past_query_end(env):
    # the band's cells below the last query row at a tile start take no query row in the recompute fill
    rng = env.rng
    profiles = {0: dna_profile(), 1: dna_profile(band_width=24), 2: dna_profile(band_width=24, adaptive=True)}
    host = await setup(env, profiles, sq_log2=4, cq_log2=4)
    jobs = []

    # queries shorter than half the band, so every fill reaches below the last row
    for mode in (GLOBAL, SEMI, LOCAL):
        for _ in range(2):
            qlen = rng.randint(3, 30)
            target = random_dna(rng, rng.randint(1100, 2600))
            start = rng.randrange(len(target) - qlen)
            query = fit(rng, mutate(rng, target[start:start + qlen], 0.05), qlen)
            jobs.append(host.job(0, query, target, mode=mode, slot=0, cigar=True))

    # a narrow band that slides along the last row before a later tile starts
    for mode in (GLOBAL, SEMI, LOCAL):
        for slot in (1, 2):
            qlen = rng.randint(100, 400)
            target = random_dna(rng, rng.randint(1500, 3000))
            query = fit(rng, mutate(rng, target[:qlen], 0.04), qlen)
            jobs.append(host.job(0, query, target, mode=mode, slot=slot, cigar=True))

    for job in jobs:
        result = model_result(profiles[job.slot], job)
        env.check(result.tiles > 1, f"a {len(job.query)}x{len(job.target)} job of mode {job.mode} spans "
                  f"{result.tiles} tile")
    await run_twins(host, jobs, batch=4)
    await host.check_cells()
