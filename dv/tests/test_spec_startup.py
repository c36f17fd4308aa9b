# Start-up tests

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    CTRL_CMD_ENABLE,
    CTRL_CPL_ENABLE,
    CTRL_START,
    DEVICE_LATENCY_MAX,
    RESP_OKAY,
    SLOT_COUNT,
    STATUS_INIT_DONE,
    STATUS_INIT_ERROR,
    Csr,
)
from command_bench import CommandBench, RegionSpec, chain, rule_pool
from env.fault_bench import clean_pool
from env.records import FaultCode, TcamOp
from spec_watch import AxiWatch

ROUTE = RegionSpec(0, base=0, size=64, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
GLOBAL_FAIL = 0xEEEE0000

# Cycles the block takes to clear its memories after reset
MEMORY_CLEAR = 8192

# Margin for the cycles between a register write taking effect and its response
WRITE_MARGIN = 4


def route_rules():
    return chain(ROUTE.region, 32, 0x0A0B0C0D, (8, 16, 24), 1, 0x11000000)


async def setup_rings(bench, ctrl):
    """Program and enable both rings without touching START."""
    env = bench.env
    for register, value in ((Csr.CMD_BASE_LO, 0x10000), (Csr.CMD_BASE_HI, 0),
                            (Csr.CMD_LOG2_SIZE, 4), (Csr.CPL_BASE_LO, 0x80000),
                            (Csr.CPL_BASE_HI, 0), (Csr.CPL_LOG2_SIZE, 4)):
        await bench.csr_write(register, value)
    env.cmd_base, env.cmd_size, env.cmd_prod = 0x10000, 16, 0
    env.cpl_base, env.cpl_size, env.cpl_cons = 0x80000, 16, 0
    await bench.csr_write(Csr.CTRL, ctrl | CTRL_CMD_ENABLE | CTRL_CPL_ENABLE)
    bench.read_log.clear()
    bench.write_log.clear()
    bench.read_cursor = 0
    bench.cpl_write_cursor = 0


@cocotb.test()
async def test_start_up_sequence(dut):
    """With the rings enabled, a command pending and a lookup offered from
    reset on, nothing is fetched or searched before start-up ends. The device
    sweep starts no earlier than DEVICE_LATENCY_MAX + 2 cycles after START and
    invalidates every slot once, one per cycle, and INIT_DONE waits for the
    8,192 cycles of the memory clear."""
    bench = CommandBench(dut, "test_start_up_sequence", latency=7, seed=631, budget=1_000_000)
    env = bench.env
    rules = route_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([], pool=pool, start=False)
    reset_end = env.cycle
    await env.device.scramble()
    env.device.read_ops()

    bench.log.info("region, rings, commands and lookups before START")
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL)
    await bench.configure(ROUTE)
    await setup_rings(bench, 0)
    watch = AxiWatch(bench)
    commands = [rule.insert() for rule in rules] + [rule.read() for rule in rules]
    indices = bench.next_indices(len(commands))
    submit_cycle = env.cycle
    await env.submit(commands)
    await bench.start_searches(pool)

    await bench.csr_write(Csr.DEVICE_LATENCY, env.latency)
    resp = await bench.csr_write(Csr.CTRL, CTRL_START | CTRL_CMD_ENABLE | CTRL_CPL_ENABLE)
    bench.expect(resp == RESP_OKAY, f"START: response {resp}")
    started = env.cycle
    await env.wait_status(STATUS_INIT_DONE, STATUS_INIT_DONE, 40_000)
    bench.log.info("reset ended at cycle %d, START at %d, INIT_DONE seen at %d", reset_end, started,
                   env.cycle)
    completions = await env.collect(len(commands))
    bench.check_completions(commands, indices, completions, submit_cycle, env.cycle)
    await bench.stop_searches()
    watch.stop()

    ops = env.device.read_ops()
    first_write = next((op.cycle for op in ops if op.op != TcamOp.INVALIDATE), None)
    sweep = [op for op in ops if op.op == TcamOp.INVALIDATE
             and (first_write is None or op.cycle < first_write)]
    bench.expect(len(sweep) == SLOT_COUNT and {op.index for op in sweep} == set(range(SLOT_COUNT)),
                 f"start-up sweep of {len(sweep)} INVALIDATEs over {len({op.index for op in sweep})} "
                 "slots")
    if sweep:
        gaps = [later.cycle - earlier.cycle for earlier, later in zip(sweep, sweep[1:])]
        bench.expect(all(gap == 1 for gap in gaps),
                     f"sweep INVALIDATEs not one per cycle: gaps {sorted(set(gaps))}")
        earliest = started - WRITE_MARGIN + DEVICE_LATENCY_MAX + 2
        bench.expect(sweep[0].cycle >= earliest,
                     f"first sweep INVALIDATE at cycle {sweep[0].cycle}, START taken no earlier "
                     f"than {started - WRITE_MARGIN}")
        done = max(sweep[-1].cycle, reset_end + MEMORY_CLEAR - WRITE_MARGIN)
        first_read = watch.read_starts[0] if watch.read_starts else None
        bench.expect(first_read is not None and first_read > done,
                     f"first descriptor read at {first_read}, start-up ends after {done}")
        first_search = bench.last_batch.pairs()[0][0].cycle if bench.last_batch.pairs() else None
        bench.expect(first_search is not None and first_search > done,
                     f"first lookup taken at {first_search}, start-up ends after {done}")
        bench.log.info("sweep cycles %d to %d, first read %s, first lookup %s", sweep[0].cycle,
                       sweep[-1].cycle, first_read, first_search)
    status = await env.csr_read(Csr.STATUS)
    bench.expect(not status & STATUS_INIT_ERROR, f"STATUS 0x{status:x} with INIT_ERROR")
    records = await env.drain_faults()
    bench.expect(not records, f"records after a clean start {[str(r) for r in records]}")
    bench.fail(watch.errors)
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_init_sweep_error_record(dut):
    """Two slots whose INVALIDATE fails on every pass, one with the parity flag
    and one with its response lost: four whole passes, one
    INIT_SWEEP_ERROR record with no region and a detail of 2, INIT_ERROR set,
    and start-up still ends."""
    bench = CommandBench(dut, "test_init_sweep_error_record", latency=5, seed=632,
                         budget=1_000_000)
    env = bench.env
    rules = route_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([], pool=pool, start=False)
    await env.device.scramble()
    env.device.read_ops()
    await env.device.force_parity(TcamOp.INVALIDATE, perform=False, count=4, index=777)
    await env.device.drop_response(TcamOp.INVALIDATE, count=4, index=2000)
    await bench.start()
    await env.device.wait_fired(limit=100)
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & (STATUS_INIT_DONE | STATUS_INIT_ERROR) == STATUS_INIT_DONE | STATUS_INIT_ERROR,
                 f"STATUS 0x{status:x} after four failing passes")
    records = await env.drain_faults()
    sweep = [r for r in records if r.code == FaultCode.INIT_SWEEP_ERROR]
    bench.expect([(r.region_valid, r.slot, r.detail) for r in sweep] == [(False, 0, 2)],
                 f"records {[str(r) for r in records]}, expected one INIT_SWEEP_ERROR with detail 2")
    ops = env.device.read_ops()
    passes = [sum(1 for op in ops if op.op == TcamOp.INVALIDATE and op.index == slot)
              for slot in (0, 777, 2000, SLOT_COUNT - 1)]
    bench.expect(passes == [4, 4, 4, 4], f"INVALIDATEs of slots 0, 777, 2000 and 4095: {passes}")

    bench.log.info("commands after the failed sweep")
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL)
    await bench.configure(ROUTE)
    await bench.setup_rings(cmd_log2=4, cpl_log2=4)
    await bench.run([rule.insert() for rule in rules] + [rule.read() for rule in rules], pool=pool,
                    label="rules")
    await ClockCycles(dut.clk, 10)
    bench.finish()
