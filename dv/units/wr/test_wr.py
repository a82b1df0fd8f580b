import cocotb

from wr_bench import BEAT, NUM_ENGINES, NUM_QUEUES, PAGE, Bench


@cocotb.test()
async def test_word_placement(dut):
    bench = Bench(dut, 11)
    await bench.start()
    rng = bench.rng
    # every start offset in a beat, word counts around a beat, and a buffer that ends a page
    for offset in range(0, BEAT, 4):
        for count in (1, 7, 8, 9, 16, 17):
            bench.cigar_job(rng.randrange(NUM_ENGINES), count, offset=offset)
    for engine in range(NUM_ENGINES):
        bench.cigar_job(engine, rng.randint(20, 60), page_end=True)
    # a buffer across a 4 GB boundary
    bench.cigar_job(0, 50, room=60, near=(0x31 << 32) - 4 * 25)
    bench.cigar_job(1, 3, room=3, near=(0x32 << 32) - 4)
    await bench.drain()


@cocotb.test()
async def test_random_traffic(dut):
    bench = Bench(dut, 22)
    await bench.start()
    bench.mixed_jobs(400)
    await bench.drain()
    dut._log.info(f"{bench.cycle} cycles, {bench.slave.max_outstanding} writes in flight at most")


@cocotb.test()
async def test_overflow(dut):
    bench = Bench(dut, 33)
    await bench.start()
    rng = bench.rng
    for _ in range(60):
        engine = rng.randrange(NUM_ENGINES)
        count = rng.randint(1, 40)
        room = rng.choice((count - 1, 0, 0, rng.randint(0, count), count, count + 1))
        bench.cigar_job(engine, count, room=max(room, 0))
    await bench.drain()
    overflowed = [job for job in bench.jobs if job.entry and job.entry["status"] == 0x23]
    assert len(overflowed) >= 20, f"only {len(overflowed)} overflows"


@cocotb.test()
async def test_write_error(dut):
    bench = Bench(dut, 44)
    await bench.start()
    rng = bench.rng
    victims = []
    for number in range(80):
        job = bench.cigar_job(rng.randrange(NUM_ENGINES), rng.randint(17, 60), offset=rng.randrange(0, BEAT, 4))
        if number % 3 == 0:
            # a beat in the middle of the words, so later beats of the job are still to come
            top = job.raddr + 4 * job.room - 4
            bottom = job.raddr + 4 * (job.room - len(job.words))
            middle = rng.randint(bottom, top) // BEAT * BEAT
            job.error_beats.add(middle)
            victims.append(job)
    bench.mixed_jobs(40)
    await bench.drain()
    for job in victims:
        assert job.entry["status"] == 0x22, f"job {job.number} status {job.entry['status']:#x}"
    late = sum(job.words_after_error for job in victims)
    assert late, "no word arrived after a write error"
    dut._log.info(f"{late} words of failed jobs arrived after the error")


@cocotb.test()
async def test_squash_and_abort(dut):
    bench = Bench(dut, 55)
    await bench.start()
    rng = bench.rng
    bench.slave.latency = lambda: rng.choice((0, 20, 60, 150))
    for round_number in range(6):
        for _ in range(30):
            engine = rng.randrange(NUM_ENGINES)
            queue = rng.randrange(NUM_QUEUES)
            if rng.random() < 0.8:
                bench.cigar_job(engine, rng.randint(1, 80), queue=queue)
            else:
                bench.plain_job(engine, queue=queue)
        await bench.run(lambda: bench.slave.outstanding > 6, 20000)
        await bench.run(lambda: False if rng.random() < 0.98 else True, 20000)
        victim = rng.randrange(NUM_QUEUES)
        bench.squash_queue(victim)
        for job in bench.tags:
            if job is not None and job.queue != victim and rng.random() < 0.3:
                bench.abort_job(job)
        await bench.run(lambda: not bench.resetting, 50000)
    await bench.drain()
    squashed = [job for job in bench.jobs if job.squash_cycle is not None]
    aborted = [job for job in bench.jobs if job.entry and job.entry["status"] == 0x02]
    open_writes = sum(job.open_at_squash for job in squashed)
    assert squashed and aborted and open_writes, (f"{len(squashed)} squashed, {len(aborted)} aborted, "
                                                  f"{open_writes} payload writes open at a squash")
    dut._log.info(f"{len(squashed)} squashed, {len(aborted)} aborted, {open_writes} writes open at a squash")


@cocotb.test()
async def test_squash_waits_for_reads(dut):
    bench = Bench(dut, 58)
    await bench.start()
    rng = bench.rng
    bench.slave.latency = lambda: rng.choice((0, 20, 60))
    bench.read_span = lambda: rng.choice((0, 5, 40, rng.randint(0, 600)))
    for round_number in range(6):
        for _ in range(30):
            engine = rng.randrange(NUM_ENGINES)
            queue = rng.randrange(NUM_QUEUES)
            roll = rng.random()
            if roll < 0.6:
                bench.cigar_job(engine, rng.randint(1, 40), queue=queue)
            elif roll < 0.9:
                bench.plain_job(engine, queue=queue)
            else:
                bench.dispatcher_job(queue=queue)
        await bench.run(lambda: False if rng.random() < 0.99 else True, 20000)
        victim = rng.randrange(NUM_QUEUES)
        bench.squash_queue(victim)
        for job in bench.tags:
            if job is not None and job.queue != victim and rng.random() < 0.3:
                bench.abort_job(job)
        await bench.run(lambda: not bench.resetting, 50000)
    await bench.drain()
    squashed = [job for job in bench.jobs if job.squash_cycle is not None and job.release_cycle is not None]
    held = [job for job in squashed if job.reads_end > job.squash_cycle + 10]
    early = [job for job in bench.jobs if job.squash_cycle is None and job.release_cycle is not None
             and job.release_cycle <= job.reads_end]
    assert held and early, f"{len(held)} squashed jobs waited for their reads, {len(early)} others released before"
    dut._log.info(f"{len(squashed)} squashed, {len(held)} of them held by their reads, {len(early)} others released "
                  "with reads in flight")


@cocotb.test()
async def test_stalled_engine(dut):
    bench = Bench(dut, 66)
    await bench.start()
    rng = bench.rng
    stuck = bench.engines[2]
    stuck.word_gap = 0.0
    bench.cigar_job(2, 40)
    await bench.run(lambda: bench.jobs[0].sent_words >= 12, 2000)
    stuck.stalled = True
    others = []
    for _ in range(60):
        engine = rng.choice((0, 1, 3))
        others.append(bench.cigar_job(engine, rng.randint(1, 30)))
    await bench.run(lambda: all(job.released for job in others), 50000)
    assert not bench.jobs[0].released
    stuck.stalled = False
    await bench.drain()


@cocotb.test()
async def test_channel_rate(dut):
    bench = Bench(dut, 77)
    await bench.start()
    rng = bench.rng
    slave = bench.slave
    slave.aw_stall = slave.w_stall = slave.b_stall = 0.0
    slave.latency = lambda: 40
    for engine in bench.engines:
        engine.word_gap = 0.0
    for _ in range(100):
        bench.cigar_job(rng.randrange(NUM_ENGINES), rng.randint(16, 32), room=32, offset=0)
    start = bench.cycle
    await bench.drain()
    beats = sum(len(job.writes) for job in bench.jobs) + len(bench.jobs)
    dut._log.info(f"{beats} writes in {bench.cycle - start} cycles, {slave.max_outstanding} in flight at most")
    assert slave.max_outstanding >= 8, f"{slave.max_outstanding} writes in flight at most"


@cocotb.test()
async def test_reset_in_traffic(dut):
    bench = Bench(dut, 88)
    await bench.start()
    bench.slave.latency = lambda: bench.rng.choice((0, 30, 100))
    bench.mixed_jobs(200)
    await bench.run(lambda: bench.cycle > 600, 2000)
    assert bench.slave.outstanding and any(not engine.idle() for engine in bench.engines), "traffic over early"
    await bench.reset(3)
    bench.mixed_jobs(150)
    await bench.drain()
