from driver import Host, dna_profile, mutate, random_dna
from env import testcase


def related(rng, length, rate=0.05):
    query = random_dna(rng, length)
    return query, (mutate(rng, query, rate) + random_dna(rng, length))[:length]


@testcase(cycles=150_000)
async def test_chunked_sequences(env):
    # a band wider than the engine is rejected at commit, and its jobs would end before any read
    rng = env.rng
    host = Host(env)
    await host.commit(0, dna_profile(band_width=env.num_cells))
    await host.setup_queue(0, sq_log2=4, cq_log2=4)

    # sequences of two to four window chunks, rung at once so the next job's chunks arrive early
    jobs = []
    for index in range(3 * env.num_engines):
        query, target = related(rng, rng.randint(1100, 1600))
        jobs.append(host.job(0, query, target, qenc=index % 2, tenc=index // 2 % 2, qrc=index % 3 == 1))
    await host.run(jobs, batch=len(jobs))
    await host.finish()
