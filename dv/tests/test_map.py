import struct
from dataclasses import replace

import numpy as np
from cocotb.triggers import RisingEdge

from driver import (LOCAL, SEMI, Host, Job, Region, cigar_text, differences, dna_profile, model_checks, model_seq,
                    mutate, qreg, random_dna)
from env import BEAT_BYTES, DEFS, DESC_BYTES, overlaps, status_name, testcase, unpack_entry

from cln_model import mapping as model_map

MAP = DEFS.MODE_MAP
REC = DEFS.MAP_REC_BYTES
HDR = DEFS.MAP_HDR_BYTES
ANCHORS = DEFS.MAP_ANCHORS
BASE_HEADER = {"k": 15, "w": 10, "bits": 14, "repeat_limit": 64, "max_gap": 64, "max_dist": 400, "wlin": 10,
               "wlog": 1, "min_score": 40, "min_anchors": 3, "chains": 2, "margin": 16}
DESC_CHECKS = (DEFS.ST_BAD_MODE, DEFS.ST_BAD_LENGTH, DEFS.ST_BAD_PROFILE, DEFS.ST_BAD_BUFFER, DEFS.ST_UNSUPPORTED,
               DEFS.ST_DESC_READ_ERR)
# map statuses reached before any extension is issued, so nothing of the result buffer is written
BEFORE_EXTENSIONS = (DEFS.ST_INDEX_READ_ERR, DEFS.ST_BAD_INDEX, DEFS.ST_BAD_BUFFER)
ENDS_MAP = (DEFS.ST_SEQ_READ_ERR, DEFS.ST_WRITE_ERR, DEFS.ST_UNSUPPORTED, DEFS.ST_ABORTED)
# symbols either side of a read's true span within which its first chain counts as placed there
LOCUS_SLACK = 64


def span_lines(addr, length):
    return set(range(addr & ~(BEAT_BYTES - 1), addr + length, BEAT_BYTES))


def unpack_record(data):
    (ws, tlen, qoff, r0, q0, q1, r1, score, anchors, flags, index,
     words) = struct.unpack("<IHHIHHIiHBBI", bytes(data[:32]))
    return {"ws": ws, "tlen": tlen, "qoff": qoff, "r0": r0, "q0": q0, "q1": q1, "r1": r1, "score": score,
            "anchors": anchors, "flags": flags, "index": index, "share": words,
            "result": unpack_entry(bytes(data[32:64]))}


def record_text(record):
    result = record["result"]
    return (f"chain {record['index']} strand {record['flags'] & 1} r {record['r0']}..{record['r1']} q "
            f"{record['q0']}..{record['q1']} score {record['score']} window {record['ws']}+{record['tlen']} qoff "
            f"{record['qoff']}, extension {status_name(result['status'])} score {result['score']}")


def strand_read(read, minus):
    return [int(symbol) for symbol in model_seq.revcomp(read)] if minus else list(read)


def window(record, qlen, margin, ref_len):
    ws0 = record["r0"] - record["q0"] - margin
    we0 = record["r1"] + (qlen - 1 - record["q1"]) + margin
    ws = max(ws0, 0)
    qoff = max(0, record["q0"] - record["r0"]) if ws0 < 0 else 0
    we = min(we0, ref_len - 1, ws + DEFS.MAP_WINDOW_MAX - 1)
    return ws, we - ws + 1, qoff, int(ws0 < 0), int(we < we0)


class Read:
    def __init__(self, symbols, minus=False, start=None, end=None):
        self.symbols = [int(symbol) for symbol in symbols]
        self.minus = minus
        self.start = start
        self.end = end


def sample_read(rng, reference, length, rate=0.02, minus=None, start=None):
    start = rng.randrange(len(reference) - length) if start is None else start
    piece = mutate(rng, reference[start:start + length], rate) if rate else reference[start:start + length]
    minus = rng.random() < 0.5 if minus is None else minus
    return Read(strand_read(piece, minus), minus, start, start + length)


def make_reference(rng, length, copies=()):
    # copies of (segment length, count) placed apart from each other, with the start of every copy
    reference = random_dna(rng, length)
    starts = []
    for segment_length, count in copies:
        segment = random_dna(rng, segment_length)
        spacing = length // (count + 1)
        starts.append([])
        for copy in range(count):
            at = spacing * (copy + 1) - segment_length // 2 + rng.randrange(-spacing // 8, spacing // 8 + 1)
            reference[at:at + segment_length] = segment
            starts[-1].append(at)
    return reference, starts


class Index:
    def __init__(self, host, reference, enc=None, skews=None, **fields):
        rng = host.rng
        memory = host.memory
        self.host = host
        self.reference = [int(symbol) for symbol in reference]
        values = dict(BASE_HEADER, **fields)
        self.enc = (1 if max(self.reference) > 3 else rng.randrange(2)) if enc is None else enc
        data = host.pack(self.reference, ("2bit", "4bit")[self.enc], 0)
        ref_addr = memory.alloc(len(data), align=32, skew=rng.randrange(32))
        memory.write(ref_addr, data)
        self.ref_bytes = (ref_addr, ref_addr + len(data))

        array = np.asarray(self.reference, dtype=np.uint8)
        self.buckets, self.positions = model_map.build_index(array, values["k"], values["w"], values["bits"])
        self.buckets = bytes(self.buckets)
        self.positions = bytes(self.positions)
        if skews is None:
            bucket_addr = memory.alloc(len(self.buckets), align=8 * rng.choice((1, 4, 16)))
        else:
            bucket_addr = memory.alloc(len(self.buckets), align=128, skew=skews[0])
        memory.write(bucket_addr, self.buckets)
        if skews is None:
            pos_addr = memory.alloc(max(len(self.positions), 8), align=8 * rng.choice((1, 4, 16)))
        else:
            pos_addr = memory.alloc(max(len(self.positions), 8), align=128, skew=skews[1])
        memory.write(pos_addr, self.positions)
        self.tables = ((bucket_addr, bucket_addr + len(self.buckets)),
                       (pos_addr, pos_addr + max(len(self.positions), 8)))
        self.header = model_map.IndexHeader(ref_addr=ref_addr, ref_len=len(self.reference), ref_enc=self.enc,
                                            bucket_addr=bucket_addr, pos_addr=pos_addr, **values)
        self.header_addr = self.place_header(skew=None if skews is None else skews[2])

    def place_header(self, header=None, isolate=False, skew=None):
        memory = self.host.memory
        rng = self.host.rng
        data = bytearray(model_map.pack_header(self.header if header is None else header))
        # the reserved bytes are ignored
        data[46:HDR] = rng.randbytes(HDR - 46)
        if skew is not None:
            addr = memory.alloc(HDR, align=128, skew=skew)
        elif isolate:
            block = memory.alloc(3 * HDR, align=128)
            addr = block + rng.choice((0, 8, 32, 40, 64))
            self.last_block = (block, block + 3 * HDR)
        else:
            addr = memory.alloc(HDR, align=8, skew=rng.choice((0, 0, 8, 24, 40)))
        memory.write(addr, bytes(data))
        return addr

    def lookup_lines(self, read, header=None):
        # every line of the bucket and position tables that the read's lookup must read
        header = self.header if header is None else header
        lines = set()
        array = np.asarray(read, dtype=np.uint8)
        for found in model_map.minimizers(array, header.k, header.w):
            bucket = found.hash % (1 << header.bits)
            lines |= span_lines(header.bucket_addr + 8 * bucket, 8)
            offset, count = model_map.bucket_entry(self.buckets, bucket)
            if 0 < count <= header.repeat_limit:
                lines |= span_lines(header.pos_addr + 8 * offset, 8 * count)
        return lines

    def hits(self, read, header=None):
        # hits counted straight from the tables, apart from the model's lookup
        header = self.header if header is None else header
        total = 0
        array = np.asarray(read, dtype=np.uint8)
        for found in model_map.minimizers(array, header.k, header.w):
            bucket = found.hash % (1 << header.bits)
            key = (found.hash >> header.bits) % (1 << 31)
            offset, count = model_map.bucket_entry(self.buckets, bucket)
            if not 0 < count <= header.repeat_limit:
                continue
            for entry in range(offset, offset + count):
                position, entry_key, _ = model_map.position_entry(self.positions, entry)
                total += entry_key == key and position < header.ref_len
        return total

    def bucket_counts(self, read, header=None):
        header = self.header if header is None else header
        array = np.asarray(read, dtype=np.uint8)
        return [model_map.bucket_entry(self.buckets, found.hash % (1 << header.bits))[1]
                for found in model_map.minimizers(array, header.k, header.w)]


class MapJob(Job):
    def __init__(self, host, queue, packed, fields):
        super().__init__(host, queue, packed, fields)
        self.outcomes = {}
        self.forced = None
        self.pin_gen = None
        self.failed_chain = None
        self.squash_cycle = None

    def outcome(self, gen):
        key = (gen, self.index)
        if key not in self.outcomes:
            host = self.host
            index = self.genome
            self.outcomes[key] = model_map.expected_map_job(
                self.model_descriptor(), self.header, np.asarray(self.query, dtype=np.uint8),
                np.asarray(index.reference, dtype=np.uint8), index.buckets, index.positions,
                host.profiles.get((self.slot, gen)), gen, self.index or 0, self.queue, build=host.build)
        return self.outcomes[key]

    def expected(self, gen, status=None):
        if self.desc_error:
            return {"cookie": 0, "score": 0, "qstart": 0, "qend": 0, "tstart": 0, "tend": 0, "words": 0,
                    "status": DEFS.ST_DESC_READ_ERR, "flags": 0, "sqidx": self.index, "gen": 0, "slot": 0,
                    "queue": self.queue}
        completion = dict(self.outcome(gen).completion)
        completion.update(cookie=self.cookie, sqidx=self.index & 0xFFFF, queue=self.queue)
        status = self.forced if status is None else status
        if status is not None and completion["gen"]:
            completion.update(score=0, qstart=0, qend=0, tstart=0, tend=0, words=0, flags=0, status=status)
        return completion

    def predicted(self):
        # the model's chains before submission, for the active generation
        return self.outcome(self.host.active_gen[self.slot])

    def share(self, chain):
        chains = self.header.chains
        words = (self.rsize - REC * chains) // 4 // chains
        lo = self.raddr + REC * chains + 4 * chain * words
        return lo, lo + 4 * words, words

    def record_addr(self, chain):
        return self.raddr + REC * chain

    def describe(self):
        truth = ""
        if self.truth is not None and self.truth.start is not None:
            truth = f" from {'minus' if self.truth.minus else 'plus'} strand {self.truth.start}..{self.truth.end}"
        return f"map job of a {len(self.query)}-symbol read{truth}, cigar {int(self.map_cigar)}"


class MapHost(Host):
    def __init__(self, env):
        super().__init__(env)
        self.cells_known = False
        self.bursts = []
        self.map_jobs = []
        self.log = None

    async def finish(self):
        await super().finish()
        if self.log is not None:
            check_no_late_reads(self.env, self.log, self.map_jobs)

    async def reset_queue(self, index, weight=1, interval=16):
        squashed = await super().reset_queue(index, weight, interval)
        for job in squashed:
            job.squash_cycle = self.env.cycle
        return squashed

    def on_write(self, burst):
        self.bursts.append(burst)
        for lo, hi in burst.byte_ranges():
            if self.owner(lo, hi) is None:
                self.stray_write(burst, lo, hi)
        super().on_write(burst)

    def stray_write(self, burst, lo, hi):
        # name the map buffer next to a stray write, which the plain monitor cannot
        for job in self.map_jobs:
            if job.raddr - 4096 <= lo < job.raddr + job.rsize + 4096:
                state = "in flight"
                if job.entry is not None:
                    entry = job.entry
                    state = (f"completed {status_name(entry['status'])} with {entry['words']} chains in an entry "
                             f"written at cycle {job.entry_cycle}")
                first = burst.addr & ~(BEAT_BYTES - 1)
                raw = b"".join(data.to_bytes(BEAT_BYTES, "little") for data, _ in burst.data)[lo - first:hi - first]
                self.env.fail(f"write to {lo:#x}..{hi:#x} outside every open buffer, at offset {lo - job.raddr} "
                              f"of the {job.rsize}-byte buffer at {job.raddr:#x} of cookie {job.cookie:#x} "
                              f"({state}, {job.describe()}), bytes {raw[:32].hex()} over "
                              f"{self.memory.read(lo, min(hi - lo, 32)).hex()}")

    def map_job(self, queue, index, read, cigar=True, slot=0, qenc=None, qoff=None, header=None, header_addr=None,
                words=48, rsize=None, raddr=None, qlen=None, ctrl=0, isolate=False):
        rng = self.rng
        truth = read if isinstance(read, Read) else None
        symbols = truth.symbols if truth is not None else [int(symbol) for symbol in read]
        header = index.header if header is None else header
        if qenc is None:
            qenc = 1 if max(symbols, default=0) > 3 else rng.randrange(2)
        if qoff is None:
            qoff = rng.randrange(2 if qenc else 4)
        qaddr, qbytes = self.place(symbols, ("2bit", "4bit")[qenc], qoff, None, isolate)
        blocks = [self.last_block] if isolate else []
        if header_addr is None:
            header_addr = index.header_addr
        chains = max(header.chains, 1)
        if rsize is None:
            rsize = chains * (REC + (4 * words if cigar else 0)) + rng.randrange(4 * chains)
        if raddr is None:
            raddr = self.memory.alloc(max(rsize, REC), align=32)
        control = (MAP | int(cigar) << DEFS.CTRL_CIGAR | slot << DEFS.CTRL_SLOT_LSB | qenc << DEFS.CTRL_QENC
                   | qoff << DEFS.CTRL_QOFF_LSB | ctrl)
        # fields that a map job ignores carry junk
        control |= (rng.randrange(2) << DEFS.CTRL_QRC | rng.randrange(2) << DEFS.CTRL_TENC
                    | rng.randrange(4) << DEFS.CTRL_TOFF_LSB)
        if qenc:
            control |= rng.randrange(2) << DEFS.CTRL_QOFF_LSB + 1
        cookie = None
        while cookie is None or cookie in self.cookies or cookie == 0:
            cookie = rng.getrandbits(64)
        self.cookies.add(cookie)
        packed = {"cookie": cookie, "qaddr": qaddr, "taddr": header_addr, "raddr": raddr,
                  "qlen": len(symbols) if qlen is None else qlen, "tlen": rng.getrandbits(32), "rsize": rsize,
                  "control": control, "tail": rng.randbytes(DESC_BYTES - 48)}
        job = MapJob(self, queue, packed, {
            "query": symbols, "target": [], "slot": slot, "mode": MAP, "cigar": False, "map_cigar": cigar,
            "protein": False, "qrc": False, "raddr": raddr, "rsize": rsize, "qaddr": qaddr, "taddr": header_addr,
            "qbytes": qbytes, "tbytes": 0, "qenc": qenc, "tenc": 0, "qoff": qoff, "toff": 0, "blocks": blocks,
            "genome": index, "header": header, "truth": truth})
        self.map_jobs.append(job)
        return job

    async def submit(self, job, doorbell=True):
        if isinstance(job, MapJob):
            self.env.log.debug("submit cookie %#x %s", job.cookie, job.describe())
            job.pin_gen = self.active_gen[job.slot]
            if job.raddr % 32 == 0 and job.rsize >= REC:
                job.region = Region(job.raddr, job.raddr + job.rsize)
                self.regions.append(job.region)
        return await super().submit(job, doorbell)

    def complete(self, queue, entry):
        job = self.match(queue, entry)
        if not isinstance(job, MapJob):
            super().complete(queue, entry)
            return
        env = self.env
        env.log.debug("complete cookie %#x %s with %s", job.cookie, job.describe(), status_name(entry["status"]))
        queue.jobs[entry["sqidx"]].remove(job)
        job.entry = entry
        job.complete_cycle = env.cycle

        gens = self.gen_history[job.slot][job.gen_start:]
        pinned = list(gens)
        if job.slot in self.commits:
            pending, early = self.commits[job.slot]
            pinned.append(pending)
            if entry["gen"] == pending and pending not in gens:
                early.append(job)
        gen = entry["gen"] if entry["gen"] in pinned else gens[-1]
        expected = job.expected(gen)
        wrong = differences(entry, expected)
        if wrong and entry["status"] in job.accept:
            expected = job.expected(gen, entry["status"])
            if entry["status"] == DEFS.ST_ABORTED and entry["gen"] == 0:
                expected["gen"] = 0
            wrong = differences(entry, expected)
        if entry["engine"] != 0:
            wrong.append(f"engine {entry['engine']} (expected 0)")
        if entry["reserved"]:
            wrong.append(f"reserved bits {entry['reserved']:#x}")
        if wrong:
            env.fail(f"queue {queue.index} index {entry['sqidx']} cookie {job.cookie:#x} {job.describe()}: "
                     + ", ".join(wrong))
        self.check_map_buffer(job, gen)

        queue.pending -= 1
        self.pending -= 1
        self.completed.append(job)
        job.done.set()
        if not self.pending:
            self.idle.set()

    # result buffer
    def check_map_buffer(self, job, gen):
        env = self.env
        entry = job.entry
        status = entry["status"]
        region = job.buffer
        bursts = region.bursts if region is not None else []
        written = [(lo, hi) for burst in bursts for lo, hi in burst.byte_ranges()
                   if lo < job.raddr + job.rsize and job.raddr < hi]
        name = f"cookie {job.cookie:#x} {job.describe()}"
        if status in DESC_CHECKS + BEFORE_EXTENSIONS or job.forced in (DEFS.ST_INDEX_READ_ERR,) or (
                job.forced == DEFS.ST_SEQ_READ_ERR and job.failed_chain is None):
            if written:
                env.fail(f"{name} completed {status_name(status)} but wrote {written[0][0]:#x}..{written[0][1]:#x} "
                         "of its buffer")
            return
        if status == DEFS.ST_OK:
            self.check_records(job, gen, bursts, written)
            return
        if job.failed_chain is not None:
            later = [(lo, hi) for lo, hi in written for chain in range(job.failed_chain + 1, job.header.chains)
                     if overlaps([self.chain_area(job, chain)[0], self.chain_area(job, chain)[1]], lo, hi)]
            if later:
                env.fail(f"{name} wrote {later[0][0]:#x}..{later[0][1]:#x} for a chain after chain "
                         f"{job.failed_chain}, whose extension ended the map job")

    def chain_area(self, job, chain):
        lo, hi, _ = job.share(chain)
        record = job.record_addr(chain)
        return (record, record + REC), (lo, hi)

    def check_records(self, job, gen, bursts, written):
        env = self.env
        entry = job.entry
        header = job.header
        name = f"cookie {job.cookie:#x} {job.describe()}"
        outcome = job.outcome(gen)
        chains = entry["words"]
        _, _, share_words = job.share(0)
        hits = job.genome.hits(job.query, header)
        truncated = entry["flags"] >> DEFS.FLAG_TRUNCATED & 1
        env.check(entry["tend"] == min(hits, ANCHORS) and truncated == (hits > ANCHORS),
                  f"{name} kept {entry['tend']} anchors with truncation {truncated}, the tables give {hits} hits")

        # the model's records and CIGARs
        for addr, data in outcome.records:
            seen = bytearray(self.memory.read(addr, REC))
            engine = seen[REC - 1] & 0x3
            seen[REC - 1] &= ~0x3 & 0xFF
            expected = bytearray(data)
            expected[REC - 1] &= ~0x3 & 0xFF
            if seen != expected:
                have, want = unpack_record(seen), unpack_record(expected)
                fields = [f"{key} {have[key]} (expected {want[key]})" for key in have
                          if key != "result" and have[key] != want[key]]
                fields += differences(have["result"], want["result"])
                env.fail(f"{name} record at {addr:#x}: " + ", ".join(fields or ["phase or reserved bits"]))
            if engine >= env.num_engines:
                env.fail(f"{name} record at {addr:#x} names engine {engine}")
        for addr, words in outcome.cigar:
            seen = [struct.unpack("<I", self.memory.read(addr + 4 * index, 4))[0] for index in range(len(words))]
            if seen != list(words):
                env.fail(f"{name} share holds {cigar_text(seen)} at {addr:#x}, expected {cigar_text(words)}")

        # records read back and rescored apart from the model
        records = [unpack_record(self.memory.read(job.record_addr(chain), REC)) for chain in range(chains)]
        allowed = []
        best = None
        clipped = False
        profile = self.profiles[(job.slot, gen)]
        for chain, record in enumerate(records):
            result = record["result"]
            text = record_text(record)
            share_lo, share_hi, _ = job.share(chain)
            allowed.append((job.record_addr(chain), job.record_addr(chain) + REC))
            env.check(record["index"] == chain and record["share"] == share_words,
                      f"{name} record {chain} gives chain {record['index']} and {record['share']} share words, "
                      f"expected {share_words}")
            layout = window(record, len(job.query), header.margin, header.ref_len)
            seen = (record["ws"], record["tlen"], record["qoff"], record["flags"] >> 1 & 1, record["flags"] >> 2 & 1)
            env.check(seen == layout, f"{name} {text} gives window, qoff and clips {seen}, the chain gives {layout}")
            clipped |= bool(record["flags"] & 6)
            owner = {"cookie": job.cookie, "sqidx": job.index & 0xFFFF, "queue": job.queue, "slot": job.slot,
                     "gen": gen, "phase": 0}
            wrong = [key for key, value in owner.items() if result[key] != value]
            env.check(not wrong, f"{name} record {chain} result half has wrong {', '.join(wrong)}")
            if result["status"] == DEFS.ST_OK:
                best = result["score"] if best is None else max(best, result["score"])
            if result["status"] in ENDS_MAP:
                env.fail(f"{name} completed OK although {text}")
            count = result["words"]
            if result["status"] == DEFS.ST_CIGAR_OVERFLOW:
                env.check(count > share_words, f"{name} {text} overflowed with {count} words in a share of "
                          f"{share_words}")
                allowed.append((share_lo, share_hi))
                continue
            allowed.append((share_hi - 4 * count, share_hi))
            if not job.map_cigar or result["status"] != DEFS.ST_OK or result["score"] == 0:
                if job.map_cigar and result["score"] == 0:
                    env.check(count == 0, f"{name} {text} scores 0 with {count} CIGAR words")
                continue
            words = [struct.unpack("<I", self.memory.read(share_hi - 4 * (count - index), 4))[0]
                     for index in range(count)]
            query = strand_read(job.query, record["flags"] & 1)[record["qoff"]:]
            target = job.genome.reference[record["ws"]:record["ws"] + record["tlen"]]
            try:
                score, qend, tend = model_checks.rescore_cigar(query, target, profile,
                                                               [(word & 15, word >> 4) for word in words],
                                                               result["qstart"], result["tstart"], LOCAL)
            except ValueError as error:
                env.fail(f"{name} {text} CIGAR {cigar_text(words)} does not fit its spans: {error}")
            if (score, qend, tend) != (result["score"], result["qend"], result["tend"]):
                env.fail(f"{name} {text} CIGAR {cigar_text(words)} rescores to {score} ending ({qend}, {tend})")

            # every CIGAR word answered before the record went out
            share_bursts = [burst for burst in bursts if overlaps(burst.byte_ranges(), share_lo, share_hi)]
            record_bursts = [burst for burst in bursts
                             if overlaps(burst.byte_ranges(), job.record_addr(chain), job.record_addr(chain) + REC)]
            if share_bursts and record_bursts:
                answered = max(burst.b_cycle or 1 << 40 for burst in share_bursts)
                issued = min(burst.first_cycle for burst in record_bursts)
                env.check(answered < issued, f"{name} record {chain} issued at cycle {issued}, before its CIGAR "
                          f"write answered at cycle {answered}")

        env.check(entry["score"] == (best or 0), f"{name} completion score {entry['score']}, best OK extension "
                  f"{best}")
        flags = entry["flags"]
        env.check(bool(flags >> DEFS.FLAG_NO_CHAIN & 1) == (chains == 0)
                  and bool(flags >> DEFS.FLAG_WINDOW_CLIPPED & 1) == clipped,
                  f"{name} flags {flags:#x} with {chains} chains and window clip {int(clipped)}")
        env.check(chains <= header.chains, f"{name} kept {chains} chains of {header.chains}")
        stray = [(lo, hi) for lo, hi in written if not any(start <= lo and hi <= end for start, end in
                                                           merge(allowed, lo, hi))]
        if stray:
            env.fail(f"{name} wrote {stray[0][0]:#x}..{stray[0][1]:#x} outside its records and CIGAR words")


def merge(ranges, lo, hi):
    # the allowed ranges joined where they touch, so a burst across two of them counts as inside
    joined = []
    for start, end in sorted(ranges):
        if joined and start <= joined[-1][1]:
            joined[-1][1] = max(joined[-1][1], end)
        else:
            joined.append([start, end])
    return [(start, end) for start, end in joined if start < hi and lo < end]


class PortLog:
    # read requests and beats on m_axi by cycle, and reads held back by address
    def __init__(self, env):
        self.env = env
        port = env.port
        self.ars = []
        self.beats = {}
        self.held = []
        accept = port.accept_read
        pick = port.pick_read
        memory = port.memory
        log = self

        def accepted(cycle, payload):
            accept(cycle, payload)
            burst = port.reads[-1]
            log.ars.append((cycle, burst.first, burst.first + BEAT_BYTES * burst.beats))

        def picked(cycle):
            if not log.held:
                return pick(cycle)
            everything = port.reads
            port.reads = [burst for burst in everything
                          if not overlaps(log.held, burst.first, burst.first + BEAT_BYTES * burst.beats)]
            try:
                return pick(cycle)
            finally:
                port.reads = everything

        class Watched:
            def __getattr__(self, name):
                return getattr(memory, name)

            def read(self, addr, length):
                log.beats.setdefault(addr & ~(BEAT_BYTES - 1), []).append(env.cycle)
                return memory.read(addr, length)

        port.accept_read = accepted
        port.pick_read = picked
        port.memory = Watched()

    def requests(self, lo, hi, since=0):
        return [cycle for cycle, first, last in self.ars if cycle >= since and first < hi and lo < last]

    def delivered(self, lines, since=0):
        return all(any(cycle >= since for cycle in self.beats.get(line, ())) for line in lines)

    def last_beat(self, lines, since=0):
        return max((min(cycle for cycle in self.beats[line] if cycle >= since) for line in lines), default=None)


async def until(env, condition, what, limit=50_000):
    edge = RisingEdge(env.dut.clk)
    for _ in range(limit):
        if condition():
            return
        await edge
    env.fail(f"{what} not seen within {limit} cycles")


async def bounded(env, coroutine, what, limit=20_000):
    task = env.start_task(coroutine)
    await until(env, task.done, what, limit)
    return task.result()


async def settle(env, jobs, what, limit=20_000):
    await until(env, lambda: all(job.done.is_set() for job in jobs), what, limit)


async def setup(env, queues=None, profiles=None):
    host = MapHost(env)
    for slot, profile in (profiles or {0: dna_profile()}).items():
        await host.commit(slot, profile)
    for index, (sq_log2, cq_log2) in (queues or {0: (4, 4)}).items():
        await host.setup_queue(index, sq_log2=sq_log2, cq_log2=cq_log2)
    host.log = PortLog(env)
    return host, host.log


def extension_reads(log, job, since):
    # an extension reads the reference, or the read again after its lookup
    lo, hi = job.genome.ref_bytes
    return log.requests(lo, hi, since) + log.requests(job.qaddr, job.qaddr + job.qbytes, since)


class Phases:
    # the phases of one map job as its memory traffic shows them
    def __init__(self, env, host, log, job):
        self.env = env
        self.host = host
        self.log = log
        self.job = job
        self.start = env.cycle
        self.lines = job.genome.lookup_lines(job.query, job.header)
        self.lookup_end = None

    def header_requested(self):
        return bool(self.log.requests(self.job.taddr, self.job.taddr + HDR, self.start))

    def read_requested(self):
        return bool(self.log.requests(self.job.qaddr, self.job.qaddr + self.job.qbytes, self.start))

    def lookup_requested(self):
        (bucket_lo, bucket_hi), (pos_lo, pos_hi) = self.job.genome.tables
        return bool(self.log.requests(bucket_lo, bucket_hi, self.start) + self.log.requests(pos_lo, pos_hi,
                                                                                             self.start))

    def looked_up(self):
        if self.lookup_end is None and self.log.delivered(self.lines, self.start):
            self.lookup_end = self.log.last_beat(self.lines, self.start) if self.lines else self.env.cycle
        return self.lookup_end is not None

    def extending(self):
        return self.looked_up() and bool(extension_reads(self.log, self.job, self.lookup_end + 1))

    def record_written(self, chain=0):
        lo = self.job.record_addr(chain)
        return any(overlaps(burst.byte_ranges(), lo, lo + REC) for burst in self.host.bursts
                   if burst.first_cycle >= self.start)

    async def wait(self, condition, what, limit=50_000):
        await until(self.env, condition, f"{what} of {self.job.describe()}", limit)


def default_profile():
    return dna_profile(match=2, mismatch=-4, gap_open=4, gap_extend=2)


def random_reads(rng, reference, count, lengths=(150, 400), rate=0.02):
    return [sample_read(rng, reference, rng.randint(*lengths), rate) for _ in range(count)]


async def run_all(host, jobs, batch=3):
    await host.run(jobs, batch=batch)
    await host.wait_jobs(jobs)


def statuses(jobs):
    counts = {}
    for job in jobs:
        name = status_name(job.entry["status"])
        counts[name] = counts.get(name, 0) + 1
    return counts


def copy_reads(rng, reference, starts, length, count):
    # reads from a segment that the reference holds more than once
    reads = []
    for _ in range(count):
        segment = rng.choice(starts)
        start = rng.choice(segment) + rng.randrange(0, 40)
        reads.append(sample_read(rng, reference, length, 0.01, start=start))
    return reads


@testcase(cycles=60_000)
async def test_map_reads(env):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    reference, starts = make_reference(rng, 20_000, copies=((700, 2),))
    index = Index(host, reference)
    reads = random_reads(rng, reference, 10) + copy_reads(rng, reference, starts, 300, 3)
    reads.append(sample_read(rng, reference, 250, 0.0, minus=False))
    reads.append(sample_read(rng, reference, 250, 0.0, minus=True))
    reads.append(sample_read(rng, reference, 300, 0.06))
    jobs = [host.map_job(0, index, read, cigar=rng.random() < 0.75) for read in reads]
    await run_all(host, jobs)
    await host.finish()

    kept = [job.entry["words"] for job in jobs]
    strands = {unpack_record(host.memory.read(job.raddr, REC))["flags"] & 1 for job in jobs if job.entry["words"]}
    env.check(max(kept) == 2 and strands == {0, 1}, f"the reads kept {kept} chains on strands {sorted(strands)}, "
              "so two chains or one strand went untested")
    env.log.info("map statuses %s, chains %s", statuses(jobs), kept)


@testcase(cycles=30_000)
async def test_map_short_reads(env):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    reference, _ = make_reference(rng, 6000)
    index = Index(host, reference)
    k = index.header.k
    at = rng.randrange(1000, 5000)
    reads = [reference[at:at + 1], [4], reference[at:at + k - 1], reference[at:at + k], reference[at:at + k + 1]]

    # runs of N, a read whose N leave no valid k-mer, and a read of N alone
    piece = sample_read(rng, reference, 320, 0.01).symbols
    for run in (1, 5, 40):
        spot = rng.randrange(20, 280)
        reads.append(piece[:spot] + [4] * run + piece[spot + run:])
    reads.append([4 if position % (k - 1) == k - 2 else symbol for position, symbol in enumerate(piece)])
    reads.append([4] * 60)

    jobs = []
    for read in reads:
        for qenc in ((1,) if 4 in read else (0, 1)):
            jobs.append(host.map_job(0, index, Read(read), qenc=qenc, cigar=rng.random() < 0.5))
    await run_all(host, jobs, batch=4)
    await host.finish()
    for job in jobs:
        valid = any(4 not in job.query[start:start + k] for start in range(len(job.query) - k + 1))
        if not valid:
            entry = job.entry
            env.check(entry["status"] == DEFS.ST_OK and entry["tstart"] == 0 and entry["words"] == 0
                      and entry["flags"] >> DEFS.FLAG_NO_CHAIN & 1,
                      f"a {len(job.query)}-symbol read without a valid k-mer completed {status_name(entry['status'])} "
                      f"with {entry['tstart']} minimizers, {entry['words']} chains and flags {entry['flags']:#x}")


@testcase(cycles=40_000)
async def test_map_repeat_limit(env):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    limit = 3
    reference = random_dna(rng, 12_000)
    at_limit = random_dna(rng, 500)
    over_limit = random_dna(rng, 500)
    starts = {"at": [], "over": []}
    for copy in range(limit):
        starts["at"].append(1000 + 1500 * copy)
    for copy in range(limit + 1):
        starts["over"].append(6000 + 1400 * copy)
    for name, segment in (("at", at_limit), ("over", over_limit)):
        for start in starts[name]:
            reference[start:start + len(segment)] = segment
    index = Index(host, reference, bits=16, repeat_limit=limit, chains=4)

    reads = []
    for name in ("at", "over"):
        start = rng.choice(starts[name])
        reads.append(sample_read(rng, reference, 300, 0.0, start=start + 100))
        # a read across the copy's edge keeps its unique part
        reads.append(sample_read(rng, reference, 400, 0.01, start=start + 300))
    counts = [count for read in reads for count in index.bucket_counts(read.symbols)]
    env.check(limit in counts and any(count > limit for count in counts),
              f"no minimizer of the reads meets a bucket of exactly {limit} or of more entries ({sorted(set(counts))})")
    jobs = [host.map_job(0, index, read) for read in reads]
    await run_all(host, jobs, batch=2)
    await host.finish()
    env.log.info("chains kept %s, anchors %s", [job.entry["words"] for job in jobs],
                 [job.entry["tend"] for job in jobs])


@testcase(cycles=160_000)
async def test_map_anchor_overflow(env):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    reference = random_dna(rng, 9000)
    unit = random_dna(rng, 40)
    reference[1000:7000] = unit * 150
    index = Index(host, reference, repeat_limit=65535, bits=12)
    repeat = sample_read(rng, reference, 400, 0.0, start=3000 + rng.randrange(40))
    hits = index.hits(repeat.symbols)
    env.check(hits > ANCHORS, f"the repetitive read makes {hits} hits, not more than {ANCHORS}")
    plain = sample_read(rng, reference, 300, 0.02, start=7500)
    jobs = [host.map_job(0, index, repeat, cigar=True), host.map_job(0, index, plain, cigar=True)]
    await run_all(host, jobs, batch=2)
    await host.finish()
    entry = jobs[0].entry
    env.check(entry["tend"] == ANCHORS and entry["flags"] >> DEFS.FLAG_TRUNCATED & 1,
              f"the repetitive read kept {entry['tend']} anchors with flags {entry['flags']:#x}")


@testcase(cycles=20_000)
async def test_map_nowhere(env):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    reference, _ = make_reference(rng, 10_000)
    index = Index(host, reference)
    stranger, _ = make_reference(rng, 3000)
    reads = [Read(random_dna(rng, rng.randint(100, 400))) for _ in range(4)]
    reads += random_reads(rng, stranger, 2)
    # too few anchors for the minimum
    reads.append(sample_read(rng, reference, 30, 0.0))
    jobs = [host.map_job(0, index, read, cigar=rng.random() < 0.5) for read in reads]
    await run_all(host, jobs)
    await host.finish()
    for job in jobs:
        entry = job.entry
        env.check(entry["words"] == 0 and entry["flags"] >> DEFS.FLAG_NO_CHAIN & 1 and entry["score"] == 0,
                  f"{job.describe()} kept {entry['words']} chains with flags {entry['flags']:#x}")


@testcase(cycles=30_000)
async def test_map_overhang(env):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    reference, _ = make_reference(rng, 8000)
    index = Index(host, reference, margin=24)
    length = len(reference)
    reads = []
    for minus in (False, True):
        for side in ("start", "end"):
            hang = rng.randint(20, 60)
            inside = 260 - hang
            if side == "start":
                forward = random_dna(rng, hang) + mutate(rng, reference[:inside], 0.01)
                start, end = 0, inside
            else:
                forward = mutate(rng, reference[length - inside:], 0.01) + random_dna(rng, hang)
                start, end = length - inside, length
            reads.append(Read(strand_read(forward, minus), minus, start, end))
        # flush with an end, clipped by the margin alone
        reads.append(sample_read(rng, reference, 200, 0.0, minus=minus, start=3))
        reads.append(sample_read(rng, reference, 200, 0.0, minus=minus, start=length - 203))
    jobs = [host.map_job(0, index, read) for read in reads]
    await run_all(host, jobs)
    await host.finish()

    clips = set()
    for job in jobs:
        for chain in range(job.entry["words"]):
            record = unpack_record(host.memory.read(job.record_addr(chain), REC))
            for bit, side in ((1, "start"), (2, "end")):
                if record["flags"] >> bit & 1:
                    clips.add((record["flags"] & 1, side))
    env.check(len(clips) == 4, f"clips seen on {sorted(clips)}, expected both ends on both strands")


def chains_of(index, read):
    return len(model_map.map_read(np.asarray(read.symbols, dtype=np.uint8), index.header, index.buckets,
                                  index.positions).chains)


def pair_read(env, index, starts, length):
    # a read that keeps two chains, one per copy of its segment
    for _ in range(20):
        read = copy_reads(env.rng, index.reference, starts, length, 1)[0]
        if chains_of(index, read) == 2:
            return read
    env.fail(f"no {length}-symbol read from the copied segment keeps two chains")


@testcase(cycles=60_000)
async def test_map_back_to_back(env):
    rng = env.rng
    host, log = await setup(env, {0: (4, 4)})
    busy_reference, starts = make_reference(rng, 16_000, copies=((700, 8),))
    busy = Index(host, busy_reference)
    quick = Index(host, make_reference(rng, 6000)[0])
    first = host.map_job(0, busy, copy_reads(rng, busy_reference, starts, 500, 1)[0])
    second = host.map_job(0, quick, sample_read(rng, quick.reference, 200))
    rest = [host.map_job(0, index, sample_read(rng, index.reference, rng.randint(100, 400)))
            for index in (busy, quick, quick, busy, quick)]
    phases = Phases(env, host, log, first)
    jobs = [first, second] + rest
    await host.run(jobs, batch=len(jobs))
    await phases.wait(phases.extending, "the first extension", limit=100_000)

    # the second job's lookup runs while the first sorts and chains
    extension = min(extension_reads(log, first, phases.lookup_end + 1))
    (bucket_lo, bucket_hi), (pos_lo, pos_hi) = quick.tables
    lookups = log.requests(bucket_lo, bucket_hi, phases.start) + log.requests(pos_lo, pos_hi, phases.start)
    during = [cycle for cycle in lookups if phases.lookup_end < cycle < extension]
    env.log.info("first lookup ended at cycle %d, first extension read at %d, %d reads of the second lookup "
                 "between them", phases.lookup_end, extension, len(during))
    env.check(during, f"no lookup read of the second map job fell between the first job's lookup end at cycle "
              f"{phases.lookup_end} and its first extension read at cycle {extension}")
    await host.wait_jobs(jobs)
    await host.finish()


@testcase(cycles=40_000)
async def test_map_limit_eight(env):
    rng = env.rng
    host, log = await setup(env, {0: (5, 5), 1: (4, 4)})
    reference, _ = make_reference(rng, 8000)
    index = Index(host, reference)
    header = index.header_addr
    log.held = [(header, header + HDR)]
    queue = host.queues[0]
    start = env.cycle
    jobs = [host.map_job(0, index, sample_read(rng, reference, rng.randint(100, 250))) for _ in range(12)]
    await host.run(jobs, batch=len(jobs))
    ninth = span_lines(queue.sq_base + DESC_BYTES * jobs[DEFS.MAP_JOBS].index, DESC_BYTES)
    await until(env, lambda: log.delivered(ninth, start), "the descriptor read past the limit of eight map jobs")
    await env.cycles(300)
    head = await host.read_queue(0, DEFS.QREG_SQ_HEAD) & 0xFFFF
    env.check(head == jobs[DEFS.MAP_JOBS].index, f"SQ_HEAD reads {head} with eight map jobs held, expected "
              f"{jobs[DEFS.MAP_JOBS].index}")
    flight = await host.queue_status(0) >> DEFS.QSTAT_INFLIGHT_LSB & 0x3F
    env.check(flight == DEFS.MAP_JOBS, f"queue 0 counts {flight} jobs in flight with eight map jobs held")

    # host jobs of another queue progress meanwhile
    others = []
    for _ in range(6):
        query = random_dna(rng, rng.randint(50, 250))
        others.append(host.job(1, query, mutate(rng, query, 0.05), mode=rng.choice((0, 1, 2)),
                               cigar=rng.random() < 0.5))
    await host.run(others, batch=3)
    await host.wait_jobs(others)
    env.check(all(job.entry is None for job in jobs), "a map job completed while every header read was held")
    refetches = len(log.beats.get(min(ninth), ()))
    log.held = []
    await host.wait_jobs(jobs)
    await host.finish()
    again = len(log.beats.get(min(ninth), ())) - refetches
    env.check(again >= 1, "the dropped map descriptor was never read again")


def merge_passes(anchors):
    # passes of the natural merge sort under Anchor sort, run on the anchors' keys
    keys = [anchor.strand << 48 | anchor.r << 16 | anchor.q for anchor in anchors]
    passes = 0
    while True:
        runs = []
        for key in keys:
            if runs and key >= runs[-1][-1]:
                runs[-1].append(key)
            else:
                runs.append([key])
        if len(runs) < 2:
            return passes
        keys = []
        for pair in range(0, len(runs), 2):
            keys += sorted(runs[pair] + (runs[pair + 1] if pair + 1 < len(runs) else []))
        passes += 1


class Back:
    # the back context of job a, bounded at the port by the header reads of the jobs b and c behind it
    def __init__(self, env, log, jobs):
        self.env = env
        self.log = log
        self.jobs = jobs
        self.start = env.cycle
        self.b_lines = jobs[1].genome.lookup_lines(jobs[1].query, jobs[1].header)

    def header(self, job):
        requests = self.log.requests(job.taddr, job.taddr + HDR, self.start)
        return min(requests) if requests else None

    def entered(self):
        return self.header(self.jobs[1])

    def left(self):
        return self.header(self.jobs[2])

    def b_looked_up(self):
        entered = self.entered()
        return entered is not None and self.log.delivered(self.b_lines, entered)

    def b_lookup_end(self):
        return self.log.last_beat(self.b_lines, self.entered())


# cycles after the last lookup beat of job b before its lookup counts as done
LOOKUP_DONE = 32


class Timing:
    # cycles from job b's header request, which follows job a's handoff to the back context
    def __init__(self, anchors, passes, span):
        scan = anchors + 4
        sort_least = scan + passes * anchors
        sort_most = scan + passes * (anchors + 16)
        chain = 4 * anchors + 16
        self.windows = {"sort": (scan if passes else 0, sort_least), "chaining": (sort_most, sort_least + chain),
                        "selection": (sort_most + chain, span)}

    def strike(self, name):
        lo, hi = self.windows[name]
        return (lo + hi) // 2

    def text(self):
        return ", ".join(f"{name} {lo}..{hi}" for name, (lo, hi) in self.windows.items())


def back_jobs(stage):
    index = stage.index
    jobs = [stage.job(stage.sort_read)]
    for read in (stage.b_read, stage.c_read):
        addr = index.place_header(isolate=True)
        jobs.append(stage.host.map_job(stage.queue, index, read, header_addr=addr, isolate=True))
    return jobs


async def calibrate(env, host, log, stage):
    # job a's back context alone, from b's header request to c's
    jobs = back_jobs(stage)
    back = Back(env, log, jobs)
    await host.run(jobs, batch=len(jobs))
    await until(env, lambda: back.left() is not None, "the header read of the third map job")
    entered, left = back.entered(), back.left()
    env.check(entered is not None and back.b_looked_up() and back.b_lookup_end() + LOOKUP_DONE < left,
              f"the second map job's lookup had not ended when the third job's header was read at cycle {left}, so "
              "that read does not mark the end of the first job's back context")
    await host.wait_jobs(jobs)
    mapping = jobs[0].predicted().mapping
    anchors = len(mapping.anchors_arrival)
    timing = Timing(anchors, merge_passes(mapping.anchors_arrival), left - entered)
    env.log.info("back context of %d anchors: %d cycles, strike windows %s", anchors, left - entered, timing.text())
    for name, (lo, hi) in timing.windows.items():
        env.check(hi - lo >= 16, f"the {name} window {lo}..{hi} is too short to strike inside")
    return timing


# the wait for an engine comes last, because a hang there would hide every later round
ROUNDS = ("header", "seeding", "lookup", "sort", "chaining", "selection", "extension", "next extension",
          "engine wait")
BACK_ROUNDS = ("sort", "chaining", "selection")


class Stage:
    # map jobs brought to one phase, with what holds them there
    def __init__(self, env, host, log, index, other, reads, pair, queue=0):
        self.env = env
        self.host = host
        self.log = log
        self.index = index
        self.other = other
        self.sort_read, self.b_read, self.c_read = reads
        self.timing = None
        self.pair = pair
        self.queue = queue
        self.parked = False

    def job(self, read=None, index=None, length=600):
        index = self.index if index is None else index
        read = sample_read(self.env.rng, index.reference, length) if read is None else read
        return self.host.map_job(self.queue, index, read, isolate=True)

    async def release(self):
        self.log.held = []
        if self.parked:
            self.parked = False
            await self.host.write(DEFS.REG_ENG_PARK, 0)

    async def bring(self, name):
        env = self.env
        host = self.host
        log = self.log
        if name == "header":
            jobs = [self.job(), self.job(), self.job(index=self.other)]
            log.held = [(self.index.header_addr, self.index.header_addr + HDR)]
        elif name == "seeding":
            jobs = [self.job()]
            log.held = [(jobs[0].qaddr, jobs[0].qaddr + jobs[0].qbytes)]
        elif name == "lookup":
            jobs = [self.job()]
            log.held = [self.index.tables[1]]
        elif name == "extension":
            jobs = [self.job(length=800)]
        elif name == "next extension":
            jobs = [self.job(self.pair)]
        else:
            jobs = back_jobs(self)
        if name == "engine wait":
            await host.park((1 << env.num_engines) - 1)
            self.parked = True
        phases = Phases(env, host, log, jobs[0])
        back = Back(env, log, jobs) if name in BACK_ROUNDS + ("engine wait",) else None
        await host.run(jobs, batch=len(jobs))

        if name == "header":
            await phases.wait(phases.header_requested, "the header read")
            tail = host.queues[self.queue].tail
            await host.poll(qreg(self.queue, DEFS.QREG_SQ_HEAD), lambda value: value & 0xFFFF == tail)
            await env.cycles(100)
            env.check(not phases.read_requested(), "the read was fetched while its header read was held")
        elif name == "seeding":
            await phases.wait(phases.read_requested, "the read fetch")
            await env.cycles(60)
        elif name == "lookup":
            pos_lo, pos_hi = self.index.tables[1]
            await phases.wait(lambda: log.requests(pos_lo, pos_hi, phases.start), "the position reads")
            await env.cycles(60)
        elif name in BACK_ROUNDS:
            await until(env, lambda: back.entered() is not None, "the second map job's header read")
            strike = back.entered() + self.timing.strike(name)
            await until(env, lambda: env.cycle >= strike, f"the {name} strike cycle")
            # past the sort's least span only the third header read shows that the job is still there
            held = env.cycle - back.entered() < self.timing.windows["sort"][1] or (
                back.b_looked_up() and back.b_lookup_end() + LOOKUP_DONE <= env.cycle)
            env.check(back.left() is None and held, f"the {name} strike at {env.cycle - back.entered()} cycles after "
                      "the second job's header read is not inside the first job's back context")
        elif name == "engine wait":
            await until(env, lambda: back.left() is not None, "the end of the back context")
            await env.cycles(300)
            env.check(not extension_reads(log, jobs[0], back.entered()), "an extension ran with every engine parked")
        elif name == "extension":
            await phases.wait(phases.extending, "the first extension")
            await env.cycles(200)
            env.check(not phases.record_written(), "the extension ended within 200 cycles")
        else:
            await phases.wait(phases.record_written, "the first chain record", limit=60_000)
        env.log.info("%s: %d map jobs brought there at cycle %d", name, len(jobs), env.cycle)
        return jobs


def check_no_late_reads(env, log, jobs):
    # a map job reads its read only before its completion entry, or before the end of the reset that squashed it
    for job in jobs:
        end = job.squash_cycle if job.entry_cycle is None else job.entry_cycle
        if end is None:
            continue
        late = log.requests(job.qaddr, job.qaddr + job.qbytes, end + 1)
        env.check(not late, f"the read of {job.describe()} was requested at cycle {late[:1]}, after its completion "
                  f"or squash at cycle {end}")


def anchored_read(env, index, length):
    # a read of unique sequence whose lookup finds anchors
    for _ in range(20):
        read = sample_read(env.rng, index.reference, length, 0.0)
        mapping = model_map.map_read(np.asarray(read.symbols, dtype=np.uint8), index.header, index.buckets,
                                     index.positions)
        if mapping.anchors_arrival:
            return read
    env.fail(f"no {length}-symbol read finds an anchor")


async def stage_setup(env, queues=None, profiles=None):
    rng = env.rng
    host, log = await setup(env, queues or {0: (4, 4)}, profiles)
    reference, starts = make_reference(rng, 16_000, copies=((1400, 2),))
    index = Index(host, reference)
    other = Index(host, make_reference(rng, 4000)[0])
    reads = (copy_reads(rng, reference, starts, 600, 1)[0], anchored_read(env, index, 80),
             anchored_read(env, index, 80))
    pair = pair_read(env, index, starts, 700)
    stage = Stage(env, host, log, index, other, reads, pair)
    stage.timing = await calibrate(env, host, log, stage)
    return host, log, stage


@testcase(cycles=150_000, backpressure=0.0, jitter=0, reorder=False)
async def test_map_abort_phases(env):
    host, log, stage = await stage_setup(env)
    for name in ROUNDS:
        jobs = await stage.bring(name)
        for job in jobs:
            job.accept = (DEFS.ST_ABORTED,)
        await host.set_ctrl(0, enable=True, abort=True)
        if name == "engine wait":
            # an extension that no engine has taken is dropped, so the engines stay parked until the completions
            await settle(env, jobs, "the completions of map jobs aborted while every engine is parked")
        await env.cycles(100)
        await stage.release()
        await settle(env, jobs, f"the completions of map jobs aborted in their {name} phase")
        await bounded(env, host.wait_status_clear(0, DEFS.QSTAT_ABORT_BUSY), f"the end of the {name} abort")
        for job in jobs:
            status = job.entry["status"]
            env.check(status == DEFS.ST_ABORTED, f"a map job aborted in its {name} phase completed "
                      f"{status_name(status)}")
        env.log.info("%s: %s", name, statuses(jobs))
        await host.set_ctrl(0, enable=True)

    after = [stage.job(), stage.job(stage.pair)]
    await run_all(host, after, batch=2)
    await host.finish()
    pins = await host.read(DEFS.REG_PROF_PINS)
    env.check(pins == 0, f"PROF_PINS[0] reads {pins:#x} with every job complete")


@testcase(cycles=150_000, backpressure=0.0, jitter=0, reorder=False)
async def test_map_reset_phases(env):
    host, _, stage = await stage_setup(env)
    for name in ROUNDS:
        jobs = await stage.bring(name)

        async def release():
            await env.cycles(100)
            await stage.release()

        # the reset of a map job whose extension no engine has taken finishes with every engine parked
        if name != "engine wait":
            env.start_task(release())
        gone = await bounded(env, host.reset_queue(0), f"the end of the queue reset in the {name} phase")
        if name == "engine wait":
            await stage.release()
        await host.set_ctrl(0, enable=True)
        done = [job for job in jobs if job.entry is not None]
        env.check(all(job in gone for job in jobs if job.entry is None),
                  f"a map job reset in its {name} phase was neither squashed nor completed")
        env.check(not done, f"a map job completed after the reset in its {name} phase")
        env.log.info("%s: %d map jobs squashed", name, len(gone))

    after = [stage.job(), stage.job(stage.pair)]
    await run_all(host, after, batch=2)
    await host.finish()
    pins = await host.read(DEFS.REG_PROF_PINS)
    env.check(pins == 0, f"PROF_PINS[0] reads {pins:#x} with every job complete or squashed")


@testcase(cycles=300_000, backpressure=0.0, jitter=0, reorder=False)
async def test_map_commit_phases(env):
    profiles = [default_profile(), dna_profile(match=3, mismatch=-5, gap_open=5, gap_extend=1)]
    host, log, stage = await stage_setup(env, profiles={0: profiles[0]})
    refused = 0
    for round_index, name in enumerate(ROUNDS):
        jobs = await stage.bring(name)
        await host.commit(0, profiles[(round_index + 1) % 2])
        if any(job.entry is None for job in jobs):
            await host.commit(0, profiles[round_index % 2], expect="BUSY")
            refused += 1
        await stage.release()
        await settle(env, jobs, f"the completions of map jobs committed over in their {name} phase")
        for job in jobs:
            env.check(job.entry["gen"] == job.pin_gen, f"a map job committed over in its {name} phase reported "
                      f"generation {job.entry['gen']}, it pinned {job.pin_gen}")
        env.log.info("%s: %s under generation %d", name, statuses(jobs), jobs[0].pin_gen)
    env.check(refused >= len(ROUNDS) - 1, f"only {refused} second commits met a map job still pinning the shadow")
    await host.finish()


@testcase(cycles=120_000)
async def test_map_park_extension(env):
    rng = env.rng
    host, log = await setup(env, {0: (4, 4), 1: (4, 4)})
    reference, starts = make_reference(rng, 12_000, copies=((1400, 2),))
    index = Index(host, reference)
    everyone = (1 << env.num_engines) - 1

    # an extension bound behind a running host job is handed back
    long_jobs = []
    for _ in range(env.num_engines):
        query = random_dna(rng, 2500)
        long_jobs.append(host.job(1, query, mutate(rng, query, 0.03)[:2500], isolate=True))
    await host.run(long_jobs, batch=len(long_jobs))
    for job in long_jobs:
        await until(env, lambda job=job: log.requests(job.qaddr, job.qaddr + job.qbytes), "a long job's reads")
    await env.cycles(400)
    target = host.map_job(0, index, sample_read(rng, reference, 300), isolate=True)
    phases = Phases(env, host, log, target)
    await host.submit(target)
    await phases.wait(phases.extending, "the extension's reads behind the long jobs")
    env.check(all(job.entry is None for job in long_jobs), "a long host job ended before the extension was bound")
    await host.write(DEFS.REG_ENG_PARK, everyone)
    park = env.cycle
    await host.poll(DEFS.REG_ENG_STATUS, lambda value: value & everyone == everyone)
    await env.cycles(300)
    env.check(target.entry is None, "the map job completed while its extension should have been handed back")
    await host.write(DEFS.REG_ENG_PARK, 0)
    unpark = env.cycle
    await host.wait_jobs([target] + long_jobs)
    again = extension_reads(log, target, unpark)
    env.check(again, f"the handed-back extension read nothing after the unpark at cycle {unpark} (park at {park})")

    # a running extension finishes on its parked engine and the next one waits for the unpark
    target = host.map_job(0, index, pair_read(env, index, starts, 800), isolate=True)
    phases = Phases(env, host, log, target)
    await host.submit(target)
    await phases.wait(phases.extending, "the first extension")
    await env.cycles(200)
    await host.write(DEFS.REG_ENG_PARK, everyone)
    await host.poll(DEFS.REG_ENG_STATUS, lambda value: value & everyone == everyone)
    await env.cycles(600)
    env.check(target.entry is None and phases.record_written(0) and not phases.record_written(1),
              "the parked block did not hold the map job between its first and second extension")
    await host.write(DEFS.REG_ENG_PARK, 0)
    await host.wait_jobs([target])
    env.check(target.entry["words"] == 2, f"the map job kept {target.entry['words']} chains, expected 2")
    await host.finish()


def reference_byte(index, symbol):
    return index.ref_bytes[0] + (symbol >> 1 if index.enc else symbol >> 2)


@testcase(cycles=80_000)
async def test_map_read_errors(env):
    await read_error_rounds(env, DEFS.RESP_SLVERR)


async def read_error_rounds(env, resp):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    reference, starts = make_reference(rng, 12_000, copies=((900, 2),))
    index = Index(host, reference)
    header = index.header
    port = env.port

    def victim(read=None):
        read = sample_read(rng, reference, 300) if read is None else read
        return host.map_job(0, index, read, isolate=True)

    async def run(job, ranges, status, chain=None):
        job.forced = status
        job.failed_chain = chain
        port.read_errors[:] = [(lo, hi, resp) for lo, hi in ranges]
        hits = port.read_error_hits
        await host.submit(job)
        await host.wait_jobs([job])
        port.read_errors.clear()
        env.check(port.read_error_hits > hits, f"no read hit the error placed for {status_name(status)}")
        follow = victim()
        await host.submit(follow)
        await host.wait_jobs([follow])
        env.check(follow.entry["status"] == DEFS.ST_OK, f"the map job after a {status_name(status)} completed "
                  f"{status_name(follow.entry['status'])}")

    def minimizer_bucket(job, hit):
        found = model_map.minimizers(np.asarray(job.query, dtype=np.uint8), header.k, header.w)
        for item in found[len(found) // 2:] + found:
            bucket = item.hash % (1 << header.bits)
            offset, count = model_map.bucket_entry(index.buckets, bucket)
            if not hit or 0 < count <= header.repeat_limit:
                return bucket, offset
        env.fail("no minimizer of the read meets a bucket with entries")

    # header read, which also keeps the read unread
    job = victim()
    addr = index.place_header(isolate=True)
    job.patch(taddr=addr)
    host.forbid(job)
    await run(job, [(addr, addr + HDR)], DEFS.ST_INDEX_READ_ERR)

    # bucket and position reads
    job = victim()
    bucket, _ = minimizer_bucket(job, False)
    addr = header.bucket_addr + 8 * bucket
    await run(job, [(addr, addr + 8)], DEFS.ST_INDEX_READ_ERR)
    job = victim()
    _, offset = minimizer_bucket(job, True)
    addr = header.pos_addr + 8 * offset
    await run(job, [(addr, addr + 8)], DEFS.ST_INDEX_READ_ERR)

    # read fetch, alone and beside a bucket read error
    job = victim()
    addr = job.qaddr + job.qbytes // 2
    await run(job, [(addr, addr + 1)], DEFS.ST_SEQ_READ_ERR)
    job = victim()
    bucket, _ = minimizer_bucket(job, False)
    addr = job.qaddr + job.qbytes // 3
    bucket_addr = header.bucket_addr + 8 * bucket
    await run(job, [(addr, addr + 1), (bucket_addr, bucket_addr + 8)], DEFS.ST_SEQ_READ_ERR)

    # the first extension's reference window, so the second is never issued
    job = victim(pair_read(env, index, starts, 400))
    first = unpack_record(job.predicted().records[0][1])
    addr = reference_byte(index, first["ws"] + first["tlen"] // 2)
    await run(job, [(addr, addr + 1)], DEFS.ST_SEQ_READ_ERR, chain=0)
    await host.finish()


@testcase(cycles=100_000)
async def test_map_write_errors(env):
    await write_error_rounds(env, DEFS.RESP_SLVERR)


async def write_error_rounds(env, resp):
    rng = env.rng
    host, _ = await setup(env, {0: (4, 4)})
    reference, starts = make_reference(rng, 12_000, copies=((900, 2),))
    index = Index(host, reference)
    port = env.port
    for chain, target in ((0, "cigar"), (1, "cigar"), (0, "record"), (1, "record")):
        job = host.map_job(0, index, pair_read(env, index, starts, 400), cigar=target == "cigar" or chain == 1)
        if target == "cigar":
            lo, hi, _ = job.share(chain)
        else:
            lo = job.record_addr(chain)
            hi = lo + REC
        job.forced = DEFS.ST_WRITE_ERR
        job.failed_chain = chain
        port.write_errors[:] = [(lo, hi, resp)]
        await host.submit(job)
        await host.wait_jobs([job])
        port.write_errors.clear()
        failed = [burst for burst in host.bursts if burst.resp and overlaps(burst.byte_ranges(), lo, hi)]
        env.check(failed, f"no write of chain {chain}'s {target} met its error")
        follow = host.map_job(0, index, sample_read(rng, reference, 300))
        await host.submit(follow)
        await host.wait_jobs([follow])
        env.check(follow.entry["status"] == DEFS.ST_OK, f"the map job after a {target} write error completed "
                  f"{status_name(follow.entry['status'])}")
    await host.finish()


@testcase(cycles=60_000)
async def test_map_bad_headers(env):
    rng = env.rng
    narrow = dna_profile(band_width=17)
    host, _ = await setup(env, {0: (6, 6)}, profiles={0: default_profile(), 1: narrow})
    reference, _ = make_reference(rng, 3000)
    index = Index(host, reference, bits=10)
    base = index.header
    bad_index = DEFS.ST_BAD_INDEX
    bad_buffer = DEFS.ST_BAD_BUFFER
    jobs = []
    expect = {}

    def case(status, changes=None, slot=0, target=None, forbid_header=False, **options):
        target = index if target is None else target
        header = replace(target.header, **(changes or {}))
        addr = target.place_header(header, isolate=True)
        job = host.map_job(0, target, sample_read(rng, target.reference, 200, 0.01), slot=slot, header=header,
                           header_addr=addr, isolate=True, **options)
        if status is not None:
            # a job that ends before its seeding never reads its read
            host.forbid(job)
        if forbid_header:
            env.port.forbidden.append(target.last_block)
        jobs.append(job)
        expect[job.cookie] = status
        return job

    # header fields, one range at a time
    for changes in ({"ref_len": 0}, {"k": 9}, {"k": 29}, {"w": 0}, {"w": 33}, {"bits": 7}, {"bits": 29},
                    {"k": 10, "bits": 21}, {"repeat_limit": 0}, {"max_dist": 0}, {"min_anchors": 0}, {"chains": 0},
                    {"chains": 5}, {"margin": 33}):
        case(bad_index, changes)
    case(bad_index, {"margin": 9}, slot=1)
    for changes in ({"ref_len": 0}, {"k": 9}, {"chains": 0}, {"margin": 33}):
        env.check(model_map.header_status(replace(base, **changes), 64) == bad_index,
                  f"the model passes a header with {changes}")

    # edges of every range that still map
    for fields in ({"k": 10, "w": 1}, {"k": 28, "w": 32}, {"bits": 8}):
        edge = Index(host, reference, **dict({"bits": 10}, **fields))
        case(None, target=edge)
    for changes in ({"margin": 32}, {"chains": 4}, {"repeat_limit": 65535, "max_dist": 65535, "max_gap": 0},
                    {"max_gap": 65535, "wlin": 255, "wlog": 255}, {"wlin": 0, "wlog": 0, "min_score": -100},
                    {"min_anchors": 255}, {"ref_enc": index.enc | 0xFE}):
        case(None, changes)
    case(None, {"margin": 8}, slot=1)

    # buffers too small for the records and shares, and those just big enough
    case(bad_buffer, rsize=2 * REC - 1, cigar=False)
    case(bad_buffer, rsize=2 * REC + 7, cigar=True)
    case(None, rsize=2 * REC, cigar=False)
    case(None, rsize=2 * REC + 8, cigar=True)

    # descriptor checks, which come before the header read
    case(DEFS.ST_BAD_BUFFER, raddr=host.memory.alloc(256, align=32) + 4, rsize=256, forbid_header=True)
    case(DEFS.ST_BAD_BUFFER, rsize=REC - 1, cigar=False, forbid_header=True)
    case(DEFS.ST_BAD_LENGTH, qlen=0, forbid_header=True)
    case(DEFS.ST_BAD_LENGTH, qlen=DEFS.MAX_LEN + 1, forbid_header=True)
    case(DEFS.ST_BAD_MODE, ctrl=1 << DEFS.CTRL_PROTEIN, forbid_header=True)
    case(DEFS.ST_BAD_PROFILE, slot=5, forbid_header=True)
    ignored = case(None)
    ignored.patch(tlen=0)

    await run_all(host, jobs, batch=4)
    await host.finish()
    for job in jobs:
        want = expect[job.cookie]
        seen = job.entry["status"]
        env.check(seen == want if want is not None else seen not in DESC_CHECKS + BEFORE_EXTENSIONS,
                  f"{job.describe()} with header {job.header} completed {status_name(seen)}, expected "
                  f"{status_name(want) if want is not None else 'a mapped result'}")


def host_pair(rng, length, rate=0.05):
    query = random_dna(rng, length)
    target = mutate(rng, query, rate)
    return query, target


@testcase(cycles=90_000, read_latency=200, write_latency=200, backpressure=0.1)
async def test_map_mixed_traffic(env):
    rng = env.rng
    profiles = {0: default_profile(), 1: dna_profile(match=1, mismatch=-3, gap_open=5, gap_extend=2, band_width=48)}
    host, _ = await setup(env, {queue: (3, 3) for queue in range(DEFS.NUM_QUEUES)}, profiles)
    reference, starts = make_reference(rng, 16_000, copies=((800, 2),))
    indexes = [Index(host, reference), Index(host, make_reference(rng, 6000)[0], k=13, w=8, chains=1, margin=8)]

    async def feed(queue, jobs):
        position = 0
        while position < len(jobs):
            batch = jobs[position:position + rng.randint(1, 3)]
            for job in batch:
                await host.submit(job, doorbell=False)
            await host.doorbell(queue)
            position += len(batch)
            await env.cycles(rng.choice((0, 50, 300)))

    feeders = []
    every = []
    for queue in range(DEFS.NUM_QUEUES):
        jobs = []
        for _ in range(2):
            index = rng.choice(indexes)
            read = sample_read(rng, index.reference, rng.randint(100, 350))
            jobs.append(host.map_job(queue, index, read, cigar=rng.random() < 0.6, slot=rng.randrange(2)))
        for _ in range(3):
            query, target = host_pair(rng, rng.randint(30, 300))
            jobs.append(host.job(queue, query, target, slot=rng.randrange(2), mode=rng.choice((0, 1, 2)),
                                 cigar=rng.random() < 0.5))
        rng.shuffle(jobs)
        every += jobs
        feeders.append(host.spawn(feed(queue, jobs)))
    for feeder in feeders:
        await feeder
    await host.wait_jobs(every)
    await host.finish()
    env.log.info("mixed traffic %s", statuses(every))


async def engine_sampler(env, host, samples, interval=40):
    everyone = (1 << env.num_engines) - 1
    while True:
        value = await host.read(DEFS.REG_ENG_STATUS)
        samples.append(bin(value >> 8 & everyone).count("1"))
        await env.cycles(interval)


def steps(job):
    if isinstance(job, MapJob):
        total = 0
        for chain in range(job.entry["words"]):
            record = unpack_record(job.host.memory.read(job.record_addr(chain), REC))
            total += len(job.query) - record["qoff"] + record["tlen"] - 1
        return total
    return len(job.query) + len(job.target) - 1


@testcase(cycles=150_000, read_latency=200, write_latency=200)
async def test_map_measure(env):
    rng = env.rng
    host, log = await setup(env, {0: (5, 5), 1: (5, 5)})
    reference, _ = make_reference(rng, 30_000)
    index = Index(host, reference)

    # phases of one 250-symbol read alone
    job = host.map_job(0, index, sample_read(rng, reference, 250), isolate=True)
    phases = Phases(env, host, log, job)
    await host.submit(job)
    await phases.wait(phases.extending, "the first extension")
    await host.wait_jobs([job])
    start = phases.start
    header = min(log.requests(job.taddr, job.taddr + HDR, start))
    fetch = min(log.requests(job.qaddr, job.qaddr + job.qbytes, start))
    extension = min(extension_reads(log, job, phases.lookup_end + 1))
    records = [min(burst.first_cycle for burst in host.bursts if burst.first_cycle >= start
                   and overlaps(burst.byte_ranges(), job.record_addr(chain), job.record_addr(chain) + REC))
               for chain in range(job.entry["words"])]
    marks = [("doorbell to header read", start, header), ("header read to read fetch", header, fetch),
             ("seeding and lookup", fetch, phases.lookup_end),
             ("sort, chaining and selection", phases.lookup_end, extension)]
    previous = extension
    for chain, cycle in enumerate(records):
        marks.append((f"extension {chain} to its record", previous, cycle))
        previous = cycle
    marks.append(("last record to completion", previous, job.entry_cycle))
    print("MAP_PHASES " + ", ".join(f"{name} {end - begin}" for name, begin, end in marks))

    # a batch of map jobs alone
    reads = random_reads(rng, reference, 32, (250, 250))
    jobs = [host.map_job(0, index, read) for read in reads]
    samples = []
    sampler = env.start_task(engine_sampler(env, host, samples))
    begin = env.cycle
    await run_all(host, jobs, batch=8)
    sampler.cancel()
    elapsed = max(job.entry_cycle for job in jobs) - begin
    busy = sum(samples) / max(len(samples), 1) / env.num_engines
    placed = 0
    for job in jobs:
        if not job.entry["words"]:
            continue
        record = unpack_record(host.memory.read(job.record_addr(0), REC))
        truth = job.truth
        placed += (record["flags"] & 1 == truth.minus and record["r0"] >= truth.start - LOCUS_SLACK
                   and record["r1"] <= truth.end + LOCUS_SLACK)
    print(f"MAP_RATE {len(jobs)} map jobs of 250 symbols in {elapsed} cycles, "
          f"{len(jobs) * 1e6 / elapsed:.0f} per million cycles, engines busy {100 * busy:.1f}% of "
          f"{len(samples)} samples, first chain at the true locus for {placed} of {len(jobs)} reads")

    # host jobs beside a queue of map jobs
    jobs = [host.map_job(0, index, read) for read in random_reads(rng, reference, 16, (250, 250))]
    others = []
    for _ in range(16):
        query = random_dna(rng, 250)
        target = (mutate(rng, query, 0.05) + random_dna(rng, 400))[:400]
        others.append(host.job(1, query, target, mode=SEMI, cigar=True))
    begin = env.cycle
    feeders = [host.spawn(run_all(host, jobs, batch=4)), host.spawn(run_all(host, others, batch=4))]
    for feeder in feeders:
        await feeder
    elapsed = max(job.entry_cycle for job in jobs + others) - begin
    host_steps = sum(steps(job) for job in others)
    map_steps = sum(steps(job) for job in jobs)
    print(f"MAP_SHARE host jobs took {100 * host_steps / (host_steps + map_steps):.1f}% of the engine steps "
          f"({host_steps} host, {map_steps} extension) beside a queue of map jobs, in {elapsed} cycles")
    await host.finish()
