import sys
import struct

import numpy as np
from cocotb.triggers import Event

from env import DEFS, DESC_BYTES, ENTRY_BYTES, ROOT, TestFailure, status_name, unpack_entry

sys.path.insert(0, str(ROOT / "dv/model"))

from cln_model import align as model_align  # noqa: E402
from cln_model import checks as model_checks  # noqa: E402
from cln_model import host as model_host  # noqa: E402
from cln_model import profile as model_profile  # noqa: E402
from cln_model import seq as model_seq  # noqa: E402

GLOBAL = DEFS.MODE_GLOBAL
SEMI = DEFS.MODE_SEMI
LOCAL = DEFS.MODE_LOCAL
IUPAC = (1, 2, 4, 8)
N_CODES = tuple(code for code in range(16) if code not in IUPAC)
GO = 1 << DEFS.PCMD_GO
PROFILE_RESULTS = {value: name[5:] for name, value in vars(DEFS).items() if name.startswith("PRES_")}
FIELDS = ("cookie", "score", "qstart", "qend", "tstart", "tend", "words", "status", "flags", "sqidx",
          "gen", "slot", "queue")


def random_dna(rng, length, n_rate=0.0):
    return [4 if n_rate and rng.random() < n_rate else rng.randrange(4) for _ in range(length)]


def mutate(rng, symbols, rate=0.05, alphabet=4):
    out = []
    for symbol in symbols:
        roll = rng.random()
        if roll < rate / 3:
            continue
        if roll < 2 * rate / 3:
            out += [rng.randrange(alphabet), symbol]
        elif roll < rate:
            out.append(rng.randrange(alphabet))
        else:
            out.append(symbol)
    return out or [rng.randrange(alphabet)]


def qreg(queue, offset):
    return DEFS.REG_QUEUE_BASE + DEFS.REG_QUEUE_STRIDE * queue + offset


def dna_profile(match=2, mismatch=-4, gap_open=4, gap_extend=2, **options):
    return model_profile.dna_profile(match, mismatch, gap_open, gap_extend, **options)


def race_logic_profile(**options):
    return model_profile.race_logic_profile(**options)


def profile_image(profile):
    # the flag and the second piece's bytes as the profile image table places them
    image = profile.to_image()
    two_piece = bool(getattr(profile, "two_piece", False))
    seen = (image[3] >> DEFS.PROF_FLAG_TWO_PIECE & 1, image[DEFS.PROF_IMG_GO2_BYTE], image[DEFS.PROF_IMG_GE2_BYTE])
    if two_piece and seen != (1, profile.gap_open2, profile.gap_extend2) or not two_piece and seen[0]:
        raise TestFailure(f"profile image holds flag {seen[0]} and second piece {seen[1]}, {seen[2]} for a "
                          f"{'two' if two_piece else 'single'}-piece profile")
    return image


class Region:
    def __init__(self, lo, hi):
        self.lo = lo
        self.hi = hi
        self.bursts = []


class Queue:
    def __init__(self, index, sq_base, sq_log2, cq_base, cq_log2):
        self.index = index
        self.sq_base = sq_base
        self.sq_size = 1 << sq_log2
        self.cq_base = cq_base
        self.cq_size = 1 << cq_log2
        self.tail = 0
        self.rung = 0
        self.sq_head = 0
        self.written = 0
        self.consumed = 0
        self.released = 0
        self.head_batch = 1
        self.head_delay = 0
        self.jobs = {}
        self.pending = 0
        self.failed = set()
        self.arrived = Event()
        self.consumer = None
        self.ring = Region(cq_base, cq_base + ENTRY_BYTES * self.cq_size)

    def phase(self, count):
        return (count // self.cq_size + 1) & 1


class Job:
    def __init__(self, host, queue, packed, fields):
        self.host = host
        self.queue = queue
        self.packed = packed
        self.index = None
        self.gen_start = 0
        self.entry = None
        self.entry_cycle = None
        self.region = None
        self.desc_error = False
        self.query_errors = None
        self.target_errors = None
        self.accept = ()
        self.done = Event()
        self.submit_cycle = None
        self.complete_cycle = None
        self.blocks = []
        self.squashed = False
        self.writes_allowed = True
        self.buffer = None
        self.__dict__.update(fields)

    @property
    def descriptor(self):
        packed = self.packed
        return struct.pack("<QQQQIIII", packed["cookie"], packed["qaddr"], packed["taddr"], packed["raddr"],
                           packed["qlen"] & 0xFFFFFFFF, packed["tlen"] & 0xFFFFFFFF,
                           packed["rsize"] & 0xFFFFFFFF, packed["control"] & 0xFFFFFFFF) + packed["tail"]

    @property
    def cookie(self):
        return self.packed["cookie"]

    def patch(self, **fields):
        self.packed.update(fields)
        self.__dict__.update({name: value for name, value in fields.items() if name in ("qaddr", "taddr")})

    def model_descriptor(self):
        return model_host.unpack_descriptor(self.descriptor)

    def check_status(self):
        if self.desc_error:
            return DEFS.ST_DESC_READ_ERR
        status = model_host.check_descriptor(self.model_descriptor(), self.host.active_gen, self.host.build)
        return DEFS.ST_OK if status is None else status

    def outcome(self, gen):
        return self.host.expect_job(self, gen)

    def expected(self, gen, status=None):
        if self.desc_error:
            return {"cookie": 0, "score": 0, "qstart": 0, "qend": 0, "tstart": 0, "tend": 0, "words": 0,
                    "status": DEFS.ST_DESC_READ_ERR, "flags": 0, "sqidx": self.index, "gen": 0, "slot": 0,
                    "queue": self.queue}
        if self.check_status() != DEFS.ST_OK:
            return self.host.expect_job(self, None).completion
        completion = dict(self.outcome(gen).completion)
        if status is not None:
            completion.update(score=0, qstart=0, qend=0, tstart=0, tend=0, words=0, flags=0, status=status)
            if status == DEFS.ST_ABORTED:
                completion["gen"] = gen
        return completion


class Host:
    def __init__(self, env):
        self.env = env
        self.memory = env.memory
        self.rng = env.rng
        self.axil = env.axil
        self.tasks = []
        self.queues = {}
        self.profiles = {}
        self.active_gen = [0] * DEFS.NUM_SLOTS
        self.gen_history = [[0] for _ in range(DEFS.NUM_SLOTS)]
        self.commits = {}
        self.pending = 0
        self.idle = Event()
        self.idle.set()
        self.cookies = set()
        self.completed = []
        self.cells = 0
        self.cells_known = True
        self.model_cache = {}
        self.build = env.build
        env.port.write_hook = self.on_write
        env.port.response_hook = self.on_response
        env.summaries.append(self.summary)
        self.regions = []

    # registers
    async def read(self, offset):
        response = await self.axil.read(offset, 4)
        self.env.check(response.resp == 0, f"s_axil read of {offset:#05x} answered {response.resp}")
        return int.from_bytes(response.data, "little")

    async def write(self, offset, value):
        response = await self.axil.write(offset, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        self.env.check(response.resp == 0, f"s_axil write of {offset:#05x} answered {response.resp}")

    async def write_bytes(self, offset, data):
        response = await self.axil.write(offset, data)
        self.env.check(response.resp == 0, f"s_axil write of {offset:#05x} answered {response.resp}")

    async def read_queue(self, queue, offset):
        return await self.read(qreg(queue, offset))

    async def write_queue(self, queue, offset, value):
        await self.write(qreg(queue, offset), value)

    async def poll(self, offset, done, interval=16):
        while True:
            value = await self.read(offset)
            if done(value):
                return value
            if interval:
                await self.env.cycles(interval)

    # queues
    async def setup_queue(self, index, sq_log2=4, cq_log2=4, weight=1, coal=0, enable=True,
                          head_batch=1, head_delay=0):
        rng = self.rng
        sq_base = self.memory.alloc(DESC_BYTES << sq_log2, align=DESC_BYTES * rng.choice((1, 2, 64)))
        cq_base = self.memory.alloc(ENTRY_BYTES << cq_log2, align=ENTRY_BYTES * rng.choice((1, 3, 128)))
        self.memory.fill(cq_base, ENTRY_BYTES << cq_log2)
        queue = Queue(index, sq_base, sq_log2, cq_base, cq_log2)
        queue.head_batch = max(1, min(head_batch, (queue.cq_size - 1) // 2))
        queue.head_delay = head_delay
        self.queues[index] = queue

        await self.write_queue(index, DEFS.QREG_SQ_BASE_LO, sq_base)
        await self.write_queue(index, DEFS.QREG_SQ_BASE_HI, sq_base >> 32)
        await self.write_queue(index, DEFS.QREG_CQ_BASE_LO, cq_base)
        await self.write_queue(index, DEFS.QREG_CQ_BASE_HI, cq_base >> 32)
        await self.write_queue(index, DEFS.QREG_SIZE, sq_log2 | cq_log2 << 8)
        await self.write_queue(index, DEFS.QREG_COAL, coal)
        await self.set_ctrl(index, enable=enable, weight=weight)
        queue.consumer = self.spawn(self.consume(queue))
        return queue

    async def set_ctrl(self, index, enable=True, drain=False, weight=1, abort=False, reset=False):
        value = (int(enable) << DEFS.QCTRL_ENABLE | int(drain) << DEFS.QCTRL_DRAIN
                 | int(abort) << DEFS.QCTRL_ABORT | int(reset) << DEFS.QCTRL_RESET
                 | (weight & 0xFF) << DEFS.QCTRL_WEIGHT_LSB)
        await self.write_queue(index, DEFS.QREG_CTRL, value)

    async def queue_status(self, index):
        return await self.read_queue(index, DEFS.QREG_STATUS)

    async def wait_status_clear(self, index, bit, interval=16):
        await self.poll(qreg(index, DEFS.QREG_STATUS), lambda value: not value >> bit & 1, interval=interval)

    async def abort_queue(self, index, weight=1):
        await self.set_ctrl(index, enable=True, abort=True, weight=weight)
        await self.wait_status_clear(index, DEFS.QSTAT_ABORT_BUSY)

    async def reset_queue(self, index, weight=1, interval=16):
        queue = self.queues[index]
        queue.consumer.cancel()
        await self.axil.wait()
        await self.set_ctrl(index, enable=False, reset=True, weight=weight)
        await self.wait_status_clear(index, DEFS.QSTAT_RESET_BUSY, interval=interval)

        squashed = [job for jobs in queue.jobs.values() for job in jobs]
        for job in squashed:
            if job.region is not None:
                self.regions.remove(job.region)
                job.region = None
            job.squashed = True
            job.done.set()
        self.pending -= len(squashed)
        if not self.pending:
            self.idle.set()
        queue.jobs = {}
        queue.pending = 0
        queue.tail = queue.rung = queue.sq_head = queue.written = queue.consumed = queue.released = 0
        queue.failed = set()
        self.memory.fill(queue.cq_base, ENTRY_BYTES * queue.cq_size)
        expectations = ((DEFS.QREG_SQ_TAIL, 0), (DEFS.QREG_SQ_HEAD, 0), (DEFS.QREG_CQ_HEAD, 0),
                        (DEFS.QREG_CQ_TAIL, 1 << 31), (DEFS.QREG_CTRL, weight << DEFS.QCTRL_WEIGHT_LSB))
        for offset, expected in expectations:
            seen = await self.read_queue(index, offset)
            self.env.check(seen == expected, f"queue {index} register {offset:#04x} reads {seen:#x} after "
                           "a queue reset")
        status = await self.queue_status(index)
        self.env.check(status == 1 << DEFS.QSTAT_IDLE, f"queue {index} STATUS reads {status:#x} after a "
                       "queue reset")
        queue.consumer = self.spawn(self.consume(queue))
        return squashed

    async def park(self, mask):
        await self.write(DEFS.REG_ENG_PARK, mask)
        if mask:
            await self.poll(DEFS.REG_ENG_STATUS, lambda value: value & mask == mask)

    def spawn(self, coroutine):
        task = self.env.start_task(coroutine)
        self.tasks.append(task)
        return task

    def summary(self):
        parts = [f"{self.pending} jobs outstanding"]
        for queue in self.queues.values():
            if queue.pending:
                parts.append(f"queue {queue.index} with {queue.pending} pending, tail {queue.tail}, "
                             f"{queue.written} entries written and {queue.consumed} consumed")
        return ", ".join(parts)

    def stop(self):
        for task in self.tasks:
            if not task.done():
                task.cancel()
        self.tasks = []
        self.env.port.write_hook = None
        self.env.port.response_hook = None
        self.env.summaries.remove(self.summary)

    # profiles
    def activate(self, slot, gen, profile):
        self.active_gen[slot] = gen
        self.gen_history[slot].append(gen)
        self.profiles[(slot, gen)] = profile

    async def start_commit(self, slot, profile, skew=0):
        image = profile_image(profile)
        addr = self.memory.alloc(len(image), align=64, skew=skew)
        self.memory.write(addr, image)
        await self.write(DEFS.REG_PROF_ADDR_LO, addr)
        await self.write(DEFS.REG_PROF_ADDR_HI, addr >> 32)
        # a job bound after the swap pins the new generation and may complete before the result is read
        gen = self.active_gen[slot] % 0xFFFF + 1
        self.profiles[(slot, gen)] = profile
        self.commits[slot] = (gen, [])
        await self.write(DEFS.REG_PROF_CMD, GO | slot)
        return addr

    async def wait_commit(self, interval=16):
        status = await self.poll(DEFS.REG_PROF_STATUS, lambda value: not value & 1, interval=interval)
        result, slot, gen = (status >> 4) & 0xF, (status >> 8) & 0x7, status >> 16
        if slot in self.commits:
            expected, early = self.commits.pop(slot)
            if early and (result != DEFS.PRES_DONE or gen != expected):
                name = PROFILE_RESULTS.get(result, str(result))
                self.env.fail(f"cookie {early[0].cookie:#x} pinned generation {expected} of slot {slot}, but "
                              f"the commit ended {name} with generation {gen}")
        return result, slot, gen

    async def commit(self, slot, profile, expect=None, skew=0):
        if expect is None:
            expect = model_profile.check_profile(profile, self.env.num_cells)
        await self.start_commit(slot, profile, skew=skew)
        result, result_slot, gen = await self.wait_commit()
        name = PROFILE_RESULTS.get(result, str(result))
        self.env.check(name == expect and result_slot == slot,
                       f"commit to slot {slot} ended {name} on slot {result_slot}, expected {expect}")
        if name == "DONE":
            expected_gen = self.active_gen[slot] % 0xFFFF + 1
            self.env.check(gen == expected_gen, f"commit to slot {slot} made generation {gen} active, "
                           f"expected {expected_gen}")
            self.activate(slot, gen, profile)
        slot_reg = await self.read(DEFS.REG_PROF_SLOT + 4 * slot)
        self.env.check(slot_reg & 0xFFFF == self.active_gen[slot],
                       f"PROF_SLOT[{slot}] reads {slot_reg:#x}, active generation {self.active_gen[slot]}")
        return gen

    # sequences
    def pack(self, symbols, encoding, offset):
        rng = self.rng
        if encoding == "protein":
            return bytes(symbol | rng.randrange(8) << 5 for symbol in symbols)
        if encoding == "2bit":
            if max(symbols, default=0) > 3:
                raise TestFailure("two-bit encoding holds A, C, G and T only")
            fields = [rng.randrange(4) for _ in range(offset)] + symbols
            fields += [rng.randrange(4) for _ in range(-len(fields) % 4)]
            data = bytes(fields[index] << 6 | fields[index + 1] << 4 | fields[index + 2] << 2
                         | fields[index + 3] for index in range(0, len(fields), 4))
            decoded = model_seq.decode_2bit(data, len(symbols), offset)
        else:
            codes = [IUPAC[symbol] if symbol < 4 else rng.choice(N_CODES) for symbol in symbols]
            fields = [rng.randrange(16) for _ in range(offset)] + codes
            fields += [rng.randrange(16) for _ in range(len(fields) % 2)]
            data = bytes(fields[index] << 4 | fields[index + 1] for index in range(0, len(fields), 2))
            decoded = model_seq.decode_4bit(data, len(symbols), offset)
        if [int(symbol) for symbol in decoded] != symbols:
            raise TestFailure(f"{encoding} packing disagrees with the model decoder")
        return data

    def place(self, symbols, encoding, offset=0, skew=None, isolate=False):
        data = self.pack([int(symbol) for symbol in symbols], encoding, offset)
        skew = self.rng.randrange(32) if skew is None else skew
        if isolate:
            span = -(-(len(data) + skew) // 128) * 128
            block = self.memory.alloc(span, align=128)
            addr = block + skew
            self.last_block = (block, block + span)
        else:
            addr = self.memory.alloc(len(data), align=32, skew=skew)
        self.memory.write(addr, data)
        return addr, len(data)

    def forbid(self, job):
        self.env.port.forbidden.extend(job.blocks)

    def job(self, queue, query, target, slot=0, mode=GLOBAL, cigar=False, protein=False, qrc=False,
            qenc=None, tenc=None, qoff=None, toff=None, qskew=None, tskew=None, raddr=None, rsize=None,
            qlen=None, tlen=None, ctrl=0, cookie=None, place=True, isolate=False, like=None):
        rng = self.rng
        if like is not None:
            qrc, qenc, tenc, qoff, toff = like.qrc, like.qenc, like.tenc, like.qoff, like.toff
            place = False
        query = [int(symbol) for symbol in query]
        target = [int(symbol) for symbol in target]

        def pick_encoding(symbols, encoding):
            if protein:
                return 0
            if encoding is None:
                encoding = 1 if max(symbols, default=0) > 3 else rng.randrange(2)
            return encoding

        qenc = pick_encoding(query, qenc)
        tenc = pick_encoding(target, tenc)
        if qoff is None:
            qoff = 0 if protein else rng.randrange(2 if qenc else 4)
        if toff is None:
            toff = 0 if protein else rng.randrange(2 if tenc else 4)

        stored = [int(symbol) for symbol in model_seq.revcomp(query)] if qrc and not protein else query
        names = ("2bit", "4bit")
        qaddr = taddr = 0
        qbytes = tbytes = 0
        blocks = []
        if place:
            qaddr, qbytes = self.place(stored, "protein" if protein else names[qenc], qoff, qskew, isolate)
            if isolate:
                blocks.append(self.last_block)
            taddr, tbytes = self.place(target, "protein" if protein else names[tenc], toff, tskew, isolate)
            if isolate:
                blocks.append(self.last_block)

        if like is not None:
            qaddr, taddr, qbytes, tbytes = like.qaddr, like.taddr, like.qbytes, like.tbytes

        if raddr is None:
            if cigar:
                rsize = 4 * (len(query) + len(target) + 2) if rsize is None else rsize
                raddr = self.memory.alloc(max(rsize, 4), align=4)
            else:
                raddr = rng.choice((0, self.memory.base, rng.getrandbits(64) & ~3))
        rsize = rng.getrandbits(16) if rsize is None else rsize
        while cookie is None or cookie in self.cookies or cookie == 0:
            cookie = rng.getrandbits(64)
        self.cookies.add(cookie)

        qlen = len(query) if qlen is None else qlen
        tlen = len(target) if tlen is None else tlen
        control = (mode | int(protein) << DEFS.CTRL_PROTEIN | int(cigar) << DEFS.CTRL_CIGAR
                   | slot << DEFS.CTRL_SLOT_LSB | int(qrc) << DEFS.CTRL_QRC | qenc << DEFS.CTRL_QENC
                   | tenc << DEFS.CTRL_TENC | qoff << DEFS.CTRL_QOFF_LSB | toff << DEFS.CTRL_TOFF_LSB
                   | ctrl)
        # four-bit offsets use bit 16 only, so the bit above carries junk
        if qenc and not protein:
            control |= rng.randrange(2) << DEFS.CTRL_QOFF_LSB + 1
        if tenc and not protein:
            control |= rng.randrange(2) << DEFS.CTRL_TOFF_LSB + 1
        packed = {"cookie": cookie, "qaddr": qaddr, "taddr": taddr, "raddr": raddr, "qlen": qlen,
                  "tlen": tlen, "rsize": rsize, "control": control,
                  "tail": rng.randbytes(DESC_BYTES - 48)}
        return Job(self, queue, packed, {
            "query": query, "target": target, "slot": slot, "mode": mode, "cigar": cigar,
            "protein": protein, "qrc": qrc, "raddr": raddr, "rsize": rsize, "qaddr": qaddr,
            "taddr": taddr, "qbytes": qbytes, "tbytes": tbytes, "qenc": qenc, "tenc": tenc,
            "qoff": qoff, "toff": toff, "blocks": blocks})

    def mark_error(self, job, side, byte):
        # marks are per stored symbol
        length = len(job.query if side == "query" else job.target)
        four_bit = (job.qenc if side == "query" else job.tenc) == 1
        offset = job.qoff if side == "query" else job.toff
        positions = model_seq.symbol_bytes(length, four_bit=four_bit, offset=offset, protein=job.protein)
        marks = np.asarray(positions) == byte
        if side == "query":
            job.query_errors = marks
        else:
            job.target_errors = marks

    def expect_job(self, job, gen):
        errors = job.query_errors is not None or job.target_errors is not None
        desc = job.model_descriptor()
        key = (desc.qaddr, desc.taddr, desc.qlen, desc.tlen, desc.mode, desc.protein, desc.cigar, desc.slot,
               desc.qrc, desc.qenc, desc.tenc, desc.qoff & (1 if desc.qenc else 3),
               desc.toff & (1 if desc.tenc else 3), desc.raddr % 4, desc.rsize // 4 if desc.cigar else 0, gen)
        if errors or key not in self.model_cache:
            query = self.stored(desc.qaddr, model_host.stored_bytes(desc, "query"))
            target = self.stored(desc.taddr, model_host.stored_bytes(desc, "target"))
            profile = self.profiles.get((job.slot, gen))
            generation = list(self.active_gen) if gen is None else gen
            outcome = model_host.expected_job(desc, profile, generation, 0, 0, query, target,
                                              build=self.build, query_errors=job.query_errors,
                                              target_errors=job.target_errors, num_cells=self.env.num_cells)
            if desc.cigar and outcome.result is not None:
                desc.cigar = False
                plain = model_host.expected_job(desc, profile, generation, 0, 0, query, target,
                                                build=self.build, query_errors=job.query_errors,
                                                target_errors=job.target_errors, num_cells=self.env.num_cells)
                self.check_twin_model(job, outcome, plain)
            if errors:
                return self.personalize(outcome, job)
            self.model_cache[key] = outcome
        return self.personalize(self.model_cache[key], job)

    def stored(self, addr, length):
        # a rejected descriptor may point outside host memory, and the model reads no sequence for it
        return self.memory.read(addr, length) if self.memory.contains(addr, length) else b""

    def check_twin_model(self, job, traced, plain):
        # a CIGAR job reports what the job without CIGAR reports, except the start of a local job
        wrong = []
        for name in ("score", "qstart", "qend", "tstart", "tend", "status", "flags"):
            seen, expected = traced.completion[name], plain.completion[name]
            if name == "status" and seen == DEFS.ST_CIGAR_OVERFLOW:
                seen = DEFS.ST_OK
            if name in ("qstart", "tstart") and job.mode == LOCAL:
                continue
            if seen != expected:
                wrong.append(f"{name} {seen} (score only {expected})")
        if traced.cells != plain.cells:
            wrong.append(f"cells {traced.cells} (score only {plain.cells})")
        if wrong:
            self.env.fail(f"model: cookie {job.cookie:#x} {self.describe(job)} with CIGAR differs from the "
                          "job without CIGAR: " + ", ".join(wrong))

    def personalize(self, outcome, job):
        completion = dict(outcome.completion, cookie=job.cookie, sqidx=job.index & 0xFFFF, queue=job.queue)
        return model_host.Expected(completion, outcome.cigar_words, outcome.cells, outcome.result)

    # submission
    async def submit(self, job, doorbell=True):
        queue = self.queues[job.queue]
        while (queue.tail + 1) % queue.sq_size == queue.sq_head:
            if queue.rung != queue.tail:
                await self.doorbell(queue.index)
            queue.sq_head = await self.read_queue(queue.index, DEFS.QREG_SQ_HEAD) & 0xFFFF
            if (queue.tail + 1) % queue.sq_size == queue.sq_head:
                await self.env.cycles(32)

        job.index = queue.tail
        job.gen_start = len(self.gen_history[job.slot]) - 1
        job.submit_cycle = self.env.cycle
        self.memory.write(queue.sq_base + DESC_BYTES * job.index, job.descriptor)
        queue.jobs.setdefault(job.index, []).append(job)
        queue.pending += 1
        self.pending += 1
        self.idle.clear()
        if job.cigar and job.writes_allowed and job.rsize >= 4 and job.raddr % 4 == 0:
            job.region = Region(job.raddr, job.raddr + 4 * (job.rsize // 4))
            self.regions.append(job.region)
        queue.tail = (queue.tail + 1) % queue.sq_size
        if doorbell:
            await self.doorbell(job.queue)
        return job

    async def doorbell(self, index):
        queue = self.queues[index]
        queue.rung = queue.tail
        await self.write_queue(index, DEFS.QREG_SQ_TAIL, queue.tail)

    async def run(self, jobs, batch=1):
        for start in range(0, len(jobs), batch):
            group = jobs[start:start + batch]
            for job in group:
                await self.submit(job, doorbell=False)
            await self.doorbell(group[0].queue)

    async def wait_idle(self):
        while self.pending:
            self.idle.clear()
            await self.idle.wait()

    async def wait_jobs(self, jobs):
        for job in jobs:
            await job.done.wait()

    # write monitor
    def owner(self, lo, hi):
        for queue in self.queues.values():
            if queue.ring.lo <= lo and hi <= queue.ring.hi:
                return queue
        for region in self.regions:
            if region.lo <= lo and hi <= region.hi:
                return region
        return None

    def on_write(self, burst):
        fail = self.env.fail
        first = burst.addr & ~31
        raw = b"".join(data.to_bytes(32, "little") for data, _ in burst.data)
        for lo, hi in burst.byte_ranges():
            owner = self.owner(lo, hi)
            if owner is None:
                fail(f"write to {lo:#x}..{hi:#x} outside every completion ring and open result buffer")
            if isinstance(owner, Region):
                if lo % 4 or hi % 4:
                    fail(f"result write {lo:#x}..{hi:#x} is not made of whole words")
                owner.bursts.append(burst)
                continue
            queue = owner
            if (lo - queue.cq_base) % ENTRY_BYTES or (hi - lo) % ENTRY_BYTES:
                fail(f"partial completion entry write {lo:#x}..{hi:#x} on queue {queue.index}")
            for addr in range(lo, hi, ENTRY_BYTES):
                slot = (addr - queue.cq_base) // ENTRY_BYTES
                expected_slot = queue.written % queue.cq_size
                if slot != expected_slot:
                    fail(f"queue {queue.index} completion written to slot {slot}, expected slot "
                         f"{expected_slot}")
                held = queue.written + 1 - queue.released
                if held > queue.cq_size - 1:
                    fail(f"queue {queue.index} completion ring holds {held} entries, at most "
                         f"{queue.cq_size - 1} allowed")
                entry = unpack_entry(raw[addr - first:addr - first + ENTRY_BYTES])
                if entry["phase"] != queue.phase(queue.written):
                    fail(f"queue {queue.index} slot {slot} written with phase {entry['phase']}")
                job = self.match(queue, entry)
                if job is not None:
                    job.entry_cycle = burst.first_cycle
                    self.close_region(job, burst)
                burst.entries.append((queue, entry))
                if burst.resp:
                    # the entry never lands, so the host skips its slot
                    queue.failed.add(queue.written)
                    self.complete(queue, entry)
                queue.written += 1

    def match(self, queue, entry):
        candidates = queue.jobs.get(entry["sqidx"], [])
        job = next((job for job in candidates if job.cookie == entry["cookie"]), None)
        if job is None and entry["status"] == DEFS.ST_DESC_READ_ERR:
            job = next((job for job in candidates if job.desc_error), None)
        return job

    def close_region(self, job, burst):
        region = job.region
        if region is None:
            return
        for result_burst in region.bursts:
            if result_burst.b_cycle is None or result_burst.b_cycle >= burst.first_cycle:
                self.env.fail(f"completion of cookie {job.cookie:#x} written before its CIGAR write to "
                              f"{result_burst.addr:#x} was answered")
        self.regions.remove(region)
        job.region = None
        job.buffer = region

    def on_response(self, burst):
        for queue, _ in burst.entries:
            queue.arrived.set()

    # completion
    async def consume(self, queue):
        while True:
            await queue.arrived.wait()
            queue.arrived.clear()
            while True:
                if queue.consumed in queue.failed:
                    queue.consumed += 1
                    continue
                slot = queue.consumed % queue.cq_size
                data = self.memory.read(queue.cq_base + ENTRY_BYTES * slot, ENTRY_BYTES)
                if data[31] >> 7 != queue.phase(queue.consumed):
                    break
                self.complete(queue, unpack_entry(data))
                queue.consumed += 1
            if queue.consumed - queue.released >= queue.head_batch or not queue.pending:
                if queue.head_delay:
                    await self.env.cycles(self.rng.randrange(queue.head_delay))
                queue.released = queue.consumed
                await self.write_queue(queue.index, DEFS.QREG_CQ_HEAD, queue.consumed % queue.cq_size)

    def complete(self, queue, entry):
        env = self.env
        job = self.match(queue, entry)
        if job is None:
            env.fail(f"queue {queue.index} completion {entry_text(entry)} matches no outstanding "
                     "descriptor")
        queue.jobs[entry["sqidx"]].remove(job)
        job.entry = entry
        job.complete_cycle = env.cycle

        gens = self.gen_history[job.slot][job.gen_start:]
        unpinned = entry["gen"] == 0 and (job.check_status() != DEFS.ST_OK
                                          or entry["status"] in (DEFS.ST_ABORTED,) + job.accept)
        pinned = list(gens)
        if job.slot in self.commits:
            pending, early = self.commits[job.slot]
            pinned.append(pending)
            if entry["gen"] == pending and pending not in gens:
                early.append(job)
        if entry["gen"] not in pinned and not unpinned:
            env.fail(f"cookie {job.cookie:#x} pinned generation {entry['gen']}, expected one of {pinned}")
        gen = entry["gen"] if entry["gen"] in pinned else gens[-1]
        expected = job.expected(gen)
        wrong = differences(entry, expected)
        for status in job.accept:
            if wrong and entry["status"] == status:
                expected = job.expected(entry["gen"], status)
                wrong = differences(entry, expected)
        engine_free = job.check_status() != DEFS.ST_OK
        if engine_free and entry["engine"] != 0:
            wrong.append(f"engine {entry['engine']} (expected 0)")
        if entry["engine"] >= env.num_engines:
            wrong.append(f"engine {entry['engine']} out of range")
        if entry["reserved"]:
            wrong.append(f"reserved bits {entry['reserved']:#x}")
        if wrong:
            env.fail(f"queue {queue.index} index {entry['sqidx']} cookie {job.cookie:#x} "
                     f"{self.describe(job)}: " + ", ".join(wrong))
        if job.cigar:
            self.check_buffer(job, gen)

        counted = (DEFS.ST_OK, DEFS.ST_BELOW_MIN, DEFS.ST_CIGAR_OVERFLOW, DEFS.ST_UNSUPPORTED)
        if entry["status"] in counted:
            self.cells += job.outcome(gen).cells
        elif not engine_free:
            self.cells_known = False
        queue.pending -= 1
        self.pending -= 1
        self.completed.append(job)
        job.done.set()
        if not self.pending:
            self.idle.set()

    def check_buffer(self, job, gen):
        entry = job.entry
        status = entry["status"]
        region = job.buffer
        bursts = region.bursts if region is not None else []
        written = [(lo, hi) for burst in bursts for lo, hi in burst.byte_ranges()
                   if lo < region.hi and region.lo < hi]
        if status in (DEFS.ST_OK, DEFS.ST_CIGAR_OVERFLOW):
            words = job.outcome(gen).cigar_words
            placed = model_host.cigar_placement(job.raddr, job.rsize, words)
            lowest = placed[0][0] if placed else job.raddr + 4 * (job.rsize // 4)
            stray = [(lo, hi) for lo, hi in written if lo < lowest]
            if stray:
                self.env.fail(f"cookie {job.cookie:#x} wrote {stray[0][0]:#x}..{stray[0][1]:#x} below its "
                              f"CIGAR, which starts at {lowest:#x}")
            seen = [struct.unpack("<I", self.memory.read(addr, 4))[0] for addr, _ in placed]
            expected = [word for _, word in placed]
            if seen != expected:
                self.env.fail(f"cookie {job.cookie:#x} {self.describe(job)} {status_name(status)} buffer holds "
                              f"{cigar_text(seen)} from {lowest:#x}, expected {cigar_text(expected)}")
            # an overflow leaves only the tail in the buffer, so the model's CIGAR is rescored instead
            self.rescore(job, gen, seen if status == DEFS.ST_OK else words)
        elif status == DEFS.ST_WRITE_ERR:
            failed = [burst.b_cycle for burst in bursts if burst.resp and burst.b_cycle is not None]
            if not failed:
                self.env.fail(f"cookie {job.cookie:#x} completed WRITE_ERR without an erroring CIGAR write")
            late = [burst for burst in bursts if burst.aw_cycle > min(failed)]
            if late:
                self.env.fail(f"cookie {job.cookie:#x} wrote {late[0].addr:#x} after its CIGAR write error")
        elif status not in (DEFS.ST_ABORTED,) + job.accept and written:
            self.env.fail(f"cookie {job.cookie:#x} completed {status_name(status)} but wrote "
                          f"{written[0][0]:#x}..{written[0][1]:#x} of its buffer")

    def rescore(self, job, gen, words):
        entry = job.entry
        cigar = [(word & 15, word >> 4) for word in words]
        clipped = entry["flags"] >> DEFS.FLAG_CLIPPED & 1
        mode = LOCAL if clipped else job.mode
        if job.mode == LOCAL and entry["score"] == 0:
            if cigar:
                self.env.fail(f"cookie {job.cookie:#x} local score 0 with CIGAR {cigar_text(words)}")
            return
        try:
            profile = self.profiles[(job.slot, gen)]
            score, qend, tend = model_checks.rescore_cigar(job.query, job.target, profile, cigar,
                                                           entry["qstart"], entry["tstart"], mode)
        except ValueError as error:
            self.env.fail(f"cookie {job.cookie:#x} CIGAR {cigar_text(words)} does not fit its spans: {error}")
        if (score, qend, tend) != (entry["score"], entry["qend"], entry["tend"]):
            self.env.fail(f"cookie {job.cookie:#x} CIGAR rescores to {score} ending ({qend}, {tend}), the "
                          f"completion gives {entry['score']} ending ({entry['qend']}, {entry['tend']})")

    def describe(self, job):
        return (f"({len(job.query)}x{len(job.target)} mode {job.mode} cigar {int(job.cigar)} slot "
                f"{job.slot})")

    async def read_cells(self):
        low = await self.read(DEFS.REG_CELLS_LO)
        high = await self.read(DEFS.REG_CELLS_HI)
        return high << 32 | low

    async def check_cells(self):
        seen = await self.read_cells()
        if self.cells_known:
            self.env.check(seen == self.cells, f"CELLS reads {seen}, the model counts {self.cells}")
        return seen

    async def finish(self):
        await self.wait_idle()
        statuses = {}
        for job in self.completed:
            name = status_name(job.entry["status"])
            statuses[name] = statuses.get(name, 0) + 1
        self.env.log.info("%d completions checked %s, %d cell updates", len(self.completed), statuses,
                          self.cells)
        for queue in self.queues.values():
            leftover = [job for jobs in queue.jobs.values() for job in jobs]
            self.env.check(not leftover, f"queue {queue.index} still holds {len(leftover)} jobs")
        await self.env.cycles(self.env.port.write_latency + 64)
        self.env.check(self.env.port.idle(), "m_axi still busy after every job completed")


def differences(entry, expected):
    def text(name, value):
        if name == "status":
            return status_name(value)
        return f"{value:#x}" if name == "cookie" else str(value)
    return [f"{name} {text(name, entry[name])} (expected {text(name, expected[name])})" for name in FIELDS
            if name in expected and entry[name] != expected[name]]


def entry_text(entry):
    return (f"cookie {entry['cookie']:#x} status {status_name(entry['status'])} score {entry['score']} "
            f"index {entry['sqidx']}")


def cigar_text(words):
    return "".join(f"{word >> 4}{'MID?'[min(word & 15, 3)]}" for word in words)
