# Host interface tests

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from atc_defs import (
    CTRL_CMD_ENABLE,
    CTRL_CPL_ENABLE,
    CTRL_QUIESCE,
    CTRL_START,
    DESC_BYTES,
    STATUS_CPL_HALTED,
    STATUS_IDLE,
    Csr,
    Descriptor,
    Reason,
    prefix_key_mask,
)
from command_bench import RegionSpec, RuleSpec, chain, rule_pool
from env.fault_bench import FaultBench, clean_pool
from env.records import FaultCode, PoolEntry
from spec_watch import AxiWatch

ROUTE = RegionSpec(0, base=0, size=128, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
ACL = RegionSpec(2, base=512, size=64, key_width=64, acl=True, default_action=0xD0000002,
                 fail_action=0xF0000002)
OFF = 5
GLOBAL_FAIL = 0xEEEE0000

# FETCH_ERROR and CPL_WRITE_ERROR detail fields
RESP_FIELD = 16
WRONG_ID_BIT = 1 << 18
RLAST_BIT = 1 << 19
STRAY_BIT = 1 << 20


def route_rules(first=1):
    rules = chain(ROUTE.region, 32, 0x0A0B0C0D, (8, 12, 16, 20, 24, 28), first, 0x11000000)
    rules += chain(ROUTE.region, 32, 0xC0A80101, (10, 18, 26), first + 10, 0x12000000)
    rules += chain(ROUTE.region, 32, 0x64400001, (9, 17, 25, 32), first + 20, 0x13000000)
    return rules


def acl_rules(first=100):
    rules = []
    for number in range(8):
        key = 0x1000 + 0x111 * number
        rule = RuleSpec(ACL.region, first + number, key, 0xFFFF, 0x21000000 | number, number % 3)
        rule.probe_key = key | (number << 40)
        rules.append(rule)
    return sorted(rules, key=lambda rule: rule.priority)


@cocotb.test()
async def test_axi_burst_attributes(dut):
    """Every burst on the host memory port has ID 0, eight beats of eight
    bytes, INCR, zero lock, cache, prot and qos, every strobe set, WLAST on
    the eighth beat, and a 64-byte aligned address inside its ring."""
    bench = FaultBench(dut, "test_axi_burst_attributes", latency=4, seed=621, budget=1_000_000,
                       axi_pause=0.3, axil_pause=0.2)
    rules = route_rules() + acl_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([ROUTE, ACL], pool=pool, global_fail_action=GLOBAL_FAIL, cmd_log2=4,
                         cpl_log2=5)
    watch = AxiWatch(bench)
    commands = [rule.insert() for rule in rules] + [Descriptor.fence()]
    commands += [rule.read() for rule in rules[::2]] + [rule.delete() for rule in rules[1::3]]
    for first in range(0, len(commands), 12):
        await bench.run(commands[first:first + 12], pool=pool, label=f"commands {first}..")
    await ClockCycles(dut.clk, 50)
    watch.stop()
    bench.log.info("%d read bursts, %d write bursts, %d written in full, at most %d reads in flight",
                   watch.reads, watch.writes, watch.bursts_written, watch.most_reads_open)
    bench.expect(watch.reads == len(commands) and watch.writes == len(commands),
                 f"{watch.reads} read and {watch.writes} write bursts for {len(commands)} commands")
    bench.expect(watch.bursts_written == len(commands), f"{watch.bursts_written} write bursts of "
                                                        f"eight beats for {len(commands)} commands")
    bench.fail(watch.errors)
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_quiesce_and_idle(dut):
    """With CTRL.QUIESCE set, no new AXI transaction starts, STATUS.IDLE rises
    and shows none outstanding, and the rings stand still. Cleared again,
    every command completes in order."""
    bench = FaultBench(dut, "test_quiesce_and_idle", latency=6, seed=622, budget=1_500_000,
                       axi_pause=0.5)
    env = bench.env
    rules = route_rules() + acl_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([ROUTE, ACL], pool=pool, global_fail_action=GLOBAL_FAIL, cmd_log2=6,
                         cpl_log2=6)
    watch = AxiWatch(bench)
    commands = [rule.insert() for rule in rules] + [rule.read() for rule in rules]
    commands += [Descriptor.fence()] * 6

    bench.log.info("%d commands, then QUIESCE once some have completed", len(commands))
    await bench.start_searches(pool)
    indices = bench.next_indices(len(commands))
    submit_cycle = env.cycle
    await env.submit(commands)
    for _ in range(400):
        if await env.csr_read(Csr.CPL_PROD) >= 4:
            break
    reads = watch.reads
    for _ in range(2000):
        if watch.reads > reads:
            break
        await RisingEdge(dut.clk)
    open_at_quiesce = (watch.reads_open, watch.writes_open)
    bench.expect(sum(open_at_quiesce), "no descriptor read started before QUIESCE was written")
    ctrl = CTRL_START | CTRL_CMD_ENABLE | CTRL_CPL_ENABLE
    await env.csr_write(Csr.CTRL, ctrl | CTRL_QUIESCE)
    quiesced = env.cycle
    read_count, write_count = len(watch.read_starts), len(watch.write_starts)

    idle_seen = None
    for _ in range(300):
        status = await env.csr_read(Csr.STATUS)
        if status & STATUS_IDLE:
            idle_seen = env.cycle
            bench.expect(watch.reads_open == 0 and watch.writes_open == 0,
                         f"STATUS.IDLE at cycle {idle_seen} with {watch.reads_open} reads and "
                         f"{watch.writes_open} writes outstanding")
            break
        await ClockCycles(dut.clk, 8)
    bench.expect(idle_seen is not None, f"STATUS.IDLE not seen within {env.cycle - quiesced} cycles "
                                        "of QUIESCE")
    cons = await env.csr_read(Csr.CMD_CONS)
    prod = await env.csr_read(Csr.CPL_PROD)
    await ClockCycles(dut.clk, 3000)
    late_reads = [cycle for cycle in watch.read_starts[read_count:] if cycle > quiesced + 1]
    late_writes = [cycle for cycle in watch.write_starts[write_count:] if cycle > quiesced + 1]
    bench.expect(not late_reads and not late_writes,
                 f"QUIESCE set at cycle {quiesced}: reads started at {late_reads[:4]}, writes at "
                 f"{late_writes[:4]}")
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & STATUS_IDLE, f"STATUS 0x{status:x} lost IDLE while quiesced")
    bench.expect(await env.csr_read(Csr.CMD_CONS) == cons and await env.csr_read(Csr.CPL_PROD) == prod,
                 "CMD_CONS or CPL_PROD moved while quiesced")
    bench.log.info("quiesced at cycle %d with %d reads and %d writes outstanding, idle seen at %s, "
                   "CMD_CONS %d, CPL_PROD %d of %d", quiesced, *open_at_quiesce, idle_seen, cons, prod,
                   len(commands))
    bench.expect(prod < len(commands), "every command completed before QUIESCE, so it was not tried")

    bench.log.info("QUIESCE cleared")
    await env.csr_write(Csr.CTRL, ctrl)
    completions = await env.collect(len(commands))
    collect_cycle = env.cycle
    await bench.stop_searches()
    watch.stop()
    bench.check_completions(commands, indices, completions, submit_cycle, collect_cycle)
    bench.fail(bench.checker.check())
    bench.fail(watch.errors)
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_fetch_and_completion_error_fields(dut):
    """FETCH_ERROR records give the command index, the response and the
    wrong-ID, RLAST and stray-beat bits, and CPL_WRITE_ERROR records the
    completion index and the response. Neither names a region or a slot."""
    bench = FaultBench(dut, "test_fetch_and_completion_error_fields", latency=4, seed=623,
                       budget=1_500_000)
    env = bench.env
    rules = route_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([ROUTE], pool=pool, global_fail_action=GLOBAL_FAIL, cmd_log2=4, cpl_log2=4)
    await bench.run([rule.insert() for rule in rules[:6]], pool=pool, label="rules")

    bench.log.info("four descriptor fetch errors")
    commands = [rule.insert() for rule in rules[6:]] + [rules[0].read(), rules[1].read()]
    indices = bench.next_indices(len(commands))
    faults = {1: ("SLVERR", 2), 3: ("DECERR", 7), 5: ("wrong_id", 4), 7: ("early_last", 3)}
    for position, (kind, beat) in faults.items():
        address = env.cmd_entry_address(indices[position]) + 8 * beat
        if kind == "SLVERR":
            env.inject_read_error(address, length=8)
        elif kind == "DECERR":
            bench.inject_decerr(address, length=8)
        else:
            bench.mark_read_beat(address, kind)
    await env.drain_faults()
    submit_cycle = env.cycle
    completions = await env.run_commands(commands)
    bench.check_completions(commands, indices, completions, submit_cycle, env.cycle,
                            fetch_errors=set(faults))
    records = await env.drain_faults()
    wanted = {
        indices[1]: (2 << RESP_FIELD, 0x3 << RESP_FIELD | WRONG_ID_BIT | RLAST_BIT | STRAY_BIT),
        indices[3]: (3 << RESP_FIELD, 0x3 << RESP_FIELD | WRONG_ID_BIT | RLAST_BIT | STRAY_BIT),
        indices[5]: (WRONG_ID_BIT, WRONG_ID_BIT | STRAY_BIT),
        indices[7]: (RLAST_BIT, RLAST_BIT | STRAY_BIT),
    }
    fetch = [record for record in records if record.code == FaultCode.FETCH_ERROR]
    bench.expect(len(fetch) == 4 and len(records) == 4, f"records {[str(r) for r in records]}")
    for record in fetch:
        index = record.detail & 0xFFFF
        bench.expect(index in wanted and not record.region_valid and record.slot == 0,
                     f"{record}: command index {index}, expected one of {sorted(wanted)}, no region, "
                     "slot 0")
        if index in wanted:
            value, field = wanted.pop(index)
            bench.expect(record.detail & field == value,
                         f"{record}: detail bits 20:16 0x{(record.detail >> 16) & 0x1F:x}, expected "
                         f"0x{value >> 16:x}")
    bench.expect(not wanted, f"no FETCH_ERROR record for command indices {sorted(wanted)}")

    bench.log.info("an R beat with no read outstanding")
    await ClockCycles(dut.clk, 200)
    await bench.send_stray_beat()
    await ClockCycles(dut.clk, 50)
    records = await env.drain_faults()
    bench.expect([(r.code, r.region_valid, r.slot, r.detail & (WRONG_ID_BIT | RLAST_BIT | STRAY_BIT))
                  for r in records] == [(FaultCode.FETCH_ERROR, False, 0, STRAY_BIT)],
                 f"stray beat: records {[str(r) for r in records]}")
    commands = [rules[2].read(), Descriptor.fence()]
    indices = bench.next_indices(len(commands))
    submit_cycle = env.cycle
    completions = await env.run_commands(commands)
    charged = {0} if completions[0].reason == Reason.FETCH_ERROR else set()
    bench.check_completions(commands, indices, completions, submit_cycle, env.cycle,
                            fetch_errors=charged)

    for kind, response in (("SLVERR", 2), ("DECERR", 3)):
        bench.log.info("completion write %s", kind)
        address = env.cpl_entry_address(env.cpl_cons)
        refused_index = env.cpl_cons
        if kind == "SLVERR":
            env.inject_write_error(address, length=DESC_BYTES, count=1)
        else:
            bench.inject_write_decerr(address, length=DESC_BYTES, count=1)
        commands = [rules[3].read(), Descriptor.fence()]
        indices = bench.next_indices(len(commands))
        submit_cycle = env.cycle
        await env.submit(commands)
        await env.wait_status(STATUS_CPL_HALTED, STATUS_CPL_HALTED, 100_000)
        records = await env.drain_faults()
        seen = [(r.code, r.region_valid, r.slot, r.detail & 0x3FFFF) for r in records]
        want = [(FaultCode.CPL_WRITE_ERROR, False, 0, refused_index | response << RESP_FIELD)]
        bench.expect(seen == want, f"completion write {kind}: records {[str(r) for r in records]}, "
                                   f"expected CPL_WRITE_ERROR of index {refused_index}")
        ctrl = await env.csr_read(Csr.CTRL)
        await env.csr_write(Csr.CTRL, (ctrl & ~CTRL_CPL_ENABLE) | CTRL_START)
        await env.csr_write(Csr.CTRL, ctrl | CTRL_START | CTRL_CPL_ENABLE | CTRL_CMD_ENABLE)
        env.cpl_cons = 0
        completions = await env.collect(len(commands), limit=100_000)
        bench.check_completions(commands, indices, completions, submit_cycle, env.cycle)
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_reason_precedence_pairs(dut):
    """Descriptors that break two rules each complete with the reason that
    comes first in check order, and change nothing. FLUSH_REGION of a table
    that is out of range or disabled is refused too."""
    bench = FaultBench(dut, "test_reason_precedence_pairs", latency=4, seed=624, budget=1_000_000)
    env = bench.env
    small = RegionSpec(4, base=1024, size=2, key_width=32, default_action=0xD0000004,
                       fail_action=0xF0000004)
    rules = route_rules()[:6]
    full = chain(small.region, 32, 0x0A0B0C0D, (8, 16), 60, 0x14000000)
    pool = clean_pool(rule_pool(rules + full, 32, bench.rng, extra_tables=()))
    pool += [PoolEntry(0x0A0B0C0D, OFF)]
    await bench.bring_up([ROUTE, ACL, small], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules + full], pool=pool, label="rules")
    inner = rules[1]
    key24, mask24 = prefix_key_mask(32, 0x0A0B0C, 24)
    key4, mask4 = prefix_key_mask(32, 0x7, 4)

    def with_bit(desc, word, bit):
        return desc.copy().set_bit(word, bit)

    pairs = [
        ("UNKNOWN_OPCODE before RESERVED_BITS", with_bit(Descriptor.build(0x7E), 0, 45),
         Reason.UNKNOWN_OPCODE),
        ("UNKNOWN_OPCODE 0 with a table", Descriptor.build(0, table=9), Reason.UNKNOWN_OPCODE),
        ("RESERVED_BITS before TABLE_INVALID", with_bit(Descriptor.delete(9, 1), 1, 0),
         Reason.RESERVED_BITS),
        ("RESERVED_BITS of FENCE before anything", Descriptor.build(6, table=9, handle=5000),
         Reason.RESERVED_BITS),
        ("TABLE_INVALID before HANDLE_RANGE", Descriptor.read(9, 5000), Reason.TABLE_INVALID),
        ("HANDLE_RANGE before a disabled table", Descriptor.delete(OFF, 4096), Reason.HANDLE_RANGE),
        ("disabled table before PREFIX_TOO_LONG",
         Descriptor.insert(OFF, 300, 1 << 40, 1 << 40, 1), Reason.TABLE_INVALID),
        ("disabled table before UNKNOWN_HANDLE", Descriptor.modify(OFF, 999, 5), Reason.TABLE_INVALID),
        ("PREFIX_TOO_LONG before MASK_NONCONTIG",
         Descriptor.insert(ROUTE.region, 300, 0, 0xFF00FF00 | 1 << 33, 1), Reason.PREFIX_TOO_LONG),
        ("MASK_NONCONTIG before KEY_OUTSIDE_MASK",
         Descriptor.insert(ROUTE.region, 300, 0xFF0000, 0x0000FFFF, 1), Reason.MASK_NONCONTIG),
        ("KEY_OUTSIDE_MASK before DUPLICATE_HANDLE",
         Descriptor.insert(ROUTE.region, inner.handle, key24 | 1, mask24, 1), Reason.KEY_OUTSIDE_MASK),
        ("DUPLICATE_HANDLE before DUPLICATE_PREFIX",
         Descriptor.insert(ROUTE.region, inner.handle, inner.key, inner.mask, 1),
         Reason.DUPLICATE_HANDLE),
        ("DUPLICATE_HANDLE before REGION_FULL",
         Descriptor.insert(small.region, full[0].handle, key4, mask4, 1), Reason.DUPLICATE_HANDLE),
        ("REGION_FULL before DUPLICATE_PREFIX",
         Descriptor.insert(small.region, 301, full[1].key, full[1].mask, 1), Reason.REGION_FULL),
        ("UNKNOWN_HANDLE of another table's handle range",
         Descriptor.read(ACL.region, 998), Reason.UNKNOWN_HANDLE),
        ("HANDLE_REGION ahead of a READ's success", Descriptor.read(ACL.region, inner.handle),
         Reason.HANDLE_REGION),
        ("FLUSH_REGION of table 9", Descriptor.flush(9), Reason.TABLE_INVALID),
        ("FLUSH_REGION of a disabled table", Descriptor.flush(OFF), Reason.TABLE_INVALID),
        ("FLUSH_REGION with a handle", Descriptor.build(5, table=ROUTE.region, handle=3),
         Reason.RESERVED_BITS),
    ]
    for label, desc, reason in pairs:
        expected = bench.model.expected_reasons(desc)
        bench.expect(expected == {reason}, f"{label}: the model expects "
                                           f"{sorted(Reason(r).name for r in expected)}")
    completions = await bench.run([desc for _, desc, _ in pairs], pool=pool, label="broken pairs")
    for (label, desc, reason), cpl in zip(pairs, completions):
        bench.expect(cpl.reason == reason, f"{label}: {cpl}, expected {reason.name}")
    records = await env.drain_faults()
    bench.expect(not records, f"rejections queued records {[str(r) for r in records]}")
    await bench.read_all()
    await bench.check_device()
    bench.finish()
