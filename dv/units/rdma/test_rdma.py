import cocotb

from rdma_bench import BEAT, CLIENT_SLOTS, LINE, NUM_CLIENTS, SLOTS, Bench

PAGE = 4096
TOP = 1 << 64


def random_request(rng, max_length=2000):
    length = rng.randint(1, max_length)
    roll = rng.random()
    if roll < 0.15 and length > 1:
        boundary = rng.randrange(1, 1 << 30) * PAGE
        addr = boundary - rng.randint(1, min(length - 1, PAGE))
    elif roll < 0.6:
        addr = 0x7_0000_0000 + rng.randrange(0, 1 << 16)
    else:
        addr = rng.randrange(0, TOP - length)
    return addr, length


def add_errors(bench, requests, rate):
    rng = bench.rng
    for addr, length in requests:
        if rng.random() < rate:
            bench.slave.error_beats.add(rng.randint(addr // BEAT, (addr + length - 1) // BEAT))


def expected_bursts(addr, length):
    bursts = []
    beat = addr // BEAT * BEAT
    end = addr + length
    while beat < end:
        line_end = (beat // LINE + 1) * LINE
        stop = min(line_end, (end + BEAT - 1) // BEAT * BEAT)
        bursts.append((beat, (stop - beat) // BEAT))
        beat = stop
    return bursts


def check_done(bench, counts):
    for client, count in zip(bench.clients, counts):
        assert client.completed == count, (
            f"client {client.index} finished {client.completed} of {count} requests (seed {bench.seed})")


@cocotb.test()
async def test_random_traffic(dut):
    bench = Bench(dut, 101)
    await bench.start()
    rng = bench.rng
    counts = []
    everything = []
    for client in bench.clients:
        requests = [random_request(rng) for _ in range(100)]
        client.requests.extend(requests)
        client.ready_rate = rng.uniform(0.4, 1.0)
        client.stall_rate = 0.002
        client.gap = rng.uniform(0.0, 0.5)
        counts.append(len(requests))
        everything += requests
    add_errors(bench, everything, 0.03)
    await bench.drain(200000)
    check_done(bench, counts)
    dut._log.info(f"{bench.cycle} cycles, {len(bench.rsp_cycles)} beats, "
                  f"{bench.slave.max_outstanding} bursts in flight at most")


@cocotb.test()
async def test_every_alignment(dut):
    bench = Bench(dut, 202)
    await bench.start()
    rng = bench.rng
    lengths = [1, 2, 3, 31, 32, 33, 63, 64, 65, 95, 96, 97, 127, 128, 129, 130, 160, 255, 256, 257, 300]
    cases = [(offset, length) for offset in range(BEAT) for length in lengths]
    rng.shuffle(cases)
    counts = [0] * NUM_CLIENTS
    for number, (offset, length) in enumerate(cases):
        index = number % NUM_CLIENTS
        base = rng.randrange(0, 1 << 40) * LINE + rng.randrange(0, LINE // BEAT) * BEAT
        bench.clients[index].requests.append((base + offset, length))
        counts[index] += 1
    for client in bench.clients:
        client.ready_rate = 0.7
    # whole bursts, still out of order across IDs
    bench.slave.interleave = False
    await bench.drain(100000)
    check_done(bench, counts)


@cocotb.test()
async def test_page_crossing(dut):
    bench = Bench(dut, 303)
    await bench.start()
    rng = bench.rng
    requests = []
    for _ in range(120):
        length = rng.randint(2, 2000)
        boundary = rng.randrange(1, 1 << 40) * PAGE
        requests.append((boundary - rng.randint(1, min(length - 1, PAGE)), length))
    for length in (1, 31, 33, 129, 1000, 4097):
        requests.append(((1 << 32) - rng.randint(1, 40), length))
        requests.append((TOP - length, length))
        requests.append((TOP - length - rng.randint(1, 31), length))
    requests.append((PAGE - 1, 2))
    requests.append((0, 1))
    client = bench.clients[2]
    client.requests.extend(requests)
    client.ready_rate = 0.9
    await bench.drain(100000)
    check_done(bench, [len(requests) if c.index == 2 else 0 for c in bench.clients])

    want = []
    for addr, length in requests:
        want += expected_bursts(addr, length)
    assert bench.slave.bursts_seen == want, f"burst split differs from the reference (seed {bench.seed})"


@cocotb.test()
async def test_all_ids_busy(dut):
    bench = Bench(dut, 404)
    await bench.start()
    rng = bench.rng
    bench.slave.latency = lambda: 200 + rng.randint(0, 20)
    for client in bench.clients:
        client.requests.extend((rng.randrange(0, 1 << 40), rng.randint(400, 1200)) for _ in range(12))
    await bench.drain(100000)
    check_done(bench, [12] * NUM_CLIENTS)
    assert bench.slave.max_outstanding == SLOTS, f"{bench.slave.max_outstanding} bursts in flight at most"

    # a single client is held to its own share of the slots
    bench.slave.max_outstanding = 0
    bench.clients[5].requests.extend((rng.randrange(0, 1 << 40), 1500) for _ in range(8))
    bench.clients[5].completed = 0
    await bench.drain(100000)
    assert bench.clients[5].completed == 8
    assert bench.slave.max_outstanding == CLIENT_SLOTS, f"{bench.slave.max_outstanding} bursts for one client"


@cocotb.test()
async def test_issue_rate(dut):
    bench = Bench(dut, 505)
    await bench.start()
    rng = bench.rng
    bench.slave.ar_stall = 0.0
    bench.slave.latency = lambda: 300
    for client in bench.clients:
        client.gap = 0.0
        client.requests.extend((rng.randrange(0, 1 << 40), rng.randint(1, 32)) for _ in range(20))
    await bench.drain(100000)
    check_done(bench, [20] * NUM_CLIENTS)
    assert bench.slave.max_ar_run >= SLOTS, f"longest run of back-to-back bursts {bench.slave.max_ar_run}"


@cocotb.test()
async def test_read_errors(dut):
    bench = Bench(dut, 606)
    await bench.start()
    rng = bench.rng
    errors = bench.slave.error_beats
    requests = []
    for offset in (0, 1, 17, 31):
        for length in (1, 32, 40, 100, 250, 700):
            last_index = (offset + length - 1) // BEAT
            for pick in sorted({0, last_index // 2, last_index}):
                base = rng.randrange(1, 1 << 40) * PAGE
                requests.append((base + offset, length))
                errors.add(base // BEAT + pick)
    # two failed beats in one request, and a whole failed burst
    base = rng.randrange(1, 1 << 40) * PAGE
    requests.append((base + 9, 600))
    errors.update({base // BEAT + 3, base // BEAT + 11})
    base = rng.randrange(1, 1 << 40) * PAGE
    requests.append((base + 5, 500))
    errors.update(base // BEAT + k for k in range(4, 8))
    rng.shuffle(requests)
    counts = [0] * NUM_CLIENTS
    for number, request in enumerate(requests):
        bench.clients[number % NUM_CLIENTS].requests.append(request)
        counts[number % NUM_CLIENTS] += 1
    await bench.drain(100000)
    check_done(bench, counts)


@cocotb.test()
async def test_stall_isolation(dut):
    bench = Bench(dut, 707)
    await bench.start()
    rng = bench.rng
    stuck = bench.clients[1]
    stuck.stalled = True
    stuck.requests.extend((rng.randrange(0, 1 << 40), 2000) for _ in range(6))
    others = [client for client in bench.clients if client is not stuck]
    for client in others:
        client.requests.extend(random_request(rng) for _ in range(40))

    def others_done():
        return all(client.idle() for client in others)

    await bench.run(others_done, 100000)
    assert stuck.beats == 0, "stalled client received beats"
    assert all(client.completed == 40 for client in others)

    stuck.stalled = False
    await bench.drain(100000)
    assert stuck.completed == 6


@cocotb.test()
async def test_reset_in_traffic(dut):
    bench = Bench(dut, 808)
    await bench.start()
    rng = bench.rng
    bench.slave.latency = lambda: rng.choice((0, 5, 40, 200))
    for client in bench.clients:
        client.requests.extend(random_request(rng) for _ in range(50))
    await bench.run(lambda: bench.cycle > 2500, 10000)
    assert any(client.expected for client in bench.clients), "traffic finished before the reset"

    await bench.reset(3)
    first = bench.clients[3]
    addr, length = 0x1234_5678_9A0B_CDE7, 777
    first.current = (addr, length)
    release = bench.cycle
    await bench.drain(20000)
    assert first.completed == 1
    # rdma_req_ready rises in the second cycle after reset
    assert first.accepted_at == [release + 2], f"accepted at {first.accepted_at}, reset released at {release}"

    for client in bench.clients:
        client.completed = 0
        client.requests.extend(random_request(rng) for _ in range(20))
    await bench.drain(100000)
    check_done(bench, [20] * NUM_CLIENTS)


@cocotb.test()
async def test_latency(dut):
    bench = Bench(dut, 1111)
    await bench.start()
    slave = bench.slave
    slave.ar_stall = 0.0
    slave.r_gap = 0.0
    slave.latency = lambda: 0
    client = bench.clients[0]
    client.gap = 0.0
    client.ready_rate = 1.0
    # the last beat of 8+40 comes from the held beat alone, one step after the last read
    for offset, length, wait in ((0, 32, 5), (8, 24, 5), (8, 40, 6), (8, 60, 5)):
        bench.rsp_cycles.clear()
        slave.ar_cycles.clear()
        slave.r_cycles.clear()
        client.accepted_at.clear()
        client.requests.append((0x9000 + offset, length))
        await bench.drain(1000)
        accept = client.accepted_at[0]
        to_ar = slave.ar_cycles[0] - accept
        to_rsp = bench.rsp_cycles[-1][0] - slave.r_cycles[-1]
        dut._log.info(f"offset {offset} length {length}: request to AR {to_ar}, last R to last response {to_rsp}")
        assert to_ar == 3, f"request to AR handshake {to_ar} cycles"
        assert to_rsp == wait, f"last R beat to last response beat {to_rsp} cycles"


@cocotb.test()
async def test_throughput(dut):
    bench = Bench(dut, 909)
    await bench.start()
    slave = bench.slave
    slave.ar_stall = 0.0
    slave.r_gap = 0.0
    slave.latency = lambda: 0
    slave.in_order = True
    client = bench.clients[4]
    client.gap = 0.0
    client.ready_rate = 1.0

    for offset, length in ((0, 65536), (5, 65536), (31, 40000)):
        bench.rsp_cycles.clear()
        client.requests.append((0x40_0000_0000 + offset, length))
        await bench.drain(20000)
        cycles = bench.rsp_cycles[-1][0] - bench.rsp_cycles[0][0] + 1
        rate = len(bench.rsp_cycles) / cycles
        dut._log.info(f"offset {offset}: {len(bench.rsp_cycles)} beats in {cycles} cycles")
        assert rate > 0.99, f"one client, offset {offset}: {rate:.3f} beats per cycle"

    # short unaligned requests from every client
    rng = bench.rng
    bench.rsp_cycles.clear()
    for each in bench.clients:
        each.gap = 0.0
        each.ready_rate = 1.0
        each.requests.extend((rng.randrange(0, 1 << 40), rng.randint(100, 300)) for _ in range(40))
    await bench.drain(50000)
    cycles = bench.rsp_cycles[-1][0] - bench.rsp_cycles[0][0] + 1
    rate = len(bench.rsp_cycles) / cycles
    dut._log.info(f"all clients: {len(bench.rsp_cycles)} beats in {cycles} cycles")
    assert rate > 0.9, f"all clients: {rate:.3f} beats per cycle"


@cocotb.test()
async def test_longest_request(dut):
    bench = Bench(dut, 1010)
    await bench.start()
    rng = bench.rng
    longest = (1 << 20) - 1
    bench.clients[0].requests.append(((1 << 32) - 12345 + 17, longest))
    bench.slave.error_beats.add(((1 << 32) + 300000) // BEAT)
    for client in bench.clients[1:]:
        client.requests.extend(random_request(rng) for _ in range(15))
    await bench.drain(200000)
    check_done(bench, [1] + [15] * (NUM_CLIENTS - 1))
