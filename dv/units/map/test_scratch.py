import cocotb
from map_bench import Bench, Index

@cocotb.test()
async def test_one(dut):
    bench = Bench(dut, 3)
    await bench.start()
    rng = bench.rng
    index = Index(bench, 6000)
    read = index.sample(rng, 120)
    job = bench.job(index, read, index.header(chains=1))
    for i in range(400):
        await bench.run(lambda: False, 1)
        ctx = dut.u_ctx
        if i % 10 == 0 or i < 30:
            dut._log.info(f"{i} tab {int(dut.u_table.map_state_q.value):06x} front {int(ctx.map_front_state_q.value)} back {int(ctx.map_back_state_q.value)} hdr {int(ctx.map_hdr_req_pend_q.value)}{int(ctx.map_hdr_rsp_pend_q.value)} tbl {int(ctx.map_tbl_req_pend_q.value)}{int(ctx.map_tbl_rsp_pend_q.value)} seed {int(ctx.map_seed_pend_q.value)}{int(ctx.map_seed_live_q.value)} look {int(ctx.map_look_pend_q.value)}{int(ctx.map_look_live_q.value)}{int(ctx.map_look_done_q.value)} div {int(ctx.map_div_busy_q.value)} reqs {[len(r) for r in bench.requests]} seedst {int(dut.u_lookup.st.value)}")
    bench.failures.clear()
