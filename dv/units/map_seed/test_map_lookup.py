import cocotb
import numpy as np

from cln_model import mapping
from map_bench import Bench, Index

# bursts in flight of the bucket and position reads together, and of the bucket reads alone
LOOK_BURSTS = 16
LOOK_BUCKET_BURSTS = 12


def reference(rng, n):
    return [rng.randrange(4) for _ in range(n)]


def sample_read(rng, ref, n, enc, mutate=0.02, n_rate=0.0):
    """A piece of the reference, on either strand, with substitutions and, in four-bit reads, Ns."""
    start = rng.randrange(0, len(ref) - n)
    symbols = ref[start:start + n]
    if rng.random() < 0.5:
        symbols = [3 - s for s in reversed(symbols)]
    for i in range(n):
        if rng.random() < mutate:
            symbols[i] = rng.randrange(4)
        elif enc and rng.random() < n_rate:
            symbols[i] = 4
    return symbols


def mapped_job(bench, index, n, **options):
    rng = bench.rng
    enc = rng.randrange(2)
    symbols = sample_read(rng, index.reference.tolist(), n, enc, n_rate=0.01)
    return bench.job(symbols, enc, rng.randrange(2 if enc else 4), index.k, index.w, index, **options)


def random_index(bench, n, k=None, w=None, bits=None, repeat_limit=None, **options):
    rng = bench.rng
    k = rng.randint(10, 28) if k is None else k
    w = rng.randint(1, 32) if w is None else w
    bits = rng.randint(8, min(16, 2 * k)) if bits is None else bits
    repeat_limit = rng.choice((1, 2, 5, 1000)) if repeat_limit is None else repeat_limit
    return Index(bench, mapping, reference(rng, n), k, w, bits, repeat_limit, **options)


@cocotb.test()
async def test_lookup_random(dut):
    bench = Bench(dut, 601, mapping)
    await bench.start()
    rng = bench.rng
    for _ in range(6):
        n = rng.randint(2000, 8000)
        index = random_index(bench, n, ref_len=None if rng.random() < 0.5 else rng.randint(n // 2, n))
        for _ in range(5):
            mapped_job(bench, index, rng.randint(30, 600))
        bench.job(reference(rng, 200), 0, 0, index.k, index.w, index)
    await bench.drain(200000)
    hits = sum(job.done[0] for job in bench.jobs)
    assert hits > 200, f"only {hits} anchors in all"


@cocotb.test()
async def test_lookup_filters(dut):
    bench = Bench(dut, 602, mapping)
    await bench.start()
    rng = bench.rng
    # buckets at and above the repeat limit, keys shared by many buckets, and the reference-length cut
    ref = reference(rng, 3000)
    ref = ref + ref[:1000] + ref[500:1500]
    for repeat_limit, bits, ref_len in ((1, 8, None), (2, 8, 2000), (3, 10, 4500), (65535, 8, 1)):
        index = Index(bench, mapping, ref, 15, 5, bits, repeat_limit, ref_len=ref_len)
        for _ in range(4):
            mapped_job(bench, index, rng.randint(100, 400))
    # entries of every bucket in reverse and shuffled table order
    for order in ("reverse", np.random.default_rng(7)):
        index = Index(bench, mapping, ref, 12, 3, 9, 100, order=order)
        for _ in range(3):
            mapped_job(bench, index, rng.randint(100, 300))
    await bench.drain(200000)


@cocotb.test()
async def test_lookup_limits(dut):
    bench = Bench(dut, 603, mapping)
    await bench.start()
    rng = bench.rng
    for k, w, bits in ((10, 1, 20), (10, 32, 8), (28, 1, 16), (28, 32, 20)):
        index = random_index(bench, 3000, k=k, w=w, bits=bits, repeat_limit=1000)
        for n in (k - 1, k, k + 1, 500):
            mapped_job(bench, index, n)
    await bench.drain(200000)


@cocotb.test()
async def test_lookup_truncated(dut):
    bench = Bench(dut, 604, mapping)
    await bench.start()
    rng = bench.rng
    unit = reference(rng, 60)
    ref = reference(rng, 500) + unit * 300 + reference(rng, 500)
    index = Index(bench, mapping, ref, 15, 5, 12, 65535)
    many = bench.job(unit * 12, 0, 1, 15, 5, index)
    few = bench.job(unit[:40], 1, 0, 15, 5, index)
    await bench.drain(200000)
    assert many.done[1] == 1 and many.done[0] == 4096, f"repetitive read: {many.done}"
    assert few.done[1] == 0 and 0 < few.done[0] < 4096, f"short read: {few.done}"
    dut._log.info(f"repetitive read: {many.expected_anchors} of the model's anchors kept, "
                  f"short read: {few.done[0]} anchors")


@cocotb.test()
async def test_lookup_errors(dut):
    bench = Bench(dut, 605, mapping)
    await bench.start()
    rng = bench.rng
    index = random_index(bench, 6000, k=14, w=6, bits=12, repeat_limit=1000)
    kinds = []
    for number in range(18):
        job = mapped_job(bench, index, rng.randint(200, 600))
        mins = mapping.minimizers(job.symbols, job.k, job.w)
        kind = number % 3
        if kind == 0:
            where = rng.randrange(len(job.data))
            bench.seed_port.error_beats.add((job.addr + where) // 32)
        elif kind == 1:
            bucket = rng.choice(mins).hash & (1 << index.bits) - 1
            bench.bkt_port.error_beats.add((index.bucket_addr + 8 * bucket) // 32)
        else:
            hit = [m for m in mins if 0 < mapping.bucket_entry(index.bucket_table, m.hash & (1 << index.bits) - 1)[1]
                   <= index.repeat_limit]
            offset, count = mapping.bucket_entry(index.bucket_table, rng.choice(hit).hash & (1 << index.bits) - 1)
            bench.pos_port.error_beats.add((index.pos_addr + 8 * (offset + rng.randrange(count))) // 32)
        kinds.append((job, kind))
        mapped_job(bench, index, rng.randint(100, 300))
    await bench.drain(300000)
    for job, kind in kinds:
        failed = (job.end[1], job.done[3])
        assert failed[0 if kind == 0 else 1] == 1, f"{job.tag()}: error of kind {kind} not reported, {job.done}"


@cocotb.test()
async def test_lookup_cancel(dut):
    bench = Bench(dut, 606, mapping)
    await bench.start()
    rng = bench.rng
    index = random_index(bench, 6000, k=13, w=4, bits=11, repeat_limit=1000)
    bench.bkt_port.latency = lambda: rng.choice((5, 40, 100))
    bench.pos_port.latency = lambda: rng.choice((5, 40, 100))
    for _ in range(24):
        when = rng.choice((-1, 0, 1, 3, rng.randint(0, 600)))
        how = rng.randrange(3)
        mapped_job(bench, index, rng.randint(200, 1500), seed_cancel=when if how != 1 else None,
                   look_cancel=when if how != 0 else None)
        mapped_job(bench, index, rng.randint(100, 400))
    await bench.drain(400000)
    cut = [job for job in bench.jobs if job.look_cancel_cycle is not None]
    assert len(cut) >= 12, f"only {len(cut)} lookups were cancelled before their end"
    at_start = [job for job in cut if job.look_cancel_cycle == job.look_start]
    assert at_start, "no lookup was cancelled in the cycle of its start"


@cocotb.test()
async def test_lookup_in_flight(dut):
    bench = Bench(dut, 607, mapping)
    await bench.start()
    rng = bench.rng
    for port in bench.ports:
        port.req_stall = 0.0
        port.rsp_stall = 0.0
        port.latency = lambda: 150
    bench.done_stall = 0.0
    index = random_index(bench, 20000, k=15, w=2, bits=16, repeat_limit=1000)
    job = mapped_job(bench, index, 1500)
    await bench.drain(100000)
    # bucket entries at 8-byte aligned addresses and position pieces are one burst each
    assert bench.max_index_open == LOOK_BURSTS and bench.max_open["bucket"] == LOOK_BUCKET_BURSTS, \
        f"reads in flight {bench.max_open}, {bench.max_index_open} together"
    assert bench.max_open["position"] > LOOK_BURSTS - LOOK_BUCKET_BURSTS, f"reads in flight {bench.max_open}"
    dut._log.info(f"{len(job.minimizers)} minimizers and {job.done[0]} anchors in "
                  f"{bench.cycle - job.look_start} cycles at a latency of 150")


@cocotb.test()
async def test_lookup_addresses(dut):
    bench = Bench(dut, 608, mapping)
    await bench.start()
    rng = bench.rng
    # tables across the boundaries where the address adds carry, and the largest bucket count
    index = random_index(bench, 5000, k=16, w=4, bits=14, repeat_limit=1000, bucket_near=0x3_0000_0000,
                         pos_near=0x28_0000_0000)
    for _ in range(4):
        mapped_job(bench, index, rng.randint(200, 500))
    index = Index(bench, mapping, reference(rng, 5000), 14, 8, 28, 1000, sparse=True, bucket_near=0x5_4000_0000)
    for _ in range(4):
        mapped_job(bench, index, rng.randint(200, 500))
    try:
        await bench.drain(100000)
    finally:
        index.close()
    crossed = {addr >> 32 for addr, _, _ in bench.bkt_port.requests}
    assert len(crossed) >= 3, f"bucket reads in the 4 GB regions {crossed}"


@cocotb.test()
async def test_lookup_longest_read(dut):
    bench = Bench(dut, 609, mapping)
    await bench.start()
    rng = bench.rng
    for port in bench.ports:
        port.latency = lambda: rng.choice((1, 10, 30))
    # n + k - 2 passes 65,535, so minus-strand positions wrap in the flip
    ref = reference(rng, 70000)
    index = Index(bench, mapping, ref, 28, 32, 16, 1000)
    symbols = [3 - s for s in reversed(ref[2000:67535])]
    job = bench.job(symbols, 0, 2, 28, 32, index)
    await bench.drain(200000)
    minus = [word for word in job.anchors.values() if word >> 48 & 1]
    assert len(minus) > 1000, f"{len(minus)} minus-strand anchors"
