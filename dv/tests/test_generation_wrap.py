from driver import GO, Host, dna_profile, mutate, random_dna
from env import DEFS, testcase


def prof_result(value):
    return value & 1, (value >> 4) & 0xF, (value >> 8) & 0x7, value >> 16


# a slot's generation wraps from 65,535 to 1
@testcase(cycles=8_000_000, read_latency=1, write_latency=1, backpressure=0.0, jitter=0, reorder=False)
async def test_generation_wrap(env):
    rng = env.rng
    host = Host(env)
    profile = dna_profile(band_width=min(64, env.num_cells))
    slot = 6
    image = profile.to_image()
    addr = env.memory.alloc(len(image), align=64)
    env.memory.write(addr, image)
    await host.write(DEFS.REG_PROF_ADDR_LO, addr)
    await host.write(DEFS.REG_PROF_ADDR_HI, addr >> 32)
    await host.write(DEFS.REG_PROF_CMD, GO | slot)
    start = env.cycle
    status = await host.poll(DEFS.REG_PROF_STATUS, lambda value: not value & 1, interval=0)
    env.check(status >> 16 == 1, f"first commit made generation {status >> 16} active")
    host.activate(slot, 1, profile)
    spacing = env.cycle - start + 4
    last = (1 << DEFS.GEN_W) - 1

    async def check(gen, what):
        value = await host.poll(DEFS.REG_PROF_STATUS, lambda value: not value & 1, interval=0)
        done, result, result_slot, seen = prof_result(value)
        env.check((result, result_slot, seen) == (DEFS.PRES_DONE, slot, gen),
                  f"{what}: PROF_STATUS gives result {result} slot {result_slot} generation {seen}, expected "
                  f"DONE of slot {slot} generation {gen}")
        seen = await host.read(DEFS.REG_PROF_SLOT + 4 * slot) & 0xFFFF
        env.check(seen == gen, f"{what}: PROF_SLOT[{slot}] at generation {seen}, expected {gen}")

    # commits at a fixed spacing, checked now and then, so a refused command shows as a missing generation
    gen = 1
    while gen < last - 2:
        await host.write(DEFS.REG_PROF_CMD, GO | slot)
        gen += 1
        await env.cycles(spacing)
        if gen % 4096 == 0:
            await check(gen, "on the way to the wrap")
            env.log.info("generation %d at cycle %d", gen, env.cycle)
    await check(gen, "before the wrap")
    host.active_gen[slot] = gen

    # jobs pinned on both sides of the wrap
    await host.setup_queue(0, sq_log2=3, cq_log2=3)
    jobs = []
    for _ in range(5):
        await host.commit(slot, profile)
        query = random_dna(rng, rng.randint(40, 160))
        job = host.job(0, query, mutate(rng, query), slot=slot)
        jobs.append(job)
        await host.submit(job)
        await host.wait_idle()
    env.check([job.entry["gen"] for job in jobs] == [last - 1, last, 1, 2, 3],
              f"jobs pinned generations {[job.entry['gen'] for job in jobs]} across the wrap")
    await host.finish()
