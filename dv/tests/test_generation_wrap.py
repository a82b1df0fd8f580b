import logging
import time
from collections import deque

import cocotb
import config
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from driver import GO, Host, dna_profile, mutate, random_dna
from env import BEAT_BYTES, CLOCK_PERIOD_PS, DEFS, Env, seed_for

IMAGE_ADDR = 0x4_FF80_1000
COMMIT_LIMIT = 2_000


async def serve_image(dut, image, counts):
    # answers the commit's reads only, one beat per cycle, so a commit takes about 45 cycles
    edge = RisingEdge(dut.clk)
    bursts = deque()
    current = None
    dut.m_axi_arready.value = 1
    while True:
        await edge
        if current is not None and int(dut.m_axi_rready.value):
            current[1] += 1
            if current[1] == current[2]:
                current = None
        if int(dut.m_axi_arvalid.value):
            ident = int(dut.m_axi_arid.value)
            addr = int(dut.m_axi_araddr.value) & ~(BEAT_BYTES - 1)
            bursts.append([ident, 0, int(dut.m_axi_arlen.value) + 1, addr])
            counts["reads"] += 1
        if current is None and bursts:
            current = bursts.popleft()
        if current is None:
            dut.m_axi_rvalid.value = 0
            continue
        ident, sent, beats, addr = current
        offset = addr + BEAT_BYTES * sent - IMAGE_ADDR
        if offset < 0 or offset + BEAT_BYTES > len(image):
            raise AssertionError(f"commit read {addr + BEAT_BYTES * sent:#x} outside the profile image")
        dut.m_axi_rid.value = ident
        dut.m_axi_rdata.value = int.from_bytes(image[offset:offset + BEAT_BYTES], "little")
        dut.m_axi_rresp.value = 0
        dut.m_axi_rlast.value = int(sent == beats - 1)
        dut.m_axi_rvalid.value = 1


# a slot's generation wraps from 65,535 to 1
@cocotb.test()
async def test_generation_wrap(dut):
    name = "test_generation_wrap"
    seed = seed_for(name)
    dut._log.info("%s seed %d", name, seed)
    last = (1 << DEFS.GEN_W) - 1
    slot = 6
    cells = config.PARAMETERS.get("NUM_CELLS", 64)
    profile = dna_profile(band_width=min(64, cells))
    image = profile.to_image()
    image += bytes(-len(image) % BEAT_BYTES + BEAT_BYTES)

    # the block and the commit reads alone, because the full testbench takes longer per cycle
    for port in ("awvalid", "wvalid", "arvalid"):
        getattr(dut, f"s_axil_{port}").value = 0
    for port in ("bready", "rready"):
        getattr(dut, f"s_axil_{port}").value = 1
    for port in ("arready", "rvalid", "awready", "wready", "bvalid"):
        getattr(dut, f"m_axi_{port}").value = 0
    dut.rst_n.value = 0
    Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=getattr(config, "CLOCK_START_HIGH", True))
    logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
    axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
    await ClockCycles(dut.clk, 8)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 4)
    counts = {"reads": 0}
    server = cocotb.start_soon(serve_image(dut, image, counts))

    async def write(offset, value):
        response = await axil.write(offset, value.to_bytes(4, "little"))
        assert response.resp == 0, f"s_axil write of {offset:#05x} answered {response.resp}"

    async def read(offset):
        response = await axil.read(offset, 4)
        assert response.resp == 0, f"s_axil read of {offset:#05x} answered {response.resp}"
        return int.from_bytes(response.data, "little")

    async def commit(gen):
        await write(DEFS.REG_PROF_CMD, GO | slot)
        for _ in range(COMMIT_LIMIT):
            status = await read(DEFS.REG_PROF_STATUS)
            if not status & 1:
                break
        else:
            raise AssertionError(f"commit of generation {gen} did not end")
        seen = ((status >> 4) & 0xF, (status >> 8) & 0x7, status >> 16)
        assert seen == (DEFS.PRES_DONE, slot, gen), (f"PROF_STATUS gives result {seen[0]} slot {seen[1]} "
                                                     f"generation {seen[2]}, expected DONE of slot {slot} "
                                                     f"generation {gen}")

    await write(DEFS.REG_PROF_ADDR_LO, IMAGE_ADDR & 0xFFFFFFFF)
    await write(DEFS.REG_PROF_ADDR_HI, IMAGE_ADDR >> 32)
    started = time.time()
    for gen in range(1, last - 1):
        await commit(gen)
        if gen % 8192 == 0:
            dut._log.info("generation %d after %.0f s", gen, time.time() - started)
    seen = await read(DEFS.REG_PROF_SLOT + 4 * slot) & 0xFFFF
    assert seen == last - 2, f"PROF_SLOT[{slot}] at generation {seen} before the wrap, expected {last - 2}"
    server.kill()
    dut.m_axi_rvalid.value = 0

    # jobs pinned on both sides of the wrap, under the full testbench
    env = Env(dut, name, seed, 400_000)
    env.axil = axil
    env.in_reset = False
    env.start_task(env.tick())
    host = Host(env)
    host.activate(slot, last - 2, profile)
    await host.setup_queue(0, sq_log2=3, cq_log2=3)
    jobs = []
    for _ in range(5):
        await host.commit(slot, profile)
        query = random_dna(env.rng, env.rng.randint(40, 160))
        job = host.job(0, query, mutate(env.rng, query), slot=slot)
        jobs.append(job)
        await host.submit(job)
        await host.wait_idle()
    gens = [job.entry["gen"] for job in jobs]
    env.check(gens == [last - 1, last, 1, 2, 3], f"jobs pinned generations {gens} across the wrap")
    await host.finish()
    dut._log.info("%d commit reads", counts["reads"])
