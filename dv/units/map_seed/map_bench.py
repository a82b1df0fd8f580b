import os
import random
from collections import deque

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

BEAT = 32
PAGE = 4096
CHUNK = 128
ANCHORS = 4096
IUPAC = (1, 2, 4, 8)
N_CODES = tuple(code for code in range(16) if code not in IUPAC)

# MAP_SEED moves every test to other seeds, to reproduce or widen a run
SEED_OFFSET = int(os.environ.get("MAP_SEED", "0"))


class Memory:
    """Sparse byte memory, 4 KB pages filled with random bytes on first touch."""

    def __init__(self, seed):
        self.rng = random.Random(seed ^ 0x5EED)
        self.pages = {}
        self.zeroed = []

    def page(self, number):
        if number not in self.pages:
            zero = any(low <= number * PAGE < high for low, high in self.zeroed)
            self.pages[number] = bytearray(PAGE) if zero else bytearray(self.rng.randbytes(PAGE))
        return self.pages[number]


    def read(self, addr, length):
        out = bytearray()
        while length:
            number, offset = divmod(addr, PAGE)
            take = min(length, PAGE - offset)
            out += self.page(number)[offset:offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write(self, addr, data):
        done = 0
        while done < len(data):
            number, offset = divmod(addr + done, PAGE)
            take = min(len(data) - done, PAGE - offset)
            self.page(number)[offset:offset + take] = data[done:done + take]
            done += take


def pack_read(rng, symbols, enc, off):
    """The read in the interface's packing, with a random N code for every N of a four-bit read."""
    if enc:
        fields = [0] * off + [IUPAC[s] if s < 4 else rng.choice(N_CODES) for s in symbols]
        fields += [rng.randrange(16)] * (len(fields) % 2)
        return bytes(fields[i] << 4 | fields[i + 1] for i in range(0, len(fields), 2))
    fields = [rng.randrange(4) for _ in range(off)] + [int(s) for s in symbols]
    fields += [rng.randrange(4) for _ in range(-len(fields) % 4)]
    return bytes(fields[i] << 6 | fields[i + 1] << 4 | fields[i + 2] << 2 | fields[i + 3]
                 for i in range(0, len(fields), 4))


class ReadPort:
    """A read DMA client port: requests answered in order after a latency, with stalls and failed beats."""

    FIELDS = ("req_valid", "req_ready", "req_addr", "req_len", "rsp_valid", "rsp_ready", "rsp_data", "rsp_bytes",
              "rsp_last", "rsp_error")

    def __init__(self, bench, name, names):
        self.bench = bench
        self.name = name
        self.names = dict(zip(self.FIELDS, names))
        self.rng = bench.rng
        self.latency = lambda: self.rng.choice((1, 2, 5, 20, self.rng.randint(1, 60)))
        self.req_stall = 0.2
        self.rsp_stall = 0.2
        self.error_beats = set()
        self.requests = []
        self.beats = deque()
        self.open = 0
        self.errors_taken = 0
        self.req_ready = 0
        self.offer = None
        self.free_at = 0

    def signal(self, field):
        return getattr(self.bench.dut, self.names[field])

    def apply(self):
        bench = self.bench
        bench.write(self.names["req_ready"], self.req_ready)
        if self.offer is None:
            bench.write(self.names["rsp_valid"], 0)
            return
        data, count, last, error = self.offer[1:]
        bench.write(self.names["rsp_valid"], 1)
        bench.write(self.names["rsp_data"], data)
        bench.write(self.names["rsp_bytes"], count)
        bench.write(self.names["rsp_last"], int(last))
        bench.write(self.names["rsp_error"], int(error))

    def sample(self):
        cycle = self.bench.cycle
        if self.req_ready and int(self.signal("req_valid").value):
            addr = int(self.signal("req_addr").value)
            length = int(self.signal("req_len").value)
            self.bench.expect(length > 0, f"{self.name} request of length 0 at {addr:#x}")
            self.requests.append((addr, length, cycle))
            self.open += 1
            start = max(cycle + self.latency(), self.free_at)
            self.beats.extend(self.answer(addr, length, start))
            self.free_at = start + (length + BEAT - 1) // BEAT
        if self.offer is not None and int(self.signal("rsp_ready").value):
            self.beats.popleft()
            self.errors_taken += int(self.offer[4])
            if self.offer[3]:
                self.open -= 1
        elif self.offer is not None:
            self.bench.stalled_offers += 1

    def answer(self, addr, length, start):
        data = self.bench.memory.read(addr, length)
        failed = False
        beats = []
        for index, low in enumerate(range(0, length, BEAT)):
            high = min(low + BEAT, length)
            first = (addr + low) // BEAT
            last = (addr + high - 1) // BEAT
            failed = failed or any(beat in self.error_beats for beat in range(first, last + 1))
            beats.append((start + index, int.from_bytes(data[low:high], "little"), high - low, high == length,
                          failed))
        return beats

    def decide(self):
        cycle = self.bench.cycle
        self.req_ready = int(self.rng.random() >= self.req_stall)
        head = self.beats[0] if self.beats else None
        ready = head is not None and head[0] <= cycle and self.rng.random() >= self.rsp_stall
        self.offer = head if ready else None

    def idle(self):
        return not self.beats and self.open == 0


class Index:
    """A reference's index placed in memory: header fields, bucket table and position table."""

    def __init__(self, bench, model, reference, k, w, bits, repeat_limit, ref_len=None, order=None, sparse=False,
                 bucket_near=None, pos_near=None):
        self.reference = np.asarray(reference, dtype=np.uint8)
        self.k = k
        self.w = w
        self.bits = bits
        self.repeat_limit = repeat_limit
        self.ref_len = len(reference) if ref_len is None else ref_len
        if sparse:
            self.bucket_table, self.position_table, used = self.sparse_tables(bench, model)
        else:
            buckets, positions = model.build_index(self.reference, k, w, bits, order)
            self.bucket_table = np.frombuffer(bytes(buckets), dtype="<u8")
            self.position_table = np.frombuffer(bytes(positions), dtype="<u8")
            used = np.flatnonzero(self.bucket_table)
        self.bucket_addr = self.near(bench, bucket_near, 8 << bits, 8)
        self.pos_addr = self.near(bench, pos_near, max(8, 8 * len(self.position_table)), bench.rng.choice((1, 8)))
        bench.memory.zeroed.append((self.bucket_addr // PAGE * PAGE, self.bucket_addr + (8 << bits)))
        for bucket in used:
            bench.memory.write(self.bucket_addr + 8 * int(bucket), int(self.bucket_table[bucket]).to_bytes(8, "little"))
        bench.memory.write(self.pos_addr, self.position_table.astype("<u8").tobytes())
        self.header = model.IndexHeader(ref_len=self.ref_len, k=k, w=w, bits=bits, bucket_addr=self.bucket_addr,
                                        pos_addr=self.pos_addr, repeat_limit=repeat_limit)

    @staticmethod
    def near(bench, boundary, size, align):
        # a table that straddles the boundary makes the address adds carry into their upper halves
        if boundary is None:
            # a page of its own, so that no page of the table was filled before it was marked zero
            addr = bench.place(size + 2 * PAGE)
            return (addr // PAGE + 1) * PAGE + bench.rng.randrange(0, PAGE // 2) // align * align
        return boundary - size // 2 // align * align

    def sparse_tables(self, bench, model):
        """Tables of a large bucket count, built here from the specification, with a sparse file for the buckets."""
        mins = model.minimizers(self.reference, self.k, self.w)
        mask = (1 << self.bits) - 1
        ordered = sorted(mins, key=lambda m: (m.hash & mask, m.pos))
        entries = [m.pos | (m.hash >> self.bits & (1 << 31) - 1) << 32 | m.strand << 63 for m in ordered]
        self.path = f"buckets_{bench.seed}_{self.bits}.bin"
        buckets = np.memmap(self.path, dtype="<u8", mode="w+", shape=(1 << self.bits,))
        used = []
        for number, m in enumerate(ordered):
            bucket = m.hash & mask
            if not used or used[-1] != bucket:
                used.append(bucket)
                buckets[bucket] = number
            buckets[bucket] += 1 << 32
        return buckets, np.array(entries, dtype="<u8"), used

    def close(self):
        """Remove the sparse bucket file."""
        path = getattr(self, "path", None)
        if path:
            del self.bucket_table
            os.remove(path)

    def fields(self, n):
        return {"map_look_bucket_addr": self.bucket_addr, "map_look_pos_addr": self.pos_addr,
                "map_look_bits": self.bits, "map_look_repeat": self.repeat_limit, "map_look_reflen": self.ref_len,
                "map_look_qlen": n, "map_look_k": self.k}


class MapJob:
    """One read through the seeder, and through the lookup when it has an index."""

    def __init__(self, bench, symbols, enc, off, k, w, addr, index=None, seed_cancel=None, look_cancel=None):
        self.bench = bench
        self.number = len(bench.jobs)
        self.symbols = list(symbols)
        self.enc = enc
        self.off = off
        self.k = k
        self.w = w
        self.addr = addr
        self.index = index
        self.data = pack_read(bench.rng, self.symbols, enc, off)
        self.off_high = bench.rng.randrange(2) if enc else 0
        self.seed_cancel = seed_cancel
        self.look_cancel = look_cancel
        self.seed_start = None
        self.look_start = None
        self.seed_cancel_cycle = None
        self.look_cancel_cycle = None
        self.minimizers = []
        self.end = None
        self.done = None
        self.anchors = {}
        self.seed_marks = None
        self.look_marks = None
        bench.memory.write(addr, self.data)

    def tag(self):
        return f"read {self.number} (n {len(self.symbols)}, enc {self.enc}, off {self.off}, k {self.k}, w {self.w})"

    def seed_fields(self):
        return {"map_seed_addr": self.addr, "map_seed_len": len(self.symbols), "map_seed_enc": self.enc,
                "map_seed_off": self.off | self.off_high << 1, "map_seed_k": self.k, "map_seed_w": self.w}

    def expected_minimizers(self):
        return [(m.hash, m.pos, m.strand) for m in self.bench.model.minimizers(self.symbols, self.k, self.w)]

    def seed_cut(self):
        return self.seed_cancel_cycle is not None or self.seed_errors() > 0

    def seed_errors(self):
        return self.bench.seed_port.errors_taken - self.seed_marks[1]

    def check_seed(self):
        bench = self.bench
        tag = self.tag()
        expected = self.expected_minimizers()
        seen = self.minimizers
        count, error = self.end
        if self.seed_cut():
            bench.expect(seen == expected[:len(seen)], f"{tag}: minimizers before the stop are not a prefix")
        else:
            first = next((i for i, (a, b) in enumerate(zip(seen, expected)) if a != b), min(len(seen), len(expected)))
            bench.expect(seen == expected, f"{tag}: {len(seen)} minimizers, expected {len(expected)}, first "
                         f"difference at {first}: seen {seen[first:first + 2]}, expected {expected[first:first + 2]}")
        bench.expect(count == len(seen), f"{tag}: end count {count}, {len(seen)} minimizers")
        bench.expect(error == int(self.seed_errors() > 0), f"{tag}: end error {error}, "
                     f"{self.seed_errors()} failed beats taken")
        if self.seed_cancel_cycle == self.seed_start:
            requests = len(bench.seed_port.requests) - self.seed_marks[0]
            bench.expect(not seen and not requests, f"{tag}: cancelled at its start, yet {len(seen)} minimizers and "
                         f"{requests} requests")
        if not self.seed_cut():
            covered = self.addr
            for addr, length, _ in bench.seed_port.requests[self.seed_marks[0]:]:
                bench.expect(addr == covered and length <= CHUNK, f"{tag}: request {addr:#x}+{length} out of order")
                covered = addr + length
            bench.expect(covered == self.addr + len(self.data), f"{tag}: requests end at {covered:#x}")

    def look_errors(self):
        return (self.bench.bkt_port.errors_taken - self.look_marks[0] +
                self.bench.pos_port.errors_taken - self.look_marks[1])

    def check_look(self):
        bench = self.bench
        model = bench.model
        tag = self.tag()
        anchors, truncated, minimizers, index_error, seq_error = self.done
        mins = [model.Minimizer(*m) for m in self.expected_minimizers()]
        expected, expected_truncated = model.lookup(mins, len(self.symbols), self.k, self.index.header,
                                                    self.index.bucket_table, self.index.position_table)
        words = [model.anchor_word(a) for a in expected]
        seen = [self.anchors.get(number) for number in range(anchors)]
        bench.expect(sorted(self.anchors) == list(range(anchors)), f"{tag}: {anchors} anchors reported, words "
                     f"written at {sorted(self.anchors)[:4]}..{sorted(self.anchors)[-4:]}")
        cut = self.look_cancel_cycle is not None or self.look_errors() > 0 or self.seed_cut()
        if cut:
            bench.expect(seen == words[:len(seen)], f"{tag}: anchors before the stop are not a prefix")
        else:
            first = next((i for i, (a, b) in enumerate(zip(seen, words)) if a != b), min(len(seen), len(words)))
            bench.expect(seen == words, f"{tag}: {len(seen)} anchors, expected {len(words)}, first difference at "
                         f"{first}: seen {[hex(x) for x in seen[first:first + 2]]}, expected "
                         f"{[hex(x) for x in words[first:first + 2]]}")
            bench.expect(truncated == int(expected_truncated), f"{tag}: truncated {truncated}")
        bench.expect((minimizers, seq_error) == self.end, f"{tag}: done passes {minimizers}, {seq_error} for the "
                     f"seeder's end {self.end}")
        bench.expect(index_error == int(self.look_errors() > 0), f"{tag}: index error {index_error}, "
                     f"{self.look_errors()} failed beats taken")
        if self.look_cancel_cycle == self.look_start:
            bench.expect(anchors == 0 and self.look_requests == (0, 0), f"{tag}: cancelled at its start, yet "
                         f"{anchors} anchors and {self.look_requests} requests")
        self.expected_anchors = len(words)


class Bench:
    def __init__(self, dut, seed, model, sink=False):
        self.dut = dut
        self.seed = seed + SEED_OFFSET
        self.rng = random.Random(self.seed)
        self.model = model
        self.memory = Memory(self.seed)
        self.cycle = 0
        self.written = {}
        self.errors = []
        self.stalled_offers = 0
        self.sink = int(sink)
        self.seed_port = ReadPort(self, "seed", (
            "seed_rdma_req_valid", "rdma_req_ready", "seed_rdma_req_addr", "seed_rdma_req_len", "rdma_rsp_valid",
            "seed_rdma_rsp_ready", "rdma_rsp_data", "rdma_rsp_bytes", "rdma_rsp_last", "rdma_rsp_error"))
        self.bkt_port = ReadPort(self, "bucket", (
            "look_bkt_rdma_req_valid", "rdma_bkt_req_ready", "look_bkt_rdma_req_addr", "look_bkt_rdma_req_len",
            "rdma_bkt_rsp_valid", "look_bkt_rdma_rsp_ready", "rdma_bkt_rsp_data", "rdma_bkt_rsp_bytes",
            "rdma_bkt_rsp_last", "rdma_bkt_rsp_error"))
        self.pos_port = ReadPort(self, "position", (
            "look_pos_rdma_req_valid", "rdma_pos_req_ready", "look_pos_rdma_req_addr", "look_pos_rdma_req_len",
            "rdma_pos_rsp_valid", "look_pos_rdma_rsp_ready", "rdma_pos_rsp_data", "rdma_pos_rsp_bytes",
            "rdma_pos_rsp_last", "rdma_pos_rsp_error"))
        self.ports = [self.seed_port, self.bkt_port, self.pos_port]
        self.jobs = []
        self.seed_waiting = deque()
        self.look_waiting = deque()
        self.seed_job = None
        self.look_job = None
        self.min_stall = 0.2
        self.min_ready = 0
        self.done_stall = 0.3
        self.done_ready = 0
        self.seed_cancel = 0
        self.look_cancel = 0
        self.seed_hold = False
        self.look_hold = False
        self.next_addr = 0x1_0000_0000 + self.rng.randrange(0, 1 << 20) * 64
        self.max_open = {port.name: 0 for port in self.ports}
        self.max_index_open = 0

    def expect(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message} (seed {self.seed})")
            self.dut._log.error(self.errors[-1])

    def finish(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def place(self, size, align=1):
        """A fresh address for size bytes, at a random offset of the given alignment."""
        addr = self.next_addr + self.rng.randrange(0, 64) // align * align
        self.next_addr = (addr + size + 4095) // 64 * 64 + self.rng.choice((0, 64, 4032))
        return addr

    def job(self, symbols, enc, off, k, w, index=None, **options):
        size = (len(symbols) + off + (1 if enc else 3)) // (2 if enc else 4)
        job = MapJob(self, symbols, enc, off, k, w, self.place(size), index, **options)
        self.jobs.append(job)
        self.seed_waiting.append(job)
        if index is not None:
            self.look_waiting.append(job)
        return job

    def apply(self):
        seed = self.seed_waiting[0] if self.seed_waiting and self.seed_job is None and not self.seed_hold else None
        self.write("map_seed_start_valid", int(seed is not None))
        if seed is not None:
            for name, value in seed.seed_fields().items():
                self.write(name, value)
        look = self.look_waiting[0] if self.look_waiting and self.look_job is None and not self.look_hold else None
        self.write("map_look_start_valid", int(look is not None))
        if look is not None:
            for name, value in look.index.fields(len(look.symbols)).items():
                self.write(name, value)
        self.write("tb_sink", self.sink)
        self.write("tb_min_ready", self.min_ready)
        self.write("map_seed_cancel", self.seed_cancel)
        self.write("map_look_cancel", self.look_cancel)
        self.write("map_look_done_ready", self.done_ready)
        for port in self.ports:
            port.apply()

    def sample(self):
        dut = self.dut
        for port in self.ports:
            port.sample()
            self.max_open[port.name] = max(self.max_open[port.name], port.open)
        self.max_index_open = max(self.max_index_open, self.bkt_port.open + self.pos_port.open)
        if self.written.get("map_seed_start_valid") and int(dut.seed_start_ready.value):
            self.seed_job = self.seed_waiting.popleft()
            self.seed_job.seed_start = self.cycle
            self.seed_job.seed_marks = (len(self.seed_port.requests), self.seed_port.errors_taken)
        if self.written.get("map_look_start_valid") and int(dut.look_start_ready.value):
            self.look_job = self.look_waiting.popleft()
            self.look_job.look_start = self.cycle
            self.look_job.look_marks = (self.bkt_port.errors_taken, self.pos_port.errors_taken,
                                        len(self.bkt_port.requests), len(self.pos_port.requests))
        if self.seed_cancel and self.seed_job is not None and self.seed_job.seed_cancel_cycle is None:
            self.seed_job.seed_cancel_cycle = self.cycle
        if self.look_cancel and self.look_job is not None and self.look_job.look_cancel_cycle is None:
            self.look_job.look_cancel_cycle = self.cycle
        if int(dut.look_anc_wr_en.value):
            self.take_anchor()
        if int(dut.seed_min_valid.value):
            self.take_minimizer()
        if int(dut.look_done_valid.value):
            self.take_done()
        self.decide()

    def take_minimizer(self):
        dut = self.dut
        job = self.seed_job
        end = int(dut.seed_min_end.value)
        if end and job is not None and job.end is None:
            self.expect(self.seed_port.idle(), f"{job.tag()}: end beat with reads still open")
        if not int(dut.seed_min_ready.value):
            return
        self.expect(job is not None, "minimizer beat without a read")
        if job is None:
            return
        if end:
            job.end = (int(dut.seed_min_count.value), int(dut.seed_min_error.value))
            job.check_seed()
            self.seed_job = None
        else:
            job.minimizers.append((int(dut.seed_min_hash.value), int(dut.seed_min_pos.value),
                                   int(dut.seed_min_strand.value)))

    def take_anchor(self):
        dut = self.dut
        job = self.look_job
        self.expect(job is not None and job.done is None, "anchor write outside a lookup")
        if job is None:
            return
        if job.look_cancel_cycle is not None:
            self.expect(self.cycle <= job.look_cancel_cycle, f"{job.tag()}: anchor write after the cancel")
        addr = int(dut.look_anc_wr_addr.value)
        self.expect(addr not in job.anchors, f"{job.tag()}: anchor {addr} written twice")
        job.anchors[addr] = int(dut.look_anc_wr_data.value)

    def take_done(self):
        dut = self.dut
        job = self.look_job
        self.expect(job is not None, "lookup done without a lookup")
        if job is None:
            return
        if job.done is None:
            self.expect(self.bkt_port.idle() and self.pos_port.idle(), f"{job.tag()}: done with reads still open")
            job.look_requests = (len(self.bkt_port.requests) - job.look_marks[2],
                                 len(self.pos_port.requests) - job.look_marks[3])
            job.done = (int(dut.look_done_anchors.value), int(dut.look_done_truncated.value),
                        int(dut.look_done_minimizers.value), int(dut.look_done_index_error.value),
                        int(dut.look_done_seq_error.value))
            self.expect(job.end is not None, f"{job.tag()}: lookup done before the seeder's end beat")
            if job.end is not None:
                job.check_look()
        if self.done_ready:
            self.look_job = None

    def decide(self):
        for port in self.ports:
            port.decide()
        self.min_ready = int(self.rng.random() >= self.min_stall)
        self.done_ready = int(self.rng.random() >= self.done_stall)
        seed, look = self.seed_job, self.look_job
        self.seed_cancel = int(seed is not None and seed.seed_cancel is not None and seed.seed_cancel_cycle is None
                               and self.cycle - seed.seed_start >= seed.seed_cancel)
        self.look_cancel = int(look is not None and look.look_cancel is not None and look.look_cancel_cycle is None
                               and self.cycle - look.look_start >= look.look_cancel)
        # a start with a cancel of -1 waits until its unit is idle and then comes with the cancel, so that the
        # cancel lands in the cycle of the start handshake
        self.seed_hold = False
        if seed is None and self.seed_waiting and self.seed_waiting[0].seed_cancel == -1:
            self.seed_cancel = int(self.dut.seed_start_ready.value)
            self.seed_hold = not self.seed_cancel
        self.look_hold = False
        if look is None and self.look_waiting and self.look_waiting[0].look_cancel == -1:
            self.look_cancel = int(self.dut.look_start_ready.value)
            self.look_hold = not self.look_cancel

    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.write("rst_n", 0)
        self.apply()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
        self.write("rst_n", 1)
        await FallingEdge(self.dut.clk)
        self.decide()

    async def run(self, until, limit):
        start = self.cycle
        while True:
            await RisingEdge(self.dut.clk)
            self.apply()
            self.cycle += 1
            await FallingEdge(self.dut.clk)
            self.sample()
            if until():
                return
            assert self.cycle - start < limit, (f"watchdog: no finish after {limit} cycles (seed {self.seed}), "
                                                f"{self.status()}")

    def status(self):
        seed, look = self.seed_job, self.look_job
        ports = ", ".join(f"{port.name} {port.open} open {len(port.beats)} beats" for port in self.ports)
        return (f"seeding {seed.tag() if seed else None} ({len(seed.minimizers) if seed else 0} minimizers), "
                f"lookup {look.tag() if look else None} (end {look.end if look else None}, "
                f"{len(look.anchors) if look else 0} anchors), {len(self.seed_waiting)} and {len(self.look_waiting)} "
                f"waiting, {ports}")

    def idle(self):
        return (self.seed_job is None and self.look_job is None and not self.seed_waiting and
                not self.look_waiting and all(port.idle() for port in self.ports))

    async def drain(self, limit):
        await self.run(self.idle, limit)
        for job in self.jobs:
            self.expect(job.end is not None, f"{job.tag()} never ended")
            self.expect(job.index is None or job.done is not None, f"{job.tag()} lookup never done")
        self.finish()
