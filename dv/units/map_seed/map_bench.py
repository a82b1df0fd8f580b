import os
import random
from collections import deque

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

    def page(self, number):
        if number not in self.pages:
            self.pages[number] = bytearray(self.rng.randbytes(PAGE))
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


class SeedJob:
    def __init__(self, bench, symbols, enc, off, k, w, addr, cancel_after=None, error_at=None):
        self.bench = bench
        self.number = len(bench.jobs)
        self.symbols = list(symbols)
        self.enc = enc
        self.off = off
        self.k = k
        self.w = w
        self.addr = addr
        self.data = pack_read(bench.rng, self.symbols, enc, off)
        self.cancel_after = cancel_after
        self.error_at = error_at
        self.start_cycle = None
        self.cancel_cycle = None
        self.minimizers = []
        self.end = None
        self.requests_before = 0
        bench.memory.write(addr, self.data)
        if error_at is not None:
            bench.seed_port.error_beats.add((addr + error_at) // BEAT)

    def fields(self):
        return {"map_seed_addr": self.addr, "map_seed_len": len(self.symbols), "map_seed_enc": self.enc,
                "map_seed_off": self.off, "map_seed_k": self.k, "map_seed_w": self.w}

    def check(self):
        bench = self.bench
        tag = f"read {self.number} (n {len(self.symbols)}, enc {self.enc}, off {self.off}, k {self.k}, w {self.w})"
        expected = [(m.hash, m.pos, m.strand) for m in bench.model.minimizers(self.symbols, self.k, self.w)]
        seen = self.minimizers
        count, error = self.end
        cut = self.cancel_cycle is not None or self.error_at is not None
        if cut:
            bench.expect(seen == expected[:len(seen)], f"{tag}: minimizers before the stop are not a prefix")
        else:
            first = next((i for i, (a, b) in enumerate(zip(seen, expected)) if a != b), min(len(seen), len(expected)))
            bench.expect(seen == expected, f"{tag}: {len(seen)} minimizers, expected {len(expected)}, first "
                         f"difference at {first}: seen {seen[first:first + 2]}, expected {expected[first:first + 2]}")
        bench.expect(count == len(seen), f"{tag}: end count {count}, {len(seen)} minimizers")
        bench.expect(error == int(self.error_at is not None and self.error_seen()), f"{tag}: end error {error}")
        requests = bench.seed_port.requests[self.requests_before:]
        if not cut:
            covered = self.addr
            for addr, length, _ in requests:
                bench.expect(addr == covered and length <= CHUNK, f"{tag}: request {addr:#x}+{length} out of order")
                covered = addr + length
            bench.expect(covered == self.addr + len(self.data), f"{tag}: requests end at {covered:#x}")

    def error_seen(self):
        """A failed beat reached the seeder, unless a cancel came before its request."""
        if self.cancel_cycle is None:
            return True
        beat = (self.addr + self.error_at) // BEAT
        requests = self.bench.seed_port.requests[self.requests_before:]
        return any(addr // BEAT <= beat <= (addr + length - 1) // BEAT for addr, length, _ in requests)


class Bench:
    def __init__(self, dut, seed, model):
        self.dut = dut
        self.seed = seed + SEED_OFFSET
        self.rng = random.Random(self.seed)
        self.model = model
        self.memory = Memory(self.seed)
        self.cycle = 0
        self.written = {}
        self.errors = []
        self.stalled_offers = 0
        self.seed_port = ReadPort(self, "seed", (
            "seed_rdma_req_valid", "rdma_req_ready", "seed_rdma_req_addr", "seed_rdma_req_len", "rdma_rsp_valid",
            "seed_rdma_rsp_ready", "rdma_rsp_data", "rdma_rsp_bytes", "rdma_rsp_last", "rdma_rsp_error"))
        self.ports = [self.seed_port]
        self.jobs = []
        self.waiting = deque()
        self.job = None
        self.min_stall = 0.2
        self.min_ready = 0
        self.cancel = 0
        self.next_addr = 0x1_0000_0000 + self.rng.randrange(0, 1 << 20) * 64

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

    def place(self, size):
        """A fresh address for size bytes, at a random byte offset."""
        addr = self.next_addr + self.rng.randrange(0, 64)
        self.next_addr = (addr + size + 4095) // 64 * 64 + self.rng.choice((0, 64, 4032))
        return addr

    def seed_job(self, symbols, enc, off, k, w, **options):
        size = (len(symbols) + off + (1 if enc else 3)) // (2 if enc else 4)
        job = SeedJob(self, symbols, enc, off, k, w, self.place(size), **options)
        self.jobs.append(job)
        self.waiting.append(job)
        return job

    def apply(self):
        job = self.waiting[0] if self.waiting and self.job is None else None
        self.write("map_seed_start_valid", int(job is not None))
        if job is not None:
            for name, value in job.fields().items():
                self.write(name, value)
        self.write("map_seed_cancel", self.cancel)
        self.write("look_min_ready", self.min_ready)
        for port in self.ports:
            port.apply()

    def sample(self):
        dut = self.dut
        for port in self.ports:
            port.sample()
        if self.written.get("map_seed_start_valid") and int(dut.seed_start_ready.value):
            self.job = self.waiting.popleft()
            self.job.start_cycle = self.cycle
            self.job.requests_before = len(self.seed_port.requests)
        if self.cancel and self.job is not None and self.job.cancel_cycle is None:
            self.job.cancel_cycle = self.cycle
        if int(dut.seed_min_valid.value):
            self.take_minimizer()
        self.decide()

    def take_minimizer(self):
        dut = self.dut
        job = self.job
        end = int(dut.seed_min_end.value)
        if end and job is not None and job.end is None:
            self.expect(self.seed_port.idle(), f"read {job.number}: end beat with reads still open")
        if not self.min_ready:
            return
        self.expect(job is not None, "minimizer beat without a read")
        if job is None:
            return
        if end:
            job.end = (int(dut.seed_min_count.value), int(dut.seed_min_error.value))
            job.check()
            self.job = None
        else:
            job.minimizers.append((int(dut.seed_min_hash.value), int(dut.seed_min_pos.value),
                                   int(dut.seed_min_strand.value)))

    def decide(self):
        for port in self.ports:
            port.decide()
        self.min_ready = int(self.rng.random() >= self.min_stall)
        job = self.job
        self.cancel = int(job is not None and job.cancel_after is not None and job.cancel_cycle is None and
                          self.cycle - job.start_cycle >= job.cancel_after)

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
            assert self.cycle - start < limit, f"watchdog: no finish after {limit} cycles (seed {self.seed})"

    def idle(self):
        return self.job is None and not self.waiting and all(port.idle() for port in self.ports)

    async def drain(self, limit):
        await self.run(self.idle, limit)
        for job in self.jobs:
            self.expect(job.end is not None, f"read {job.number} never ended")
        self.finish()
