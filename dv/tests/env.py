import functools
import logging
import os
import random
import re
import struct
import warnings
import zlib
from collections import deque
from pathlib import Path
from types import SimpleNamespace

import cocotb
import config
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AddressSpace, AxiLiteBus, AxiLiteMaster, MemoryRegion

ROOT = Path(__file__).resolve().parents[2]

CLOCK_PERIOD_PS = 2080
BEAT_BYTES = 32
ENTRY_BYTES = 32
DESC_BYTES = 64
MEMORY_BASE = 0x4_FF80_0000
MEMORY_SIZE = 16 << 20


def parse_defs(path):
    values = {}
    pattern = re.compile(r"localparam\s+(?:\[[^\]]*\]\s*)?(CLN_\w+)\s*=\s*([^;]+);")
    for name, text in pattern.findall(path.read_text()):
        if name.startswith("CLN_HAS_"):
            continue
        text = text.strip().replace("_", "")
        sized = re.fullmatch(r"(?:\d+)?'([bdh])([0-9a-fA-F]+)", text)
        if sized:
            values[name[4:]] = int(sized.group(2), {"b": 2, "d": 10, "h": 16}[sized.group(1)])
        elif text.isdigit():
            values[name[4:]] = int(text)
    return SimpleNamespace(**values)


# cocotbext-axi still reads Event.data
warnings.filterwarnings("ignore", message="The data field will be removed")

DEFS = parse_defs(ROOT / "rtl/include/cln_defs.vh")
STATUS_NAMES = {value: name[3:] for name, value in vars(DEFS).items() if name.startswith("ST_")}


def build_defines():
    defines = {name.split("=")[0] for name in config.DEFINES}
    pending = list(config.FILELISTS)
    while pending:
        tokens = (ROOT / pending.pop()).read_text().split()
        for index, token in enumerate(tokens):
            if token == "-f" and index + 1 < len(tokens):
                pending.append(tokens[index + 1])
            elif token.startswith("+define+"):
                defines.update(name.split("=")[0] for name in token.split("+")[2:])
    return defines


def status_name(code):
    return STATUS_NAMES.get(code, f"{code:#04x}")


class TestFailure(AssertionError):
    pass


def unpack_entry(data):
    (cookie, score, qstart, qend, tstart, tend, words, status, flags, sqidx, gen, byte30,
     byte31) = struct.unpack("<QiHHHHIBBHHBB", bytes(data))
    return {
        "cookie": cookie,
        "score": score,
        "qstart": qstart,
        "qend": qend,
        "tstart": tstart,
        "tend": tend,
        "words": words,
        "status": status,
        "flags": flags,
        "sqidx": sqidx,
        "gen": gen,
        "slot": byte30 & 0x7,
        "queue": (byte30 >> 4) & 0x7,
        "engine": byte31 & 0x3,
        "phase": byte31 >> 7,
        "reserved": (byte30 & 0x88) | ((byte31 & 0x7C) << 8),
    }


class Memory:
    def __init__(self, rng, base=MEMORY_BASE, size=MEMORY_SIZE):
        self.base = base
        self.space = AddressSpace(1 << 64)
        self.region = MemoryRegion(size, mem=bytearray(rng.randbytes(size)))
        self.space.register_region(self.region, base)
        self.next = base + 4096

    @property
    def data(self):
        return self.region.mem

    def contains(self, addr, length):
        try:
            regions = self.space.find_regions(addr, length)
        except ValueError:
            return False
        return any(start <= addr and addr + length <= start + size for start, size, _, _ in regions)

    def offset(self, addr, length):
        offset = addr - self.base
        try:
            self.region.check_range(offset, length)
        except ValueError:
            raise TestFailure(f"host memory access of {length} bytes at {addr:#x} outside "
                              f"{self.base:#x}..{self.base + self.region.size:#x}") from None
        return offset

    def alloc(self, length, align=32, skew=0, guard=64):
        addr = -(-(self.next + guard) // align) * align + skew
        if not self.contains(addr, length + guard):
            raise TestFailure("host memory exhausted")
        self.next = addr + length
        return addr

    def read(self, addr, length):
        offset = self.offset(addr, length)
        return bytes(self.region[offset:offset + length])

    def write(self, addr, data):
        offset = self.offset(addr, len(data))
        self.region[offset:offset + len(data)] = data

    def fill(self, addr, length, value=0):
        self.write(addr, bytes([value]) * length)


def overlaps(ranges, lo, hi):
    return any(start < hi and lo < end for start, end, *_ in ranges)


def error_resp(ranges, lo, hi):
    # a range of (start, end) answers SLVERR, and (start, end, resp) answers resp
    for bounds in ranges:
        if bounds[0] < hi and lo < bounds[1]:
            return bounds[2] if len(bounds) > 2 else DEFS.RESP_SLVERR
    return 0


class ReadBurst:
    __slots__ = ("ident", "addr", "beats", "sent", "ready", "first")

    def __init__(self, ident, addr, beats, ready):
        self.ident = ident
        self.addr = addr
        self.beats = beats
        self.sent = 0
        self.ready = ready
        self.first = addr & ~(BEAT_BYTES - 1)


class WriteBurst:
    __slots__ = ("addr", "beats", "data", "aw_cycle", "first_cycle", "resp", "ready", "entries", "b_cycle")

    def __init__(self, addr, beats, cycle):
        self.addr = addr
        self.beats = beats
        self.data = []
        self.aw_cycle = cycle
        self.first_cycle = cycle
        self.resp = 0
        self.ready = 0
        self.entries = []
        self.b_cycle = None

    def byte_ranges(self):
        ranges = []
        first = self.addr & ~(BEAT_BYTES - 1)
        for beat, (_, strobe) in enumerate(self.data):
            for lane in range(BEAT_BYTES):
                if strobe >> lane & 1:
                    addr = first + BEAT_BYTES * beat + lane
                    if ranges and ranges[-1][1] == addr:
                        ranges[-1][1] = addr + 1
                    else:
                        ranges.append([addr, addr + 1])
        return ranges


class MemoryPort:
    OUTPUTS = ("arready", "rvalid", "rid", "rdata", "rresp", "rlast", "awready", "wready", "bvalid",
               "bid", "bresp")
    INPUTS = ("arvalid", "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache", "arprot",
              "rready", "awvalid", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache",
              "awprot", "wvalid", "wdata", "wstrb", "wlast", "bready")

    def __init__(self, env, read_latency, write_latency, backpressure, reorder, jitter, interleave):
        self.env = env
        self.memory = env.memory
        self.rng = random.Random(env.rng.getrandbits(32))
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.backpressure = backpressure
        self.reorder = reorder
        self.jitter = jitter
        self.interleave = interleave
        self.read_errors = []
        self.write_errors = []
        self.read_error_hits = 0
        self.forbidden = []
        self.reads_issued = 0
        self.writes_issued = 0
        self.first_request = None
        self.write_hook = None
        self.response_hook = None
        self.handles = {name: getattr(env.dut, f"m_axi_{name}") for name in self.OUTPUTS + self.INPUTS}
        self.driven = {}
        for name in self.OUTPUTS:
            self.driven[name] = 0
            self.handles[name].value = 0
        self.clear()

    def clear(self):
        self.reads = []
        self.read_current = None
        self.read_ids = set()
        self.r_beat = None
        self.aw_pending = deque()
        self.w_beats = deque()
        self.writes = deque()
        self.b_burst = None
        self.ar_stalled = None
        self.aw_stalled = None
        self.w_stalled = None

    def idle(self):
        return not (self.reads or self.aw_pending or self.w_beats or self.writes or self.b_burst)

    def summary(self):
        writes = len(self.aw_pending) + len(self.writes)
        return (f"{len(self.reads)} reads and {writes} writes open on m_axi, {self.reads_issued} reads and "
                f"{self.writes_issued} writes in all")

    def drive(self, name, value):
        if self.driven[name] != value:
            self.driven[name] = value
            self.handles[name].value = value

    def sample(self, name):
        return int(self.handles[name].value)

    def stall(self):
        return self.backpressure and self.rng.random() < self.backpressure

    def step(self, cycle, in_reset):
        if in_reset:
            for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
                if cycle > 1 and self.sample(name):
                    self.env.fail(f"m_axi_{name} high during reset")
            self.clear()
            for name in ("arready", "rvalid", "awready", "wready", "bvalid"):
                self.drive(name, 0)
            return

        self.step_read_address(cycle)
        self.step_read_data(cycle)
        self.step_write_address(cycle)
        self.step_write_data(cycle)
        self.step_write_response(cycle)

    # read address
    def step_read_address(self, cycle):
        valid = self.sample("arvalid")
        if valid and self.first_request is None:
            self.first_request = cycle
        if self.ar_stalled is not None and not valid:
            self.env.fail("m_axi_arvalid dropped before arready")
        if valid and self.driven["arready"]:
            payload = self.read_ar()
            if self.ar_stalled is not None and payload != self.ar_stalled:
                self.env.fail("m_axi_ar payload changed while stalled")
            self.ar_stalled = None
            self.accept_read(cycle, payload)
        elif valid and self.ar_stalled is None:
            self.ar_stalled = self.read_ar()
        self.drive("arready", 0 if self.stall() else 1)

    def read_ar(self):
        return tuple(self.sample(name) for name in ("arid", "araddr", "arlen", "arsize", "arburst",
                                                     "arlock", "arcache", "arprot"))

    def accept_read(self, cycle, payload):
        ident, addr, length, size, burst, lock, cache, prot = payload
        fail = self.env.fail
        if (size, burst, lock, cache, prot) != (5, 1, 0, 3, 0):
            fail(f"read burst attributes size {size} burst {burst} lock {lock} cache {cache} prot {prot}")
        if length > 3:
            fail(f"read burst of {length + 1} beats at {addr:#x}")
        first = addr & ~(BEAT_BYTES - 1)
        last = first + BEAT_BYTES * (length + 1) - 1
        if first >> 7 != last >> 7:
            fail(f"read burst {addr:#x} of {length + 1} beats crosses a 128-byte boundary")
        if ident in self.read_ids:
            fail(f"arid {ident} reused while outstanding")
        if len(self.read_ids) >= 32:
            fail("more than 32 reads outstanding")
        if not self.memory.contains(first, last + 1 - first):
            fail(f"read outside host memory at {addr:#x}")
        if overlaps(self.forbidden, first, last + 1):
            fail(f"read of {first:#x}..{last + 1:#x} touches data no descriptor may read")
        self.read_ids.add(ident)
        self.reads_issued += 1
        ready = cycle + self.read_latency + (self.rng.randrange(self.jitter + 1) if self.jitter else 0)
        self.reads.append(ReadBurst(ident, addr, length + 1, ready))

    # read data
    def step_read_data(self, cycle):
        if self.driven["rvalid"]:
            if not self.sample("rready"):
                return
            burst = self.r_beat
            burst.sent += 1
            if burst.sent == burst.beats:
                self.reads.remove(burst)
                self.read_ids.discard(burst.ident)
                self.read_current = None
            self.r_beat = None

        burst = self.pick_read(cycle)
        if burst is None:
            self.drive("rvalid", 0)
            return
        addr = burst.first + BEAT_BYTES * burst.sent
        data = self.memory.read(addr, BEAT_BYTES)
        resp = error_resp(self.read_errors, addr, addr + BEAT_BYTES)
        if resp:
            self.read_error_hits += 1
        self.r_beat = burst
        self.read_current = burst
        self.drive("rid", burst.ident)
        self.handles["rdata"].value = int.from_bytes(data, "little")
        self.drive("rresp", resp)
        self.drive("rlast", int(burst.sent == burst.beats - 1))
        self.drive("rvalid", 1)

    def pick_read(self, cycle):
        if self.stall():
            return None
        if self.read_current is not None and not self.interleave:
            return self.read_current
        ready = [burst for burst in self.reads if burst.ready <= cycle]
        if not ready:
            return None
        return self.rng.choice(ready) if self.reorder else ready[0]

    # write address
    def step_write_address(self, cycle):
        valid = self.sample("awvalid")
        if valid and self.first_request is None:
            self.first_request = cycle
        if self.aw_stalled is not None and not valid:
            self.env.fail("m_axi_awvalid dropped before awready")
        if valid and self.driven["awready"]:
            payload = self.read_aw()
            if self.aw_stalled is not None and payload != self.aw_stalled:
                self.env.fail("m_axi_aw payload changed while stalled")
            self.aw_stalled = None
            self.accept_write(cycle, payload)
        elif valid and self.aw_stalled is None:
            self.aw_stalled = self.read_aw()
        self.drive("awready", 0 if self.stall() else 1)

    def read_aw(self):
        return tuple(self.sample(name) for name in ("awid", "awaddr", "awlen", "awsize", "awburst",
                                                     "awlock", "awcache", "awprot"))

    def accept_write(self, cycle, payload):
        ident, addr, length, size, burst, lock, cache, prot = payload
        fail = self.env.fail
        if (ident, size, burst, lock, cache, prot) != (0, 5, 1, 0, 3, 0):
            fail(f"write burst attributes id {ident} size {size} burst {burst} lock {lock} cache {cache} "
                 f"prot {prot}")
        first = addr & ~(BEAT_BYTES - 1)
        last = first + BEAT_BYTES * (length + 1) - 1
        if first >> 12 != last >> 12:
            fail(f"write burst {addr:#x} of {length + 1} beats crosses a 4 KB boundary")
        self.writes_issued += 1
        self.aw_pending.append(WriteBurst(addr, length + 1, cycle))
        self.assemble(cycle)

    # write data
    def step_write_data(self, cycle):
        valid = self.sample("wvalid")
        if self.w_stalled is not None and not valid:
            self.env.fail("m_axi_wvalid dropped before wready")
        if valid and self.driven["wready"]:
            payload = (self.sample("wdata"), self.sample("wstrb"), self.sample("wlast"))
            if self.w_stalled is not None and payload != self.w_stalled:
                self.env.fail("m_axi_w payload changed while stalled")
            self.w_stalled = None
            self.w_beats.append(payload + (cycle,))
            self.assemble(cycle)
        elif valid and self.w_stalled is None:
            self.w_stalled = (self.sample("wdata"), self.sample("wstrb"), self.sample("wlast"))
        self.drive("wready", 0 if self.stall() else 1)

    def assemble(self, cycle):
        while self.aw_pending and len(self.w_beats) >= self.aw_pending[0].beats:
            burst = self.aw_pending.popleft()
            beats = [self.w_beats.popleft() for _ in range(burst.beats)]
            burst.first_cycle = min(burst.aw_cycle, beats[0][3])
            for index, (data, strobe, last, _) in enumerate(beats):
                if last != (index == burst.beats - 1):
                    self.env.fail(f"wlast {last} on beat {index} of a {burst.beats}-beat write to "
                                  f"{burst.addr:#x}")
                burst.data.append((data, strobe))
            self.complete_write(cycle, burst)

    def complete_write(self, cycle, burst):
        first = burst.addr & ~(BEAT_BYTES - 1)
        ranges = burst.byte_ranges()
        for lo, hi in ranges:
            if lo < burst.addr:
                self.env.fail(f"write strobes below the burst address {burst.addr:#x}")
            if not self.memory.contains(lo, hi - lo):
                self.env.fail(f"write outside host memory at {lo:#x}")
            burst.resp = burst.resp or error_resp(self.write_errors, lo, hi)
        if self.write_hook:
            self.write_hook(burst)
        if not burst.resp:
            raw = b"".join(data.to_bytes(BEAT_BYTES, "little") for data, _ in burst.data)
            for lo, hi in ranges:
                self.memory.write(lo, raw[lo - first:hi - first])
        burst.ready = cycle + self.write_latency
        self.writes.append(burst)

    # write response
    def step_write_response(self, cycle):
        if self.driven["bvalid"]:
            if not self.sample("bready"):
                return
            burst = self.b_burst
            self.b_burst = None
            burst.b_cycle = cycle
            if self.response_hook:
                self.response_hook(burst)
        if self.writes and self.writes[0].ready <= cycle and not self.stall():
            self.b_burst = self.writes.popleft()
            self.drive("bid", 0)
            self.drive("bresp", self.b_burst.resp)
            self.drive("bvalid", 1)
        else:
            self.drive("bvalid", 0)


class LiteWatch:
    def __init__(self, dut):
        self.handles = {name: getattr(dut, f"s_axil_{name}") for name in (
            "awvalid", "awready", "awaddr", "wvalid", "wready", "wdata", "arvalid", "arready", "araddr")}
        self.writes = []
        self.reads = []
        self.first_arvalid = None
        self.aw = None
        self.w = None

    def step(self, cycle):
        value = self.handles
        if int(value["awvalid"].value) and int(value["awready"].value):
            self.aw = int(value["awaddr"].value)
        if int(value["wvalid"].value) and int(value["wready"].value):
            self.w = int(value["wdata"].value)
        if self.aw is not None and self.w is not None:
            self.writes.append((cycle, self.aw, self.w))
            self.aw = self.w = None
        arvalid = int(value["arvalid"].value)
        if arvalid and self.first_arvalid is None:
            self.first_arvalid = cycle
        if arvalid and int(value["arready"].value):
            self.reads.append((cycle, int(value["araddr"].value)))


class Env:
    def __init__(self, dut, name, seed, cycles, read_latency=100, write_latency=100, backpressure=0.1,
                 reorder=True, jitter=16, interleave=False):
        self.dut = dut
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        self.deadline = cycles
        self.in_reset = True
        self.reset_release = None
        self.memory = Memory(self.rng)
        self.port = MemoryPort(self, read_latency, write_latency, backpressure, reorder, jitter,
                               interleave)
        self.lite = None
        self.irq_cycles = []
        self.watch_irq = False
        self.error = None
        self.summaries = [self.port.summary]
        self.num_engines = config.PARAMETERS.get("NUM_ENGINES", 4)
        self.num_cells = config.PARAMETERS.get("NUM_CELLS", 64)
        defines = build_defines()
        self.build = {"traceback": "CLN_NO_TRACEBACK" not in defines,
                      "protein": "CLN_NO_PROTEIN" not in defines,
                      "adaptive": "CLN_NO_ADAPTIVE" not in defines,
                      "engines": self.num_engines, "cells": self.num_cells}

    def fail(self, message):
        text = f"{message} (cycle {self.cycle}, test {self.name}, seed {self.seed})"
        if self.error is None:
            self.error = text
        raise TestFailure(text)

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    async def cycles(self, count=1):
        await ClockCycles(self.dut.clk, count)

    def start_task(self, coroutine):
        return cocotb.start_soon(coroutine)

    def watch_lite(self):
        self.lite = LiteWatch(self.dut)
        return self.lite

    async def start(self):
        dut = self.dut

        dut.rst_n.value = 0
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=getattr(config, "CLOCK_START_HIGH", True))
        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        cocotb.start_soon(self.tick())
        await self.reset()

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        self.in_reset = True
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await self.cycles(4)

    async def tick(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            self.cycle += 1
            released = int(dut.rst_n.value)
            if released and self.in_reset:
                self.reset_release = self.cycle
            self.in_reset = not released
            # flops start random and the reset edge never reaches an internal reset that starts low,
            # so outputs are checked from the second cycle of the power-up reset
            if self.in_reset and self.cycle > 1:
                for name in ("irq", "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
                             "s_axil_rvalid"):
                    if int(getattr(dut, name).value):
                        self.fail(f"{name} high during reset")
            self.port.step(self.cycle, self.in_reset)
            if self.lite:
                self.lite.step(self.cycle)
            if self.watch_irq and int(dut.irq.value):
                self.irq_cycles.append(self.cycle)
            if self.cycle > self.deadline:
                state = "; ".join(summary() for summary in self.summaries)
                self.fail(f"watchdog expired after {self.deadline} cycles with {state}")


def seed_for(name):
    base = int(os.environ.get("CLN_SEED", "1"))
    return (zlib.crc32(name.encode()) ^ base * 0x9E3779B1) & 0xFFFFFFFF


def testcase(cycles=200_000, **options):
    def wrap(body):
        @functools.wraps(body)
        async def run(dut):
            seed = seed_for(body.__name__)
            env = Env(dut, body.__name__, seed, cycles, **options)
            dut._log.info("%s seed %d", body.__name__, seed)
            try:
                await env.start()
                await body(env)
            except BaseException:
                dut._log.error("%s failed, seed %d, cycle %d", body.__name__, seed, env.cycle)
                if env.error:
                    dut._log.error("%s", env.error)
                raise
        return cocotb.test()(run)
    return wrap
