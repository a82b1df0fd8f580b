import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi.sparse_memory import SparseMemory

from test_lane import (BEAT, FOUR_BIT, PROTEIN, QUERY_KINDS, SEED_OFFSET, STALL_LIMIT, TWO_BIT, BandModel, Job,
                       ReadDmaModel, Sequence, TableModel, drive_job, reset)

CHUNK = 256
WINDOW_SLOTS = 4
BOUND_CHUNKS = 2
START_READ_BYTES = 3 * BEAT
# cycles allowed for a consumed chunk to free its window slot and for the job behind to take over the lane
SETTLE = 16
HANDOVER = 2
# kinds with fewer symbols per chunk, so windows drain and refill often
ORDER_KINDS = [(PROTEIN, False), (FOUR_BIT, True), (PROTEIN, False), (FOUR_BIT, False), (TWO_BIT, True)]


class LongJob(Job):
    """A score-only job whose streams each take several chunk reads and end in a chunk longer than any start
    band read, so the length of a read tells the two kinds apart."""

    def __init__(self, rng, memory, tag, place, kind, reverse, chunks, base=None):
        self.tag = tag
        self.protein = kind == PROTEIN
        self.qenc = kind == FOUR_BIT
        self.tenc = self.qenc if self.protein else rng.random() < 0.5
        self.qrc = reverse
        self.slot = rng.randrange(8)
        self.copy = rng.randrange(2)
        self.mode = rng.randrange(3)
        self.cigar = False
        self.tiled = False
        tkind = PROTEIN if self.protein else (FOUR_BIT if self.tenc else TWO_BIT)
        query_addr = base if base is not None else place(chunks[1] * CHUNK * 4)
        self.query = self.stored(rng, memory, query_addr, kind, reverse, rng.randint(*chunks))
        self.target = self.stored(rng, memory, place(chunks[1] * CHUNK * 4), tkind, False, rng.randint(*chunks))

    @staticmethod
    def stored(rng, memory, addr, kind, reverse, chunks):
        per_byte = {TWO_BIT: 4, FOUR_BIT: 2, PROTEIN: 1}[kind]
        offset_range = {TWO_BIT: 4, FOUR_BIT: 2, PROTEIN: 1}[kind]
        while True:
            length = rng.randint((chunks - 1) * CHUNK * per_byte + 1, chunks * CHUNK * per_byte)
            offset = rng.randrange(offset_range)
            nbytes = (offset + length + per_byte - 1) // per_byte
            if nbytes > CHUNK and nbytes % CHUNK == 0 or nbytes % CHUNK > START_READ_BYTES:
                return Sequence(rng, memory, addr, length, kind, offset, reverse)


class TimedDma(ReadDmaModel):
    """Holds the request port for long stretches, so both streams often have a read ready when it opens, and
    keeps the cycle in which every request first showed at the port."""

    def __init__(self, dut, rng, memory):
        super().__init__(dut, rng, memory, set())
        self.shown = None
        self.issued = []
        self.hold = 0

    def cycle(self, now):
        dut = self.dut
        rng = self.rng
        sent = False
        if self.waiting and self.waiting[0][0] <= now and int(dut.eng_rdma_rsp_ready.value):
            if rng.random() < 0.85:
                data, count, last, error = self.waiting[0][1].popleft()
                dut.rdma_rsp_valid.value = 1
                dut.rdma_rsp_data.value = data
                dut.rdma_rsp_bytes.value = count
                dut.rdma_rsp_last.value = int(last)
                dut.rdma_rsp_error.value = int(error)
                sent = True
                if last:
                    self.waiting.popleft()
        if not sent:
            dut.rdma_rsp_valid.value = 0

        valid = int(dut.eng_rdma_req_valid.value)
        if valid and self.shown is None:
            self.shown = now
        if self.hold:
            self.hold -= 1
        elif rng.random() < 0.003:
            self.hold = rng.randint(100, 1000)
        elif rng.random() < 0.01:
            self.hold = rng.randint(5, 40)
        ready = not self.hold and rng.random() < 0.9
        dut.rdma_req_ready.value = int(ready)
        if ready and valid:
            addr = int(dut.eng_rdma_req_addr.value)
            length = int(dut.eng_rdma_req_len.value)
            self.requests.append((addr, length))
            self.issued.append((self.shown, addr, length))
            self.shown = None
            self.waiting.append((now + rng.randint(10, 120), deque(self.beats(addr, length))))


class TimedBand(BandModel):
    """Keeps the cycle in which the band took each main stream item."""

    def __init__(self, dut, rng, jobs, tables):
        super().__init__(dut, rng, jobs, tables, set())
        self.now = 0
        self.taken = [[{} for _ in jobs] for _ in range(2)]

    def expect(self, stream, data, error, start=False):
        index = self.cur[stream]
        position = self.pos[stream][index] if index < len(self.jobs) else None
        errors = len(self.errors)
        super().expect(stream, data, error, start)
        if not start and position is not None and len(self.errors) == errors:
            self.taken[stream][index][position] = self.now


class ReadLog:
    """Sorts the requests into start band reads and chunk reads, per job and stream."""

    def __init__(self, jobs, issued):
        self.jobs = jobs
        self.reads = []
        self.start_reads = [[], []]
        self.errors = []
        owners = []
        for index, job in enumerate(jobs):
            for stream, sequence in enumerate((job.query, job.target)):
                owners.append((sequence.addr, sequence.addr + sequence.nbytes, index, stream))
        for shown, addr, length in issued:
            owner = [(index, stream) for low, high, index, stream in owners if low <= addr < high]
            if len(owner) != 1 or addr + length > [high for low, high, i, s in owners if (i, s) == owner[0]][0]:
                self.errors.append(f"read of {length} bytes at {addr:#x} lies in no single sequence")
                continue
            index, stream = owner[0]
            sequence = self.sequence(index, stream)
            if length <= START_READ_BYTES:
                self.start_reads[stream].append((shown, index, addr, length))
                continue
            relative = addr - sequence.addr
            chunk = relative // CHUNK
            want = min(CHUNK, sequence.nbytes - chunk * CHUNK)
            if relative % CHUNK or length != want:
                self.errors.append(f"job {index} stream {stream}: read of {length} bytes at chunk offset "
                                   f"{relative % CHUNK} of chunk {chunk}, expected {want} bytes at offset 0")
                continue
            self.reads.append((shown, index, stream, chunk))

    def sequence(self, index, stream):
        job = self.jobs[index]
        return job.query if stream == 0 else job.target

    def chunks(self, index, stream):
        sequence = self.sequence(index, stream)
        return (sequence.nbytes + CHUNK - 1) // CHUNK

    def final_chunk(self, index, stream):
        return 0 if self.sequence(index, stream).reverse else self.chunks(index, stream) - 1


class OrderChecker:
    """Applies the read order rules of the lane wherever the band's takes show for certain that a stream
    had a read ready."""

    def __init__(self, jobs, band, log):
        self.jobs = jobs
        self.band = band
        self.log = log
        self.errors = []
        self.turns_checked = 0
        self.bound_checked = 0
        self.done = [[self.last_take(index, stream) for stream in (0, 1)] for index in range(len(jobs))]
        self.chunk_done = [[self.chunk_takes(index, stream) for stream in (0, 1)] for index in range(len(jobs))]

    def last_take(self, index, stream):
        taken = self.band.taken[stream][index]
        length = self.jobs[index].length(stream)
        return taken.get(length - 1)

    def chunk_takes(self, index, stream):
        # a slot is freed when the last beat of its chunk is read out, before the first item of that beat leaves
        sequence = self.log.sequence(index, stream)
        last = {}
        for position, byte in enumerate(sequence.byte):
            last[(byte - sequence.addr) // CHUNK] = position
        first_of_beat = {}
        for position, byte in enumerate(sequence.byte):
            first_of_beat.setdefault((byte - sequence.addr) // BEAT, position)
        taken = self.band.taken[stream][index]
        return {chunk: taken.get(first_of_beat[(sequence.byte[position] - sequence.addr) // BEAT])
                for chunk, position in last.items()}

    def finished_by(self, index, cycle):
        ends = [self.done[index][stream] for stream in (0, 1)]
        return all(end is not None and end <= cycle for end in ends)

    def reads_by(self, index, stream, cycle):
        return [read for read in self.log.reads if read[1] == index and read[2] == stream and read[0] <= cycle]

    def asked_all(self, index, stream, cycle):
        return self.log.final_chunk(index, stream) in [read[3] for read in self.reads_by(index, stream, cycle)]

    def ready(self, index, stream, cycle):
        """The job surely held the stream and had a chunk read of it ready in this cycle."""
        if not self.reads_by(index, 0, cycle) + self.reads_by(index, 1, cycle):
            return False
        if self.asked_all(index, stream, cycle):
            return False
        if not all(self.asked_all(older, stream, cycle) for older in range(index)):
            return False
        held = 0
        for job in range(len(self.jobs)):
            for read in self.reads_by(job, stream, cycle):
                out = self.chunk_done[job][stream].get(read[3])
                if out is None or out > cycle - SETTLE:
                    held += 1
        if held >= WINDOW_SLOTS:
            return False
        # the lane takes the next descriptor when the job before this one frees its context
        taken_next = index + 1 < len(self.jobs) and self.jobs[index + 1].bound <= cycle - HANDOVER
        behind = not taken_next and not all(self.finished_by(older, cycle - SETTLE) for older in range(index))
        return not behind or len(self.reads_by(index, stream, cycle)) < BOUND_CHUNKS

    def check(self):
        previous = None
        for shown, index, stream, chunk in self.log.reads:
            # the read was chosen in the cycle before it showed at the port
            decided = shown - 1
            other = 1 - stream
            if previous is not None and self.ready(index, other, decided):
                self.turns_checked += 1
                if previous[2] == stream:
                    self.errors.append(f"cycle {shown}: job {index} read chunk {chunk} of stream {stream} "
                                       f"after a read of the same stream while stream {other} had a read ready")
            if index and not self.finished_by(index - 1, decided):
                self.bound_checked += 1
                for own in (0, 1):
                    if self.ready(index - 1, own, decided):
                        self.errors.append(f"cycle {shown}: job {index} read chunk {chunk} of stream {stream} "
                                           f"while the running job {index - 1} had a read of stream {own} ready")
                early = self.reads_by(index, stream, shown)
                if len(early) > BOUND_CHUNKS:
                    self.errors.append(f"cycle {shown}: job {index} read {len(early)} chunks of stream {stream} "
                                       f"behind the running job {index - 1}")
            if index > 1 and not self.finished_by(index - 2, decided):
                self.errors.append(f"cycle {shown}: job {index} read while job {index - 2} was still running")
            previous = (shown, index, stream, chunk)

    def check_first_turn(self):
        # after reset both windows are empty, so both streams of the first job can read from the cycle its
        # context is set up, and the query's turn decides which goes first
        first, second = self.log.reads[:2]
        if first[1] == 0 and second[1] == 0 and first[2] != second[2] and second[0] == first[0] + 1:
            self.turns_checked += 1
            if first[2] != 0:
                self.errors.append(f"cycle {first[0]}: the first chunk read after reset is of stream {first[2]}, "
                                   "while the query holds the turn")
        else:
            self.errors.append(f"the first chunk reads after reset {self.log.reads[:2]} do not show both streams "
                               "of the first job ready together")

    def check_chunks(self):
        for index in range(len(self.jobs)):
            for stream in (0, 1):
                chunks = [read[3] for read in self.log.reads if read[1] == index and read[2] == stream]
                step = -1 if self.log.sequence(index, stream).reverse else 1
                if not chunks or chunks[-1] != self.log.final_chunk(index, stream):
                    self.errors.append(f"job {index} stream {stream}: chunk reads {chunks} miss the last chunk")
                elif any(after != before + step for before, after in zip(chunks, chunks[1:])):
                    self.errors.append(f"job {index} stream {stream}: chunk reads {chunks} out of order")

    def check_start_reads(self):
        for stream in (0, 1):
            order = [read[1] for read in self.log.start_reads[stream]]
            if order != list(range(len(self.jobs))):
                self.errors.append(f"stream {stream}: start band reads of jobs {order}, one per job in binding "
                                   "order expected")
            for shown, index, addr, length in self.log.start_reads[stream]:
                sequence = self.log.sequence(index, stream)
                if sequence.reverse and addr + length != sequence.addr + sequence.nbytes:
                    self.errors.append(f"job {index}: start band read of the reversed query ends at "
                                       f"{addr + length - 1:#x}, not at its last symbol")
                if not sequence.reverse and addr != sequence.addr:
                    self.errors.append(f"job {index} stream {stream}: start band read at {addr:#x} does not begin "
                                       "at the first symbol")


async def run_long_jobs(dut, seed, count, chunks, kinds, base=None):
    rng = random.Random(seed + SEED_OFFSET)
    memory = SparseMemory(2 ** 64)
    next_addr = [rng.randrange(1 << 20, 1 << 40)]

    def place(size):
        addr = next_addr[0] + rng.randrange(0, 300)
        next_addr[0] = addr + size + 4096
        return addr

    jobs = []
    for index in range(count):
        kind, reverse = kinds[index % len(kinds)]
        at = base(index) if base else None
        jobs.append(LongJob(rng, memory, index % 32, place, kind, reverse, chunks, at))

    tables = TableModel(dut, rng)
    dma = TimedDma(dut, rng, memory)
    band = TimedBand(dut, rng, jobs, tables)
    await reset(dut)

    now = 0
    queued = 0
    last_items = 0
    last_progress = 0
    while not (band.finished() and queued == len(jobs) and not int(dut.lane_busy.value)):
        await FallingEdge(dut.clk)
        now += 1
        band.now = now
        if queued < len(jobs):
            drive_job(dut, jobs[queued])
            dut.disp_job_valid.value = 1
            if int(dut.eng_job_ready.value):
                jobs[queued].bound = now
                queued += 1
        else:
            dut.disp_job_valid.value = 0
        tables.cycle(now)
        dma.cycle(now)
        band.cycle()
        assert not band.errors, "\n".join(band.errors[:10])
        if band.items != last_items:
            last_items = band.items
            last_progress = now
        assert now - last_progress < STALL_LIMIT, f"no item for {STALL_LIMIT} cycles: streams at jobs {band.cur}"
    await ClockCycles(dut.clk, 20)
    return jobs, band, dma


@cocotb.test()
async def test_read_order(dut):
    """Long score-only jobs of every encoding: start band reads, the running job's reads ahead of the job
    behind it, and turns between the query and the target."""
    jobs, band, dma = await run_long_jobs(dut, 53, 24, (2, 9), ORDER_KINDS)
    log = ReadLog(jobs, dma.issued)
    assert not log.errors, "\n".join(log.errors[:10])
    checker = OrderChecker(jobs, band, log)
    checker.check_start_reads()
    checker.check_chunks()
    checker.check_first_turn()
    checker.check()
    dut._log.info("%d chunk reads, %d start band reads, %d turns and %d reads of the job behind checked",
                  len(log.reads), sum(len(reads) for reads in log.start_reads), checker.turns_checked,
                  checker.bound_checked)
    assert not checker.errors, "\n".join(checker.errors[:10])
    assert checker.turns_checked >= 40, f"only {checker.turns_checked} turns could be checked"
    assert checker.bound_checked >= 20, f"only {checker.bound_checked} reads of the job behind were checked"


@cocotb.test()
async def test_start_read_across_4g(dut):
    """Queries that begin just below a 4 GB boundary, so the start band read of a reversed query and the
    chunk reads of every query lie above it."""

    def below_boundary(index):
        return (((1 << 20) + index) << 32) - random.Random(index).randint(100, 600)

    jobs, band, dma = await run_long_jobs(dut, 71, 10, (3, 4), QUERY_KINDS, below_boundary)
    log = ReadLog(jobs, dma.issued)
    assert not log.errors, "\n".join(log.errors[:10])
    checker = OrderChecker(jobs, band, log)
    checker.check_start_reads()
    checker.check_chunks()
    assert not checker.errors, "\n".join(checker.errors[:10])
    crossing = [job for job in jobs
                if job.query.reverse and job.query.addr >> 32 != (job.query.addr + job.query.nbytes) >> 32]
    assert len(crossing) >= 3, f"only {len(crossing)} reversed queries cross a 4 GB boundary"

