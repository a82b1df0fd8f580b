import os
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from cln_model.defs import (ST_ABORTED, ST_BAD_BUFFER, ST_BAD_MODE, ST_BELOW_MIN, ST_CIGAR_OVERFLOW,
                            ST_DESC_READ_ERR, ST_OK, ST_SEQ_READ_ERR, ST_WRITE_ERR)

NUM_ENGINES = 4
NUM_QUEUES = 8
NUM_TAGS = 32
BEAT = 32
PAGE = 4096
ENTRY_BYTES = 32
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
MASK64 = (1 << 64) - 1

# WR_SEED moves every test to other seeds, to reproduce or widen a run
SEED_OFFSET = int(os.environ.get("WR_SEED", "0"))

# completion entry fields as (name, lsb, width), from the interface specification
ENTRY_FIELDS = [
    ("cookie", 0, 64), ("score", 64, 32), ("qstart", 96, 16), ("qend", 112, 16), ("tstart", 128, 16),
    ("tend", 144, 16), ("words", 160, 32), ("status", 192, 8), ("flags", 200, 8), ("sqidx", 208, 16),
    ("gen", 224, 16), ("slot", 240, 3), ("queue", 244, 3), ("engine", 248, 2), ("phase", 255, 1),
]
RESERVED_BITS = [243, 247, 250, 251, 252, 253, 254]


def unpack_entry(value):
    entry = {name: value >> lsb & ((1 << width) - 1) for name, lsb, width in ENTRY_FIELDS}
    entry["reserved"] = sum(value >> bit & 1 for bit in RESERVED_BITS)
    return entry


def cigar_words(rng, count):
    words = []
    last = None
    for _ in range(count):
        op = rng.choice([op for op in (0, 1, 2) if op != last])
        length = rng.choice((1, 2, 3, rng.randint(1, 300), rng.randint(1, (1 << 28) - 1)))
        words.append(length << 4 | op)
        last = op
    return words


class Job:
    """One job as the writer sees it: a result from an engine, or a completion from the dispatcher."""

    def __init__(self, bench, queue, engine=None, words=(), raddr=0, rsize=0, status=ST_OK):
        rng = bench.rng
        self.bench = bench
        self.number = len(bench.jobs)
        self.queue = queue
        self.engine = engine
        self.cookie = rng.getrandbits(64)
        self.sqidx = rng.getrandbits(16)
        self.slot = rng.randrange(8)
        self.gen = rng.randint(1, 0xFFFF) if engine is not None else 0
        self.raddr = raddr
        self.rsize = rsize
        self.words = list(words)
        self.status = status
        self.score = rng.getrandbits(32) if status in (ST_OK, ST_BELOW_MIN) else 0
        spans = [rng.getrandbits(16) for _ in range(4)] if status in (ST_OK, ST_BELOW_MIN) else [0] * 4
        self.qstart, self.qend, self.tstart, self.tend = spans
        self.flags = rng.getrandbits(3) if status in (ST_OK, ST_BELOW_MIN) else 0
        self.tag = None
        self.sent_words = 0
        self.words_done = not self.words
        self.result_delay = rng.choice((0, 0, 1, 3, rng.randint(0, 40)))
        self.take_cycle = None
        self.abort_cycle = None
        self.squash_cycle = None
        self.error_cycle = None
        self.open_writes = 0
        self.writes = []
        self.entry = None
        self.entry_seen = False
        self.released = False
        self.error_beats = set()
        self.open_at_squash = 0
        self.words_after_error = 0
        # last cycle in which a lane reports a read of the job in flight
        self.reads_end = -1
        self.release_cycle = None
        bench.jobs.append(self)

    @property
    def room(self):
        return self.rsize // 4

    def expected_words(self):
        """Buffer word index to CIGAR word, as placed by the interface rules."""
        count, room = len(self.words), self.room
        return {room - count + c: self.words[c] for c in range(max(0, count - room), count)}

    def expected_entry(self):
        entry = {"cookie": self.cookie, "score": 0, "qstart": 0, "qend": 0, "tstart": 0, "tend": 0,
                 "words": 0, "status": self.status, "flags": 0, "sqidx": self.sqidx, "gen": self.gen,
                 "slot": self.slot, "queue": self.queue, "engine": self.engine or 0, "reserved": 0}
        if self.engine is None:
            return entry
        aborted = self.abort_cycle is not None and self.abort_cycle <= self.take_cycle
        if aborted:
            entry["status"] = ST_ABORTED
        elif self.error_cycle is not None:
            entry["status"] = ST_WRITE_ERR
        else:
            entry.update(score=self.score, qstart=self.qstart, qend=self.qend, tstart=self.tstart,
                         tend=self.tend, words=len(self.words), flags=self.flags)
            if len(self.words) > self.room:
                entry["status"] = ST_CIGAR_OVERFLOW
        return entry


class Write:
    def __init__(self, addr, length, cycle):
        self.addr = addr
        self.length = length
        self.aw_cycle = cycle
        self.beats = []
        self.b_cycle = None
        self.resp = RESP_OKAY
        self.job = None
        self.entry_job = None


class AxiWriteSlave:
    """AXI4 write slave with random backpressure, in-order responses under one ID and injected errors."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.aw_stall = 0.3
        self.w_stall = 0.3
        self.b_stall = 0.3
        self.latency = lambda: self.rng.choice((0, 1, 2, 5, self.rng.randint(0, 30)))
        self.aw_ready = False
        self.w_ready = False
        self.addresses = deque()
        self.waiting = deque()
        self.data = deque()
        self.responses = deque()
        self.b_valid = None
        self.aw_seen_cycle = None
        self.outstanding = 0
        self.max_outstanding = 0

    def sample(self, dut):
        bench = self.bench
        cycle = bench.cycle
        awvalid = int(dut.m_axi_awvalid.value)
        if awvalid and self.aw_seen_cycle is None:
            self.aw_seen_cycle = cycle
        if awvalid and self.aw_ready:
            addr = int(dut.m_axi_awaddr.value)
            length = int(dut.m_axi_awlen.value) + 1
            bench.expect(int(dut.m_axi_awid.value) == 0, "awid not 0")
            bench.expect(int(dut.m_axi_awsize.value) == 5, "awsize not 5")
            bench.expect(int(dut.m_axi_awburst.value) == 1, "awburst not INCR")
            bench.expect(int(dut.m_axi_awlock.value) == 0 and int(dut.m_axi_awcache.value) == 3
                         and int(dut.m_axi_awprot.value) == 0, "aw attributes")
            bench.expect(addr % BEAT == 0, f"awaddr {addr:#x} not beat aligned")
            bench.expect(addr // PAGE == (addr + length * BEAT - 1) // PAGE, f"burst at {addr:#x} crosses 4 KB")
            write = Write(addr, length, self.aw_seen_cycle)
            self.addresses.append(write)
            self.waiting.append(write)
            self.aw_seen_cycle = None
            self.outstanding += 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)
        # write data may arrive ahead of its address
        if int(dut.m_axi_wvalid.value) and self.w_ready:
            self.data.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value), int(dut.m_axi_wlast.value)))
        while self.waiting and self.data:
            write = self.waiting[0]
            data, strobe, last = self.data.popleft()
            write.beats.append((data, strobe))
            bench.expect(bool(last) == (len(write.beats) == write.length), "wlast misplaced")
            if len(write.beats) == write.length:
                self.waiting.popleft()
                self.addresses.remove(write)
                bench.on_write(write)
                self.responses.append((cycle + self.latency(), write))
        if self.b_valid is not None and int(dut.m_axi_bready.value):
            write = self.b_valid
            write.b_cycle = cycle
            self.b_valid = None
            self.outstanding -= 1
            bench.on_response(write)

    def decide(self):
        self.aw_ready = self.rng.random() >= self.aw_stall
        self.w_ready = self.rng.random() >= self.w_stall
        if self.b_valid is None and self.responses and self.responses[0][0] <= self.bench.cycle:
            if self.rng.random() >= self.b_stall:
                self.b_valid = self.responses.popleft()[1]

    def drive(self):
        write = self.b_valid
        return {
            "m_axi_awready": int(self.aw_ready),
            "m_axi_wready": int(self.w_ready),
            "m_axi_bvalid": int(write is not None),
            "m_axi_bresp": write.resp if write is not None else 0,
        }

    def idle(self):
        return (not self.addresses and not self.data and not self.responses and self.b_valid is None
                and not self.outstanding)


class Engine:
    """Result port and word stream of one engine, jobs in order."""

    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.rng = bench.rng
        self.jobs = deque()
        self.word_job = None
        self.results = deque()
        self.result_job = None
        self.result_wait = 0
        self.word_gap = 0.2
        self.overlap = 0.5
        self.stalled = False
        self.word_valid = False
        self.result_valid = False

    def idle(self):
        return not self.jobs and self.word_job is None and not self.results and self.result_job is None

    def sample(self, word_ready, result_ready):
        bench = self.bench
        if self.word_valid and word_ready:
            self.word_valid = False
            job = self.word_job
            job.sent_words += 1
            if job.error_cycle is not None:
                job.words_after_error += 1
            if job.sent_words == len(job.words):
                job.words_done = True
                self.results.append(job)
                self.word_job = None
        if self.result_valid and result_ready:
            job = self.result_job
            job.take_cycle = bench.cycle
            self.result_job = None
        bench.expect(not (result_ready and not self.result_valid), f"engine {self.index} result taken while idle")

    def decide(self):
        bench = self.bench
        # the next job starts its words once the previous job's words are out, and its result may still wait
        if self.word_job is None and self.jobs:
            waiting = self.result_job is not None or self.results
            if not waiting or self.rng.random() < self.overlap:
                job = self.jobs[0]
                if bench.bind(job):
                    self.jobs.popleft()
                    if job.words:
                        self.word_job = job
                    else:
                        self.results.append(job)
        self.word_valid = self.word_job is not None and (
            self.word_valid or (not self.stalled and self.rng.random() >= self.word_gap))
        if self.result_job is None and self.results:
            self.result_job = self.results.popleft()
            self.result_wait = self.result_job.result_delay
        if self.result_job is not None and self.result_wait:
            self.result_wait -= 1
        self.result_valid = self.result_job is not None and not self.result_wait

    def word(self):
        job = self.word_job
        index = job.sent_words
        return job.tag, int(index == 0), job.words[len(job.words) - 1 - index]


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        seed += SEED_OFFSET
        self.seed = seed
        self.rng = random.Random(seed)
        self.cycle = 0
        self.in_reset = True
        self.written = {}
        self.jobs = []
        self.engines = [Engine(self, index) for index in range(NUM_ENGINES)]
        self.slave = AxiWriteSlave(self)
        self.cpl_jobs = deque()
        self.cpl_job = None
        self.tags = [None] * NUM_TAGS
        self.table = {}
        self.read_tag = 0
        self.abort = 0
        self.squash = 0
        self.reset_done = 0
        self.memory = {}
        self.failures = []
        # odd queues straddle a 128 KB line, where the entry address carries into its upper part
        self.cq_base = [0x10_0000_0000 + 0x2_0000 * (queue + 1) - (0x100 if queue % 2 else 0x1_0000)
                        for queue in range(NUM_QUEUES)]
        self.cq_log2 = [self.rng.randint(4, 5) if queue % 2 else self.rng.randint(2, 5)
                        for queue in range(NUM_QUEUES)]
        self.cq_written = [0] * NUM_QUEUES
        self.in_flight = [0] * NUM_QUEUES
        self.buffers = []
        self.next_buffer = 0x20_0000_0000
        self.completed = 0
        self.resetting = set()
        # cycles for which a bound job's reads stay in flight, none unless a test sets it
        self.read_span = None
        self.tag_reads_end = [-1] * NUM_TAGS
        dut._log.info(f"seed {seed}")

    # checks
    def expect(self, condition, message):
        if not condition:
            text = f"cycle {self.cycle}: {message} (seed {self.seed})"
            self.dut._log.error(text)
            self.failures.append(text)

    def finish(self):
        assert not self.failures, f"{len(self.failures)} failures, first: {self.failures[0]}"

    # jobs
    def buffer(self, rsize, offset=None, page_end=False, near=None):
        """A result buffer with a guard gap, at any 4-byte offset in a beat."""
        if near is not None:
            base = near
        else:
            base = (self.next_buffer + 0xFFF) // PAGE * PAGE + 2 * PAGE
            if page_end:
                base += PAGE - (rsize // 2 // 4 * 4)
            elif offset is None:
                base += self.rng.randrange(0, PAGE // 4) * 4
            else:
                base += offset
        self.next_buffer = max(self.next_buffer, base + rsize + PAGE)
        self.buffers.append((base, rsize))
        return base

    def cigar_job(self, engine, count, room=None, queue=None, **where):
        rng = self.rng
        room = count + rng.choice((0, 0, 1, 3, rng.randint(0, 20))) if room is None else room
        rsize = 4 * room + rng.randrange(4)
        raddr = self.buffer(rsize, **where)
        queue = rng.randrange(NUM_QUEUES) if queue is None else queue
        job = Job(self, queue, engine, cigar_words(rng, count), raddr, rsize)
        self.engines[engine].jobs.append(job)
        return job

    def plain_job(self, engine, queue=None):
        rng = self.rng
        queue = rng.randrange(NUM_QUEUES) if queue is None else queue
        status = rng.choice((ST_OK, ST_OK, ST_BELOW_MIN, ST_SEQ_READ_ERR))
        rsize = rng.choice((0, 3, 64))
        job = Job(self, queue, engine, (), self.buffer(rsize), rsize, status)
        self.engines[engine].jobs.append(job)
        return job

    def dispatcher_job(self, queue=None):
        rng = self.rng
        queue = rng.randrange(NUM_QUEUES) if queue is None else queue
        job = Job(self, queue, None, (), 0, 0, rng.choice((ST_BAD_MODE, ST_BAD_BUFFER, ST_DESC_READ_ERR,
                                                           ST_ABORTED)))
        self.cpl_jobs.append(job)
        return job

    def mixed_jobs(self, count, max_words=40):
        rng = self.rng
        for _ in range(count):
            roll = rng.random()
            engine = rng.randrange(NUM_ENGINES)
            if roll < 0.7:
                self.cigar_job(engine, rng.choice((1, 2, 7, 8, 9, rng.randint(1, max_words))))
            elif roll < 0.9:
                self.plain_job(engine)
            else:
                self.dispatcher_job()

    def bind(self, job):
        """Take a free tag and a completion credit, and fill the tag table entry."""
        limit = (1 << self.cq_log2[job.queue]) - 1
        # as in the dispatcher, a tag is not handed out while reads of its last job are in flight
        free = [tag for tag in range(NUM_TAGS) if self.tags[tag] is None and self.tag_reads_end[tag] < self.cycle]
        if not free or self.in_flight[job.queue] >= limit or job.queue in self.resetting:
            return False
        tag = self.rng.choice(free)
        self.tags[tag] = job
        job.tag = tag
        self.in_flight[job.queue] += 1
        self.abort &= ~(1 << tag)
        self.squash &= ~(1 << tag)
        self.table[tag] = job
        if self.read_span is not None:
            job.reads_end = self.cycle + self.read_span()
            self.tag_reads_end[tag] = job.reads_end
        return True

    def abort_job(self, job):
        if job.abort_cycle is None:
            job.abort_cycle = self.cycle + 1
        self.abort |= 1 << job.tag

    def squash_queue(self, queue):
        """Squash every job of the queue, as a queue reset does, and finish the reset once all are released."""
        self.resetting = self.resetting | {queue}
        for job in self.tags:
            if job is not None and job.queue == queue and job.squash_cycle is None:
                job.squash_cycle = self.cycle + 1
                job.open_at_squash = job.open_writes
                self.squash |= 1 << job.tag

    # memory side
    def owner(self, addr):
        for job in self.jobs:
            if job.engine is not None and job.raddr <= addr < job.raddr + max(job.rsize, 1):
                return job
        return None

    def on_write(self, write):
        for beat, (data, strobe) in enumerate(write.beats):
            base = write.addr + BEAT * beat
            queue = next((q for q in range(NUM_QUEUES)
                          if self.cq_base[q] <= base < self.cq_base[q] + ENTRY_BYTES * (1 << self.cq_log2[q])), None)
            if queue is not None:
                self.expect(write.length == 1 and strobe == (1 << BEAT) - 1, "partial completion entry write")
                self.on_entry(write, queue, base, data)
                continue
            for word in range(BEAT // 4):
                mask = strobe >> (4 * word) & 15
                if not mask:
                    continue
                addr = base + 4 * word
                self.expect(mask == 15, f"partial word strobe at {addr:#x}")
                job = self.owner(addr)
                if job is None:
                    self.expect(False, f"write to {addr:#x} outside every result buffer")
                    continue
                self.on_payload(write, job, addr, data >> (32 * word) & 0xFFFFFFFF)

    def on_payload(self, write, job, addr, value):
        if write.job is None:
            write.job = job
            job.open_writes += 1
            job.writes.append(write)
            if any(base in job.error_beats for base in range(write.addr, write.addr + BEAT * write.length, BEAT)):
                write.resp = self.rng.choice((RESP_SLVERR, RESP_DECERR))
        self.expect(write.job is job, f"one write spans the buffers of two jobs at {addr:#x}")
        self.expect(job.tag is not None and self.tags[job.tag] is job, f"write to the buffer of job {job.number} "
                    "whose tag is not held")
        index = (addr - job.raddr) // 4
        expected = job.expected_words()
        self.expect(index in expected, f"job {job.number} wrote buffer word {index} of {job.room}, holding "
                    f"{len(job.words)} words")
        if index in expected:
            self.expect(value == expected[index], f"job {job.number} word {index} is {value:#x}, expected "
                        f"{expected[index]:#x}")
        for kill, name in ((job.squash_cycle, "squash"), (job.error_cycle, "write error")):
            self.expect(kill is None or write.aw_cycle <= kill, f"job {job.number} wrote {addr:#x} in cycle "
                        f"{write.aw_cycle} after its {name} in cycle {kill}")
        if write.resp == RESP_OKAY:
            for byte in range(4):
                self.memory[addr + byte] = value >> (8 * byte) & 0xFF

    def on_response(self, write):
        job = write.job
        if job is not None:
            job.open_writes -= 1
            if write.resp != RESP_OKAY and job.error_cycle is None:
                # the job may still issue in the cycle after the response
                job.error_cycle = self.cycle + 1
        elif write.entry_job is not None:
            entry_job = write.entry_job
            entry_job.entry_seen = True

    def on_entry(self, write, queue, addr, data):
        entry = unpack_entry(data)
        slot = (addr - self.cq_base[queue]) // ENTRY_BYTES
        size = 1 << self.cq_log2[queue]
        candidates = [job for job in self.tags if job is not None and job.cookie == entry["cookie"]]
        self.expect(len(candidates) == 1, f"completion entry {entry} matches no job holding a tag")
        if not candidates:
            return
        job = candidates[0]
        write.entry_job = job
        self.expect(job.entry is None, f"job {job.number} has a second completion entry")
        job.entry = entry
        self.expect(job.queue == queue, f"job {job.number} of queue {job.queue} completed on queue {queue}")
        if job.squash_cycle is None:
            expected_slot = self.cq_written[queue] % size
            phase = 1 - (self.cq_written[queue] // size) % 2
            self.expect(slot == expected_slot, f"queue {queue} entry in slot {slot}, expected {expected_slot}")
            self.expect(entry["phase"] == phase, f"queue {queue} entry phase {entry['phase']}")
            self.cq_written[queue] += 1
        want = job.expected_entry()
        wrong = [f"{name} {entry[name]:#x} (expected {value:#x})" for name, value in want.items()
                 if entry[name] != value]
        self.expect(not wrong, f"job {job.number} engine {job.engine} tag {job.tag}: " + ", ".join(wrong))
        for payload in job.writes:
            self.expect(payload.b_cycle is not None and payload.b_cycle < write.aw_cycle,
                        f"job {job.number} completion entry issued in cycle {write.aw_cycle} before the "
                        f"response of its write to {payload.addr:#x}")

    def on_release(self, tag):
        job = self.tags[tag]
        self.expect(job is not None, f"release of free tag {tag}")
        if job is None:
            return
        if job.squash_cycle is None:
            self.expect(job.entry_seen, f"job {job.number} tag {tag} released before its entry's response")
        self.expect(job.open_writes == 0, f"job {job.number} tag {tag} released with {job.open_writes} payload "
                    "writes open")
        self.expect(all(w.b_cycle is not None for w in job.writes), f"job {job.number} released early")
        if job.squash_cycle is not None:
            self.expect(self.cycle > job.reads_end, f"squashed job {job.number} tag {tag} released in cycle "
                        f"{self.cycle} with its reads in flight until {job.reads_end}")
        job.released = True
        job.release_cycle = self.cycle
        self.tags[tag] = None
        self.in_flight[job.queue] -= 1
        self.completed += 1

    # cycle loop
    def write_signal(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def apply(self):
        live = not self.in_reset
        fields = {name: 0 for name in ("eng_cig_valid", "eng_cig_tag", "eng_cig_first", "eng_cig_word",
                                       "eng_res_valid", "eng_res_tag", "eng_res_status", "eng_res_flags",
                                       "eng_res_score", "eng_res_qstart", "eng_res_qend", "eng_res_tstart",
                                       "eng_res_tend", "eng_res_words")}
        for engine in self.engines:
            n = engine.index
            if live and engine.word_valid:
                tag, first, word = engine.word()
                fields["eng_cig_valid"] |= 1 << n
                fields["eng_cig_tag"] |= tag << (5 * n)
                fields["eng_cig_first"] |= first << n
                fields["eng_cig_word"] |= word << (32 * n)
            job = engine.result_job
            if live and engine.result_valid:
                fields["eng_res_valid"] |= 1 << n
                fields["eng_res_tag"] |= job.tag << (5 * n)
                fields["eng_res_status"] |= job.status << (8 * n)
                fields["eng_res_flags"] |= job.flags << (8 * n)
                fields["eng_res_score"] |= job.score << (32 * n)
                fields["eng_res_qstart"] |= job.qstart << (16 * n)
                fields["eng_res_qend"] |= job.qend << (16 * n)
                fields["eng_res_tstart"] |= job.tstart << (16 * n)
                fields["eng_res_tend"] |= job.tend << (16 * n)
                fields["eng_res_words"] |= len(job.words) << (32 * n)
        for name, value in fields.items():
            self.write_signal(name, value)

        # each job's reads are reported by one engine, any one for a job without an engine
        reads = 0
        if live:
            for tag, job in self.table.items():
                if job.reads_end >= self.cycle:
                    engine = job.engine if job.engine is not None else tag % NUM_ENGINES
                    reads |= 1 << (32 * engine + tag)
        self.write_signal("eng_tag_reads", reads)

        job = self.cpl_job
        self.write_signal("disp_cpl_valid", int(live and job is not None))
        self.write_signal("disp_cpl_tag", job.tag if job is not None else 0)
        self.write_signal("disp_cpl_status", job.status if job is not None else 0)

        # the tag table answers the address of the cycle before
        entry = self.table.get(self.read_tag)
        values = {"disp_tag_cookie": 0, "disp_tag_queue": 0, "disp_tag_sqidx": 0, "disp_tag_slot": 0,
                  "disp_tag_gen": 0, "disp_tag_engine": 0, "disp_tag_raddr": 0, "disp_tag_rsize": 0}
        if entry is not None:
            values.update(disp_tag_cookie=entry.cookie, disp_tag_queue=entry.queue, disp_tag_sqidx=entry.sqidx,
                          disp_tag_slot=entry.slot, disp_tag_gen=entry.gen, disp_tag_engine=entry.engine or 0,
                          disp_tag_raddr=entry.raddr, disp_tag_rsize=entry.rsize)
        for name, value in values.items():
            self.write_signal(name, value)
        self.write_signal("disp_tag_abort", self.abort)
        self.write_signal("disp_tag_squash", self.squash)
        self.write_signal("disp_q_reset_done", self.reset_done)
        # no tag is a map job's in this bench
        for name in ("disp_tag_map", "map_cpl_valid", "map_cpl_tag", "map_cpl_status", "map_cpl_score",
                     "map_cpl_minimizers", "map_cpl_anchors", "map_cpl_chains", "map_cpl_flags", "map_rec_addr",
                     "map_rec_data"):
            self.write_signal(name, 0)

        base = sum(addr << (64 * q) for q, addr in enumerate(self.cq_base))
        size = sum(log2 << (4 * q) for q, log2 in enumerate(self.cq_log2))
        self.write_signal("regs_cq_base", base)
        self.write_signal("regs_cq_size", size)
        drive = self.slave.drive() if live else {"m_axi_awready": 0, "m_axi_wready": 0, "m_axi_bvalid": 0,
                                                 "m_axi_bresp": 0}
        for name, value in drive.items():
            self.write_signal(name, value)

    def sample(self):
        dut = self.dut
        if self.in_reset:
            quiet = (int(dut.m_axi_awvalid.value) == 0 and int(dut.m_axi_wvalid.value) == 0
                     and int(dut.m_axi_bready.value) == 0 and int(dut.wr_release_valid.value) == 0)
            self.expect(quiet, "output active during reset")
            return
        self.read_tag = int(dut.wr_tag_rd_tag.value)
        self.slave.sample(dut)
        word_ready = int(dut.wr_cig_ready.value)
        result_ready = int(dut.wr_res_ready.value)
        for engine in self.engines:
            engine.sample(word_ready >> engine.index & 1, result_ready >> engine.index & 1)
        if self.cpl_job is not None and int(dut.wr_cpl_ready.value):
            self.cpl_job.take_cycle = self.cycle
            self.cpl_job = None
        if int(dut.wr_release_valid.value):
            self.on_release(int(dut.wr_release_tag.value))

        # the queue reset finishes once the queue holds no tag
        self.reset_done = 0
        for queue in sorted(self.resetting):
            if not any(job is not None and job.queue == queue for job in self.tags):
                self.reset_done |= 1 << queue
                self.resetting = self.resetting - {queue}
                self.cq_written[queue] = 0

        self.slave.decide()
        for engine in self.engines:
            engine.decide()
        if self.cpl_job is None and self.cpl_jobs and self.rng.random() < 0.3:
            if self.bind(self.cpl_jobs[0]):
                self.cpl_job = self.cpl_jobs.popleft()

    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.write_signal("rst_n", 0)
        self.apply()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
        await FallingEdge(self.dut.clk)
        self.sample()

    async def reset(self, cycles):
        """Reset in mid-traffic, abandoning every job and write, as the memory system is reset with the block."""
        await RisingEdge(self.dut.clk)
        self.in_reset = True
        self.write_signal("rst_n", 0)
        self.engines = [Engine(self, index) for index in range(NUM_ENGINES)]
        self.slave = AxiWriteSlave(self)
        self.cpl_jobs.clear()
        self.cpl_job = None
        self.tags = [None] * NUM_TAGS
        self.jobs = []
        self.memory = {}
        self.abort = self.squash = self.reset_done = 0
        self.resetting = set()
        for job in self.table.values():
            job.reads_end = -1
        self.tag_reads_end = [-1] * NUM_TAGS
        self.cq_written = [0] * NUM_QUEUES
        self.in_flight = [0] * NUM_QUEUES
        self.apply()
        self.cycle += 1
        for count in range(cycles):
            await FallingEdge(self.dut.clk)
            self.sample()
            if count + 1 < cycles:
                await RisingEdge(self.dut.clk)
                self.cycle += 1

    async def run(self, until, limit):
        start = self.cycle
        while True:
            await RisingEdge(self.dut.clk)
            if self.in_reset:
                self.in_reset = False
                self.write_signal("rst_n", 1)
            self.apply()
            self.cycle += 1
            await FallingEdge(self.dut.clk)
            self.sample()
            if until():
                return
            assert self.cycle - start < limit, f"watchdog: no finish after {limit} cycles (seed {self.seed})"

    def idle(self):
        return (all(engine.idle() for engine in self.engines) and self.cpl_job is None and not self.cpl_jobs
                and all(tag is None for tag in self.tags) and self.slave.idle())

    async def drain(self, limit=200000):
        await self.run(self.idle, limit)
        self.check_memory()
        self.finish()

    def check_memory(self):
        """Every word a finished job owns is in memory, and nothing else of its buffer was written."""
        for job in self.jobs:
            if job.engine is None:
                continue
            self.expect(job.released, f"job {job.number} never released")
            clean = job.squash_cycle is None and job.abort_cycle is None and job.error_cycle is None
            expected = job.expected_words()
            for index in range(job.room):
                addr = job.raddr + 4 * index
                seen = [self.memory.get(addr + byte) for byte in range(4)]
                if index not in expected:
                    self.expect(seen == [None] * 4, f"job {job.number} buffer word {index} written")
                elif clean:
                    value = expected[index]
                    want = [value >> (8 * byte) & 0xFF for byte in range(4)]
                    self.expect(seen == want, f"job {job.number} buffer word {index} holds {seen}, expected {want}")
            if job.entry is None:
                self.expect(job.squash_cycle is not None, f"job {job.number} has no completion entry")
