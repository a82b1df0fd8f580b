import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi.sparse_memory import SparseMemory

A, C, G, T, N = range(5)
IUPAC = {A: 1, C: 2, G: 4, T: 8}
N_CODES = [code for code in range(16) if code not in IUPAC.values()]
COMPLEMENT = [T, G, C, A, N]
BEAT = 32
ROW_BITS = 256
HEADER_ROW = 32
TABLE_LATENCY = 3
TILE_SPAN = 1025
NUM_CELLS = 64
WIDTH_LSB = 16
STALL_LIMIT = 50000
SEED_OFFSET = int(os.environ.get("CLN_SEED_OFFSET", "0"))

TWO_BIT, FOUR_BIT, PROTEIN = "two-bit", "four-bit", "protein"
QUERY_KINDS = [(TWO_BIT, False), (TWO_BIT, True), (FOUR_BIT, False), (FOUR_BIT, True), (PROTEIN, False)]


class Sequence:
    """One stored sequence, its aligned symbols and the byte that holds each of them."""

    def __init__(self, rng, memory, addr, length, kind, offset, reverse):
        self.kind = kind
        self.offset = 0 if kind == PROTEIN else offset
        self.reverse = reverse
        self.addr = addr
        if kind == PROTEIN:
            stored = [rng.randrange(32) for _ in range(length)]
            data = bytes(symbol | rng.randrange(8) << 5 for symbol in stored)
            shift = 0
        elif kind == FOUR_BIT:
            stored = [rng.choice([A, C, G, T, A, C, G, T, N]) for _ in range(length)]
            fields = [rng.randrange(16) for _ in range(self.offset)]
            fields += [IUPAC[s] if s != N else rng.choice(N_CODES) for s in stored]
            fields += [rng.randrange(16)] * (len(fields) % 2)
            data = bytes(fields[k] << 4 | fields[k + 1] for k in range(0, len(fields), 2))
            shift = 1
        else:
            stored = [rng.randrange(4) for _ in range(length)]
            fields = [rng.randrange(4) for _ in range(self.offset)] + stored
            fields += [rng.randrange(4) for _ in range(-len(fields) % 4)]
            data = bytes(fields[k] << 6 | fields[k + 1] << 4 | fields[k + 2] << 2 | fields[k + 3]
                         for k in range(0, len(fields), 4))
            shift = 2
        memory.write(addr, data)
        self.nbytes = len(data)
        self.symbols = [COMPLEMENT[s] for s in reversed(stored)] if reverse else stored
        stored_index = [length - 1 - n for n in range(length)] if reverse else range(length)
        self.byte = [addr + ((self.offset + n) >> shift) for n in stored_index]

    def __len__(self):
        return len(self.symbols)


class Job:
    def __init__(self, rng, memory, tag, place, tiled, kind, reverse):
        self.tag = tag
        self.protein = kind == PROTEIN
        self.qenc = kind == FOUR_BIT
        self.tenc = self.qenc if self.protein else rng.random() < 0.5
        self.qrc = reverse
        self.slot = rng.randrange(8)
        self.copy = rng.randrange(2)
        self.mode = rng.randrange(3)
        self.cigar = tiled or rng.random() < 0.3
        top = 2600 if self.protein else 5000
        while True:
            qlen = rng.randint(1, top) if tiled else rng.randint(1, 300)
            tlen = rng.randint(1, top) if tiled else rng.randint(1, 300)
            if (qlen + tlen > TILE_SPAN) == (tiled and self.cigar):
                break
        self.tiled = self.cigar and qlen + tlen > TILE_SPAN
        tkind = PROTEIN if self.protein else (FOUR_BIT if self.tenc else TWO_BIT)
        self.query = Sequence(rng, memory, place(qlen), qlen, kind, rng.randrange(4 if kind == TWO_BIT else 2),
                              self.qrc)
        self.target = Sequence(rng, memory, place(tlen), tlen, tkind,
                               rng.randrange(4 if tkind == TWO_BIT else 2), False)

    def length(self, stream):
        return len(self.query) if stream == 0 else len(self.target)


class TableModel:
    """Profile store port: each row read returns its fixed row three cycles after the request."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.rows = {}
        self.pending = deque()

    def row(self, slot, copy, index):
        key = (slot, copy, index)
        if key not in self.rows:
            if index == HEADER_ROW:
                self.rows[key] = self.rng.getrandbits(24)
            else:
                self.rows[key] = self.rng.getrandbits(ROW_BITS)
        return self.rows[key]

    def cycle(self, now):
        dut = self.dut
        if self.pending and self.pending[0][0] == now:
            dut.prof_tbl_rsp_valid.value = 1
            dut.prof_tbl_rsp_data.value = self.pending.popleft()[1]
        else:
            dut.prof_tbl_rsp_valid.value = 0
        ready = self.rng.random() < 0.7
        dut.prof_tbl_req_ready.value = int(ready)
        if ready and int(dut.eng_tbl_req_valid.value):
            data = self.row(int(dut.eng_tbl_req_slot.value), int(dut.eng_tbl_req_copy.value),
                            int(dut.eng_tbl_req_row.value))
            self.pending.append((now + TABLE_LATENCY, data))


class ReadDmaModel:
    """Read DMA client port: requests answered in order after a random latency, one beat per cycle at
    most, with a beat marked from the first failed 32-byte line of the request onward."""

    def __init__(self, dut, rng, memory, failed):
        self.dut = dut
        self.rng = rng
        self.memory = memory
        self.failed = failed
        self.waiting = deque()
        self.requests = []

    def beats(self, addr, length):
        data = self.memory.read(addr, length)
        out = []
        error = False
        for start in range(0, length, BEAT):
            chunk = data[start:start + BEAT]
            first = (addr + start) // BEAT
            last = (addr + start + len(chunk) - 1) // BEAT
            error = error or any(line in self.failed for line in range(first, last + 1))
            out.append((int.from_bytes(chunk, "little"), len(chunk), start + BEAT >= length, error))
        return out

    def cycle(self, now):
        dut = self.dut
        sent = False
        if self.waiting and self.waiting[0][0] <= now and int(dut.eng_rdma_rsp_ready.value):
            if self.rng.random() < 0.85:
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
        ready = self.rng.random() < 0.8
        dut.rdma_req_ready.value = int(ready)
        if ready and int(dut.eng_rdma_req_valid.value):
            addr = int(dut.eng_rdma_req_addr.value)
            length = int(dut.eng_rdma_req_len.value)
            self.requests.append((addr, length))
            latency = self.rng.randint(10, 120)
            self.waiting.append((now + latency, deque(self.beats(addr, length))))


class BandModel:
    """Takes the start band of each job it has been offered and then its other rows and symbols, checks each
    against the jobs in binding order, rewinds and ends the jobs that may be rewound."""

    def __init__(self, dut, rng, jobs, tables, failed):
        self.dut = dut
        self.rng = rng
        self.jobs = jobs
        self.tables = tables
        self.failed = failed
        self.presented = 0
        self.cur = [0, 0]
        self.pos = [[0] * len(jobs) for _ in range(2)]
        self.start_cur = [0, 0]
        self.start_pos = [[0] * len(jobs) for _ in range(2)]
        self.start_len = [[0] * len(jobs) for _ in range(2)]
        self.ended = [False] * len(jobs)
        self.rewinds_left = [rng.randint(1, 6) if job.tiled else 0 for job in jobs]
        self.rewind = None
        self.rewinds = []
        self.moved_on = 0
        self.items = 0
        self.start_items = 0
        self.errors = []

    def complete(self, index, stream):
        if index >= self.presented:
            return False
        return self.ended[index] or self.pos[stream][index] >= self.jobs[index].length(stream)

    def start_complete(self, index, stream):
        return index < self.presented and self.start_pos[stream][index] >= self.start_len[stream][index]

    def present(self, index):
        # the start band holds the rows below the cells above the centre and the symbols up to the centre
        job = self.jobs[index]
        header = self.tables.row(job.slot, job.copy, HEADER_ROW)
        center = (header >> WIDTH_LSB + 1) & 0x3F
        for stream, room in ((0, NUM_CELLS - center), (1, center + 1)):
            count = min(job.length(stream), room)
            self.start_len[stream][index] = count
            self.pos[stream][index] = count
            self.advance(stream)
            self.advance_start(stream)

    def advance_start(self, stream):
        while self.start_cur[stream] < len(self.jobs) and self.start_complete(self.start_cur[stream], stream):
            self.start_cur[stream] += 1

    def advance(self, stream):
        while self.cur[stream] < len(self.jobs) and self.complete(self.cur[stream], stream):
            self.cur[stream] += 1

    def running(self):
        for index, job in enumerate(self.jobs):
            if self.ended[index]:
                continue
            if not job.tiled and self.complete(index, 0) and self.complete(index, 1):
                continue
            return index
        return None

    def expect(self, stream, data, error, start=False):
        index = self.start_cur[stream] if start else self.cur[stream]
        if index >= len(self.jobs):
            self.errors.append(f"stream {stream} delivered an item after the last job")
            return
        if index >= self.presented:
            self.errors.append(f"stream {stream} delivered an item of job {index} before it was offered")
            return
        job = self.jobs[index]
        position = self.start_pos[stream][index] if start else self.pos[stream][index]
        sequence = job.query if stream == 0 else job.target
        symbol = sequence.symbols[position]
        want = self.tables.row(job.slot, job.copy, symbol) if stream == 0 else symbol
        if data != want:
            self.errors.append(f"job {index} ({sequence.kind}, reverse {sequence.reverse}) stream {stream} "
                               f"item {position}: got {data:#x}, expected {want:#x}")
        byte = sequence.byte[position]
        must = byte // BEAT in self.failed
        # a mark covers the whole response beat and the rest of its request
        may = any(line in self.failed for line in range((byte - 287) // BEAT, (byte + 31) // BEAT + 1))
        if (must and not error) or (error and not may):
            self.errors.append(f"job {index} stream {stream} item {position}: read-error mark {error}")
        self.items += 1
        if start:
            self.start_items += 1
            self.start_pos[stream][index] = position + 1
            self.advance_start(stream)
        else:
            self.pos[stream][index] = position + 1
            self.advance(stream)

    def cycle(self):
        dut = self.dut
        rng = self.rng

        # rewind handshake of the cycle that ends now
        flush = False
        running = self.running()
        accepted = None
        started = running is not None and self.start_complete(running, 0) and self.start_complete(running, 1)
        if self.rewind is None and started:
            job = self.jobs[running]
            if job.tiled and self.rewinds_left[running] and rng.random() < 0.004:
                self.rewind = (running, self.pick(job.length(0), self.pos[0][running]),
                               self.pick(job.length(1), self.pos[1][running]))
            elif job.tiled and not self.rewinds_left[running]:
                done = self.complete(running, 0) and self.complete(running, 1)
                if (done and rng.random() < 0.05) or rng.random() < 0.0005:
                    flush = True
        dut.band_rewind_valid.value = int(self.rewind is not None)
        if self.rewind is not None:
            dut.band_rewind_qrow.value = self.rewind[1]
            dut.band_rewind_tsym.value = self.rewind[2]
        dut.band_flush.value = int(flush)
        if self.rewind is not None and int(dut.lane_rewind_ready.value):
            accepted = self.rewind
            self.rewind = None

        # job intake
        job_ready = rng.random() < 0.5
        dut.band_job_ready.value = int(job_ready)
        if job_ready and int(dut.lane_job_valid.value):
            job = self.jobs[self.presented]
            if int(dut.lane_job_tag.value) != job.tag:
                self.errors.append(f"job {self.presented} presented with tag {int(dut.lane_job_tag.value)}")
            self.presented += 1
            self.present(self.presented - 1)

        # items
        q_ready = not flush and rng.random() < 0.7
        t_ready = not flush and rng.random() < 0.7
        dut.band_qrow_ready.value = int(q_ready)
        dut.band_tsym_ready.value = int(t_ready)
        if q_ready and int(dut.lane_qrow_valid.value):
            self.expect(0, int(dut.lane_qrow_data.value), int(dut.lane_qrow_error.value))
        if t_ready and int(dut.lane_tsym_valid.value):
            self.expect(1, int(dut.lane_tsym_data.value), int(dut.lane_tsym_error.value))
        qs_ready = rng.random() < 0.7
        ts_ready = rng.random() < 0.7
        dut.band_qstart_ready.value = int(qs_ready)
        dut.band_tstart_ready.value = int(ts_ready)
        if qs_ready and int(dut.lane_qstart_valid.value):
            self.expect(0, int(dut.lane_qstart_data.value), int(dut.lane_qstart_error.value), start=True)
        if ts_ready and int(dut.lane_tstart_valid.value):
            self.expect(1, int(dut.lane_tstart_data.value), int(dut.lane_tstart_error.value), start=True)

        if accepted is not None:
            index, qrow, tsym = accepted
            job = self.jobs[index]
            self.rewinds_left[index] -= 1
            self.rewinds.append((job.query.kind, job.query.reverse, qrow, tsym))
            for stream, first in ((0, qrow), (1, tsym)):
                if self.cur[stream] != index and self.cur[stream] < len(self.jobs):
                    self.moved_on += 1
                self.pos[stream][index] = first
                self.cur[stream] = index
                self.advance(stream)
        if flush:
            self.ended[running] = True
            for stream in (0, 1):
                self.advance(stream)

    def pick(self, length, position):
        rng = self.rng
        choice = rng.random()
        if choice < 0.1:
            return 0
        if choice < 0.2:
            return length
        if choice < 0.3:
            return max(0, min(length, position - rng.randint(0, 80)))
        if choice < 0.45:
            boundary = rng.randrange(0, length + 1024, 128)
            return max(0, min(length, boundary + rng.randint(-2, 2)))
        return rng.randint(0, length)

    def finished(self):
        return (self.running() is None and self.cur == [len(self.jobs)] * 2 and
                self.start_cur == [len(self.jobs)] * 2)


async def reset(dut):
    for name in ("disp_job_valid", "prof_tbl_req_ready", "prof_tbl_rsp_valid", "rdma_req_ready",
                 "rdma_rsp_valid", "band_job_ready", "band_qrow_ready", "band_tsym_ready", "band_flush",
                 "band_rewind_valid", "disp_park", "eng_tag_kill", "band_back", "band_qstart_ready",
                 "band_tstart_ready", "eng_res_valid", "wr_res_ready"):
        getattr(dut, name).value = 0
    for name in ("disp_job_tag", "disp_job_mode", "disp_job_protein", "disp_job_cigar", "disp_job_qrc",
                 "disp_job_qenc", "disp_job_tenc", "disp_job_qoff", "disp_job_toff", "disp_job_qaddr",
                 "disp_job_taddr", "disp_job_qlen", "disp_job_tlen", "disp_job_slot", "disp_job_copy",
                 "prof_tbl_rsp_data", "rdma_rsp_data", "rdma_rsp_bytes", "rdma_rsp_last", "rdma_rsp_error",
                 "band_rewind_qrow", "band_rewind_tsym", "band_back_tag", "eng_res_tag"):
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1


def drive_job(dut, job):
    dut.disp_job_tag.value = job.tag
    dut.disp_job_mode.value = job.mode
    dut.disp_job_protein.value = int(job.protein)
    dut.disp_job_cigar.value = int(job.cigar)
    dut.disp_job_qrc.value = int(job.qrc)
    dut.disp_job_qenc.value = int(job.qenc)
    dut.disp_job_tenc.value = int(job.tenc)
    dut.disp_job_qoff.value = job.query.offset
    dut.disp_job_toff.value = job.target.offset
    dut.disp_job_qaddr.value = job.query.addr
    dut.disp_job_taddr.value = job.target.addr
    dut.disp_job_qlen.value = len(job.query)
    dut.disp_job_tlen.value = len(job.target)
    dut.disp_job_slot.value = job.slot
    dut.disp_job_copy.value = job.copy


async def run_jobs(dut, seed, count, tiled_rate, error_rate):
    rng = random.Random(seed + SEED_OFFSET)
    memory = SparseMemory(2 ** 64)
    next_addr = [rng.randrange(1 << 20, 1 << 40)]

    def place(length):
        addr = next_addr[0] + rng.randrange(0, 300)
        next_addr[0] = addr + length + 4096
        return addr

    jobs = [Job(rng, memory, index % 32, place, rng.random() < tiled_rate, *QUERY_KINDS[index % len(QUERY_KINDS)])
            for index in range(count)]
    failed = set()
    for job in jobs:
        for sequence in (job.query, job.target):
            if rng.random() < error_rate:
                lines = range(sequence.addr // BEAT, (sequence.addr + sequence.nbytes - 1) // BEAT + 1)
                failed.update(rng.sample(lines, min(len(lines), rng.randint(1, 3))))

    tables = TableModel(dut, rng)
    dma = ReadDmaModel(dut, rng, memory, failed)
    band = BandModel(dut, rng, jobs, tables, failed)
    await reset(dut)

    now = 0
    queued = 0
    last_items = 0
    last_progress = 0
    while not (band.finished() and queued == len(jobs) and not int(dut.lane_busy.value)):
        await FallingEdge(dut.clk)
        now += 1
        if queued < len(jobs):
            drive_job(dut, jobs[queued])
            dut.disp_job_valid.value = 1
            if int(dut.eng_job_ready.value):
                queued += 1
        else:
            dut.disp_job_valid.value = 0
        tables.cycle(now)
        dma.cycle(now)
        band.cycle()
        assert not band.errors, "\n".join(band.errors[:10])
        if band.items != last_items or band.rewinds and len(band.rewinds) != last_progress:
            last_items = band.items
            last_progress = now
        assert now - last_progress < STALL_LIMIT, (
            f"no item for {STALL_LIMIT} cycles: streams at jobs {band.cur}, running {band.running()}")
    await ClockCycles(dut.clk, 20)
    assert not int(dut.lane_qrow_valid.value) and not int(dut.lane_tsym_valid.value)
    assert not int(dut.lane_qstart_valid.value) and not int(dut.lane_tstart_valid.value)
    return jobs, band, dma


def summary(dut, jobs, band):
    kinds = {}
    for kind, reverse, _, _ in band.rewinds:
        kinds[(kind, reverse)] = kinds.get((kind, reverse), 0) + 1
    dut._log.info("%d jobs, %d items (%d of start bands), %d rewinds %s, %d streams back from the next job",
                  len(jobs), band.items, band.start_items, len(band.rewinds), sorted(kinds.items()), band.moved_on)
    want = sum(min(len(job.query), 1) + min(len(job.target), 1) for job in jobs)
    assert band.start_items >= want, f"only {band.start_items} start band items for {len(jobs)} jobs"
    return kinds


@cocotb.test()
async def test_rewind(dut):
    """Long jobs of every encoding, rewound at many rows and symbols, with short jobs between them."""
    jobs, band, _ = await run_jobs(dut, 11, 30, tiled_rate=0.8, error_rate=0.0)
    kinds = summary(dut, jobs, band)
    for kind in QUERY_KINDS:
        assert kinds.get(kind, 0) >= 3, f"too few rewinds of {kind[0]} queries, reverse {kind[1]}"
    assert band.moved_on >= 3, "too few rewinds found a stream on the next job"


@cocotb.test()
async def test_rewind_read_errors(dut):
    """Rewinds over sequences with failed read lines keep the read-error marks of the refetched symbols."""
    jobs, band, _ = await run_jobs(dut, 23, 16, tiled_rate=0.8, error_rate=0.6)
    summary(dut, jobs, band)
    assert band.rewinds, "no rewind was taken"


@cocotb.test()
async def test_short_jobs(dut):
    """Short jobs only, so every stream moves to the next job without a rewind."""
    jobs, band, _ = await run_jobs(dut, 37, 40, tiled_rate=0.0, error_rate=0.2)
    summary(dut, jobs, band)
