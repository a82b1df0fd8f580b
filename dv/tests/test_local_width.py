import numpy as np

from driver import LOCAL, Host, dna_profile, model_align, model_profile, mutate, random_dna
from env import testcase

MAX_LEN = 65535


def widest_protein_profile():
    # the largest entry an int8 table holds, with the rest of the range margin spent on low entries and gaps
    table = np.full((32, 32), -4, dtype=np.int64)
    np.fill_diagonal(table, 127)
    return model_profile.protein_profile(table, 21, 10)


@testcase(cycles=400_000)
async def test_local_large_score(env):
    rng = env.rng
    protein = widest_protein_profile()
    dna = dna_profile(100, -103, 5, 8, n_score=-103)
    for profile in (protein, dna):
        env.check(model_profile.range_margin(profile) == 255 and model_profile.check_profile(profile) == "DONE",
                  "a profile of the test is not at the limit of the commit check")
    host = Host(env)
    await host.commit(0, protein)
    await host.commit(1, dna)
    await host.setup_queue(0)

    # identical protein pair of the longest length, 127 on every step of the diagonal
    query = [rng.randrange(20) for _ in range(MAX_LEN)]
    long_job = host.job(0, query, query, mode=LOCAL, protein=True)

    # dna score passes 2^19 and 2^20 on an exact run, then a mutated stretch pulls cells down across the floor
    run = random_dna(rng, 10_600)
    tail = random_dna(rng, 3_000)
    dna_query = run + tail
    dna_target = run + mutate(rng, tail, 0.3)
    dna_job = host.job(0, dna_query, dna_target, mode=LOCAL, slot=1)
    expected = model_align.align(dna_query, dna_target, dna, LOCAL)
    env.check(expected.score > 1 << 20, f"the dna job scores {expected.score}, under 2^20")

    await host.run([long_job, dna_job], batch=2)
    await host.finish()
    env.check(long_job.entry["score"] == MAX_LEN * 127,
              f"the identical protein pair scored {long_job.entry['score']}")
    await host.check_cells()
