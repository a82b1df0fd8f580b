import math
import statistics

import numpy as np
from cocotb.triggers import RisingEdge

from driver import (GLOBAL, LOCAL, SEMI, Host, dna_profile, model_align, model_checks, model_profile, model_seq,
                    mutate, qreg, random_dna)
from env import DEFS, ENTRY_BYTES, testcase


def protein_table(rng):
    table = np.array([[rng.randint(-4, 2) for _ in range(32)] for _ in range(32)])
    for symbol in range(32):
        table[symbol, symbol] = rng.randint(4, 11)
    return table


def extension_pair(rng, qlen, tlen, rate=0.05, alphabet=4):
    target = [rng.randrange(alphabet) for _ in range(tlen)]
    query = mutate(rng, target[:qlen], rate, alphabet)[:qlen]
    query += [rng.randrange(alphabet) for _ in range(qlen - len(query))]
    return query, target


def local_pair(rng, length, flank, rate=0.05):
    core = random_dna(rng, length)
    query = random_dna(rng, rng.randint(0, flank)) + core + random_dna(rng, rng.randint(0, flank))
    target = random_dna(rng, rng.randint(0, flank)) + mutate(rng, core, rate) + random_dna(rng, flank)
    return query, target


async def setup(env, profiles, queues=(0,), **options):
    host = Host(env)
    for slot, profile in profiles.items():
        await host.commit(slot, profile)
    for index in queues:
        await host.setup_queue(index, **options)
    return host


async def run_jobs(host, jobs, batch=3):
    await host.run(jobs, batch=batch)
    await host.finish()


@testcase(cycles=300_000)
async def test_semiglobal(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(), 1: dna_profile(3, -2, 2, 1, band_width=31)},
                       sq_log2=6, cq_log2=6)
    jobs = []
    for _ in range(40):
        query, target = extension_pair(rng, rng.randint(1, 200), rng.randint(1, 320), rng.choice((0.02, 0.1)))
        jobs.append(host.job(0, query, target, mode=SEMI, slot=rng.randrange(2)))
    await run_jobs(host, jobs)
    await host.check_cells()


@testcase(cycles=300_000)
async def test_local(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(), 2: dna_profile(1, -1, 1, 1, band_width=20)},
                       sq_log2=6, cq_log2=6)
    jobs = []
    for _ in range(36):
        query, target = local_pair(rng, rng.randint(1, 120), 60, rng.choice((0.0, 0.1)))
        jobs.append(host.job(0, query, target, mode=LOCAL, slot=rng.choice((0, 2))))
    jobs.append(host.job(0, [0] * 40, [1] * 50, mode=LOCAL))
    await run_jobs(host, jobs)
    zero = [job for job in jobs if job.query == [0] * 40]
    for job in zero:
        env.check(job.entry["score"] == 0 and job.entry["qend"] == 0 and job.entry["tend"] == 0,
                  "an unrelated local pair did not report an empty alignment")
    await host.check_cells()


@testcase(cycles=300_000)
async def test_zdrop(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(zdrop=30), 1: dna_profile(zdrop=1), 3: dna_profile(zdrop=200)},
                       sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(24):
        prefix = random_dna(rng, rng.randint(20, 120))
        query = prefix + random_dna(rng, rng.randint(50, 300))
        target = mutate(rng, prefix, 0.03) + random_dna(rng, rng.randint(50, 300))
        jobs.append(host.job(0, query, target, mode=rng.choice((SEMI, LOCAL)), slot=rng.choice((0, 1, 3))))
    await run_jobs(host, jobs)
    stopped = [job for job in jobs if job.entry["flags"] >> DEFS.FLAG_ZDROP & 1]
    env.check(stopped, "no job ended by Z-drop")
    await host.check_cells()


@testcase(cycles=300_000)
async def test_early_rejection(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(min_score=60), 1: dna_profile(min_score=-50),
                             2: dna_profile(min_score=10, zdrop=40)}, sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(30):
        length = rng.randint(20, 400)
        query = random_dna(rng, length)
        target = mutate(rng, query, 0.05) if rng.random() < 0.4 else random_dna(rng, rng.randint(20, 400))
        jobs.append(host.job(0, query, target, mode=rng.choice((GLOBAL, SEMI, LOCAL)), slot=rng.randrange(3)))
    await run_jobs(host, jobs)
    rejected = [job for job in jobs if job.entry["flags"] >> DEFS.FLAG_REJECTED & 1]
    below = [job for job in jobs if job.entry["status"] == DEFS.ST_BELOW_MIN]
    env.check(rejected and len(below) > len(rejected), "rejection and plain BELOW_MIN were not both seen")
    await host.check_cells()


def fit(rng, symbols, length):
    return (symbols + random_dna(rng, length))[:length]


def twin(host, job):
    plain = host.job(job.queue, job.query, job.target, slot=job.slot, mode=job.mode, protein=job.protein,
                     like=job)
    plain.query_errors, plain.target_errors = job.query_errors, job.target_errors
    return plain


def compare_twins(env, pairs):
    # a CIGAR job reports the score, end cell, status and flags of the job without CIGAR
    for traced, plain in pairs:
        seen, score_only = traced.entry, plain.entry
        status = seen["status"]
        if status == DEFS.ST_WRITE_ERR:
            continue
        names = ["score", "qend", "tend", "flags"] + (["qstart", "tstart"] if traced.mode != LOCAL else [])
        wrong = [f"{name} {seen[name]} (without CIGAR {score_only[name]})" for name in names
                 if seen[name] != score_only[name]]
        expected = DEFS.ST_OK if status == DEFS.ST_CIGAR_OVERFLOW else status
        if score_only["status"] != expected:
            wrong.append(f"status {status:#x} (without CIGAR {score_only['status']:#x})")
        env.check(not wrong, f"cookie {traced.cookie:#x} ({len(traced.query)}x{len(traced.target)} mode "
                  f"{traced.mode}) with CIGAR: " + ", ".join(wrong))


async def run_twins(host, jobs, batch=3, alone=False):
    # the jobs with CIGAR first, then the same jobs without, comparing completions and cell updates
    env = host.env
    plain = [twin(host, job) for job in jobs]
    groups = [[pair] for pair in zip(jobs, plain)] if alone else [list(zip(jobs, plain))]
    for group in groups:
        counts = [await host.read_cells()]
        for side in (0, 1):
            await run_jobs(host, [pair[side] for pair in group], batch)
            counts.append(await host.read_cells())
        traced, score_only = counts[1] - counts[0], counts[2] - counts[1]
        env.check(traced == score_only, f"{len(group)} CIGAR jobs made {traced} cell updates, the same jobs "
                  f"without CIGAR {score_only}")
        compare_twins(env, group)
    return plain


def model_result(profile, job):
    return model_align.align(job.query, job.target, profile, job.mode, cigar=True, protein=job.protein,
                             num_cells=64)


def gap_runs(result):
    # first and last step of the cells of every gap run of a model CIGAR
    i, j = result.qstart - 1, result.tstart - 1
    runs = []
    for op, length in result.cigar:
        if op == DEFS.CIGAR_M:
            i, j = i + length, j + length
            continue
        first = i + j + 1
        if op == DEFS.CIGAR_I:
            i += length
        else:
            j += length
        runs.append((op, first, i + j))
    return runs


@testcase(cycles=300_000)
async def test_cigar(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(), 4: dna_profile(2, -3, 5, 1, band_width=40)},
                       sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(30):
        query = random_dna(rng, rng.randint(1, 300), n_rate=0.02)
        target = mutate(rng, query, rng.choice((0.01, 0.1, 0.2)))
        jobs.append(host.job(0, query, target, slot=rng.choice((0, 4)), cigar=True))
    await run_twins(host, jobs)
    await host.check_cells()


@testcase(cycles=400_000)
async def test_cigar_modes(env):
    rng = env.rng
    table = protein_table(rng)
    host = await setup(env, {0: dna_profile(), 1: dna_profile(zdrop=30), 2: dna_profile(min_score=40),
                             3: dna_profile(adaptive=True, band_width=24),
                             4: model_profile.protein_profile(table, 11, 1)}, sq_log2=5, cq_log2=5)
    jobs = []
    for index in range(36):
        slot = index % 5
        mode = (GLOBAL, SEMI, LOCAL)[index // 5 % 3]
        protein = slot == 4
        if protein:
            query, target = extension_pair(rng, rng.randint(1, 150), rng.randint(1, 200), 0.1, 20)
        elif mode == LOCAL:
            query, target = local_pair(rng, rng.randint(1, 120), 60, 0.05)
        else:
            query, target = extension_pair(rng, rng.randint(1, 200), rng.randint(1, 260), 0.05)
        options = {}
        if not protein:
            options = {"qenc": index % 2, "tenc": index // 2 % 2, "qrc": index % 3 == 0}
            if options["qenc"]:
                query = [4 if rng.random() < 0.02 else symbol for symbol in query]
        jobs.append(host.job(0, query, target, mode=mode, slot=slot, cigar=True, protein=protein, **options))
    await run_twins(host, jobs)
    seen = {(job.mode, "protein" if job.protein else ("rc" if job.qrc else "") + ("2bit", "4bit")[job.qenc])
            for job in jobs}
    for mode in (GLOBAL, SEMI, LOCAL):
        for kind in ("2bit", "4bit", "rc2bit", "rc4bit", "protein"):
            env.check((mode, kind) in seen, f"no CIGAR job of mode {mode} with {kind} query")
    await host.check_cells()


@testcase(cycles=200_000)
async def test_cigar_write_error(env):
    rng = env.rng
    profile = dna_profile()
    host = await setup(env, {0: profile}, sq_log2=3, cq_log2=3)
    jobs = []
    victims = []
    for index in range(8):
        query = random_dna(rng, rng.randint(150, 300))
        target = mutate(rng, query, 0.15)
        job = host.job(0, query, target, cigar=True)
        if index in (1, 3, 5):
            # every word, the last word, or one word in the middle of the CIGAR
            words = len(model_result(profile, job).cigar_words)
            room = job.rsize // 4
            word = {1: None, 3: words - 1, 5: words // 2}[index]
            if word is None:
                env.port.write_errors.append((job.raddr, job.raddr + job.rsize))
            else:
                addr = job.raddr + 4 * (room - words + word)
                env.port.write_errors.append((addr, addr + 4))
            job.accept = (DEFS.ST_WRITE_ERR,)
            victims.append(job)
        jobs.append(job)
    await run_twins(host, jobs, batch=1)
    for job in jobs:
        expected = DEFS.ST_WRITE_ERR if job in victims else DEFS.ST_OK
        env.check(job.entry["status"] == expected, f"CIGAR job {jobs.index(job)} completed "
                  f"{job.entry['status']:#x}, expected {expected:#x}")


@testcase(cycles=200_000)
async def test_cigar_overflow(env):
    rng = env.rng
    profiles = {0: dna_profile(), 1: dna_profile(1, -3, 5, 2, zdrop=40)}
    host = await setup(env, profiles, sq_log2=4, cq_log2=4)
    jobs = []
    while len(jobs) < 12:
        index = len(jobs)
        mode = (GLOBAL, SEMI, LOCAL)[index % 3]
        slot = index // 3 % 2
        if mode == LOCAL:
            query, target = local_pair(rng, rng.randint(30, 150), 40, 0.15)
        else:
            query, target = extension_pair(rng, rng.randint(30, 150), rng.randint(30, 180), 0.15)
        result = model_align.align(query, target, profiles[slot], mode, cigar=True)
        words = len(result.cigar_words)
        if result.status != DEFS.ST_OK or words < 3:
            continue

        # one word short, exactly the CIGAR, and a single word
        room = (words - 1, words, 1, words)[index % 4]
        rsize = 4 * room + (0 if index % 4 == 1 else rng.randrange(4))
        job = host.job(0, query, target, mode=mode, slot=slot, cigar=True, rsize=rsize)
        job.room = room
        jobs.append(job)
    await run_twins(host, jobs)
    for job in jobs:
        expected = DEFS.ST_OK if job.room == job.entry["words"] else DEFS.ST_CIGAR_OVERFLOW
        env.check(job.entry["status"] == expected, f"a CIGAR of {job.entry['words']} words in {job.rsize} "
                  f"bytes completed {job.entry['status']:#x}")
    await host.check_cells()


@testcase(cycles=150_000)
async def test_local_zero_cigar(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(), 1: dna_profile(1, -1, 1, 1, band_width=20)},
                       sq_log2=4, cq_log2=4)
    jobs = []
    for index in range(8):
        query = [rng.choice((0, 1)) for _ in range(rng.randint(1, 120))]
        target = [rng.choice((2, 3)) for _ in range(rng.randint(1, 120))]
        rsize = rng.choice((4, 4 * (len(query) + len(target))))
        jobs.append(host.job(0, query, target, mode=LOCAL, slot=index % 2, cigar=True, rsize=rsize))
    jobs.append(host.job(0, [0] * 40, [1] * 50, mode=LOCAL, cigar=True))
    await run_twins(host, jobs)
    for job in jobs:
        entry = job.entry
        fields = [entry[name] for name in ("score", "qstart", "qend", "tstart", "tend", "words")]
        env.check(entry["status"] == DEFS.ST_OK and not any(fields),
                  f"local job without a positive cell completed {entry['status']:#x} with {fields}")
    await host.check_cells()


@testcase(cycles=200_000)
async def test_cigar_long_then_short(env):
    # both ends of the pointer store in turn, each long job filling nearly all of it
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, sq_log2=4, cq_log2=4)
    await host.park(((1 << env.num_engines) - 1) & ~1)
    jobs = []
    for length in (500, 30, 500, 12, 500):
        query = random_dna(rng, length)
        target = fit(rng, mutate(rng, query, 0.05), length + (10 if length < 100 else 0))
        jobs.append(host.job(0, query, target, cigar=True))
    await run_twins(host, jobs, batch=len(jobs))
    engines = {job.entry["engine"] for job in jobs}
    env.check(engines == {0}, f"jobs ran on engines {sorted(engines)} with engine 0 alone unparked")
    await host.park(0)
    await host.check_cells()


@testcase(cycles=500_000)
async def test_tiled_cigar(env):
    rng = env.rng
    profiles = {0: dna_profile(), 1: dna_profile(adaptive=True)}
    host = await setup(env, profiles, sq_log2=5, cq_log2=5)
    jobs = []

    # last step 1,023, 1,024 and 1,025
    for last in (1023, 1024, 1025):
        for mode in (GLOBAL, SEMI, LOCAL):
            qlen = (last + 2) // 2
            target = random_dna(rng, last + 2 - qlen)
            query = fit(rng, mutate(rng, target, 0.04), qlen)
            job = host.job(0, query, target, mode=mode, slot=mode % 2, cigar=True)
            job.tiles = 1 if last < 1024 else 2
            jobs.append(job)

    # two and three tiles in every mode, static and adaptive
    for tiles in (2, 3):
        for mode in (GLOBAL, SEMI, LOCAL):
            for slot in (0, 1):
                last = rng.randint(1024 * (tiles - 1) + 50, 1024 * tiles - 50)
                qlen = rng.randint(last // 2 - 100, last // 2 + 100)
                target = random_dna(rng, last + 2 - qlen)
                query = fit(rng, mutate(rng, target, 0.04), qlen)
                job = host.job(0, query, target, mode=mode, slot=slot, cigar=True)
                job.tiles = tiles
                jobs.append(job)

    # 33 tiles, beyond the checkpoint store
    target = random_dna(rng, 16_400 + rng.randint(0, 200))
    query = fit(rng, mutate(rng, target, 0.03), 16_400)
    job = host.job(0, query, target, slot=1, cigar=True)
    job.tiles = 33
    jobs.append(job)

    for job in jobs:
        result = model_result(profiles[job.slot], job)
        env.check(result.tiles == job.tiles, f"a {len(job.query)}x{len(job.target)} job of mode {job.mode} "
                  f"spans {result.tiles} tiles, {job.tiles} intended")
    passes = {engine: [] for engine in range(env.num_engines)}
    tile_ends = []
    for engine in passes:
        env.start_task(watch_backward(env, engine, passes[engine], tile_ends))
    await run_twins(host, jobs, batch=4)
    await host.check_cells()

    # cycles from the last forward step to the end of the backward pass, the longest pass being the 33 tiles
    spans = sorted(span for seen in passes.values() for span in seen)
    tiled = sorted(job.tiles for job in jobs if job.tiles > 1)
    env.check(len(spans) == len(tiled), f"{len(spans)} backward passes for {len(tiled)} tiled jobs")
    env.log.info("backward pass: %d cycles for %d tiles, %.0f cycles per tile, %d cycles for the %d tiles of the "
                 "longest job (%.0f per tile)", sum(spans), sum(tiled), sum(spans) / sum(tiled), spans[-1],
                 tiled[-1], spans[-1] / tiled[-1])
    # from the last row of one whole tile to the last row of the tile below, a group refill included
    env.log.info("tile to tile: %d intervals, median %d, min %d, max %d cycles", len(tile_ends),
                 statistics.median(tile_ends), min(tile_ends), max(tile_ends))


async def watch_backward(env, engine, spans, tile_ends):
    band = env.dut.g_engine[engine].u_engine.u_band
    edge = RisingEdge(env.dut.clk)
    last = None
    tile_end = None
    while True:
        await edge
        if int(band.band_tok_valid.value) and int(band.band_tok_last.value):
            last = env.cycle
        if int(band.tb_row_last.value):
            if tile_end is not None:
                tile_ends.append(env.cycle - tile_end)
            tile_end = env.cycle
        if int(band.band_bwd_end.value) and last is not None:
            spans.append(env.cycle - last)
            last = None
            tile_end = None


def kept_tile(profile, job, result):
    # the tile whose forward rows the store keeps, the last one of the forward pass or, for a semi-global job,
    # the tile in which the last query row enters the band when that comes earlier
    size = 512 if profile.two_piece else 1024
    last = result.last_step // size
    if job.mode != SEMI:
        return last
    trace = model_align.align(job.query, job.target, profile, job.mode, protein=job.protein, num_cells=64,
                              trace=True).trace
    row = len(job.query) - 1
    for entry in trace:
        index = row - entry["i0"]
        if entry["step"] >= 0 and 0 <= index < len(entry["matrix"]) and entry["matrix"][index]:
            return min(entry["step"] // size, last)
    return last


def compared_rows(env):
    return sum(int(env.dut.g_engine[engine].u_engine.u_tile_checker.rows_compared_q.value)
               for engine in range(env.num_engines))


@testcase(cycles=400_000)
async def test_recompute_rows(env):
    # adaptive steering restored from every checkpoint, and every recomputed row checked against its forward row
    rng = env.rng
    profiles = {1: dna_profile(adaptive=True), 2: dna_profile(2, -3, 4, 1, band_width=24, adaptive=True)}
    host = await setup(env, profiles, sq_log2=4, cq_log2=4)
    jobs = []
    for tiles in (2, 3, 4):
        for mode in (GLOBAL, SEMI):
            for slot in (1, 2):
                last = rng.randint(1024 * (tiles - 1) + 20, 1024 * tiles - 20)
                qlen = rng.randint(last // 2 - 60, last // 2 + 60)
                target = random_dna(rng, last + 2 - qlen)
                query = fit(rng, mutate(rng, target, rng.choice((0.03, 0.08))), qlen)
                jobs.append(host.job(0, query, target, mode=mode, slot=slot, cigar=True))
    rows = 0
    for job in jobs:
        result = model_result(profiles[job.slot], job)
        env.check(result.status == DEFS.ST_OK and result.tiles > 1,
                  f"a {len(job.query)}x{len(job.target)} job completes {result.status_name} in {result.tiles} tiles")
        # a kept tile that holds the result cell is walked from its forward rows, and only the tiles below it are
        # recomputed
        step = result.qend + result.tend - 2
        tile = step // 1024
        rows += tile * 1024 if tile == kept_tile(profiles[job.slot], job, result) else step + 1
    before = compared_rows(env)
    await run_jobs(host, jobs, batch=4)
    compared = compared_rows(env) - before
    env.check(compared == rows, f"{compared} recomputed pointer rows compared with the forward pass, {rows} expected")
    await host.check_cells()


@testcase(cycles=300_000)
async def test_local_long_cigar(env):
    rng = env.rng
    profile = dna_profile(1, -3, 5, 2, band_width=64)
    host = await setup(env, {0: profile}, sq_log2=3, cq_log2=3)
    query = random_dna(rng, 1500)
    target = random_dna(rng, 1500)
    target[700:1200] = query[700:1200]
    job = host.job(0, query, target, mode=LOCAL, cigar=True)
    result = model_result(profile, job)
    best = model_checks.gotoh(query, target, profile, LOCAL)
    env.check(500 <= best[0] < 520 and result.score == best[0] and result.qstart <= 700
              and result.qend >= 1200 and result.cigar == [(DEFS.CIGAR_M, result.qend - result.qstart)],
              f"model gives {result.score} over [{result.qstart}, {result.qend}) for the shared stretch, "
              f"unbanded best {best[0]}")
    await run_twins(host, [job])
    entry = job.entry
    env.check(entry["status"] == DEFS.ST_OK and entry["score"] == result.score and entry["words"] == 1,
              f"shared stretch completed {entry['status']:#x} with score {entry['score']} in "
              f"{entry['words']} words")
    await host.check_cells()


@testcase(cycles=400_000)
async def test_gap_across_tile(env):
    rng = env.rng
    profiles = {0: dna_profile(), 1: dna_profile(adaptive=True)}
    host = await setup(env, profiles, sq_log2=4, cq_log2=4)

    # (operation, first step, last step) of one gap run, None where free
    cases = [(DEFS.CIGAR_I, 1009, 1032, GLOBAL), (DEFS.CIGAR_D, 1009, 1032, GLOBAL),
             (DEFS.CIGAR_I, None, 1023, GLOBAL), (DEFS.CIGAR_D, None, 1023, GLOBAL),
             (DEFS.CIGAR_I, None, 1024, GLOBAL), (DEFS.CIGAR_D, None, 1024, GLOBAL),
             (DEFS.CIGAR_I, 1023, 1023, GLOBAL), (DEFS.CIGAR_D, 1023, 1024, GLOBAL),
             (DEFS.CIGAR_I, 1015, 1040, LOCAL), (DEFS.CIGAR_D, 1001, 1030, SEMI)]
    jobs = []
    for op, first, last, mode in cases:
        low = 1000 if first is None else first
        for _ in range(40):
            length = last - low + 1
            if (last - length + 1) % 2 == 0:
                length -= 1
            position = (last - length + 3) // 2
            base = random_dna(rng, 1100)
            gap = random_dna(rng, length)
            longer = base[:position] + gap + base[position:]
            query, target = (longer, base) if op == DEFS.CIGAR_I else (base, longer)
            job = host.job(0, query, target, mode=mode, slot=len(jobs) % 2, cigar=True)
            runs = gap_runs(model_result(profiles[job.slot], job))
            if any(run[0] == op and run[2] == last and (first is None or run[1] == first) for run in runs):
                break
        else:
            env.fail(f"no stimulus places a gap run on steps {first} to {last}")
        jobs.append(job)
    await run_twins(host, jobs)
    await host.check_cells()


@testcase(cycles=300_000)
async def test_zdrop_tile_edge(env):
    # a shared prefix, then tails that mismatch everywhere, so the drop grows by a fixed amount per step
    rng = env.rng
    profiles = {0: dna_profile(zdrop=40), 1: dna_profile(zdrop=25, adaptive=True)}
    host = await setup(env, profiles, sq_log2=3, cq_log2=3)
    jobs = []
    for stop in (1023, 1024):
        for mode in (SEMI, LOCAL):
            slot = len(jobs) % 2
            found = None
            for length in range(stop // 2, stop // 2 - 60, -1):
                for shift in (0, 1):
                    prefix = random_dna(rng, length)
                    query = prefix + [0] * 300
                    target = prefix[:length // 2] + random_dna(rng, shift) + prefix[length // 2:] + [1] * 320
                    result = model_align.align(query, target, profiles[slot], mode)
                    if result.flags >> DEFS.FLAG_ZDROP & 1 and result.last_step == stop:
                        found = query, target
                        break
                if found:
                    break
            if found is None:
                env.fail(f"no stimulus stops by Z-drop at step {stop}")
            jobs.append(host.job(0, *found, mode=mode, slot=slot, cigar=True))
    await run_twins(host, jobs, alone=True)
    for job in jobs:
        env.check(job.entry["flags"] >> DEFS.FLAG_ZDROP & 1, "a Z-drop job completed without flag [2]")
    await host.check_cells()


@testcase(cycles=300_000)
async def test_read_error_mid_tile(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, sq_log2=4, cq_log2=4)
    victims = []
    for side, symbol in (("query", 256), ("target", 768), ("query", 800)):
        query = random_dna(rng, 1100)
        target = fit(rng, mutate(rng, query, 0.04), 1100)
        job = host.job(0, query, target, cigar=True, isolate=True)
        four_bit = (job.qenc if side == "query" else job.tenc) == 1
        offset = job.qoff if side == "query" else job.toff
        byte = model_seq.symbol_bytes(1100, four_bit=four_bit, offset=offset, protein=False)[symbol]
        addr = (job.qaddr if side == "query" else job.taddr) + int(byte)
        env.port.read_errors.append((addr, addr + 1))
        host.mark_error(job, side, int(byte))
        victims.append(job)
    later = []
    for _ in range(3):
        query = random_dna(rng, rng.randint(50, 300))
        later.append(host.job(0, query, mutate(rng, query, 0.1), cigar=True))
    await run_twins(host, victims + later, batch=2, alone=True)
    env.check(env.port.read_error_hits >= len(victims), "a sequence read never hit its injected error")
    for job in victims:
        env.check(job.entry["status"] == DEFS.ST_SEQ_READ_ERR,
                  f"a read error in a CIGAR job completed {job.entry['status']:#x}")


@testcase(cycles=300_000)
async def test_adaptive_banding(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile(adaptive=True, band_width=16),
                             1: dna_profile(adaptive=True), 2: dna_profile(band_width=16)},
                       sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(24):
        core = random_dna(rng, rng.randint(100, 300))
        cut = rng.randint(10, len(core) - 10)
        gap = rng.randint(5, 40)
        target = core[:cut] + random_dna(rng, gap) + core[cut:]
        query = mutate(rng, core, 0.02)
        if rng.random() < 0.5:
            query, target = target, query
        jobs.append(host.job(0, query, target, mode=rng.choice((GLOBAL, SEMI, LOCAL)), slot=rng.randrange(3)))
    await run_jobs(host, jobs)
    await host.check_cells()


@testcase(cycles=300_000)
async def test_protein(env):
    rng = env.rng
    table = protein_table(rng)
    profile = model_profile.protein_profile(table, 11, 1)
    host = await setup(env, {0: profile, 1: dna_profile()}, sq_log2=5, cq_log2=5)
    jobs = []
    for _ in range(24):
        alphabet = rng.choice((20, 32))
        query, target = extension_pair(rng, rng.randint(1, 200), rng.randint(1, 250), 0.1, alphabet)
        jobs.append(host.job(0, query, target, protein=True, mode=rng.choice((GLOBAL, SEMI, LOCAL))))
    query = random_dna(rng, 80)
    jobs.append(host.job(0, query, mutate(rng, query), slot=1))
    await run_jobs(host, jobs)
    await host.check_cells()


@testcase(cycles=600_000)
async def test_commit_under_traffic(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 1), sq_log2=5, cq_log2=5)

    # busy while running jobs pin the shadow copy
    long_jobs = []
    for _ in range(env.num_engines):
        query = random_dna(rng, 2500)
        long_jobs.append(host.job(0, query, mutate(rng, query, 0.05)))
    await host.run(long_jobs, batch=env.num_engines)
    await host.poll(DEFS.REG_PROF_PINS,
                    lambda value: (value & 0x3F) + (value >> 8 & 0x3F) == len(long_jobs))
    await host.commit(0, dna_profile(3, -3, 3, 1))
    shadow = 1 - (await host.read(DEFS.REG_PROF_SLOT) >> 16 & 1)
    pins = await host.read(DEFS.REG_PROF_PINS) >> 8 * shadow & 0x3F
    env.check(pins == env.num_engines, f"{pins} pins on the shadow copy with every long job bound")
    await host.commit(0, dna_profile(1, -1, 1, 1), expect="BUSY")
    await host.wait_jobs(long_jobs)
    await env.cycles(200)
    await host.commit(0, dna_profile(1, -1, 1, 1))
    for job in long_jobs:
        env.check(job.entry["gen"] == 1, f"a job bound before the swap reports generation {job.entry['gen']}")

    # commits racing a stream of jobs
    async def feed(index):
        for _ in range(40):
            query = random_dna(rng, rng.randint(1, 250))
            await host.submit(host.job(index, query, mutate(rng, query, 0.1), slot=0))
            await env.cycles(rng.randrange(150))

    feeders = [host.spawn(feed(index)) for index in (0, 1)]
    commits = 0
    while not all(feeder.done() for feeder in feeders):
        profile = dna_profile(rng.randint(1, 4), -rng.randint(1, 5), rng.randint(0, 6), rng.randint(1, 3),
                              band_width=rng.choice((64, 48, 32)))
        await host.start_commit(0, profile)
        result, slot, gen = await host.wait_commit()
        if result == DEFS.PRES_DONE:
            env.check(gen == host.active_gen[0] % 0xFFFF + 1, f"commit made generation {gen} active")
            host.activate(0, gen, profile)
            commits += 1
        else:
            env.check(result == DEFS.PRES_BUSY, f"commit under traffic ended with result {result}")
        await env.cycles(rng.randrange(400))
    await host.finish()
    env.check(commits >= 3, f"only {commits} commits succeeded under traffic")
    pins = [await host.read(DEFS.REG_PROF_PINS + 4 * slot) for slot in range(DEFS.NUM_SLOTS)]
    env.check(not any(pins), f"pins left after every job completed: {pins}")


@testcase(cycles=300_000)
async def test_park(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, sq_log2=5, cq_log2=5)
    parked = 0b0011 if env.num_engines > 2 else 0b01
    await host.park(parked)
    jobs = []
    for _ in range(16):
        query = random_dna(rng, rng.randint(50, 300))
        jobs.append(host.job(0, query, mutate(rng, query)))
    await host.run(jobs, batch=4)
    await host.wait_idle()
    engines = {job.entry["engine"] for job in jobs}
    env.check(not engines & {engine for engine in range(4) if parked >> engine & 1},
              f"parked engines ran jobs: {sorted(engines)}")

    # park while jobs wait for engines
    await host.park(0)
    jobs = []
    for _ in range(20):
        query = random_dna(rng, rng.randint(200, 600))
        jobs.append(host.job(0, query, mutate(rng, query)))
    await host.run(jobs, batch=20)
    await env.cycles(rng.randint(50, 400))
    others = (1 << env.num_engines) - 2
    await host.park(others)
    jobs = []
    for _ in range(8):
        query = random_dna(rng, rng.randint(20, 100))
        jobs.append(host.job(0, query, mutate(rng, query)))
    await host.run(jobs, batch=8)
    await host.wait_idle()
    engines = sorted({job.entry["engine"] for job in jobs})
    env.check(engines == [0], f"jobs fetched after the park ran on engines {engines}")

    await host.park(0)
    query = random_dna(rng, 100)
    last = host.job(0, query, mutate(rng, query))
    await host.submit(last)
    await host.finish()
    env.check(last.entry["engine"] == 0, f"with every engine free a job ran on engine {last.entry['engine']}")


@testcase(cycles=300_000)
async def test_queue_abort(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 1), sq_log2=5, cq_log2=5)
    victims = []
    others = []
    for _ in range(24):
        query = random_dna(rng, rng.randint(200, 800))
        job = host.job(1, query, mutate(rng, query))
        job.accept = (DEFS.ST_ABORTED,)
        victims.append(job)
        query = random_dna(rng, rng.randint(20, 200))
        others.append(host.job(0, query, mutate(rng, query)))
    await host.run(victims, batch=24)
    await host.run(others, batch=6)
    await env.cycles(rng.randint(200, 1500))
    await host.abort_queue(1)
    await host.finish()
    aborted = [job for job in victims if job.entry["status"] == DEFS.ST_ABORTED]
    env.check(aborted, "abort ended no job")
    env.check(all(job.entry["status"] == DEFS.ST_OK for job in others), "abort touched another queue")


@testcase(cycles=300_000)
async def test_queue_reset(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 2), sq_log2=5, cq_log2=4)
    victims = []
    others = []
    for _ in range(20):
        query = random_dna(rng, rng.randint(100, 700))
        victims.append(host.job(2, query, mutate(rng, query)))
        query = random_dna(rng, rng.randint(20, 200))
        others.append(host.job(0, query, mutate(rng, query)))
    await host.run(victims, batch=20)
    await host.run(others, batch=5)
    await env.cycles(rng.randint(200, 1500))
    squashed = await host.reset_queue(2)
    env.log.info("queue reset squashed %d jobs", len(squashed))
    await host.write_queue(2, DEFS.QREG_SIZE, 5 | 4 << 8)
    await host.set_ctrl(2, enable=True)
    again = []
    for _ in range(12):
        query = random_dna(rng, rng.randint(20, 200))
        again.append(host.job(2, query, mutate(rng, query)))
    await host.run(again, batch=3)
    await host.finish()
    pins = await host.read(DEFS.REG_PROF_PINS)
    env.check(pins == 0, f"PROF_PINS[0] reads {pins:#x} after the queue reset")


@testcase(cycles=200_000)
async def test_drain(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, sq_log2=6, cq_log2=6)
    jobs = []
    for _ in range(40):
        query = random_dna(rng, rng.randint(100, 400))
        jobs.append(host.job(0, query, mutate(rng, query)))
    await host.run(jobs, batch=40)
    await env.cycles(rng.randint(100, 800))
    await host.set_ctrl(0, enable=True, drain=True)

    # descriptors already asked for may still land after the drain, the in-flight count covers them
    in_flight = (await host.queue_status(0)) >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F
    done = sum(1 for job in jobs if job.entry is not None)
    await host.poll(qreg(0, DEFS.QREG_STATUS), lambda value: value >> DEFS.QSTAT_IDLE & 1)
    head = await host.read_queue(0, DEFS.QREG_SQ_HEAD)
    finished = sum(1 for job in jobs if job.entry is not None)
    env.check(head <= done + in_flight, f"SQ_HEAD reached {head} while draining, {done} jobs were done and "
              f"{in_flight} in flight when the drain was set")
    env.check(finished == head, f"{finished} jobs done when the drained queue went idle at SQ_HEAD {head}")
    env.check(finished < len(jobs), "drain came after every job")
    await env.cycles(500)
    env.check(await host.read_queue(0, DEFS.QREG_SQ_HEAD) == head, "SQ_HEAD moved on an idle drained queue")
    await host.set_ctrl(0, enable=True)
    await host.finish()


@testcase(cycles=200_000, backpressure=0.0, jitter=0)
async def test_interrupt_coalescing(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 5), sq_log2=4, cq_log2=4)
    await host.write(DEFS.REG_IRQ_STATUS, 0x7FF)
    await host.write(DEFS.REG_IRQ_ENABLE, 1 | 1 << 5)
    await host.write_queue(0, DEFS.QREG_COAL, 3)

    async def one(index):
        query = random_dna(rng, rng.randint(10, 60))
        job = await host.submit(host.job(index, query, mutate(rng, query)))
        await job.done.wait()
        await env.cycles(env.port.write_latency + 20)
        return job

    for count in (1, 2):
        await one(0)
        status = await host.read(DEFS.REG_IRQ_STATUS)
        env.check(status == 0, f"IRQ_STATUS reads {status:#x} after {count} of 3 completions")
    await one(0)
    status = await host.read(DEFS.REG_IRQ_STATUS)
    env.check(status == 1, f"IRQ_STATUS reads {status:#x} after 3 of 3 completions")
    env.check(int(env.dut.irq.value) == 1, "irq low with an enabled cause set")
    await host.write(DEFS.REG_IRQ_STATUS, 1)
    await env.cycles(2)
    env.check(int(env.dut.irq.value) == 0, "irq high after the cause was cleared")

    # timer
    timer = 700
    await host.write_queue(5, DEFS.QREG_COAL, 200 | timer << 8)
    env.watch_irq = True
    job = await one(5)
    while not env.irq_cycles:
        await env.cycles(16)
    delay = env.irq_cycles[0] - job.entry_cycle
    env.check(timer <= delay <= timer + env.port.write_latency + 40,
              f"timer cause after {delay} cycles for a {timer}-cycle timer")
    count = await host.read_queue(5, DEFS.QREG_COUNT)
    env.check(count == 1, f"COUNT reads {count} after one completion")
    await host.write(DEFS.REG_IRQ_STATUS, 1 << 5)

    # threshold 0 counts as 1
    await host.write_queue(0, DEFS.QREG_COAL, 0)
    await one(0)
    status = await host.read(DEFS.REG_IRQ_STATUS)
    env.check(status == 1, f"IRQ_STATUS reads {status:#x} with threshold 0")
    await host.finish()


@testcase(cycles=200_000)
async def test_fatal_queue(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 2), sq_log2=4, cq_log2=4)
    queue = host.queues[2]
    env.port.write_errors.append((queue.cq_base, queue.cq_base + ENTRY_BYTES))
    await host.write(DEFS.REG_IRQ_ENABLE, 1 << DEFS.IRQ_FATAL)
    jobs = []
    for _ in range(6):
        query = random_dna(rng, rng.randint(300, 500))
        jobs.append(host.job(2, query, mutate(rng, query)))
    await host.run(jobs[:3], batch=3)
    await host.poll(qreg(2, DEFS.QREG_STATUS), lambda value: value >> DEFS.QSTAT_FATAL & 1)
    status = await host.read(DEFS.REG_IRQ_STATUS)
    env.check(status >> DEFS.IRQ_FATAL & 1, f"IRQ_STATUS reads {status:#x} with a fatal queue")
    head = await host.read_queue(2, DEFS.QREG_SQ_HEAD)
    await host.run(jobs[3:], batch=3)
    await env.cycles(2000)
    env.check(await host.read_queue(2, DEFS.QREG_SQ_HEAD) == head, "a fatal queue kept fetching")
    env.port.write_errors.clear()
    await host.reset_queue(2)
    await host.set_ctrl(2, enable=True)
    status = await host.queue_status(2)
    env.check(not status >> DEFS.QSTAT_FATAL & 1, "queue reset left the fatal bit set")
    query = random_dna(rng, 100)
    await host.submit(host.job(2, query, mutate(rng, query)))
    await host.finish()


# every engine's band, seen at each rising edge. A cycle of an engine counts as the first that matches of
#   step    the band advanced (band_tok_valid)
#   idle    the engine holds no job (eng_busy low)
#   walker  tb_row_stall high, so the traceback unit holds the band
#   data    the band is ready for a query-profile row or a target symbol that the lane does not offer
#   walker  tb_start_ok low, so a CIGAR job waits for its end of the pointer store
#   other   anything else, such as the band's own cycles between jobs
# a writer cycle, counted apart, is one in which the engine offers a result or a CIGAR word that the writer
# does not take (eng_res_valid without wr_res_ready, or eng_cig_valid without wr_cig_ready). The traceback
# unit queues words and holds a result, so only the writer cycles in which the band is held as well (walker,
# data or other) can cost steps.
class EngineWatch:
    KINDS = ("idle", "walker", "data", "other")

    def __init__(self, env):
        self.env = env
        self.bands = [env.dut.g_engine[engine].u_engine.u_band for engine in range(env.num_engines)]
        self.marks = [[] for _ in self.bands]
        self.held = [{kind: [] for kind in self.KINDS} for _ in self.bands]
        self.writer = [[] for _ in self.bands]

    async def run(self):
        # only the step tokens and the two valid vectors are read in every cycle, the rest when needed
        env = self.env
        dut = env.dut
        edge = RisingEdge(dut.clk)
        busy = dut.eng_busy
        res_valid = dut.eng_res_valid
        res_ready = dut.wr_res_ready
        cig_valid = dut.eng_cig_valid
        cig_ready = dut.wr_cig_ready
        engines = list(zip(range(len(self.bands)), self.bands, self.marks, self.held))
        # a step 0 is looked for only after a last step, and a last step only after a step 0
        starting = [True] * len(engines)
        while True:
            await edge
            cycle = env.cycle
            engines_busy = None
            for engine, band, marks, held in engines:
                if int(band.band_tok_valid.value):
                    if starting[engine]:
                        if not int(band.band_tok_first.value):
                            continue
                        marks.append(("first", cycle))
                        starting[engine] = False
                    if int(band.band_tok_last.value):
                        marks.append(("last", cycle))
                        starting[engine] = True
                    continue
                if engines_busy is None:
                    engines_busy = int(busy.value)
                if not engines_busy >> engine & 1:
                    held["idle"].append(cycle)
                elif int(band.tb_row_stall.value):
                    held["walker"].append(cycle)
                elif ((int(band.band_qrow_ready.value) and not int(band.lane_qrow_valid.value))
                      or (int(band.band_tsym_ready.value) and not int(band.lane_tsym_valid.value))):
                    held["data"].append(cycle)
                elif not int(band.tb_start_ok.value):
                    held["walker"].append(cycle)
                else:
                    held["other"].append(cycle)

            offered = int(res_valid.value)
            words = int(cig_valid.value)
            if offered or words:
                refused = offered & ~int(res_ready.value) | words & ~int(cig_ready.value)
                for engine, cycles in enumerate(self.writer):
                    if refused >> engine & 1:
                        cycles.append(cycle)

    def gaps(self, engine, first, last):
        # last step of a job to step 0 of the next job on the same engine
        marks = [(kind, cycle) for kind, cycle in self.marks[engine] if first <= cycle <= last]
        return [next_cycle - cycle for (kind, cycle), (next_kind, next_cycle) in zip(marks, marks[1:])
                if kind == "last" and next_kind == "first"]

    def table(self, first, last):
        cycles = last - first + 1

        def share(seen):
            return sum(1 for cycle in seen if first <= cycle <= last) / cycles

        counts = []
        lines = [f"{'engine':>6} {'switches':>8} {'gap min':>7} {'median':>6} {'p90':>4} {'max':>4} "
                 f"{'step':>6} {'walker':>6} {'data':>6} {'other':>6} {'idle':>6} {'writer':>6} {'held':>6}"]
        everyone = []
        for engine in range(len(self.bands)):
            gaps = sorted(self.gaps(engine, first, last))
            everyone += gaps
            counts.append(len(gaps))
            held = {kind: share(self.held[engine][kind]) for kind in self.KINDS}
            stopped = set().union(*(self.held[engine][kind] for kind in ("walker", "data", "other")))
            writer = share(self.writer[engine])
            writer_held = share([cycle for cycle in self.writer[engine] if cycle in stopped])
            step = 1 - sum(held.values())
            if gaps:
                spread = (f"{gaps[0]:>7} {statistics.median(gaps):>6g} {gaps[math.ceil(0.9 * len(gaps)) - 1]:>4} "
                          f"{gaps[-1]:>4}")
            else:
                spread = f"{'-':>7} {'-':>6} {'-':>4} {'-':>4}"
            lines.append(f"{engine:>6} {len(gaps):>8} {spread} {step:>6.1%} {held['walker']:>6.1%} "
                         f"{held['data']:>6.1%} {held['other']:>6.1%} {held['idle']:>6.1%} {writer:>6.1%} "
                         f"{writer_held:>6.1%}")
        return lines, sorted(everyone), counts


@testcase(cycles=900_000, read_latency=200, write_latency=200, backpressure=0.1)
async def test_throughput(env):
    rng = env.rng
    host = await setup(env, {0: dna_profile()}, queues=(0, 1, 2, 3), sq_log2=6, cq_log2=6)
    lite = env.watch_lite()
    pairs = [extension_pair(rng, 250, 400, 0.05) for _ in range(40)]
    placed = [host.job(0, query, target, mode=SEMI, cigar=True) for query, target in pairs]
    jobs = []
    for index in range(400):
        first = placed[index % len(placed)]
        jobs.append(host.job(index % 4, first.query, first.target, mode=SEMI, cigar=True, like=first))

    async def feed(index):
        await host.run([job for job in jobs if job.queue == index], batch=8)

    watch = EngineWatch(env)
    watcher = env.start_task(watch.run())
    start = env.cycle
    feeders = [host.spawn(feed(index)) for index in range(4)]
    for feeder in feeders:
        await feeder
    await host.wait_idle()
    doorbells = {qreg(index, DEFS.QREG_SQ_TAIL) for index in range(4)}
    first = min(cycle for cycle, addr, _ in lite.writes if cycle >= start and addr in doorbells)
    last = max(job.entry_cycle for job in jobs)
    cycles = last - first
    cells = await host.check_cells()
    peak = env.num_cells * env.num_engines
    fraction = cells / (cycles * peak)
    line = f"THROUGHPUT cell_updates={cells} cycles={cycles} fraction_of_peak={fraction:.3f} target=0.80"
    print(line)
    watcher.cancel()
    lines, gaps, counts = watch.table(first, last)
    print("\n".join(f"THROUGHPUT {text}" for text in lines))
    env.check(all(counts), f"job switches seen per engine: {counts}")
    print(f"THROUGHPUT switches={len(gaps)} gap min={gaps[0]} median={statistics.median(gaps):g} "
          f"p90={gaps[math.ceil(0.9 * len(gaps)) - 1]} max={gaps[-1]}")
    await host.finish()
    env.check(fraction >= 0.80, f"throughput {fraction:.3f} of peak")
