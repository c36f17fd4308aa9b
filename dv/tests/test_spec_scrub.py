# Scrub walk tests

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import SLOT_COUNT, Descriptor, Reason
from command_bench import RegionSpec, RuleSpec, assign_probes, chain, load_route_rules, rule_pool
from env.fault_bench import REGION_FLUSH_ACTIVE, FaultBench, clean_pool
from env.records import Counter, FaultCode, RepairOutcome, ScrubCause, TcamField, TcamOp

ROUTE = RegionSpec(0, base=3500, size=64, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
ACL = RegionSpec(1, base=1024, size=1024, key_width=64, acl=True, default_action=0xD0000001,
                 fail_action=0xF0000001)
GLOBAL_FAIL = 0xEEEE0000


def route_rules():
    return chain(ROUTE.region, 32, 0x0A0B0C0D, (8, 16, 24), 1, 0x11000000)


def acl_rules():
    rules = []
    for number in range(12):
        key = 0x2000 + 0x101 * number
        rule = RuleSpec(ACL.region, 100 + number, key, 0xFFFF, 0x21000000 | number, number % 4)
        rule.probe_key = key | (number << 32)
        rules.append(rule)
    return sorted(rules, key=lambda rule: rule.priority)


async def scrub_window(bench, cycles):
    """Run the scrub for some cycles and stop it; returns the READs it made
    and the counter deltas."""
    env = bench.env
    env.device.read_ops()
    before = await bench.counters()
    await bench.set_scrub(True)
    await ClockCycles(bench.dut.clk, cycles)
    await bench.set_scrub(False)
    await ClockCycles(bench.dut.clk, 4 * env.latency + 40)
    reads = [op for op in env.device.read_ops() if op.op == TcamOp.READ]
    deltas = bench.deltas(before, await bench.counters())
    return reads, deltas


@cocotb.test()
async def test_scrub_order_counters_and_resume(dut):
    """The scrub reads slots 0 to 4,095 in turn with two READs each, counts
    every READ in SCRUB_READS and every pass in SCRUB_PASSES, and once
    disabled and enabled again resumes at the next slot."""
    bench = FaultBench(dut, "test_scrub_order_counters_and_resume", latency=4, seed=641,
                       budget=1_000_000)
    env = bench.env
    rules = route_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([ROUTE], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    await bench.pull_records()
    bench.take_records()

    bench.log.info("first window of the scrub, from reset")
    reads, deltas = await scrub_window(bench, 2 * SLOT_COUNT * 2 + 3000)
    slots = [op.index for op in reads]
    expected = [(position // 2) % SLOT_COUNT for position in range(len(slots))]
    first_wrong = next((n for n, (seen, want) in enumerate(zip(slots, expected)) if seen != want), None)
    bench.expect(first_wrong is None, f"READ {first_wrong} at slot "
                                      f"{slots[first_wrong] if first_wrong is not None else 0}, "
                                      f"expected slot {expected[first_wrong] if first_wrong is not None else 0}")
    wraps = sum(1 for n in range(1, len(slots)) if slots[n - 1] == SLOT_COUNT - 1 and slots[n] == 0)
    pairs_done = len(slots) // 2
    bench.log.info("%d READs, up to slot %d, %d wraps, SCRUB_READS +%d, SCRUB_PASSES +%d", len(slots),
                   slots[-1] if slots else -1, wraps, deltas[Counter.SCRUB_READS],
                   deltas[Counter.SCRUB_PASSES])
    bench.expect(wraps >= 1, f"the scrub did not finish a pass in the window ({len(slots)} READs)")
    bench.expect(deltas[Counter.SCRUB_READS] == len(reads),
                 f"SCRUB_READS moved {deltas[Counter.SCRUB_READS]} for {len(reads)} device READs")
    bench.expect(deltas[Counter.SCRUB_PASSES] == pairs_done // SLOT_COUNT,
                 f"SCRUB_PASSES moved {deltas[Counter.SCRUB_PASSES]} for {pairs_done} slots read")
    bench.expect(deltas[Counter.SCRUB_MISMATCHES] == 0 and deltas[Counter.SCRUB_REPAIRS] == 0,
                 "mismatches on a clean device")

    bench.log.info("disabled, then enabled again")
    last = slots[-1] if slots else 0
    await ClockCycles(dut.clk, 1000)
    quiet = [op for op in env.device.read_ops() if op.op == TcamOp.READ]
    bench.expect(not quiet, f"{len(quiet)} READs while the scrub was disabled")
    reads, deltas = await scrub_window(bench, 600)
    bench.expect(reads and reads[0].index == (last + 1) % SLOT_COUNT,
                 f"scrub resumed at slot {reads[0].index if reads else None}, last slot read {last}")
    bench.expect(deltas[Counter.SCRUB_READS] == len(reads),
                 f"SCRUB_READS moved {deltas[Counter.SCRUB_READS]} for {len(reads)} device READs")
    await bench.pull_records()
    records = bench.take_records()
    bench.expect(not records, f"records from a clean scrub {[str(r) for r in records]}")
    await bench.check_device()
    bench.finish()


async def poll_flush_active(bench, region, cycles):
    """Record the cycles at which REGION_STATUS.FLUSH_ACTIVE reads 1."""
    while True:
        status = await bench.env.region_status(region)
        if status & REGION_FLUSH_ACTIVE:
            cycles.append(bench.env.cycle)
        await ClockCycles(bench.dut.clk, 32)


@cocotb.test()
async def test_scrub_passes_over_flushing_region(dut):
    """While a 1,024-slot region is flushed, the scrub reads none of its slots
    and walks on across it to the slots beyond."""
    bench = FaultBench(dut, "test_scrub_passes_over_flushing_region", latency=5, seed=642,
                       budget=1_500_000)
    env = bench.env
    rules = acl_rules() + route_rules()
    pool = clean_pool(rule_pool(rules, 64, bench.rng, extra_tables=()))
    await bench.bring_up([ACL, ROUTE], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    await bench.set_scrub(True)
    await ClockCycles(dut.clk, 3000)
    await bench.pull_records()
    bench.take_records()
    env.device.read_ops()

    bench.log.info("FLUSH_REGION of the ACL region with the scrub on")
    active = []
    polling = cocotb.start_soon(poll_flush_active(bench, ACL.region, active))
    cpls = await bench.run([Descriptor.flush(ACL.region)], label="flush")
    polling.cancel()
    bench.expect(cpls[0].reason == Reason.OK, f"flush: {cpls[0]}")
    ops = env.device.read_ops()
    flush_ops = [op for op in ops if op.op == TcamOp.INVALIDATE
                 and ACL.base <= op.index < ACL.base + ACL.size]
    bench.expect(len(flush_ops) == ACL.size, f"{len(flush_ops)} INVALIDATEs for {ACL.size} slots")
    bench.expect(active, "REGION_STATUS.FLUSH_ACTIVE never seen during the flush")
    if flush_ops and active:
        first = max(flush_ops[0].cycle + 4, active[0])
        last = min(flush_ops[-1].cycle, active[-1])
        reads = [op for op in ops if op.op == TcamOp.READ and first <= op.cycle <= last]
        inside = [op.index for op in reads if ACL.base <= op.index < ACL.base + ACL.size]
        outside = [op.index for op in reads if not ACL.base <= op.index < ACL.base + ACL.size]
        bench.log.info("flush INVALIDATEs from cycle %d to %d: %d scrub READs in the region, %d "
                       "outside", flush_ops[0].cycle, last, len(inside), len(outside))
        shown = [(op.cycle, op.index) for op in reads if ACL.base <= op.index < ACL.base + ACL.size]
        bench.expect(not inside, f"{len(inside)} scrub READs of the flushed region while "
                                 f"FLUSH_ACTIVE read 1 (cycles {active[0]} to {active[-1]}), "
                                 f"first (cycle, slot) {shown[:6]}")
        below = [slot for slot in outside if slot < ACL.base]
        above = [slot for slot in outside if slot >= ACL.base + ACL.size]
        bench.expect(below and above, f"scrub READs below the region {len(below)} and above it "
                                      f"{len(above)} during the flush, so the walk did not cross it")
    await ClockCycles(dut.clk, SLOT_COUNT * 2)
    await bench.pull_records()
    records = bench.take_records()
    bench.expect(not records, f"records after the flush {[str(r) for r in records]}")
    await bench.set_scrub(False)
    await bench.run([rule.insert() for rule in acl_rules()], pool=pool, label="ACL rules again")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_scrub_read_errors_agreed(dut):
    """A scrub READ that loses its response, or gets the parity flag once, is a
    mismatch with cause bit 3 even though the slot is sound. The repair reads
    the slot again, agrees, and writes nothing."""
    bench = FaultBench(dut, "test_scrub_read_errors_agreed", latency=6, seed=643,
                       budget=1_500_000)
    env = bench.env
    rules = route_rules()
    pool = clean_pool(rule_pool(rules, 32, bench.rng, extra_tables=()))
    await bench.bring_up([ROUTE], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    await bench.pull_records()
    bench.take_records()
    live = bench.model.rule_by_handle(rules[1].handle).slot
    cases = (
        ("lost response on a live slot", live,
         lambda: env.device.drop_response(op=TcamOp.READ, index=live), Counter.MISSING_RSP),
        ("parity flag on a free slot", 2222,
         lambda: env.device.force_parity(op=TcamOp.READ, perform=True, index=2222), None),
    )
    for label, slot, arm, error_counter in cases:
        bench.log.info("%s %d", label, slot)
        before = await bench.counters()
        env.device.read_ops()
        await arm()
        await bench.set_scrub(True)
        record, _ = await bench.wait_record(
            lambda r, slot=slot: r.code == FaultCode.SCRUB_REPAIR and r.slot == slot,
            limit=4 * SLOT_COUNT * 2 + 20_000, what=f"SCRUB_REPAIR of slot {slot}")
        await bench.set_scrub(False)
        await ClockCycles(dut.clk, 100)
        await bench.pull_records()
        records = bench.take_records()
        deltas = bench.deltas(before, await bench.counters())
        mismatches = [r for r in records if r.code == FaultCode.SCRUB_MISMATCH]
        repairs = [r for r in records if r.code == FaultCode.SCRUB_REPAIR]
        others = [str(r) for r in records if r.code not in (FaultCode.SCRUB_MISMATCH,
                                                            FaultCode.SCRUB_REPAIR,
                                                            FaultCode.MISSING_RSP)]
        bench.expect(len(mismatches) == 1 and mismatches[0].slot == slot
                     and mismatches[0].detail & ScrubCause.PARITY,
                     f"{label}: SCRUB_MISMATCH records {[str(r) for r in mismatches]}, expected one "
                     f"at slot {slot} with cause bit 3")
        bench.expect([(r.slot, r.detail) for r in repairs] == [(slot, RepairOutcome.AGREED)],
                     f"{label}: SCRUB_REPAIR records {[str(r) for r in repairs]}, expected AGREED")
        bench.expect(not others, f"{label}: other records {others}")
        missing = [(r.region_valid, r.slot, (r.detail >> 16) & 0x7) for r in records
                   if r.code == FaultCode.MISSING_RSP]
        wanted = [(False, slot, TcamOp.READ)] if error_counter is not None else []
        bench.expect(missing == wanted, f"{label}: MISSING_RSP records {missing}, expected {wanted}")
        written = [op for op in env.device.read_ops() if op.index == slot and op.op != TcamOp.READ]
        bench.expect(not written, f"{label}: {[op.op.name for op in written]} at slot {slot}")
        want = {Counter.SCRUB_MISMATCHES: 1, Counter.SCRUB_REPAIRS: 0, Counter.UPDATE_DEVICE_ERROR: 0}
        if error_counter is not None:
            want[error_counter] = 1
        bench.check_counter_deltas(label, deltas, want)
        await bench.check_slot_clean(label, slot)
    bench.finish()


@cocotb.test()
async def test_repair_ops_between_command_ops(dut):
    """Free slots outside every region are corrupted while route rules are
    deleted and inserted in batches with the scrub on. Every repair's device
    ops fall between commands, never between two ops of one command."""
    bench = FaultBench(dut, "test_repair_ops_between_command_ops", latency=4, seed=644,
                       budget=2_000_000)
    env = bench.env
    rng = bench.rng
    region = RegionSpec(0, base=0, size=256, key_width=32, default_action=0xD0000000,
                        fail_action=0xF0000000)
    rules = assign_probes(load_route_rules("route_ipv4_nested.txt", region.region, 32), rng, 32)
    pool = clean_pool(rule_pool(rules, 32, rng, extra_tables=()))
    await bench.bring_up([region], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], label="rules")
    corrupted = set(rng.sample(range(1024, SLOT_COUNT), 24))
    for slot in sorted(corrupted):
        await env.device.flip(slot, TcamField.DATA, rng.randrange(144))
    env.device.read_ops()
    before = await bench.counters()
    await bench.set_scrub(True)

    repairs_seen = 0
    inside = []
    for number in range(40):
        victims = rng.sample(rules, 6)
        await bench.run([rule.delete() for rule in victims] + [rule.insert() for rule in victims],
                        label=f"batch {number}")
        ops = [op for op in env.device.read_ops() if op.op != TcamOp.READ]
        repair_ops = [op for op in ops if op.index in corrupted]
        command_ops_seen = [op for op in ops if op.index not in corrupted]
        expected = bench.expected_ops
        seen = [(op.op, op.index) for op in command_ops_seen]
        bench.expect(seen == [(op, slot) for op, slot, _ in expected],
                     f"batch {number}: device ops of the commands differ from the model's")
        if len(command_ops_seen) == len(expected):
            owners = [command for _, _, command in expected]
            for repair in repair_ops:
                for position in range(1, len(command_ops_seen)):
                    earlier, later = command_ops_seen[position - 1], command_ops_seen[position]
                    if (owners[position - 1] == owners[position]
                            and earlier.cycle < repair.cycle < later.cycle):
                        inside.append((repair.op.name, repair.index, repair.cycle, earlier.op.name,
                                       later.op.name, owners[position]))
        repairs_seen += len(repair_ops)
        repaired = (await env.read_counter(Counter.SCRUB_REPAIRS)) - before[Counter.SCRUB_REPAIRS]
        if repaired >= len(corrupted):
            break
    await bench.set_scrub(False)
    await ClockCycles(dut.clk, 200)
    deltas = bench.deltas(before, await bench.counters())
    bench.log.info("%d batches, %d repair ops during them, SCRUB_REPAIRS +%d", number + 1,
                   repairs_seen, deltas[Counter.SCRUB_REPAIRS])
    bench.expect(not inside, f"repair ops inside a command (op, slot, cycle, between, command): "
                             f"{inside[:4]}")
    bench.expect(deltas[Counter.SCRUB_REPAIRS] == len(corrupted),
                 f"SCRUB_REPAIRS +{deltas[Counter.SCRUB_REPAIRS]}, expected {len(corrupted)}")
    bench.expect(repairs_seen >= len(corrupted) // 2,
                 f"only {repairs_seen} repair ops landed while commands ran")
    await bench.check_device()
    await bench.check_device_parity()
    bench.finish()
