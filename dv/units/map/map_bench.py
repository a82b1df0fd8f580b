import os
import random
from collections import deque

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from cln_model import host, mapping, seq
from cln_model.defs import (DEFS, FLAG_NO_CHAIN, FLAG_TRUNCATED, FLAG_WINDOW_CLIPPED, MODE_MAP, ST_ABORTED,
                            ST_BAD_BUFFER, ST_INDEX_READ_ERR, ST_OK, ST_SEQ_READ_ERR)

HDR, SEED, BKT, POS = (DEFS["CLN_RDMA_CLI_MAP_HDR_OFS"], DEFS["CLN_RDMA_CLI_MAP_SEED_OFS"],
                       DEFS["CLN_RDMA_CLI_MAP_BKT_OFS"], DEFS["CLN_RDMA_CLI_MAP_POS_OFS"])
CLIENTS = DEFS["CLN_RDMA_MAP_CLIENTS"]
CLIENT_NAMES = {HDR: "header", SEED: "seed", BKT: "bucket", POS: "position"}
REQ_PORTS = {HDR: "map_hdr_rdma", SEED: "seed_rdma", BKT: "look_bkt_rdma", POS: "look_pos_rdma"}
NUM_TAGS = 32
JOBS = DEFS["CLN_MAP_JOBS"]
BEAT = 32
ENTRY_WAIT = 1
ENTRY_EXT = 3

# MAP_SEED moves every test to other seeds, to reproduce or widen a run
SEED_OFFSET = int(os.environ.get("MAP_SEED", "0"))

# the fields of map_ext against those of the model's extension descriptor
EXT_FIELDS = ("qaddr", "qoff", "qenc", "qrc", "qlen", "taddr", "toff", "tenc", "tlen", "raddr", "rsize", "cigar",
              "slot")


class Memory:
    """Host memory as regions placed by the testbench, with a pattern outside them."""

    def __init__(self):
        self.regions = []

    def place(self, addr, data):
        self.regions.append((addr, bytes(data)))
        return addr

    def read(self, addr, length):
        out = bytearray((addr + index) * 7 & 0xFF for index in range(length))
        for base, data in self.regions:
            low = max(addr, base)
            high = min(addr + length, base + len(data))
            if low < high:
                out[low - addr:high - addr] = data[low - base:high - base]
        return bytes(out)


class Request:
    def __init__(self, client, addr, length, cycle, owner):
        self.client = client
        self.addr = addr
        self.length = length
        self.cycle = cycle
        self.owner = owner
        self.due = None
        self.sent = 0
        self.error_from = None
        self.done = False


class Index:
    """A reference and its index in host memory, shared by the jobs of a test."""

    def __init__(self, bench, length=0, k=15, w=10, bits=12, ref_addr=None, four_bit=False, order=None,
                 reference=None):
        rng = bench.np_rng
        self.reference = seq.random_dna(rng, length) if reference is None else seq.as_symbols(reference)
        self.k, self.w, self.bits = k, w, bits
        self.four_bit = four_bit
        self.bucket_table, self.position_table = mapping.build_index(self.reference, k, w, bits, order=order)
        stored = seq.encode_4bit(self.reference) if four_bit else seq.encode_2bit(self.reference)
        self.ref_addr = bench.alloc(len(stored), near=ref_addr)
        bench.memory.place(self.ref_addr, stored)
        self.bucket_addr = bench.alloc(len(self.bucket_table), align=8)
        bench.memory.place(self.bucket_addr, self.bucket_table)
        self.pos_addr = bench.alloc(len(self.position_table), align=8)
        bench.memory.place(self.pos_addr, self.position_table)

    def header(self, **fields):
        values = dict(ref_addr=self.ref_addr, ref_len=len(self.reference), ref_enc=int(self.four_bit), k=self.k,
                      w=self.w, bits=self.bits, bucket_addr=self.bucket_addr, pos_addr=self.pos_addr,
                      repeat_limit=1000, max_gap=500, max_dist=5000, wlin=6, wlog=2, min_score=30, min_anchors=3,
                      chains=2, margin=16)
        values.update(fields)
        return mapping.IndexHeader(**values)

    def sample(self, rng, length, minus=False, edits=0, start=None):
        if start is None:
            start = rng.randrange(0, len(self.reference) - length)
        read = self.reference[start:start + length].copy()
        for _ in range(edits):
            read[rng.randrange(length)] = rng.randrange(4)
        return seq.revcomp(read) if minus else read


class MapJob:
    """One map job from intake to completion, with the model's prediction of every port it touches."""

    def __init__(self, bench, index, read, header, qenc=0, qoff=0, cigar=True, rsize=None, raddr=None, slot=0,
                 copy=0, plan=None, taddr=None):
        rng = bench.rng
        self.bench = bench
        self.number = len(bench.jobs)
        self.index = index
        self.read = seq.as_symbols(read)
        self.header = header
        self.qenc = qenc
        self.qoff = qoff & 1 if qenc else qoff
        self.cigar = cigar
        self.slot = slot
        self.copy = copy
        self.plan = plan or (lambda job, chain: (ST_OK, rng.randint(0, 400)))
        self.cookie = rng.getrandbits(64)
        stored = seq.encode_4bit(self.read, self.qoff) if qenc else seq.encode_2bit(self.read, self.qoff)
        self.qaddr = bench.alloc(len(stored) + 8)
        bench.memory.place(self.qaddr, stored)
        self.taddr = bench.alloc(64, align=rng.choice((1, 8, 64)), near=taddr)
        bench.memory.place(self.taddr, mapping.pack_header(header))
        chains = max(1, min(header.chains, 4))
        self.rsize = rsize if rsize is not None else 64 * chains + 4 * chains * rng.randint(1, 300)
        self.raddr = raddr if raddr is not None else bench.alloc(self.rsize, align=32)
        self.tag = None
        self.intake_cycle = None
        self.abort_cycle = None
        self.squash_cycle = None
        self.exts = []
        self.cpl = None
        self.cpl_cycle = None
        self.cpl_offer = None
        self.header_error = False
        self.seq_error = False
        self.index_error = False
        self.trigger = None
        self.desc = host.Descriptor(cookie=self.cookie, qaddr=self.qaddr, taddr=self.taddr, raddr=self.raddr,
                                    qlen=len(self.read), tlen=0, rsize=self.rsize, mode=MODE_MAP, cigar=cigar,
                                    slot=slot, qenc=qenc, qoff=self.qoff)
        self.predict()

    def predict(self):
        h = self.header
        width = self.bench.band_width[self.slot][self.copy]
        self.pre_status = mapping.header_status(h, width)
        self.layout = None
        self.result = None
        if self.pre_status is None:
            self.layout = mapping.map_layout(self.raddr, self.rsize, h.chains, self.cigar)
            if self.layout is None:
                self.pre_status = ST_BAD_BUFFER
        if self.pre_status is not None:
            return
        self.result = mapping.map_read(self.read, h, self.index.bucket_table, self.index.position_table)
        records, shares, words = self.layout
        self.expected_exts = []
        for number, (chain, window) in enumerate(zip(self.result.chains, self.result.windows)):
            ext = mapping.extension_descriptor(self.desc, h, chain, window, shares[number], words)
            half = int.from_bytes(mapping.chain_half(chain, window, number, words), "little")
            self.expected_exts.append((ext, records[number], half))

    @property
    def chains(self):
        return 0 if self.result is None else len(self.result.chains)

    @property
    def killed(self):
        return self.abort_cycle is not None or self.squash_cycle is not None

    @property
    def kill_counts(self):
        # the table samples a mark a cycle after it is driven and fixes the status as it offers the completion
        if not self.killed:
            return False
        kill = min(cycle for cycle in (self.abort_cycle, self.squash_cycle) if cycle is not None)
        return self.cpl_offer is None or kill <= self.cpl_offer - 2

    def expected_completion(self):
        zero = {"score": 0, "minimizers": 0, "anchors": 0, "chains": 0, "flags": 0}
        if self.kill_counts:
            return dict(zero, status=ST_ABORTED)
        if self.header_error:
            return dict(zero, status=ST_INDEX_READ_ERR)
        if self.pre_status is not None:
            return dict(zero, status=self.pre_status)
        if self.seq_error:
            return dict(zero, status=ST_SEQ_READ_ERR)
        if self.index_error:
            return dict(zero, status=ST_INDEX_READ_ERR)
        best = 0
        for ext in self.exts:
            if ext.status in mapping.MAP_STOPS:
                return dict(zero, status=ext.status)
            if ext.status == ST_OK:
                best = max(best, ext.score)
        result = self.result
        flags = 0
        if not result.chains:
            flags |= FLAG_NO_CHAIN
        if result.truncated:
            flags |= FLAG_TRUNCATED
        if any(window.clip_start or window.clip_end for window in result.windows):
            flags |= FLAG_WINDOW_CLIPPED
        return {"status": ST_OK, "score": best, "minimizers": min(len(result.minimizers), 65535),
                "anchors": len(result.anchors_arrival), "chains": len(result.chains), "flags": flags}


class Extension:
    def __init__(self, job, number, cycle):
        self.job = job
        self.number = number
        self.cycle = cycle
        self.status = None
        self.score = 0
        self.record_cycle = None
        self.done_cycle = None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed + SEED_OFFSET
        self.rng = random.Random(self.seed)
        self.np_rng = np.random.default_rng(self.seed)
        self.cycle = 0
        self.memory = Memory()
        self.next_addr = 0x10_0000
        self.jobs = []
        self.pending = deque()
        self.tags = [None] * NUM_TAGS
        self.abort = 0
        self.squash = 0
        self.failures = []
        self.band_width = [[64, 64] for _ in range(8)]

        # stalls and latencies
        self.intake_rate = 0.5
        self.req_stall = 0.2
        self.rsp_stall = 0.2
        self.latency = lambda client: self.rng.choice((2, 5, 10, self.rng.randint(1, 60)))
        self.ext_stall = 0.3
        self.ext_hold = lambda: False
        self.ext_delay = lambda: self.rng.choice((3, 10, self.rng.randint(1, 200)))
        self.cpl_stall = 0.3
        self.tbl_stall = 0.3
        self.error_fn = None

        # read clients
        self.req_ready = [0] * CLIENTS
        self.requests = [deque() for _ in range(CLIENTS)]
        self.all_requests = []
        self.rsp = None

        # profile rows, the dispatcher and the writer
        self.tbl_ready = 0
        self.tbl_due = deque()
        self.offer = None
        self.ext_ready = 0
        self.cpl_ready = 0
        self.record_reads = deque()
        self.record_check = None
        self.dones = deque()
        self.done_now = None
        self.ext_open = {}
        self.overlap_cycles = 0

    # memory

    def alloc(self, length, align=32, near=None):
        if near is not None:
            return near
        addr = -(-self.next_addr // align) * align
        self.next_addr = addr + length + 64
        return addr

    def expect(self, condition, message):
        if not condition:
            self.failures.append(f"cycle {self.cycle}: {message}")
            self.dut._log.error(message)

    # jobs

    def submit(self, job):
        self.pending.append(job)
        return job

    def find(self, tag):
        return self.tags[tag]

    def entry_of(self, job):
        states = int(self.dut.u_table.map_state_q.value)
        tags = int(self.dut.u_table.map_tag_q.value)
        for entry in range(JOBS):
            if states >> (3 * entry) & 7 and tags >> (5 * entry) & 31 == job.tag:
                return entry, states >> (3 * entry) & 7
        return None, 0

    def front_tag(self):
        ctx = self.dut.u_ctx
        if int(ctx.map_front_state_q.value) == 0:
            return None
        entry = int(ctx.map_front_entry_q.value)
        return int(self.dut.u_table.map_tag_q.value) >> (5 * entry) & 31

    def back_tag(self):
        ctx = self.dut.u_ctx
        if int(ctx.map_back_state_q.value) == 0:
            return None
        entry = int(ctx.map_back_entry_q.value)
        return int(self.dut.u_table.map_tag_q.value) >> (5 * entry) & 31

    def phase(self, job):
        """wait, header, seed, back, offer, ext, ext_wait or done, as seen at the ports and in the contexts."""
        if job.cpl is not None:
            return "done"
        if job.tag is None:
            return "pending"
        if self.back_tag() == job.tag:
            return "back"
        if self.front_tag() == job.tag:
            if any(request.owner is job and request.client == SEED for request in self.all_requests):
                return "seed"
            return "header"
        if int(self.dut.map_ext_valid.value) and int(self.dut.map_ext_tag.value) == job.tag:
            return "offer"
        entry, state = self.entry_of(job)
        if state == ENTRY_WAIT:
            return "wait"
        if state == ENTRY_EXT:
            return "ext" if job.tag in self.ext_open else "ext_wait"
        return "other"

    def kill(self, job, squash=False):
        if squash:
            job.squash_cycle = self.cycle
            self.squash |= 1 << job.tag
        else:
            job.abort_cycle = self.cycle
            self.abort |= 1 << job.tag

    # cycle

    def write(self, name, value):
        getattr(self.dut, name).value = value

    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.write("rst_n", 0)
        self.drive_idle()
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.write("rst_n", 1)
        await FallingEdge(self.dut.clk)

    def drive_idle(self):
        for name in ("disp_map_valid", "prof_map_tbl_req_ready", "prof_map_tbl_rsp_valid", "disp_tag_abort_q",
                     "disp_tag_squash_q", "rdma_req_ready", "rdma_rsp_valid", "disp_ext_ready", "wr_ext_done_valid",
                     "wr_map_cpl_ready", "rdma_rsp_data", "rdma_rsp_bytes", "rdma_rsp_last", "rdma_rsp_error",
                     "wr_rec_rd_tag", "prof_tbl_rsp_data", "wr_ext_done_tag", "wr_ext_done_status",
                     "wr_ext_done_score", "disp_map_tag", "disp_map_qaddr", "disp_map_qlen", "disp_map_qenc",
                     "disp_map_qoff", "disp_map_taddr", "disp_map_raddr", "disp_map_rsize", "disp_map_cigar",
                     "disp_map_slot", "disp_map_copy"):
            self.write(name, 0)

    def step(self):
        """At the falling edge: take the handshakes that the next rising edge completes, and drive for it."""
        dut = self.dut
        rng = self.rng
        cycle = self.cycle

        if self.front_tag() is not None and self.back_tag() is not None:
            self.overlap_cycles += 1

        # tag marks of this cycle
        for job in self.jobs:
            if job.trigger is not None and job.tag is not None and job.cpl is None:
                job.trigger(job)

        # dispatcher intake
        self.offer = None
        if self.pending and int(dut.map_ready.value) and rng.random() < self.intake_rate:
            free = [tag for tag in range(NUM_TAGS) if self.tags[tag] is None]
            if free:
                job = self.pending.popleft()
                job.tag = rng.choice(free)
                self.tags[job.tag] = job
                job.intake_cycle = cycle
                self.offer = job
        if self.offer is not None:
            job = self.offer
            values = dict(disp_map_valid=1, disp_map_tag=job.tag, disp_map_qaddr=job.qaddr,
                          disp_map_qlen=len(job.read), disp_map_qenc=job.qenc, disp_map_qoff=job.qoff,
                          disp_map_taddr=job.taddr, disp_map_raddr=job.raddr, disp_map_rsize=job.rsize,
                          disp_map_cigar=int(job.cigar), disp_map_slot=job.slot, disp_map_copy=job.copy)
            # the tag's marks follow its queue from the cycle it is taken in
            if job.trigger is not None:
                job.trigger(job)
        else:
            values = dict(disp_map_valid=0)
        for name, value in values.items():
            self.write(name, value)
        self.write("disp_tag_abort_q", self.abort)
        self.write("disp_tag_squash_q", self.squash)

        self.step_rows()
        self.step_reads()
        self.step_writer()

    def step_rows(self):
        dut = self.dut
        # handshakes complete at the coming edge with the ready driven now
        self.tbl_ready = int(self.rng.random() >= self.tbl_stall)
        self.write("prof_map_tbl_req_ready", self.tbl_ready)
        if int(dut.map_tbl_req_valid.value) and self.tbl_ready:
            slot = int(dut.map_tbl_req_slot.value)
            copy = int(dut.map_tbl_req_copy.value)
            # the row arrives three cycles after the request is accepted
            self.tbl_due.append((self.cycle + 3, slot, copy))
        if self.tbl_due and self.tbl_due[0][0] <= self.cycle:
            _, slot, copy = self.tbl_due.popleft()
            row = self.band_width[slot][copy] << DEFS["CLN_PROF_WIDTH_LSB"] | self.rng.getrandbits(16)
            row |= self.rng.getrandbits(200) << 24
            self.write("prof_map_tbl_rsp_valid", 1)
            self.write("prof_tbl_rsp_data", row)
        else:
            self.write("prof_map_tbl_rsp_valid", 0)

    def step_reads(self):
        dut = self.dut
        rng = self.rng
        # requests taken at the coming edge
        self.req_ready = [int(rng.random() >= self.req_stall) for _ in range(CLIENTS)]
        self.write("rdma_req_ready", sum(ready << client for client, ready in enumerate(self.req_ready)))
        valid = [int(getattr(dut, f"{REQ_PORTS[client]}_req_valid").value) for client in range(CLIENTS)]
        for client in range(CLIENTS):
            if valid[client] and self.req_ready[client]:
                port = REQ_PORTS[client]
                addr = int(getattr(dut, f"{port}_req_addr").value)
                length = int(getattr(dut, f"{port}_req_len").value)
                owner = self.find(self.front_tag()) if self.front_tag() is not None else None
                request = Request(client, addr, length, self.cycle, owner)
                request.due = self.cycle + self.latency(client)
                if self.error_fn is not None:
                    request.error_from = self.error_fn(request)
                self.expect(length >= 1, f"{CLIENT_NAMES[client]} read of length {length}")
                if client == HDR:
                    self.expect(length == 64, f"header read of {length} bytes")
                self.requests[client].append(request)
                self.all_requests.append(request)

        # the beat offered in the last cycle was taken, as ready was high when it was offered
        if self.rsp is not None:
            request, last = self.rsp
            request.sent += 1
            if last:
                request.done = True
                self.requests[request.client].popleft()
                self.on_read_done(request)
            self.rsp = None

        # one beat per cycle, to a client whose ready is high
        ready = [int(getattr(dut, f"{REQ_PORTS[client]}_rsp_ready").value) for client in range(CLIENTS)]
        choices = [client for client in range(CLIENTS) if self.requests[client] and ready[client]
                   and self.requests[client][0].due <= self.cycle]
        if choices and rng.random() >= self.rsp_stall:
            client = rng.choice(choices)
            request = self.requests[client][0]
            beats = -(-request.length // BEAT)
            beat = request.sent
            last = beat == beats - 1
            count = request.length - BEAT * beat if last else BEAT
            data = self.memory.read(request.addr + BEAT * beat, count).ljust(BEAT, b"\xa5")
            error = request.error_from is not None and beat >= request.error_from
            self.write("rdma_rsp_valid", 1 << client)
            self.write("rdma_rsp_data", int.from_bytes(data, "little"))
            self.write("rdma_rsp_bytes", count & 63)
            self.write("rdma_rsp_last", int(last))
            self.write("rdma_rsp_error", int(error))
            self.rsp = (request, last)
        else:
            self.write("rdma_rsp_valid", 0)
            self.write("rdma_rsp_data", self.rng.getrandbits(256))
            self.write("rdma_rsp_last", 0)
            self.write("rdma_rsp_error", 0)

    def on_read_done(self, request):
        job = request.owner
        if job is None or request.error_from is None:
            return
        if request.client == HDR:
            job.header_error = True
        elif request.client == SEED:
            job.seq_error = True
        else:
            job.index_error = True

    def step_writer(self):
        dut = self.dut
        rng = self.rng
        cycle = self.cycle

        # extension intake
        self.ext_ready = int(rng.random() >= self.ext_stall and not self.ext_hold())
        self.write("disp_ext_ready", self.ext_ready)
        if int(dut.map_ext_valid.value) and self.ext_ready:
            self.take_extension()

        # record port, data one cycle after the tag
        if self.record_check is not None:
            ext = self.record_check
            job = ext.job
            if ext.number < len(job.expected_exts):
                _, addr, half = job.expected_exts[ext.number]
                seen_addr = int(dut.map_rec_addr.value)
                seen = int(dut.map_rec_data.value)
                self.expect(seen_addr == addr, f"job {job.number} record {ext.number} at {seen_addr:#x}, "
                            f"expected {addr:#x}")
                if seen != half:
                    got = mapping.unpack_chain_half(seen.to_bytes(32, "little"))
                    want = mapping.unpack_chain_half(half.to_bytes(32, "little"))
                    diff = {name: (got[name], want[name]) for name in got if got[name] != want[name]}
                    self.expect(False, f"job {job.number} record {ext.number} (seen, expected): {diff}")
            ext.record_cycle = cycle
            self.record_check = None
        if self.record_reads and self.record_reads[0].record_due <= cycle:
            ext = self.record_reads.popleft()
            self.write("wr_rec_rd_tag", ext.job.tag)
            self.record_check = ext
            self.dones.append(ext)
        else:
            self.write("wr_rec_rd_tag", rng.randrange(NUM_TAGS))

        # extension ends, taken in the cycle offered
        if self.dones and self.dones[0].record_cycle is not None and self.dones[0].record_cycle < cycle:
            ext = self.dones.popleft()
            ext.done_cycle = cycle
            del self.ext_open[ext.job.tag]
            # the engine stops an extension whose queue was aborted or reset
            if ext.job.killed:
                ext.status, ext.score = ST_ABORTED, 0
            self.write("wr_ext_done_valid", 1)
            self.write("wr_ext_done_tag", ext.job.tag)
            self.write("wr_ext_done_status", ext.status)
            self.write("wr_ext_done_score", ext.score & 0xFFFFFFFF)
        else:
            self.write("wr_ext_done_valid", 0)
            self.write("wr_ext_done_status", rng.getrandbits(8))
            self.write("wr_ext_done_score", rng.getrandbits(32))

        # map completions
        if int(dut.map_cpl_valid.value):
            offered = self.find(int(dut.map_cpl_tag.value))
            if offered is not None and offered.cpl_offer is None:
                offered.cpl_offer = cycle
        self.cpl_ready = int(rng.random() >= self.cpl_stall)
        self.write("wr_map_cpl_ready", self.cpl_ready)
        if int(dut.map_cpl_valid.value) and self.cpl_ready:
            self.take_completion()

    def take_extension(self):
        dut = self.dut
        tag = int(dut.map_ext_tag.value)
        job = self.find(tag)
        if job is None:
            self.expect(False, f"extension under tag {tag} with no map job")
            return
        number = len(job.exts)
        ext = Extension(job, number, self.cycle)
        job.exts.append(ext)
        self.expect(tag not in self.ext_open, f"job {job.number} has two extensions in flight")
        self.ext_open[tag] = ext
        if job.killed:
            self.expect(self.cycle - min(c for c in (job.abort_cycle, job.squash_cycle) if c is not None) < 12,
                        f"job {job.number} extension {number} issued long after its kill")
        if job.result is None or number >= len(job.expected_exts):
            self.expect(False, f"job {job.number} extension {number} of {job.chains} chains")
            ext.status, ext.score = ST_OK, 0
        else:
            want = job.expected_exts[number][0]
            seen = {name: int(getattr(dut, f"map_ext_{name}").value) for name in EXT_FIELDS}
            diff = {name: (hex(seen[name]), hex(int(getattr(want, name)))) for name in EXT_FIELDS
                    if seen[name] != int(getattr(want, name))}
            self.expect(not diff, f"job {job.number} extension {number} fields (seen, expected): {diff}")
            self.expect(int(dut.map_ext_copy.value) == job.copy, f"job {job.number} extension copy")
            self.expect(all(prior.status not in mapping.MAP_STOPS for prior in job.exts[:-1]),
                        f"job {job.number} extension {number} after a stop")
            ext.status, ext.score = job.plan(job, number)
        ext.record_due = self.cycle + self.ext_delay()
        self.record_reads.append(ext)
        self.record_reads = deque(sorted(self.record_reads, key=lambda item: item.record_due))

    def take_completion(self):
        dut = self.dut
        tag = int(dut.map_cpl_tag.value)
        job = self.find(tag)
        if job is None:
            self.expect(False, f"completion under tag {tag} with no map job")
            return
        seen = {"status": int(dut.map_cpl_status.value), "score": int(dut.map_cpl_score.value),
                "minimizers": int(dut.map_cpl_minimizers.value), "anchors": int(dut.map_cpl_anchors.value),
                "chains": int(dut.map_cpl_chains.value), "flags": int(dut.map_cpl_flags.value)}
        job.cpl = seen
        job.cpl_cycle = self.cycle
        want = job.expected_completion()
        diff = {name: (seen[name], want[name]) for name in want if seen[name] != want[name]}
        self.expect(not diff, f"job {job.number} completion (seen, expected): {diff}")
        self.expect(tag not in self.ext_open, f"job {job.number} completes with an extension in flight")
        open_reads = [request for request in self.all_requests if request.owner is job and not request.done]
        self.expect(not open_reads, f"job {job.number} completes with {len(open_reads)} reads in flight")
        if not job.kill_counts and not any(ext.status in mapping.MAP_STOPS for ext in job.exts) and \
                want["status"] == 0:
            self.expect(len(job.exts) == job.chains, f"job {job.number} ran {len(job.exts)} of {job.chains} "
                        "extensions")
        self.tags[tag] = None
        self.abort &= ~(1 << tag)
        self.squash &= ~(1 << tag)

    async def run(self, until, limit):
        start = self.cycle
        while not until():
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            await FallingEdge(self.dut.clk)
            self.step()
            if self.cycle - start >= limit:
                self.failures.append(f"watchdog: no finish after {limit} cycles")
                break

    def idle(self):
        return (not self.pending and all(tag is None for tag in self.tags) and self.offer is None
                and not any(self.requests) and self.rsp is None)

    async def drain(self, limit):
        await self.run(self.idle, limit)
        # the last completion is taken at the edge after the cycle it was seen in
        for _ in range(2):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            await FallingEdge(self.dut.clk)
            self.step()
        self.expect(not int(self.dut.map_busy.value), "map_busy after every completion")
        for job in self.jobs:
            self.expect(job.cpl is not None, f"job {job.number} never completed")
        assert not self.failures, "\n".join(self.failures[:20])

    def job(self, index, read, header, **options):
        job = MapJob(self, index, read, header, **options)
        self.jobs.append(job)
        return self.submit(job)
