import statistics

from cocotb.triggers import RisingEdge

from driver import SEMI, Host, dna_profile, mutate, random_dna
from env import testcase

SWITCH_LIMIT = 4


async def watch_steps(env, engine, marks):
    band = env.dut.g_engine[engine].u_engine.u_band
    edge = RisingEdge(env.dut.clk)
    while True:
        await edge
        if int(band.band_tok_valid.value):
            if int(band.band_tok_first.value):
                marks.append(("first", env.cycle))
            if int(band.band_tok_last.value):
                marks.append(("last", env.cycle))
        if int(band.term_stop.value):
            marks.append(("stop", env.cycle))


def switch_gaps(marks):
    # gap from the last step of a job, or the step that stopped it, to step 0 of the next job on the engine
    gaps = []
    for seen in marks.values():
        for (kind, cycle), (next_kind, next_cycle) in zip(seen, seen[1:]):
            if kind != "first" and next_kind == "first":
                gaps.append(next_cycle - cycle)
        seen.clear()
    return gaps


def describe(gaps):
    counts = {gap: gaps.count(gap) for gap in sorted(set(gaps))}
    return (f"gaps={len(gaps)} min={min(gaps)} median={statistics.median(gaps)} max={max(gaps)} "
            f"histogram={counts}")


def semi_jobs(host, rng, count, slot, keep):
    jobs = []
    for _ in range(count):
        target = random_dna(rng, 400)
        query = (mutate(rng, target[:keep], 0.05) + random_dna(rng, 250))[:250]
        jobs.append(host.job(0, query, target, mode=SEMI, slot=slot))
    return jobs


async def switch_setup(env):
    host = Host(env)
    await host.commit(0, dna_profile())
    await host.commit(1, dna_profile(zdrop=40))
    await host.setup_queue(0, sq_log2=6, cq_log2=6)
    marks = {engine: [] for engine in range(env.num_engines)}
    for engine in marks:
        env.start_task(watch_steps(env, engine, marks[engine]))
    return host, marks


async def measure_switches(env, keep, slot):
    host, marks = await switch_setup(env)
    jobs = semi_jobs(host, env.rng, 8 * env.num_engines, slot, keep)
    await host.run(jobs, batch=len(jobs))
    await host.finish()
    gaps = switch_gaps(marks)
    env.check(len(gaps) >= 4 * env.num_engines, f"only {len(gaps)} job switches seen")
    return gaps


@testcase(cycles=200_000, read_latency=200, write_latency=200)
async def test_job_switch(env):
    # jobs that run to their last step
    gaps = await measure_switches(env, 250, 0)
    print(f"SWITCH last_step {describe(gaps)}")
    env.check(max(gaps) <= SWITCH_LIMIT, f"a job switch took {max(gaps)} cycles")


@testcase(cycles=200_000, read_latency=200, write_latency=200)
async def test_job_switch_after_stop(env):
    # jobs that Z-drop ends part way, so the lane drops the rest of their streams first
    gaps = await measure_switches(env, 100, 1)
    print(f"SWITCH stop {describe(gaps)}")
    env.check(max(gaps) <= SWITCH_LIMIT, f"a job switch after a stop took {max(gaps)} cycles")
