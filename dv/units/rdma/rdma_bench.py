import os
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

NUM_CLIENTS = 6
ADDR_W = 64
LEN_W = 20
BEAT = 32
LINE = 128
SLOTS = 32
CLIENT_SLOTS = 8
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
ERROR_PATTERN = 0xFF

# RDMA_SEED moves every test to other seeds, to reproduce or widen a run
SEED_OFFSET = int(os.environ.get("RDMA_SEED", "0"))


class Memory:
    """Sparse byte memory, 4 KB pages filled with random bytes on first touch."""

    PAGE = 4096

    def __init__(self, seed):
        self.rng = random.Random(seed ^ 0x5EED)
        self.pages = {}

    def page(self, number):
        if number not in self.pages:
            self.pages[number] = self.rng.randbytes(self.PAGE)
        return self.pages[number]

    def read(self, addr, length):
        out = bytearray()
        while length:
            number, offset = divmod(addr, self.PAGE)
            take = min(length, self.PAGE - offset)
            out += self.page(number)[offset:offset + take]
            addr += take
            length -= take
        return bytes(out)


def expected_beats(memory, error_beats, addr, length):
    """Response beats of one request: (data, bytes, last, error)."""
    data = bytearray(memory.read(addr, length))
    for index in range(addr // BEAT, (addr + length - 1) // BEAT + 1):
        if index in error_beats:
            low = max(index * BEAT, addr) - addr
            high = min((index + 1) * BEAT, addr + length) - addr
            for k in range(low, high):
                data[k] ^= ERROR_PATTERN
    beats = []
    failed = False
    for start in range(0, length, BEAT):
        chunk = data[start:start + BEAT]
        first_index = (addr + start) // BEAT
        last_index = (addr + start + len(chunk) - 1) // BEAT
        failed = failed or any(i in error_beats for i in range(first_index, last_index + 1))
        beats.append((int.from_bytes(chunk, "little"), len(chunk), start + BEAT >= length, failed))
    return beats


class Burst:
    def __init__(self, ident, addr, beats, ready_at):
        self.ident = ident
        self.addr = addr
        self.beats = beats
        self.ready_at = ready_at
        self.sent = 0


class AxiReadSlave:
    """AXI4 read slave that answers bursts in any order across IDs."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.ar_stall = 0.1
        self.r_gap = 0.1
        self.interleave = True
        self.in_order = False
        self.latency = self.default_latency
        self.error_beats = set()
        self.bursts_seen = []
        self.ar_cycles = []
        self.r_cycles = []
        self.max_outstanding = 0
        self.ar_run = 0
        self.max_ar_run = 0
        self.clear()

    def default_latency(self):
        roll = self.rng.random()
        if roll < 0.05:
            return 200
        if roll < 0.3:
            return self.rng.randint(10, 60)
        return self.rng.randint(0, 10)

    def clear(self):
        self.bursts = []
        self.in_flight = {}
        self.ar_ready = False
        self.r_beat = None

    def accept(self, ident, addr, length, size, burst, lock, cache, prot):
        seed = self.bench.seed
        beats = length + 1
        assert size == 5, f"arsize {size} (seed {seed})"
        assert burst == 1, f"arburst {burst} (seed {seed})"
        assert lock == 0 and cache == 0b0011 and prot == 0, f"ar attributes (seed {seed})"
        assert addr % BEAT == 0, f"araddr {addr:#x} not beat aligned (seed {seed})"
        assert length <= 3, f"arlen {length} (seed {seed})"
        assert addr % LINE + beats * BEAT <= LINE, f"burst {addr:#x}+{beats} crosses 128 B (seed {seed})"
        assert addr // Memory.PAGE == (addr + beats * BEAT - 1) // Memory.PAGE, f"burst {addr:#x} crosses 4 KB (seed {seed})"
        assert ident not in self.in_flight, f"arid {ident} reused while in flight (seed {seed})"
        burst_record = Burst(ident, addr, beats, self.bench.cycle + self.latency())
        self.in_flight[ident] = burst_record
        self.bursts.append(burst_record)
        self.bursts_seen.append((addr, beats))
        self.ar_cycles.append(self.bench.cycle)
        assert len(self.in_flight) <= SLOTS, f"{len(self.in_flight)} bursts in flight (seed {seed})"
        self.max_outstanding = max(self.max_outstanding, len(self.in_flight))

    def sample(self, dut):
        fired = False
        if self.ar_ready and int(dut.m_axi_arvalid.value):
            fired = True
            self.accept(
                int(dut.m_axi_arid.value),
                int(dut.m_axi_araddr.value),
                int(dut.m_axi_arlen.value),
                int(dut.m_axi_arsize.value),
                int(dut.m_axi_arburst.value),
                int(dut.m_axi_arlock.value),
                int(dut.m_axi_arcache.value),
                int(dut.m_axi_arprot.value),
            )
        self.ar_run = self.ar_run + 1 if fired else 0
        self.max_ar_run = max(self.max_ar_run, self.ar_run)
        if self.r_beat is not None and int(dut.m_axi_rready.value):
            burst_record = self.r_beat[0]
            burst_record.sent += 1
            self.r_cycles.append(self.bench.cycle)
            if burst_record.sent == burst_record.beats:
                self.bursts.remove(burst_record)
                del self.in_flight[burst_record.ident]
            self.r_beat = None

    def decide(self):
        self.ar_ready = self.rng.random() >= self.ar_stall
        if self.r_beat is not None or self.rng.random() < self.r_gap:
            return
        now = self.bench.cycle
        ready = [b for b in self.bursts if b.ready_at <= now]
        if not ready:
            return
        if not self.interleave:
            started = [b for b in ready if b.sent]
            ready = started or ready
        burst_record = ready[0] if self.in_order else self.rng.choice(ready)
        addr = burst_record.addr + burst_record.sent * BEAT
        data = int.from_bytes(self.bench.memory.read(addr, BEAT), "little")
        resp = RESP_OKAY
        if addr // BEAT in self.error_beats:
            data ^= int.from_bytes(bytes([ERROR_PATTERN]) * BEAT, "little")
            resp = self.rng.choice((RESP_SLVERR, RESP_DECERR))
        last = burst_record.sent + 1 == burst_record.beats
        self.r_beat = (burst_record, data, resp, last)

    def drive(self):
        if self.r_beat is None:
            return {"m_axi_rvalid": 0}
        burst_record, data, resp, last = self.r_beat
        return {
            "m_axi_rvalid": 1,
            "m_axi_rid": burst_record.ident,
            "m_axi_rdata": data,
            "m_axi_rresp": resp,
            "m_axi_rlast": int(last),
        }


class Client:
    def __init__(self, bench, index):
        self.bench = bench
        self.index = index
        self.rng = bench.rng
        self.gap = 0.2
        self.ready_rate = 0.8
        self.stall_rate = 0.0
        self.stall_left = 0
        self.stalled = False
        self.clear()

    def clear(self):
        self.requests = deque()
        self.current = None
        self.expected = deque()
        self.ready = False
        self.beats = 0
        self.completed = 0
        self.accepted_at = []

    def idle(self):
        return not self.requests and self.current is None and not self.expected

    def sample_request(self, req_ready):
        if self.current is not None and req_ready:
            addr, length = self.current
            bench = self.bench
            self.expected.extend(expected_beats(bench.memory, bench.slave.error_beats, addr, length))
            self.accepted_at.append(bench.cycle)
            self.current = None

    def check_beat(self, data, count, last, error):
        seed = self.bench.seed
        assert self.expected, f"client {self.index}: unexpected beat (seed {seed})"
        want_data, want_count, want_last, want_error = self.expected.popleft()
        mask = (1 << (8 * want_count)) - 1
        where = f"client {self.index} cycle {self.bench.cycle} (seed {seed})"
        assert count == want_count, f"{where}: bytes {count}, expected {want_count}"
        assert last == want_last, f"{where}: last {last}, expected {want_last}"
        assert error == want_error, f"{where}: error {error}, expected {want_error}"
        assert data & mask == want_data, f"{where}: data {data & mask:#x}, expected {want_data:#x}"
        self.beats += 1
        if last:
            self.completed += 1

    def decide(self):
        if self.current is None and self.requests and self.rng.random() >= self.gap:
            self.current = self.requests.popleft()
        if self.stall_left:
            self.stall_left -= 1
        elif self.rng.random() < self.stall_rate:
            self.stall_left = self.rng.randint(50, 300)
        self.ready = not self.stalled and not self.stall_left and self.rng.random() < self.ready_rate


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        seed += SEED_OFFSET
        self.seed = seed
        self.rng = random.Random(seed)
        self.memory = Memory(seed)
        self.cycle = 0
        self.in_reset = True
        self.slave = AxiReadSlave(self)
        self.clients = [Client(self, i) for i in range(NUM_CLIENTS)]
        self.written = {}
        self.rsp_cycles = []
        dut._log.info(f"seed {seed}")

    def write(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.write("rst_n", 0)
        self.apply()
        await self.reset(5)

    def apply(self):
        valid = addr = length = ready = 0
        for client in self.clients:
            if client.current is not None and not self.in_reset:
                valid |= 1 << client.index
                addr |= client.current[0] << (ADDR_W * client.index)
                length |= client.current[1] << (LEN_W * client.index)
            if client.ready and not self.in_reset:
                ready |= 1 << client.index
        self.write("rdma_req_valid", valid)
        self.write("rdma_req_addr", addr)
        self.write("rdma_req_len", length)
        self.write("rdma_rsp_ready", ready)
        self.write("m_axi_arready", int(self.slave.ar_ready and not self.in_reset))
        drive = self.slave.drive() if not self.in_reset else {"m_axi_rvalid": 0}
        for name, value in drive.items():
            self.write(name, value)

    def sample(self):
        dut = self.dut
        seed = self.seed
        if self.in_reset:
            quiet = (int(dut.m_axi_arvalid.value) == 0 and int(dut.m_axi_rready.value) == 0
                     and int(dut.rdma_req_ready.value) == 0 and int(dut.rdma_rsp_valid.value) == 0)
            assert quiet, f"output active during reset, cycle {self.cycle} (seed {seed})"
            return
        self.slave.sample(dut)
        req_ready = int(dut.rdma_req_ready.value)
        for client in self.clients:
            client.sample_request(req_ready >> client.index & 1)
        rsp_valid = int(dut.rdma_rsp_valid.value)
        if rsp_valid:
            assert rsp_valid & (rsp_valid - 1) == 0, f"rsp_valid {rsp_valid:#x} (seed {seed})"
            index = rsp_valid.bit_length() - 1
            client = self.clients[index]
            assert client.ready, f"client {index} offered a beat while not ready (seed {seed})"
            client.check_beat(
                int(dut.rdma_rsp_data.value),
                int(dut.rdma_rsp_bytes.value),
                bool(int(dut.rdma_rsp_last.value)),
                bool(int(dut.rdma_rsp_error.value)),
            )
            self.rsp_cycles.append((self.cycle, index))
        self.slave.decide()
        for client in self.clients:
            client.decide()

    async def run(self, until, limit):
        start = self.cycle
        while True:
            await RisingEdge(self.dut.clk)
            if self.in_reset:
                self.in_reset = False
                self.write("rst_n", 1)
            self.apply()
            self.cycle += 1
            await FallingEdge(self.dut.clk)
            self.sample()
            if until():
                return
            assert self.cycle - start < limit, f"watchdog: no finish after {limit} cycles (seed {self.seed})"

    async def reset(self, cycles):
        await RisingEdge(self.dut.clk)
        self.in_reset = True
        self.write("rst_n", 0)
        self.slave.clear()
        for client in self.clients:
            client.clear()
        self.apply()
        self.cycle += 1
        for count in range(cycles):
            await FallingEdge(self.dut.clk)
            self.sample()
            if count + 1 < cycles:
                await RisingEdge(self.dut.clk)
                self.cycle += 1
        self.slave.decide()
        for client in self.clients:
            client.decide()

    def idle(self):
        return all(client.idle() for client in self.clients) and not self.slave.bursts

    async def drain(self, limit):
        await self.run(self.idle, limit)
