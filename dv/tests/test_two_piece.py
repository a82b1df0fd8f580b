import math
import statistics
import struct
import time
from dataclasses import replace

import numpy as np

from driver import (GLOBAL, GO, LOCAL, SEMI, Host, dna_profile, model_align, model_checks, model_profile, model_seq,
                    mutate, qreg, random_dna)
from env import DEFS, testcase
from test_backpressure import run_queues
from test_features import (EngineWatch, extension_pair, fit, protein_table, run_jobs, run_twins, setup,
                           watch_backward)
from test_park_tiles import EngineLog, TileWatch, check_phase, lite_write, short_job, start_on, until
from test_profile_commit import MODES, CommitHost
from test_stress import (ABORT_BOUND, Traffic, check_pins, everyone, failing_image, related, reset_queue,
                         traffic_image, wait_for)

LATENCY = {"read_latency": 200, "write_latency": 200, "backpressure": 0.1}
TILE = DEFS.TILE_STEPS_TWO
GROUP_TILES = DEFS.GROUP_STEPS // DEFS.TILE_STEPS_TWO
NEG = float("-inf")
# the dictionary band below costs about 10 us a cell, so only jobs up to this many steps are recomputed
BAND_CHECK_STEPS = 1400
# the unbanded optimum and the model's gotoh take about 100 ns a cell together, so a long job is held to its
# band recurrence alone above this many cells
UNBANDED_CELLS = 120_000_000
ABSENT = -(1 << 50)
ZDROP = 1 << DEFS.FLAG_ZDROP
CLIPPED = 1 << DEFS.FLAG_CLIPPED


def two_piece(profile, gap_open2, gap_extend2):
    return replace(profile, table=profile.table.copy(), two_piece=True, gap_open2=gap_open2,
                   gap_extend2=gap_extend2)


def first_piece(profile):
    return replace(profile, table=profile.table.copy(), two_piece=False, gap_open2=0, gap_extend2=0)


def pieces(profile):
    first = (profile.gap_open, profile.gap_extend)
    return (first, (profile.gap_open2, profile.gap_extend2)) if profile.two_piece else (first,)


def margin(profile):
    table = np.asarray(profile.table)
    return (max(int(table.max()), 0) - min(int(table.min()), 0)
            + 4 * max(gap_open + gap_extend for gap_open, gap_extend in pieces(profile)))


def gap_cost(profile, length):
    return min(gap_open + length * gap_extend for gap_open, gap_extend in pieces(profile))


# scoring written from the text of the algorithm, apart from the model

def rescore(query, target, profile, cigar, qstart, tstart):
    table = np.asarray(profile.table)
    i, j = qstart, tstart
    score = 0
    for op, length in cigar:
        if op == DEFS.CIGAR_M:
            score += int(table[np.asarray(query[i:i + length]), np.asarray(target[j:j + length])].sum())
            i += length
            j += length
        elif op == DEFS.CIGAR_I:
            score -= gap_cost(profile, length)
            i += length
        else:
            score -= gap_cost(profile, length)
            j += length
    return score, i, j


def unbanded(query, target, profile, mode):
    # row by row, a horizontal gap opening from the best non-horizontal value to its left. Closing one piece
    # and opening the other in the same direction never beats the merged gap, so each piece runs on its own.
    minus = -(1 << 40)
    query = np.asarray(query, dtype=np.intp)
    target = np.asarray(target, dtype=np.intp)
    m = len(target)
    table = np.asarray(profile.table, dtype=np.int64)
    local = mode == LOCAL
    slots = np.arange(m + 1)
    costs = pieces(profile)
    if local:
        h = np.zeros(m + 1, dtype=np.int64)
    else:
        h = -np.min([gap_open + slots * gap_extend for gap_open, gap_extend in costs], axis=0)
        h[0] = 0
    vertical = [np.full(m + 1, minus, dtype=np.int64) for _ in costs]
    best = 0
    for symbol in query:
        partial = np.full(m + 1, minus, dtype=np.int64)
        partial[1:] = h[:-1] + table[symbol, target]
        for index, (gap_open, gap_extend) in enumerate(costs):
            vertical[index] = np.maximum(h - gap_open - gap_extend, vertical[index] - gap_extend)
            partial = np.maximum(partial, vertical[index])
        if local:
            partial = np.maximum(partial, 0)
        h = partial.copy()
        for gap_open, gap_extend in costs:
            running = np.maximum.accumulate(partial + slots * gap_extend)
            h[1:] = np.maximum(h[1:], running[:-1] - gap_open - slots[1:] * gap_extend)
        if local:
            best = max(best, int(h[1:].max()))
    if mode == GLOBAL:
        return int(h[m])
    if mode == SEMI:
        return int(h[1:].max())
    return best


def banded(query, target, profile, mode, tops):
    # the recurrence over the cells of the band only, by anti-diagonal
    n, m, w = len(query), len(target), profile.band_width
    table = np.asarray(profile.table).tolist()
    costs = [(gap_open + gap_extend, gap_extend) for gap_open, gap_extend in pieces(profile)]
    local = mode == LOCAL
    h = {(-1, -1): 0}
    inserts = [{} for _ in costs]
    deletes = [{} for _ in costs]
    for step in range(-1, n + m - 1):
        for k in range(w):
            i = tops[step] + k
            j = step - i
            if not (-1 <= i < n and -1 <= j < m):
                continue
            up = h.get((i - 1, j), NEG)
            left = h.get((i, j - 1), NEG)
            value = h.get((i - 1, j - 1), NEG) + table[query[i]][target[j]] if i >= 0 and j >= 0 else NEG
            for index, (first, extend) in enumerate(costs):
                gap = max(up - first, inserts[index].get((i - 1, j), NEG) - extend)
                if gap > NEG:
                    inserts[index][(i, j)] = gap
                    value = max(value, gap)
                gap = max(left - first, deletes[index].get((i, j - 1), NEG) - extend)
                if gap > NEG:
                    deletes[index][(i, j)] = gap
                    value = max(value, gap)
            if local:
                value = max(value, 0)
            if value > NEG:
                h[(i, j)] = value
    if mode == GLOBAL:
        return h.get((n - 1, m - 1))
    if mode == SEMI:
        row = [h[(n - 1, j)] for j in range(m) if (n - 1, j) in h]
        return max(row) if row else None
    return max([0] + [value for (i, j), value in h.items() if i >= 0 and j >= 0])


def banded_vector(query, target, profile, mode, tops):
    # the recurrence of banded() with the cells of a step as one vector, for jobs of many tiles. Every step is
    # kept in an array padded by the band width on both sides, so a neighbour step is a slice at the top offset.
    n, m, w = len(query), len(target), profile.band_width
    query = np.asarray(query, dtype=np.intp)
    target = np.asarray(target, dtype=np.intp)
    table = np.asarray(profile.table, dtype=np.int64)
    costs = [(gap_open + gap_extend, gap_extend) for gap_open, gap_extend in pieces(profile)]
    local = mode == LOCAL
    cells = np.arange(w)

    def padded(values=None):
        out = np.full(3 * w, ABSENT, dtype=np.int64)
        if values is not None:
            out[w:2 * w] = values
        return out

    def shifted(values, offset):
        if abs(offset) > w:
            return np.full(w, ABSENT, dtype=np.int64)
        return values[w + offset:2 * w + offset]

    origin = padded()
    origin[w + w // 2] = 0
    older = (tops[-1] - 1, origin)
    before = (tops[-1] - 2, padded())
    gaps = [(padded(), padded()) for _ in costs]
    best = 0 if local else None
    for step in range(-1, n + m - 1):
        top = tops[step]
        i = top + cells
        j = step - i
        dead = ~((i >= -1) & (i < n) & (j >= -1) & (j < m))
        base, above = older
        up = shifted(above, top - 1 - base)
        left = shifted(above, top - base)

        # matrix cells are the band indices lo to hi - 1
        value = np.full(w, ABSENT, dtype=np.int64)
        lo = max(0, -top, step - top - m + 1)
        hi = min(w, n - top, step - top + 1)
        if lo < hi:
            diagonal = shifted(before[1], top - 1 - before[0])
            value[lo:hi] = diagonal[lo:hi] + table[query[i[lo:hi]], target[j[lo:hi]]]

        fresh = []
        for (first, extend), (inserts, deletes) in zip(costs, gaps):
            insert = np.maximum(up - first, shifted(inserts, top - 1 - base) - extend)
            delete = np.maximum(left - first, shifted(deletes, top - base) - extend)
            insert[dead | (insert < ABSENT // 2)] = ABSENT
            delete[dead | (delete < ABSENT // 2)] = ABSENT
            value = np.maximum(value, np.maximum(insert, delete))
            fresh.append((padded(insert), padded(delete)))
        if local:
            value = np.maximum(value, 0)
        value[dead | (value < ABSENT // 2)] = ABSENT
        gaps = fresh
        before, older = older, (top, padded(value))

        if lo < hi and mode == SEMI and lo <= n - 1 - top < hi and value[n - 1 - top] > ABSENT:
            found = int(value[n - 1 - top])
            best = found if best is None else max(best, found)
        elif lo < hi and local:
            best = max(best, int(value[lo:hi].max()))
    if mode == GLOBAL:
        index = n - 1 - older[0]
        found = int(older[1][w + index]) if 0 <= index < w else ABSENT
        return None if found == ABSENT else found
    return best

def buffer_cigar(host, job):
    entry = job.entry
    room = job.rsize // 4
    first = job.raddr + 4 * (room - entry["words"])
    words = [struct.unpack("<I", host.memory.read(first + 4 * index, 4))[0] for index in range(entry["words"])]
    return [(word & 15, word >> 4) for word in words]


def check_cigar(env, host, job, profile):
    # the buffer's CIGAR rescored under the two-piece cost of the pinned profile
    entry = job.entry
    if not job.cigar or entry["status"] != DEFS.ST_OK:
        return False
    cigar = buffer_cigar(host, job)
    label = f"cookie {job.cookie:#x} ({len(job.query)}x{len(job.target)} mode {job.mode} slot {job.slot})"
    if job.mode == LOCAL and entry["score"] == 0:
        env.check(not cigar, f"{label} scored 0 with a CIGAR of {len(cigar)} runs")
        return True
    if job.mode != LOCAL:
        env.check((entry["qstart"], entry["tstart"]) == (0, 0),
                  f"{label} starts at ({entry['qstart']}, {entry['tstart']})")
    score, qend, tend = rescore(job.query, job.target, profile, cigar, entry["qstart"], entry["tstart"])
    env.check((score, qend, tend) == (entry["score"], entry["qend"], entry["tend"]),
              f"{label} CIGAR rescores to {score} ending ({qend}, {tend}) under the two-piece cost, the "
              f"completion gives {entry['score']} ending ({entry['qend']}, {entry['tend']})")
    if job.mode == GLOBAL:
        env.check((qend, tend) == (len(job.query), len(job.target)), f"{label} ends at ({qend}, {tend})")
    return True


def check_band(env, job, profile, stats, limit=BAND_CHECK_STEPS):
    # the reported score against the band recurrence and the unbanded optimum
    entry = job.entry
    n, m = len(job.query), len(job.target)
    if entry["status"] not in (DEFS.ST_OK, DEFS.ST_BELOW_MIN) or entry["flags"]:
        return
    if job.mode != GLOBAL and profile.zdrop or n + m - 2 > limit:
        return
    result = model_align.align(job.query, job.target, profile, job.mode, protein=job.protein, trace=True)
    if result.last_step != n + m - 2:
        return
    tops = {step["step"]: step["i0"] for step in result.trace}
    label = f"{n}x{m} mode {job.mode} slot {job.slot}{' two-piece' if profile.two_piece else ''}"
    value = banded(job.query, job.target, profile, job.mode, tops)
    env.check(value == entry["score"], f"{label} scored {entry['score']}, the band recurrence gives {value}")
    best = unbanded(job.query, job.target, profile, job.mode)
    modelled = model_checks.gotoh(job.query, job.target, profile, job.mode)[0]
    env.check(best == modelled, f"{label} unbanded optimum {best}, the model's gotoh gives {modelled}")
    env.check(value <= best, f"{label} band score {value} above the unbanded optimum {best}")
    key = "held" if value == best else "missed"
    stats[key] = stats.get(key, 0) + 1
    return value == best


def band_tops(job, profile):
    # the top row of every step of the model's band, from step -1 to the last step
    result = model_align.align(job.query, job.target, profile, job.mode, protein=job.protein, trace=True)
    return {step["step"]: step["i0"] for step in result.trace}


def check_long_band(env, job, profile, tops=None):
    # the band recurrence of a job of many tiles, and the unbanded bound where it is affordable
    entry = job.entry
    n, m = len(job.query), len(job.target)
    label = f"{n}x{m} mode {job.mode} slot {job.slot}"
    env.check(entry["status"] == DEFS.ST_OK and not entry["flags"] and not (job.mode != GLOBAL and profile.zdrop),
              f"{label} completed {entry['status']:#x} with flags {entry['flags']:#x}, so its band cannot be "
              "recomputed")
    began = time.time()
    tops = band_tops(job, profile) if tops is None else tops
    env.check(max(tops) == n + m - 2, f"{label} ends at step {max(tops)} in the model")
    value = banded_vector(job.query, job.target, profile, job.mode, tops)
    env.check(value == entry["score"], f"{label} scored {entry['score']}, the band recurrence gives {value}")
    best = None
    if n * m <= UNBANDED_CELLS:
        best = unbanded(job.query, job.target, profile, job.mode)
        modelled = model_checks.gotoh(job.query, job.target, profile, job.mode)[0]
        env.check(best == modelled, f"{label} unbanded optimum {best}, the model's gotoh gives {modelled}")
        env.check(value <= best, f"{label} band score {value} above the unbanded optimum {best}")
    env.log.info("%s: band recurrence %d, unbanded optimum %s, %.0f s", label, value,
                 "not computed" if best is None else best, time.time() - began)


def check_jobs(env, host, jobs, limit=BAND_CHECK_STEPS):
    stats = {}
    rescored = 0
    for job in jobs:
        profile = host.profiles[(job.slot, job.entry["gen"])]
        rescored += check_cigar(env, host, job, profile)
        check_band(env, job, profile, stats, limit)
    env.log.info("%d CIGARs rescored under the pinned cost, band held the optimal path in %d jobs and missed it "
                 "in %d", rescored, stats.get("held", 0), stats.get("missed", 0))
    return stats


def second_piece_decides(job, profile):
    # the job scores differently under the first piece alone
    full = model_align.align(job.query, job.target, profile, job.mode, protein=job.protein)
    alone = model_align.align(job.query, job.target, first_piece(profile), job.mode, protein=job.protein)
    return (full.status, full.score) != (alone.status, alone.score)


def gapped_pair(rng, length, alphabet=4, rate=0.04, gaps=2, longest=24):
    query = [rng.randrange(alphabet) for _ in range(length)]
    target = mutate(rng, query, rate, alphabet)
    for _ in range(rng.randint(0, gaps)):
        position = rng.randrange(len(target) + 1)
        size = rng.randint(1, longest)
        if rng.random() < 0.5:
            target[position:position] = [rng.randrange(alphabet) for _ in range(size)]
        else:
            del target[position:position + size]
    return query, target or [rng.randrange(alphabet)]


def tiled_pair(rng, last, rate=0.04, gaps=3, longest=20):
    # a pair whose last step is exactly the given one
    qlen = rng.randint(last // 2 - 60, last // 2 + 60)
    query, target = gapped_pair(rng, qlen, rate=rate, gaps=gaps, longest=longest)
    return query, fit(rng, target, last + 2 - qlen)


async def start(env, profiles, queues=(0,), **options):
    host = CommitHost(env)
    for slot, profile in profiles.items():
        await host.commit(slot, profile)
    for index in queues:
        await host.setup_queue(index, **options)
    return host


async def finish(env, host, jobs):
    await host.finish()
    env.check(all(job.entry is not None for job in jobs), "a descriptor got no completion")
    env.check(len(host.completed) == len(jobs), f"{len(host.completed)} completions for {len(jobs)} descriptors")
    await host.check_cells()


def standard_profiles(rng):
    table = protein_table(rng)
    return {
        0: dna_profile(),
        1: two_piece(dna_profile(), 24, 1),
        2: two_piece(dna_profile(2, -3, 12, 1), 2, 3),
        3: two_piece(dna_profile(adaptive=True, band_width=24), 16, 1),
        4: model_profile.protein_profile(table, 11, 1),
        5: two_piece(model_profile.protein_profile(table, 6, 3), 20, 1),
        6: two_piece(dna_profile(1, -2, 2, 2, band_width=40, zdrop=60), 12, 1),
        7: two_piece(dna_profile(3, -2, 4, 3, min_score=40, adaptive=True), 20, 1),
    }


@testcase(cycles=400_000, **LATENCY)
async def test_two_piece_mix(env):
    rng = env.rng
    profiles = standard_profiles(rng)
    host = await start(env, profiles, queues=(0, 1), sq_log2=5, cq_log2=5)
    jobs = []
    for index in range(80):
        slot = index % len(profiles)
        protein = slot in (4, 5)
        alphabet = rng.choice((20, 32)) if protein else 4
        mode = MODES[index // len(profiles) % 3]
        if mode == LOCAL and not protein:
            core, target = gapped_pair(rng, rng.randint(20, 200))
            query = random_dna(rng, rng.randint(0, 40)) + core + random_dna(rng, rng.randint(0, 40))
            target = random_dna(rng, rng.randint(0, 60)) + target + random_dna(rng, rng.randint(0, 60))
        else:
            query, target = gapped_pair(rng, rng.randint(1, 300), alphabet, rate=rng.choice((0.02, 0.08)))
        if mode == SEMI:
            target = target + [rng.randrange(alphabet) for _ in range(rng.randint(0, 80))]
        cigar = index // (3 * len(profiles)) % 2 == 0
        jobs.append(host.job(index % 2, query, target, slot=slot, mode=mode, protein=protein, cigar=cigar,
                             qrc=not protein and rng.random() < 0.2))
    deciding = sum(second_piece_decides(job, profiles[job.slot]) for job in jobs if profiles[job.slot].two_piece)
    env.check(deciding >= 10, f"the second piece decides the score of only {deciding} jobs")

    await run_queues(host, jobs, 4)
    await finish(env, host, jobs)
    engines = {job.entry["engine"] for job in jobs}
    env.check(engines == set(range(env.num_engines)), f"jobs ran on engines {sorted(engines)}")
    for two, label in ((True, "two-piece"), (False, "single-piece")):
        done = [job for job in jobs if profiles[job.slot].two_piece == two]
        for mode in MODES:
            for cigar in (False, True):
                for protein in (False, True):
                    env.check(any(job.mode == mode and job.cigar == cigar and job.protein == protein for job in done),
                              f"no {label} {'protein' if protein else 'DNA'} job of mode {mode} with cigar "
                              f"{int(cigar)}")
        used = {job.entry["engine"] for job in done}
        env.check(used == set(range(env.num_engines)), f"{label} jobs ran on engines {sorted(used)}")
    stats = check_jobs(env, host, jobs)
    env.check(stats.get("held", 0) >= 20, f"the band held the optimal path in only {stats.get('held', 0)} jobs")
    env.log.info("second piece decides %d of %d two-piece jobs", deciding,
                 sum(profiles[job.slot].two_piece for job in jobs))


@testcase(cycles=300_000, **LATENCY)
async def test_two_piece_generations(env):
    # a slot moves from two-piece to single-piece and back while long jobs hold the older copies
    rng = env.rng
    slot = 3
    images = [two_piece(dna_profile(), 24, 1), dna_profile(), two_piece(dna_profile(3, -3, 3, 1), 10, 1),
              dna_profile(1, -2, 2, 1)]
    host = await start(env, {slot: images[0], 0: dna_profile(1, -1, 1, 1)}, queues=(0, 1), sq_log2=5, cq_log2=5)
    all_engines = everyone(env)

    def short_jobs(count, queue):
        jobs = []
        for _ in range(count):
            query, target = gapped_pair(rng, rng.randint(1, 200))
            jobs.append(host.job(queue, query, target, slot=rng.choice((slot, slot, 0)), mode=rng.choice(MODES),
                                 cigar=rng.random() < 0.5))
        return jobs

    def long_job(length, generation):
        # long gaps, so the two pinned generations score the job differently
        for _ in range(20):
            query, target = gapped_pair(rng, length, gaps=12, longest=28)
            job = host.job(0, query, target, slot=slot, cigar=True)
            scores = {model_align.align(query, target, image, GLOBAL).score for image in images[:3]}
            if len(scores) == 3:
                return job
        env.fail(f"no {length}-symbol pair scores differently under the generations around {generation}")

    async def start_long(job, engine):
        await host.write(DEFS.REG_ENG_PARK, all_engines & ~(1 << engine))
        await host.submit(job)
        await host.poll(DEFS.REG_ENG_STATUS, lambda value: value >> 8 + engine & 1)
        await env.cycles(600)

    early = short_jobs(6, 1)
    await host.run(early, batch=3)
    await host.wait_jobs(early)

    # generation 1 (two-piece) pinned on engine 0, then generation 2 (single-piece) made active over it
    first_long = long_job(2000, 1)
    await start_long(first_long, 0)
    await host.write(DEFS.REG_ENG_PARK, 1)
    await host.commit(slot, images[1])
    gen, _, shadow_pins = await host.copies(slot)
    env.check((gen, shadow_pins) == (2, 1), f"slot {slot} at generation {gen} with {shadow_pins} pins on the "
              "shadow copy, expected generation 2 and 1")

    # generation 2 pinned on engine 1, and short traffic on the other engines
    second_long = long_job(3000, 2)
    await start_long(second_long, 1)
    await host.write(DEFS.REG_ENG_PARK, 3)
    during = short_jobs(12, 1)
    await host.run(during, batch=3)
    await host.wait_jobs(during)

    # generation 3 (two-piece) once generation 1 is released, with generation 2 still pinned
    await host.wait_jobs([first_long])
    await host.poll(DEFS.REG_PROF_PINS + 4 * slot, lambda value: (value & 0x3F) + (value >> 8 & 0x3F) == 1)
    env.check(second_long.entry is None, "the generation 2 long job completed before generation 3 was committed")
    await host.commit(slot, images[2])
    await host.commit(slot, images[3], expect="BUSY")
    env.check(second_long.entry is None, "the generation 2 long job completed before the refused commit")
    late = short_jobs(10, 1)
    await host.run(late, batch=3)
    await host.wait_jobs(late + [second_long])
    await host.park(0)
    await finish(env, host, early + [first_long, second_long] + during + late)

    for group, gen in ((early, 1), ([first_long], 1), (during, 2), ([second_long], 2), (late, 3)):
        for job in group:
            expected = gen if job.slot == slot else 1
            env.check(job.entry["gen"] == expected, f"a slot {job.slot} job reports generation {job.entry['gen']}, "
                      f"expected {expected}")
    for job in (first_long, second_long):
        env.check(job.entry["status"] == DEFS.ST_OK, f"a long job completed {job.entry['status']:#x}")
    check_jobs(env, host, early + [first_long, second_long] + during + late)
    pins = [await host.read(DEFS.REG_PROF_PINS + 4 * index) for index in range(DEFS.NUM_SLOTS)]
    env.check(not any(pins), f"pins left after every job completed: {pins}")


def two_piece_image(rng):
    # a second piece for long gaps or for short ones
    profile = traffic_image(rng)
    gap_open, gap_extend = profile.gap_open, profile.gap_extend
    if gap_extend > 1 and rng.random() < 0.7:
        return two_piece(profile, rng.randint(gap_open + 4, 40), rng.randint(1, gap_extend - 1))
    return two_piece(profile, rng.randint(0, gap_open), rng.randint(gap_extend + 1, gap_extend + 4))


def failing_two_piece_image(rng):
    # the first piece passes the range check on its own, the second does not
    profile = traffic_image(rng)
    table = np.asarray(profile.table)
    span = max(int(table.max()), 0) - min(int(table.min()), 0)
    least = -(-(256 - span) // 4)
    extend = rng.randint(0, 3)
    return two_piece(profile, rng.randint(least - extend, least + 40), extend)


@testcase(cycles=500_000, **LATENCY)
async def test_two_piece_reconfiguration(env):
    rng = env.rng
    commits_wanted = 48
    traffic_slots = list(range(DEFS.NUM_SLOTS - 1))
    long_slot = DEFS.NUM_SLOTS - 1
    host = CommitHost(env)
    for slot in traffic_slots:
        await host.commit(slot, two_piece_image(rng) if slot % 2 else traffic_image(rng))
    await host.commit(long_slot, two_piece(dna_profile(), 24, 1))
    for index in range(DEFS.NUM_QUEUES):
        await host.setup_queue(index, sq_log2=rng.randint(3, 5), cq_log2=rng.randint(3, 5),
                               weight=rng.randint(1, 4), head_batch=rng.choice((1, 2)))
    jobs = []
    state = {"stop": False, "pinned_busy": 0, "issued": 0}

    async def feed(index):
        while not state["stop"]:
            for _ in range(rng.randint(1, 3)):
                query, target = gapped_pair(rng, rng.randint(1, 150), rate=rng.choice((0.02, 0.1)))
                job = host.job(index, query, target, slot=rng.choice(traffic_slots), mode=rng.choice(MODES),
                               cigar=rng.random() < 0.4)
                jobs.append(job)
                await host.submit(job, doorbell=False)
            await host.doorbell(index)
            await env.cycles(rng.randrange(400))

    async def commits():
        long_job = None
        while state["issued"] < commits_wanted:
            if long_job is None or long_job.entry is not None:
                # the host can read a completion before the write response that drops its pin, so the next long
                # job is submitted only once the last one's pin is gone and the pins seen below are its own
                await host.poll(DEFS.REG_PROF_PINS + 4 * long_slot, lambda value: value == 0)
                query, target = gapped_pair(rng, 1200, gaps=6)
                long_job = host.job(rng.randrange(DEFS.NUM_QUEUES), query, target, slot=long_slot,
                                    cigar=rng.random() < 0.5)
                jobs.append(long_job)
                await host.submit(long_job)
                await host.poll(DEFS.REG_PROF_PINS + 4 * long_slot, lambda value: value or long_job.entry)

                # the long job's copy goes to the shadow under a commit of the other gap model
                pinned = host.profiles[(long_slot, host.active_gen[long_slot])]
                image = dna_profile(rng.randint(1, 4), -rng.randint(1, 5), 3, 1)
                if not pinned.two_piece:
                    image = two_piece(image, rng.randint(8, 30), 1)
                result = await host.tracked_commit(long_slot, image)
                env.check(result == "DONE" or long_job.entry is not None,
                          f"commit to slot {long_slot} with a free shadow copy ended {result}")
                state["issued"] += 1
                continue
            if rng.random() < 0.25:
                result = await host.tracked_commit(long_slot, two_piece_image(rng))
                # the pin drops once the completion is written, which the host reads only later
                if long_job.entry_cycle is None:
                    env.check(result == "BUSY", f"commit to slot {long_slot}, whose shadow copy the long job pins, "
                              f"ended {result}")
                    state["pinned_busy"] += 1
                state["issued"] += 1
                continue
            slot = rng.choice(traffic_slots)
            kind = rng.randrange(4)
            profile = (traffic_image(rng), two_piece_image(rng), failing_image(rng), failing_two_piece_image(rng))[kind]
            expected = "REJECTED" if kind >= 2 else "DONE"
            env.check(model_profile.check_profile(profile, env.num_cells) == expected
                      and (margin(profile) > 255) == (expected == "REJECTED"),
                      f"an image of kind {kind} does not check as intended")
            _, _, shadow_pins = await host.copies(slot)
            result = await host.tracked_commit(slot, profile)
            state["issued"] += 1
            allowed = {expected, "BUSY"} if shadow_pins else {expected}
            env.check(result in allowed, f"commit to slot {slot} with {shadow_pins} pins on its shadow copy ended "
                      f"{result}, expected {' or '.join(sorted(allowed))}")
            await env.cycles(rng.randrange(300))

    async def parking():
        for _ in range(12):
            await env.cycles(rng.randint(500, 2500))
            mask = (1 << rng.randrange(env.num_engines)) & everyone(env)
            await host.park(mask)
            await env.cycles(rng.randrange(600))
            await host.write(DEFS.REG_ENG_PARK, 0)

    feeders = [host.spawn(feed(index)) for index in range(DEFS.NUM_QUEUES)]
    committer = host.spawn(commits())
    parker = host.spawn(parking())
    await committer
    await parker
    state["stop"] = True
    for feeder in feeders:
        await feeder
    await finish(env, host, jobs)

    models = {True: 0, False: 0}
    for job in jobs:
        if job.entry["status"] in (DEFS.ST_OK, DEFS.ST_BELOW_MIN):
            models[host.profiles[(job.slot, job.entry["gen"])].two_piece] += 1
    results = host.commit_results
    env.log.info("%d jobs, %d two-piece and %d single-piece results, commits %s with %d refused on a pinned "
                 "shadow copy", len(jobs), models[True], models[False], results, state["pinned_busy"])
    env.check(models[True] >= 50 and models[False] >= 50, f"results per gap model {models}")
    env.check(results.get("REJECTED", 0) >= 5 and results.get("DONE", 0) >= 15 and state["pinned_busy"] >= 3,
              f"commit mix {results} with {state['pinned_busy']} refusals on a pinned shadow copy")
    gens = {(job.slot, job.entry["gen"]) for job in jobs}
    env.check(len(gens) > 15, f"jobs reported only {len(gens)} slot generations")
    check_jobs(env, host, jobs[::6])
    pins = [await host.read(DEFS.REG_PROF_PINS + 4 * slot) for slot in range(DEFS.NUM_SLOTS)]
    env.check(not any(pins), f"pins left after every job completed: {pins}")
    status = await host.read(DEFS.REG_ENG_STATUS)
    env.check(status == 0, f"ENG_STATUS reads {status:#x} with every engine unparked and idle")


def tile_job(env, host, rng, profile, last, mode=GLOBAL, slot=0, tiles=None, groups=0, **options):
    # a CIGAR job whose result lies on the given step, checked against the model's tile plan
    for _ in range(40):
        query, target = tiled_pair(rng, last)
        job = host.job(0, query, target, mode=mode, slot=slot, cigar=True, **options)
        result = model_align.align(query, target, profile, mode, cigar=True)
        if mode != LOCAL or result.qend + result.tend - 2 >= last - 40:
            break
    intended = last // TILE + 1 if tiles is None else tiles
    env.check(result.status == DEFS.ST_OK and result.last_step == last and result.tiles == intended
              and result.groups == groups,
              f"a {len(query)}x{len(target)} job of mode {mode} completes {result.status_name} at step "
              f"{result.last_step} in {result.tiles} tiles and {result.groups} groups, intended {last}, {intended} "
              f"and {groups}")
    job.tiles = result.tiles
    return job


@testcase(cycles=600_000, **LATENCY)
async def test_two_piece_tiles(env):
    rng = env.rng
    profiles = {0: two_piece(dna_profile(), 24, 1), 1: two_piece(dna_profile(adaptive=True), 24, 1),
                2: two_piece(dna_profile(2, -3, 12, 1, band_width=40), 2, 3)}
    host = await start(env, profiles, sq_log2=5, cq_log2=5)
    jobs = []

    # 250 x 400 semi-global, last step 648 in tile 1
    for slot in (0, 1, 2):
        query, target = extension_pair(rng, 250, 400, 0.05)
        job = host.job(0, query, target, mode=SEMI, slot=slot, cigar=True)
        result = model_align.align(query, target, profiles[slot], SEMI, cigar=True)
        env.check(result.last_step == 648 and result.tiles == 2, f"a 250x400 semi-global job ends at step "
                  f"{result.last_step} in {result.tiles} tiles")
        jobs.append(job)

    # last step 511, 512 and 513, and 1,023 and 1,024
    for last in (511, 512, 513):
        for mode in MODES:
            jobs.append(tile_job(env, host, rng, profiles[mode % 2], last, mode, slot=mode % 2))
    for last in (1023, 1024):
        jobs.append(tile_job(env, host, rng, profiles[2], last, GLOBAL, slot=2))

    # three and four tiles in every mode
    for tiles in (3, 4):
        for mode in MODES:
            slot = rng.randrange(3)
            last = rng.randint(TILE * (tiles - 1) + 40, TILE * tiles - 40)
            jobs.append(tile_job(env, host, rng, profiles[slot], last, mode, slot=slot))

    # 40 tiles in three groups of 16
    last = 40 * TILE - 100
    grouped = tile_job(env, host, rng, profiles[0], last, GLOBAL, slot=0, groups=3)
    jobs.append(grouped)

    await run_twins(host, jobs, batch=4)
    await host.check_cells()
    check_jobs(env, host, jobs)
    check_long_band(env, grouped, profiles[0])


@testcase(cycles=100_000, **LATENCY)
async def test_two_piece_second_tile_result(env):
    # a 250 x 400 semi-global job whose result lies in tile 1 runs both passes and walks both tiles
    rng = env.rng
    profile = two_piece(dna_profile(adaptive=True), 24, 1)
    host = await start(env, {0: profile}, sq_log2=3, cq_log2=3)
    query, target = extension_pair(rng, 250, 400, 0.05)
    job = host.job(0, query, target, mode=SEMI, cigar=True)
    result = model_align.align(query, target, profile, SEMI, cigar=True)
    env.check(result.status == DEFS.ST_OK and result.last_step == 648 and result.tiles == 2,
              f"the model ends the job {result.status_name} at step {result.last_step} in {result.tiles} tiles")
    await host.submit(job)
    await finish(env, host, [job])
    env.check(job.entry["status"] == DEFS.ST_OK, f"the job completed {job.entry['status']:#x}")
    check_cigar(env, host, job, profile)


async def one_long_job(env, length, mode, tiles, groups, profile):
    rng = env.rng
    host = await start(env, {0: profile}, sq_log2=3, cq_log2=3)
    query, target = gapped_pair(rng, length, rate=0.03, gaps=40, longest=16)
    query = fit(rng, query, length)
    target = fit(rng, target, length)
    job = host.job(0, query, target, mode=mode, cigar=True)
    began = time.time()
    result = model_align.align(query, target, profile, mode, cigar=True, trace=True)
    tops = {step["step"]: step["i0"] for step in result.trace}
    result.trace = None
    env.log.info("model: %d steps, %d tiles, %d groups, %d CIGAR runs in %.0f s", result.last_step + 1,
                 result.tiles, result.groups, len(result.cigar), time.time() - began)
    env.check(result.status == DEFS.ST_OK and (result.tiles, result.groups) == (tiles, groups),
              f"the {length}x{length} job completes {result.status_name} in {result.tiles} tiles and "
              f"{result.groups} groups, intended {tiles} and {groups}")
    first = env.cycle
    began = time.time()
    await host.submit(job)
    await finish(env, host, [job])
    env.check(job.entry["status"] == DEFS.ST_OK, f"the {length}x{length} job completed {job.entry['status']:#x}")
    check_cigar(env, host, job, profile)
    print(f"TWO_PIECE_LONG {length}x{length} tiles={result.tiles} steps={result.last_step + 1} "
          f"cycles={job.entry_cycle - first} wall={time.time() - began:.0f}s")
    check_long_band(env, job, profile, tops)


@testcase(cycles=600_000, **LATENCY)
async def test_two_piece_many_tiles(env):
    # 139 tiles and nine groups
    await one_long_job(env, 35_400, GLOBAL, 139, 9, two_piece(dna_profile(), 24, 1))


@testcase(cycles=1_000_000, **LATENCY)
async def test_two_piece_full_length(env):
    # the longest job, 131,069 steps in 256 tiles and 16 groups
    await one_long_job(env, DEFS.MAX_LEN, SEMI, 256, 16, two_piece(dna_profile(), 24, 1))


@testcase(cycles=200_000, read_latency=100, write_latency=100, backpressure=0.1)
async def test_two_piece_backward_rate(env):
    # cycles from the last row of one recomputed tile of 512 steps to the last row of the tile below
    rng = env.rng
    profiles = {0: two_piece(dna_profile(), 24, 1), 1: two_piece(dna_profile(adaptive=True), 24, 1)}
    host = await start(env, profiles, sq_log2=4, cq_log2=4)
    jobs = []
    for index, length in enumerate((1500, 1500, 1500, 1500, 2500, 3000, 4000)):
        query, target = gapped_pair(rng, length, rate=0.04, gaps=6, longest=20)
        query, target = fit(rng, query, length), fit(rng, target, length)
        job = host.job(0, query, target, slot=index % 2, cigar=True)
        result = model_align.align(query, target, profiles[job.slot], GLOBAL, cigar=True)
        job.tiles = -(-(2 * length - 1) // TILE)
        env.check(result.status == DEFS.ST_OK and (result.tiles, result.groups) == (job.tiles, 0),
                  f"a {length}x{length} job completes {result.status_name} in {result.tiles} tiles and "
                  f"{result.groups} groups, intended {job.tiles} and 0")
        jobs.append(job)

    passes = {engine: [] for engine in range(env.num_engines)}
    intervals = []
    for engine in passes:
        env.start_task(watch_backward(env, engine, passes[engine], intervals))
    first = env.cycle
    await run_twins(host, jobs, batch=4)
    await host.check_cells()
    check_jobs(env, host, jobs)

    spans = sorted(span for seen in passes.values() for span in seen)
    env.check(len(spans) == len(jobs), f"{len(spans)} backward passes for {len(jobs)} tiled jobs")
    env.check(intervals, "no recomputed tile was seen to follow another")
    tiles = sum(job.tiles for job in jobs)
    engines = sorted({job.entry["engine"] for job in jobs})
    env.log.info("backward pass: %d cycles for %d tiles on engines %s, %.0f cycles per tile, %d cycles in all",
                 sum(spans), tiles, engines, sum(spans) / tiles, env.cycle - first)
    print(f"BACKWARD_TWO_PIECE median={statistics.median(intervals):g} min={min(intervals)} "
          f"max={max(intervals)} tiles={len(intervals)}")


def limit_profiles(rng):
    # range margins of exactly 255, one decided by each piece, and a protein table at the edge of int8
    table = protein_table(rng)
    np.fill_diagonal(table, 127)
    table[table < -4] = -4
    return {
        0: two_piece(dna_profile(3, -4, 4, 2), 61, 1),
        1: two_piece(dna_profile(3, -4, 58, 4, n_score=-2), 10, 6),
        2: two_piece(model_profile.protein_profile(table, 11, 1), 30, 1),
        3: two_piece(dna_profile(3, -4, 4, 2, adaptive=True, band_width=32), 61, 1),
    }


@testcase(cycles=400_000, **LATENCY)
async def test_two_piece_edge_slides(env):
    rng = env.rng
    profiles = limit_profiles(rng)
    for slot, profile in profiles.items():
        env.check(margin(profile) == 255 and model_profile.check_profile(profile, env.num_cells) == "DONE",
                  f"profile {slot} has a range margin of {margin(profile)}, 255 intended")
    host = await start(env, profiles, queues=(0, 1), sq_log2=4, cq_log2=4)
    jobs = []
    for index in range(16):
        slot = index % 4
        protein = slot == 2
        alphabet = 20 if protein else 4
        short = rng.randint(1, 40)
        long = rng.randint(2500, 6000)
        core = [rng.randrange(alphabet) for _ in range(short)]
        other = [rng.randrange(alphabet) for _ in range(long)]
        spot = rng.randrange(long - short)
        other[spot:spot + short] = mutate(rng, core, 0.1, alphabet)[:short]
        query, target = (core, other) if index % 8 < 4 else (other, core)
        mode = MODES[index % 3]
        jobs.append(host.job(index % 2, query, target, slot=slot, mode=mode, protein=protein, cigar=index % 5 != 0))
    await run_queues(host, jobs, 4)
    await finish(env, host, jobs)
    check_jobs(env, host, jobs[1::2], limit=7000)
    check_jobs(env, host, jobs[::2])


@testcase(cycles=150_000, **LATENCY)
async def test_two_piece_range_limit(env):
    rng = env.rng
    host = await start(env, {0: dna_profile()}, queues=())
    await host.write(DEFS.REG_IRQ_ENABLE, 1 << DEFS.IRQ_COMMIT_DONE | 1 << DEFS.IRQ_COMMIT_FAIL)
    await host.write(DEFS.REG_IRQ_STATUS, 0x7FF)
    at_limit = two_piece(dna_profile(3, -4, 4, 2), 61, 1)
    past_limit = two_piece(dna_profile(4, -4, 4, 2), 61, 1)
    second_past = two_piece(dna_profile(2, -4, 4, 2), 58, 6)
    cases = ((at_limit, 255, "DONE"), (past_limit, 256, "REJECTED"), (second_past, 262, "REJECTED"))
    slot = 1
    for profile, expected_margin, expect in cases:
        env.check(margin(profile) == expected_margin and model_profile.check_profile(profile, env.num_cells) == expect,
                  f"a range-check case has margin {margin(profile)} and checks "
                  f"{model_profile.check_profile(profile, env.num_cells)}, intended {expected_margin} and {expect}")
        before = await host.read(DEFS.REG_PROF_SLOT + 4 * slot)
        await host.commit(slot, profile, expect=expect, skew=rng.randrange(32))
        after = await host.read(DEFS.REG_PROF_SLOT + 4 * slot)
        if expect == "REJECTED":
            env.check(after == before, f"PROF_SLOT[{slot}] reads {after:#x} after a rejected commit, {before:#x} "
                      "before it")
        status = await host.read(DEFS.REG_IRQ_STATUS)
        cause = DEFS.IRQ_COMMIT_DONE if expect == "DONE" else DEFS.IRQ_COMMIT_FAIL
        env.check(status == 1 << cause, f"IRQ_STATUS reads {status:#x} after a commit that ended {expect}")
        await host.write(DEFS.REG_IRQ_STATUS, status)

    # a single-piece image with second-piece bytes that would fail is accepted, because they are ignored
    plain = dna_profile(2, -3, 5, 2)
    image = bytearray(plain.to_image())
    image[DEFS.PROF_IMG_GO2_BYTE] = 200
    image[DEFS.PROF_IMG_GE2_BYTE] = 50
    addr = host.memory.alloc(len(image), align=64)
    host.memory.write(addr, bytes(image))
    await host.write(DEFS.REG_PROF_ADDR_LO, addr)
    await host.write(DEFS.REG_PROF_ADDR_HI, addr >> 32)
    await host.write(DEFS.REG_PROF_CMD, GO | 2)
    result, result_slot, gen = await host.wait_commit()
    env.check((result, result_slot, gen) == (DEFS.PRES_DONE, 2, 1), f"a single-piece image with junk in bytes 12 "
              f"and 13 ended with result {result} on slot {result_slot}, generation {gen}")
    host.activate(2, gen, plain)

    # jobs on the slot that kept its two-piece copy, and on the single-piece one
    await host.setup_queue(0, sq_log2=4, cq_log2=4)
    jobs = []
    for target_slot in (1, 2):
        for mode in MODES:
            query, target = gapped_pair(rng, rng.randint(100, 300), gaps=4)
            jobs.append(host.job(0, query, target, slot=target_slot, mode=mode, cigar=True))
            short = random_dna(rng, rng.randint(10, 30))
            long = random_dna(rng, rng.randint(300, 600))
            spot = rng.randrange(len(long) - len(short))
            long[spot:spot + len(short)] = short
            jobs.append(host.job(0, long, short, slot=target_slot, mode=mode, cigar=True))
    await run_jobs(host, jobs, batch=3)
    for job in jobs:
        env.check(job.entry["gen"] == 1, f"a slot {job.slot} job pinned generation {job.entry['gen']}")
    check_jobs(env, host, jobs)


def zdrop_pair(rng, profile, mode, stop):
    # a shared prefix, then tails that mismatch everywhere, its length steered towards the wanted stop
    length = stop // 2
    for _ in range(60):
        for shift in (0, 1):
            prefix = random_dna(rng, length)
            query = prefix + [0] * 300
            target = prefix[:length // 2] + random_dna(rng, shift) + prefix[length // 2:] + [1] * 320
            result = model_align.align(query, target, profile, mode)
            if result.flags & ZDROP and result.last_step == stop:
                return query, target
        miss = (stop - result.last_step) // 2
        length = max(8, length + (miss if miss else rng.choice((-1, 1))))
    return None


@testcase(cycles=300_000, **LATENCY)
async def test_two_piece_corners(env):
    rng = env.rng
    table = protein_table(rng)
    profiles = {0: two_piece(dna_profile(), 24, 1), 1: two_piece(dna_profile(2, -3, 12, 1), 2, 3),
                2: two_piece(model_profile.protein_profile(table, 6, 3), 20, 1),
                3: two_piece(dna_profile(2, -4, 4, 2, band_width=24), 30, 0),
                4: two_piece(dna_profile(zdrop=40), 24, 1), 5: two_piece(dna_profile(zdrop=25, adaptive=True), 12, 1)}
    host = await start(env, profiles, sq_log2=5, cq_log2=5)
    jobs = []

    # one symbol and 65 symbols
    for qlen in (1, 65):
        for tlen in (1, 64, 65, 400):
            base = random_dna(rng, max(qlen, tlen))
            query = fit(rng, mutate(rng, base, 0.05), qlen)
            target = fit(rng, mutate(rng, base, 0.05), tlen)
            for mode in MODES:
                jobs.append(host.job(0, query, target, mode=mode, slot=rng.choice((0, 1, 3)), cigar=True))
        for tlen in (1, 65, 400):
            target = [rng.randrange(32) for _ in range(tlen)]
            for mode in MODES:
                query = [rng.choice(target) for _ in range(qlen)]
                jobs.append(host.job(0, query, target, mode=mode, slot=2, protein=True, cigar=True))

    # local jobs without a positive cell
    zero = [host.job(0, [0] * 40, [1] * 50, mode=LOCAL, slot=slot, cigar=True) for slot in (0, 1, 3)]
    zero.append(host.job(0, [rng.randrange(2) for _ in range(30)], [rng.randrange(2, 4) for _ in range(700)],
                         mode=LOCAL, slot=0, cigar=True))

    # Z-drop on the last step of a tile, and on the first step of the next
    stops = []
    for stop in (511, 512, 1023):
        for mode in (SEMI, LOCAL):
            # adaptive steering can hold the drop back past the wanted step, so either Z-drop profile may serve
            for slot in (4 + len(stops) % 2, 5 - len(stops) % 2):
                found = zdrop_pair(rng, profiles[slot], mode, stop)
                if found:
                    break
            else:
                env.fail(f"no stimulus stops by Z-drop at step {stop} in mode {mode}")
            stops.append(host.job(0, *found, mode=mode, slot=slot, cigar=True))

    await run_twins(host, jobs + zero, batch=4)
    await run_twins(host, stops, alone=True)
    await host.check_cells()
    for job in zero:
        entry = job.entry
        fields = [entry[name] for name in ("score", "qstart", "qend", "tstart", "tend", "words")]
        env.check(entry["status"] == DEFS.ST_OK and not any(fields),
                  f"a local job without a positive cell completed {entry['status']:#x} with {fields}")
    for job in stops:
        env.check(job.entry["flags"] & ZDROP, "a Z-drop job completed without flag [2]")
    stats = check_jobs(env, host, jobs + zero + stops)
    held = [job for job in jobs if len(job.query) == 1 and check_band(env, job, profiles[job.slot], {})]
    single = [job for job in jobs if len(job.query) == 1 and not job.entry["flags"]]
    env.check(len(held) == len(single), f"the band held the optimal path of {len(held)} of {len(single)} "
              "one-symbol jobs")
    env.log.info("band held the optimal path in %d jobs", stats.get("held", 0))


@testcase(cycles=150_000, **LATENCY)
async def test_two_piece_unwalked_tile_one(env):
    # local jobs without a positive cell end in tile 1 of the two-piece model but in tile 0 of the single-piece
    # one, so the band flushes them when it releases their result, each followed by a short job
    rng = env.rng
    profiles = {0: two_piece(dna_profile(), 24, 1), 1: two_piece(dna_profile(2, -4, 4, 2, band_width=24), 30, 0)}
    host = await start(env, profiles, sq_log2=5, cq_log2=5)
    jobs = []
    for total in (513, 514, 600, 730, 1000, 1025, 1026):
        qlen = rng.randint(1, 60)
        for slot in profiles:
            jobs.append(host.job(0, [rng.randrange(2) for _ in range(qlen)],
                                 [rng.randrange(2, 4) for _ in range(total - qlen)], mode=LOCAL, slot=slot,
                                 cigar=True))
            query, target = gapped_pair(rng, rng.randint(20, 80))
            jobs.append(host.job(0, query, target, mode=rng.choice(MODES), slot=slot, cigar=True))
    await run_jobs(host, jobs, batch=4)
    await host.check_cells()
    for job in jobs[::2]:
        entry = job.entry
        fields = [entry[name] for name in ("score", "qstart", "qend", "tstart", "tend", "words")]
        env.check(entry["status"] == DEFS.ST_OK and not any(fields),
                  f"a local job without a positive cell completed {entry['status']:#x} with {fields}")
    check_jobs(env, host, jobs)


@testcase(cycles=300_000, **LATENCY)
async def test_two_piece_read_errors(env):
    rng = env.rng
    profile = two_piece(dna_profile(), 24, 1)
    host = await start(env, {0: profile}, sq_log2=4, cq_log2=4)
    traffic = Traffic(env, host)
    length = 1100

    # errors read in the forward pass, in the middle of tiles 1, 2 and 3
    victims = []
    for side, symbol in (("query", 384), ("target", 640), ("query", 896)):
        query, target = related(rng, length, 0.04)
        job = host.job(0, query, target, cigar=True, isolate=True, slot=0)
        four_bit = (job.qenc if side == "query" else job.tenc) == 1
        offset = job.qoff if side == "query" else job.toff
        byte = int(model_seq.symbol_bytes(length, four_bit=four_bit, offset=offset, protein=False)[symbol])
        addr = (job.qaddr if side == "query" else job.taddr) + byte
        env.port.read_errors.append((addr, addr + 1))
        host.mark_error(job, side, byte)
        victims.append(job)
    later = [host.job(0, *gapped_pair(rng, rng.randint(50, 300)), cigar=True) for _ in range(3)]
    await run_twins(host, victims + later, batch=2, alone=True)
    env.check(env.port.read_error_hits >= len(victims), "a sequence read never hit its injected error")
    for job in victims:
        env.check(job.entry["status"] == DEFS.ST_SEQ_READ_ERR,
                  f"a read error in a two-piece CIGAR job completed {job.entry['status']:#x}")
    env.port.read_errors.clear()

    # an error on the refetch of tile 2 only, in its middle
    job = host.job(0, *related(rng, length, 0.04), cigar=True, isolate=True)
    env.check(model_align.align(job.query, job.target, profile, GLOBAL).tiles == 5, "the refetch victim does not "
              "span five tiles")
    byte = int(model_seq.symbol_bytes(length, four_bit=job.tenc == 1, offset=job.toff, protein=False)[640])
    line = traffic.fail_on_reread(job.taddr + byte)
    host.mark_error(job, "target", byte)
    # the walk of the tiles above may already have written words, and the buffer of such a job is undefined
    job.accept = (DEFS.ST_SEQ_READ_ERR,)
    hits = env.port.read_error_hits
    await host.submit(job)
    await job.done.wait()
    reads = traffic.beats.get(line, [])
    env.check(len(reads) > 1 and reads[1] >= traffic.first_read(job) + 2 * length - 1,
              f"the target line {line:#x} was read at cycles {reads}, never again after the forward pass")
    env.check(env.port.read_error_hits > hits, "no refetch of the target line answered with the injected error")
    env.check(job.entry["status"] == DEFS.ST_SEQ_READ_ERR, f"a refetch read error completed {job.entry['status']:#x}")
    followers = [host.job(0, *gapped_pair(rng, rng.randint(100, 300)), cigar=True) for _ in range(3)]
    await run_jobs(host, followers)
    check_jobs(env, host, later + followers)


def two_piece_tiled_job(host, rng, queue, tiles, slot, tile, isolate=False, room=(60, 60)):
    # a global CIGAR job whose last step lies in its top tile
    last = rng.randint(tile * (tiles - 1) + room[0], tile * tiles - room[1])
    query, target = tiled_pair(rng, last)
    job = host.job(queue, query, target, slot=slot, cigar=True, isolate=isolate)
    job.tiles = (len(query) + len(target) - 2) // tile + 1
    return job


def kill_triggers(env, watch):
    rng = env.rng

    async def backward(first):
        await until(env, lambda: watch.after(watch.lasts, first) is not None, "the last forward step")
        last = watch.after(watch.lasts, first)
        await until(env, lambda: watch.after(watch.items, last) is not None, "the first recomputed item")
        await env.cycles(rng.randint(50, 250))

    # the kept top tile opens a group, so the backward pass starts with the refill of the group below
    async def refill(first):
        await until(env, lambda: watch.after(watch.lasts, first) is not None, "the last forward step")
        last = watch.after(watch.lasts, first)
        await until(env, lambda: watch.after(watch.items, last) is not None, "the first refill item")
        await env.cycles(rng.randint(1500, 3000))

    return {"backward": backward, "refill": refill}


async def kill_round(env, host, log, lite, traffic, watches, engines, phase, abort):
    # a two-piece tiled job of queue 2 stopped in the given phase while a single-piece tiled job of queue 0 runs
    # on an engine that is parked around the request
    rng = env.rng
    engine, other_engine = engines
    watch = watches[engine]

    # the refill victim's kept top tile opens a group, so its backward pass starts with the refill of the group
    # below
    tiles, other_tiles = {"backward": (6, 4), "refill": (2 * GROUP_TILES + 1, 20)}[phase]
    other = two_piece_tiled_job(host, rng, 0, other_tiles, 0, DEFS.TILE_STEPS)
    victim = two_piece_tiled_job(host, rng, 2, tiles, 1, TILE, isolate=True, room=(400, 20))
    env.check(victim.tiles == tiles, f"the victim spans {victim.tiles} tiles, {tiles} intended")
    victim.accept = (DEFS.ST_ABORTED,)
    await start_on(env, host, log, watches[other_engine], other_engine, other, everyone(env))
    tag, first = await start_on(env, host, log, watch, engine, victim, everyone(env))
    behind = short_job(host, rng, 0, cigar=True)
    await host.submit(behind)
    await wait_for(env, lambda: log.bound(engine, first), f"a job bound behind the victim on engine {engine}")
    await host.write(DEFS.REG_ENG_PARK, 1 << other_engine)

    await kill_triggers(env, watch)[phase](first)
    env.check(victim.entry is None and other.entry is None, f"a tiled job completed before the {phase} request")
    mark = env.cycle
    if abort:
        await host.abort_queue(2)
        request = lite_write(lite, qreg(2, DEFS.QREG_CTRL), mark)
    else:
        squashed, request, ack = await reset_queue(env, host, traffic, lite, 2)
        env.check(victim in squashed and victim.entry is None, "the reset did not squash the victim")
    offset = check_phase(env, watch, engine, phase, first, request)

    await wait_for(env, lambda: log.offer(engine, tag, request) is not None,
                   f"engine {engine} handing over the victim's result")
    offer = log.offer(engine, tag, request)
    await host.write(DEFS.REG_ENG_PARK, 0)
    env.check(offer - request <= ABORT_BOUND, f"engine {engine} offered the victim's result {offer - request} cycles "
              f"after the request in its {phase} phase, more than {ABORT_BOUND}")
    stepped = watch.between(watch.items, request + ABORT_BOUND, offer)
    env.check(not stepped, f"engine {engine} took a stream item for the victim at cycle "
              f"{stepped[0] if stepped else 0}, more than {ABORT_BOUND} cycles after the request")

    await until(env, lambda: env.cycle > request + ABORT_BOUND + 2 * env.port.read_latency + 100, "the reads")
    reads = log.reads_of(victim, request + ABORT_BOUND)
    if not abort:
        after = log.reads_of(victim, ack)
        env.check(not after, f"a read of the victim's sequences issued at cycle {after[0] if after else 0}, after "
                  f"STATUS[3] cleared at cycle {ack}")
    env.check(not reads, f"a read of the victim's sequences issued at cycle {reads[0] if reads else 0}, more than "
              f"{ABORT_BOUND} cycles after the request at cycle {request}")
    env.port.forbidden.extend(victim.blocks)

    if abort:
        await host.wait_jobs([victim])
        env.check(victim.entry["status"] == DEFS.ST_ABORTED, f"the victim completed {victim.entry['status']:#x}")
    else:
        await host.set_ctrl(2, enable=True)
    await host.wait_jobs([behind, other])
    env.check(behind.entry["status"] == DEFS.ST_OK and behind.entry["engine"] == engine,
              f"the job behind the victim completed {behind.entry['status']:#x} on engine {behind.entry['engine']}")
    env.check(other.entry["status"] == DEFS.ST_OK and other.entry["engine"] == other_engine,
              f"the tiled job of queue 0 completed {other.entry['status']:#x} on engine {other.entry['engine']}")
    return f"{phase}_{offset}={offer - request}"


async def kill_rounds(env, abort):
    rng = env.rng
    profiles = {0: dna_profile(), 1: two_piece(dna_profile(), 24, 1)}
    host = Host(env)
    for slot, profile in profiles.items():
        await host.commit(slot, profile)
    for index in (0, 2):
        await host.setup_queue(index, sq_log2=4, cq_log2=4)
    traffic = Traffic(env, host)
    lite = env.watch_lite()
    log = EngineLog(env)
    engines = rng.sample(range(env.num_engines), 2)
    watches = {engine: TileWatch(env, engine) for engine in engines}
    figures = []
    for phase in ("backward", "refill"):
        figures.append(await kill_round(env, host, log, lite, traffic, watches, engines, phase, abort))

    # the queue runs again
    again = [short_job(host, rng, 2, cigar=True), two_piece_tiled_job(host, rng, 2, 3, 1, TILE)]
    await host.run(again, batch=2)
    await host.finish()
    await check_pins(env, host, 0, 0, "with every job complete")
    await check_pins(env, host, 1, 0, "with every job complete")
    check_jobs(env, host, [job for job in host.completed if job.entry["status"] == DEFS.ST_OK])
    return figures


@testcase(cycles=300_000, **LATENCY)
async def test_two_piece_abort_backward(env):
    figures = await kill_rounds(env, True)
    print("TWO_PIECE_ABORT " + " ".join(figures))


@testcase(cycles=300_000, **LATENCY)
async def test_two_piece_reset_backward(env):
    figures = await kill_rounds(env, False)
    print("TWO_PIECE_RESET " + " ".join(figures))


@testcase(cycles=900_000, **LATENCY)
async def test_throughput_two_piece(env):
    rng = env.rng
    profile = two_piece(dna_profile(), 24, 1)
    host = await setup(env, {0: profile}, queues=(0, 1, 2, 3), sq_log2=6, cq_log2=6)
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
    start_cycle = env.cycle
    feeders = [host.spawn(feed(index)) for index in range(4)]
    for feeder in feeders:
        await feeder
    await host.wait_idle()
    doorbells = {qreg(index, DEFS.QREG_SQ_TAIL) for index in range(4)}
    first = min(cycle for cycle, addr, _ in lite.writes if cycle >= start_cycle and addr in doorbells)
    last = max(job.entry_cycle for job in jobs)
    cycles = last - first
    cells = await host.check_cells()
    peak = env.num_cells * env.num_engines
    fraction = cells / (cycles * peak)
    print(f"THROUGHPUT_TWO_PIECE cell_updates={cells} cycles={cycles} fraction_of_peak={fraction:.3f}")
    watcher.cancel()
    lines, gaps, counts = watch.table(first, last)
    print("\n".join(f"THROUGHPUT_TWO_PIECE {text}" for text in lines))
    env.check(all(counts), f"job switches seen per engine: {counts}")
    print(f"THROUGHPUT_TWO_PIECE switches={len(gaps)} gap min={gaps[0]} median={statistics.median(gaps):g} "
          f"p90={gaps[math.ceil(0.9 * len(gaps)) - 1]} max={gaps[-1]}")
    await host.finish()
    for job in placed:
        env.check(model_align.align(job.query, job.target, profile, SEMI).tiles == 2,
                  "a throughput job does not span two tiles")
    check_jobs(env, host, jobs[:40])
