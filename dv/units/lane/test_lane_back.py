import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from cocotbext.axi.sparse_memory import SparseMemory

from test_lane import (QUERY_KINDS, SEED_OFFSET, STALL_LIMIT, TWO_BIT, BandModel, Job, ReadDmaModel, TableModel,
                       drive_job, reset)

BAND_TAG = 2
LANE_TAG = 3
# cycles from the last hand-back until both flushed contexts have left lane_busy
BUSY_SETTLE = 4
FOLLOW_JOBS = 6


class NextJobBand:
    """The band's next-job slot as the band controller keeps it. A job is taken while the slot is empty,
    its kill bit is sampled from the cycle after the take, and a park or kill hands it back."""

    def __init__(self, dut):
        self.dut = dut
        self.valid = False
        self.tag = 0
        self.kill = False
        self.want = False

    def drive(self, park):
        dut = self.dut
        self.ready = self.want and not self.valid
        self.back = (park or self.kill) and self.valid
        dut.band_job_ready.value = int(self.ready)
        dut.band_back.value = int(self.back)
        dut.band_back_tag.value = self.tag

    def sample(self, kill_bits):
        dut = self.dut
        take = self.ready and int(dut.lane_job_valid.value)
        self.kill = self.valid and not take and bool(kill_bits >> self.tag & 1)
        if self.back:
            self.valid = False
        if take:
            self.valid = True
            self.tag = int(dut.lane_job_tag.value)
        return take


async def hand_back_case(dut, seed, take_kill, later_kill=0, kill_at=None, park_at=None):
    rng = random.Random(seed + SEED_OFFSET)
    memory = SparseMemory(2 ** 64)
    next_addr = [rng.randrange(1 << 20, 1 << 40)]

    def place(length):
        addr = next_addr[0] + rng.randrange(0, 300)
        next_addr[0] = addr + length + 4096
        return addr

    held = [Job(rng, memory, tag, place, False, TWO_BIT, False) for tag in (BAND_TAG, LANE_TAG)]
    follow = [Job(rng, memory, 8 + index, place, False, *QUERY_KINDS[index % len(QUERY_KINDS)])
              for index in range(FOLLOW_JOBS)]

    tables = TableModel(dut, rng)
    dma = ReadDmaModel(dut, rng, memory, set())
    band = NextJobBand(dut)
    await reset(dut)

    # both jobs bound, the band takes the first once its header is in
    now = 0
    queued = 0
    taken_at = None
    kill_bits = 0
    park = False
    backs = []
    last_back = None
    while True:
        await FallingEdge(dut.clk)
        now += 1
        all_bound = queued == len(held)
        if queued < len(held):
            drive_job(dut, held[queued])
            dut.disp_job_valid.value = 1
            if int(dut.eng_job_ready.value):
                queued += 1
        else:
            dut.disp_job_valid.value = 0
        tables.cycle(now)
        dma.cycle(now)

        band.want = all_bound and taken_at is None
        if band.want and int(dut.lane_job_valid.value):
            kill_bits = take_kill
        if taken_at is not None and kill_at is not None and now == taken_at + kill_at:
            kill_bits |= later_kill
        if taken_at is not None and park_at is not None and now == taken_at + park_at:
            park = True
        dut.eng_tag_kill.value = kill_bits
        dut.disp_park.value = int(park)
        band.drive(park)

        await ReadOnly()
        if int(dut.eng_handback_valid.value):
            backs.append(int(dut.eng_handback_tag.value))
            last_back = now
        if band.sample(kill_bits):
            assert band.tag == BAND_TAG, f"the lane offered tag {band.tag} first"
            taken_at = now
        if len(backs) >= 2 and now - last_back >= BUSY_SETTLE:
            break
        assert now < 2000, f"hand-backs {backs} after {now} cycles"

    assert sorted(backs) == [BAND_TAG, LANE_TAG], f"hand-backs {backs}, expected {BAND_TAG} and {LANE_TAG} once"
    assert backs[0] == LANE_TAG, f"hand-backs {backs}, so the lane did not hand back its job first"
    assert not int(dut.lane_busy.value), "a handed-back job still counts as busy"
    dut._log.info("hand-backs %s, the band took its job in cycle %d", backs, taken_at)

    # later jobs get their own items only, after the handed-back reads have drained
    follow_band = BandModel(dut, rng, follow, tables, set())
    queued = 0
    last_items = 0
    last_progress = now
    while not (follow_band.finished() and queued == len(follow) and not int(dut.lane_busy.value)):
        await FallingEdge(dut.clk)
        now += 1
        dut.eng_tag_kill.value = 0
        dut.disp_park.value = 0
        dut.band_back.value = 0
        if queued < len(follow):
            drive_job(dut, follow[queued])
            dut.disp_job_valid.value = 1
            if int(dut.eng_job_ready.value):
                queued += 1
        else:
            dut.disp_job_valid.value = 0
        tables.cycle(now)
        dma.cycle(now)
        follow_band.cycle()
        assert not int(dut.eng_handback_valid.value), "hand-back without a park or kill"
        assert not follow_band.errors, "\n".join(follow_band.errors[:10])
        if follow_band.items != last_items:
            last_items = follow_band.items
            last_progress = now
        assert now - last_progress < STALL_LIMIT, f"no item for {STALL_LIMIT} cycles: streams at jobs " \
                                                  f"{follow_band.cur}"
    dut._log.info("%d later jobs, %d items", len(follow), follow_band.items)
    await ClockCycles(dut.clk, 20)


@cocotb.test()
async def test_kill_at_take(dut):
    """Both jobs killed in the cycle the band takes the first, so the lane hands back its job one cycle
    before the band hands back its own."""
    await hand_back_case(dut, 101, 1 << BAND_TAG | 1 << LANE_TAG)


@cocotb.test()
async def test_kill_lane_then_park(dut):
    """The lane's job alone is killed after the take and handed back, then a park hands back the band's job."""
    await hand_back_case(dut, 103, 0, 1 << LANE_TAG, kill_at=2, park_at=8)


@cocotb.test()
async def test_kill_lane_then_band(dut):
    """The lane's job is killed in the cycle of the take and the band's job a few cycles later."""
    await hand_back_case(dut, 107, 1 << LANE_TAG, 1 << BAND_TAG, kill_at=5)
