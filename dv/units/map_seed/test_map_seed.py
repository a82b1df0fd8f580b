import cocotb
import numpy as np

from cln_model import mapping
from map_bench import Bench


def random_read(rng, n, n_rate=0.0, n_run=1):
    symbols = [rng.randrange(4) for _ in range(n)]
    if n_rate:
        i = 0
        while i < n:
            if rng.random() < n_rate:
                length = rng.randint(1, n_run)
                symbols[i:i + length] = [4] * len(symbols[i:i + length])
                i += length
            i += 1
    return symbols


def random_job(bench, n, enc=None, off=None, n_rate=0.0, n_run=1, k=None, w=None, error_at=None, **options):
    rng = bench.rng
    enc = rng.randrange(2) if enc is None else enc
    off = rng.randrange(2 if enc else 4) if off is None else off
    k = rng.randint(10, 28) if k is None else k
    w = rng.randint(1, 32) if w is None else w
    symbols = random_read(rng, n, n_rate if enc else 0.0, n_run)
    job = bench.job(symbols, enc, off, k, w, **options)
    if error_at is not None:
        bench.seed_port.error_beats.add((job.addr + error_at) // 32)
    return job


@cocotb.test()
async def test_random_reads(dut):
    bench = Bench(dut, 101, mapping, sink=True)
    await bench.start()
    for _ in range(30):
        random_job(bench, bench.rng.randint(1, 500), n_rate=0.01, n_run=bench.rng.choice((1, 3, 40)))
    await bench.drain(60000)


@cocotb.test()
async def test_limits(dut):
    bench = Bench(dut, 202, mapping, sink=True)
    await bench.start()
    rng = bench.rng
    for k, w in ((10, 1), (10, 32), (28, 1), (28, 32)):
        for enc in (0, 1):
            for n in (1, k - 1, k, k + w - 2, k + w - 1, 300):
                random_job(bench, n, enc=enc, k=k, w=w)
    # segments of every length up to w between N runs
    for w in (1, 5, 32):
        symbols = []
        for length in range(1, w + 3):
            symbols += [rng.randrange(4) for _ in range(length + 9)] + [4] * rng.randint(1, 3)
        bench.job(symbols, 1, rng.randrange(2), 10, w)
    bench.job([4] * 100, 1, 0, 12, 8)
    # a read of one repeated base has equal hashes in every window, so ties decide every minimizer
    bench.job([2] * 200, 0, 3, 15, 10)
    bench.job([0, 1] * 120, 1, 1, 14, 32)
    await bench.drain(60000)


@cocotb.test()
async def test_read_errors(dut):
    bench = Bench(dut, 303, mapping, sink=True)
    await bench.start()
    rng = bench.rng
    for number in range(24):
        n = rng.randint(40, 900)
        enc = number % 2
        size = (n + (1 if enc else 3)) // (2 if enc else 4)
        where = rng.choice((0, size - 1, rng.randrange(size)))
        random_job(bench, n, enc=enc, error_at=where)
        random_job(bench, rng.randint(30, 200))
    await bench.drain(80000)
    assert sum(job.end[1] for job in bench.jobs) == 24


@cocotb.test()
async def test_cancel(dut):
    bench = Bench(dut, 404, mapping, sink=True)
    await bench.start()
    rng = bench.rng
    for _ in range(30):
        random_job(bench, rng.randint(50, 1500), seed_cancel=rng.choice((-1, 0, 1, 2, 5, rng.randint(0, 400))))
        if rng.random() < 0.5:
            random_job(bench, rng.randint(20, 300))
    bench.seed_port.latency = lambda: rng.choice((1, 30, 90))
    await bench.drain(120000)
    cut = [job for job in bench.jobs if job.seed_cancel_cycle is not None]
    assert len(cut) >= 25, f"only {len(cut)} reads were cancelled before their end"
    assert any(job.seed_cancel_cycle == job.seed_start for job in cut), "no read was cancelled at its start"


@cocotb.test()
async def test_rate(dut):
    bench = Bench(dut, 505, mapping, sink=True)
    await bench.start()
    bench.min_stall = 0.0
    bench.seed_port.req_stall = 0.0
    bench.seed_port.rsp_stall = 0.0
    rates = {}
    for latency in (40, 250):
        bench.seed_port.latency = lambda: latency
        for enc in (0, 1):
            job = random_job(bench, 4000, enc=enc, k=15, w=1)
            await bench.drain(20000)
            cycles = bench.cycle - job.seed_start
            rates[latency, enc] = len(job.symbols) / cycles
            dut._log.info(f"latency {latency}, encoding {enc}: {len(job.symbols)} symbols in {cycles} cycles, "
                          f"{len(job.minimizers)} minimizers")
    assert min(rates.values()) > 0.9, f"symbol rates {rates}"


@cocotb.test()
async def test_longest_read(dut):
    bench = Bench(dut, 506, mapping, sink=True)
    await bench.start()
    # 32,768 bytes at four bits and offset 1, and the largest minimizer count, at w = 1 and k = 10
    job = random_job(bench, 65535, enc=1, off=1, k=10, w=1)
    await bench.drain(120000)
    assert job.end[0] == len(job.minimizers) > 65000, f"end {job.end}"
