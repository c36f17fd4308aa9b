# Resets under search traffic in the middle of each kind of work

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import DESC_BYTES, DEVICE_LATENCY_MAX, Completion, Csr, Descriptor, Reason
from atc_model import AtcModel
from atc_ordering import OrderingChecker
from command_bench import (
    RegionSpec,
    assign_probes,
    chain,
    chain_rule,
    delete_lowest,
    expect_plan,
    load_acl_rules,
    load_route_rules,
    rule_pool,
    with_misses,
)
from env import RamAccess
from env.fault_bench import FaultBench, clean_pool
from env.records import TcamField, TcamOp
from env.recovery import loose_answer_ok

ADDRESS = 0x5A3C9E71
CHIP_ID = 0x41544331
ROUTE = RegionSpec(0, base=0, size=256, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
ACL = RegionSpec(1, base=256, size=128, key_width=104, acl=True, default_action=0xD0000001,
                 fail_action=0xF0000001)
TIGHT = RegionSpec(2, base=600, size=5, key_width=32, default_action=0xD0000002, fail_action=0xF0000002)
REGIONS = (ROUTE, ACL, TIGHT)


class Case:
    """Rules of every region and the search pool of one reset case."""

    def __init__(self, rng):
        self.routes = assign_probes(load_route_rules("route_ipv4_nested.txt", ROUTE.region, 32), rng, 32)
        acls = assign_probes(load_acl_rules("acl_rules.txt", ACL.region), rng, 104)
        self.acls = sorted(acls, key=lambda rule: rule.priority)
        self.chain = chain(TIGHT.region, 32, ADDRESS, (8, 12, 16, 20, 24), 1600, 0x46000000)
        self.top = chain_rule(TIGHT.region, 1690, ADDRESS, 4, 32, 0x47000000)
        self.pool = clean_pool(rule_pool(self.routes + self.acls, 32, rng))
        self.pool += with_misses(self.chain + [self.top], TIGHT.region)

    @property
    def rules(self):
        return self.routes + self.acls + self.chain


async def build(bench, case):
    """Bring the block up from reset and load every region from scratch."""
    bench.model = AtcModel()
    bench.checker = OrderingChecker(bench.model)
    await bench.bring_up(list(REGIONS), pool=case.pool)
    await bench.run([rule.insert() for rule in case.routes + case.acls + case.chain], pool=case.pool,
                    label="every region from scratch")


async def first_cycle_accesses(bench, label):
    """Accesses in the first cycle after reset: a CSR read, a lookup request
    held valid by the driver since before the reset, and a device response
    that no command asked for. The AXI manager port must stay quiet until the
    rings are enabled."""
    env = bench.env
    extra = cocotb.start_soon(env.device.extra_response(tag=3))
    ident = await env.csr_read(Csr.ID)
    await extra
    bench.expect(ident == CHIP_ID, f"{label}: ID 0x{ident:08x} in the first cycle after reset")
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & 0x3 == 0, f"{label}: STATUS 0x{status:x} right after reset, expected not started")
    bench.expect(int(bench.dut.lookup_ready.value) == 0, f"{label}: lookup_ready high before INIT_DONE")


async def reset_under_traffic(bench, case, label, interrupted=None, loose=()):
    """Reset now, with searches running. interrupted is (descriptor, completion,
    ring index, submit cycle) of a command the reset cut short: searches before
    the reset see the table before or after it. Then start again and check
    the searches on both sides of the reset."""
    env = bench.env
    old_model, old_checker = bench.model, bench.checker
    reset_at = env.cycle
    await env.reset(cycles=bench.rng.randint(1, 6), keep_logs=True)
    bench.read_log.clear()
    bench.write_log.clear()
    await first_cycle_accesses(bench, label)
    if interrupted is not None:
        desc, completion, index, submit_cycle = interrupted
        bench.fail(old_model.step(desc, completion, index, start=submit_cycle, end=reset_at))

    # A new start with the lookup request still held
    bench.model = AtcModel()
    bench.model.set_key_pool([(entry.table, entry.key) for entry in case.pool])
    bench.checker = OrderingChecker(bench.model)
    await bench.start()
    await ClockCycles(bench.dut.clk, 200)
    await env.lookups.stop()
    await env.lookups.drain()
    batch = await env.lookups.read()
    bench.expect(len(batch.resets) == 1, f"{label}: resets seen by the testbench {batch.resets}")
    reset_cycle = batch.resets[0] if batch.resets else reset_at
    late = [request for request in batch.lost if request.cycle < reset_cycle - env.latency - 8]
    bench.expect(not late, f"{label}: {len(late)} searches taken well before the reset got no result")
    bench.expect(not batch.orphans, f"{label}: {len(batch.orphans)} results without a request")
    before = [(request, result) for request, result in batch.pairs() if result.cycle < reset_cycle]
    after = [(request, result) for request, result in batch.pairs() if result.cycle > reset_cycle]
    wrong = []
    for request, result in before:
        entry = request.entry
        if entry.table in loose:
            if not loose_answer_ok(old_model, entry.table, entry.key, result):
                wrong.append(f"{label}: search at {request.cycle} of table {entry.table} before the reset "
                             f"answered hit {result.hit} action 0x{result.action:08x}")
        else:
            old_checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                                   result.status, result.slot)
    bench.fail(wrong[:10])
    bench.fail(old_checker.check())
    ready = [cycle for cycle in batch.ready_cycles if cycle > reset_cycle]
    bench.expect(len(ready) == 1 and after and after[0][0].cycle == ready[0],
                 f"{label}: first search after reset at {after[0][0].cycle if after else None}, "
                 f"lookup_ready rose at {ready}")
    for request, result in after:
        entry = request.entry
        bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                                 result.status, result.slot)
    bench.fail(bench.checker.check())
    bench.log.info("%s: reset at %d, %d searches checked before it and %d after, %d lost in flight",
                   label, reset_cycle, len(before), len(after), len(batch.lost))

    # Nothing on the AXI manager port before the rings are enabled
    reads = [address for _, address in bench.read_log]
    writes = [address for _, address in bench.write_log]
    bench.expect(not reads and not writes, f"{label}: AXI traffic before the rings were enabled: "
                 f"reads {reads[:4]} writes {writes[:4]}")


async def rebuild_and_check(bench, case, label):
    """Load every region from scratch on the restarted block, then commands
    and searches checked by the model."""
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEEEE0000)
    for spec in REGIONS:
        await bench.configure(spec)
    await bench.setup_rings()
    await bench.run([rule.insert() for rule in case.rules], pool=case.pool, label=f"{label}: rebuild")
    rng = bench.rng
    victims = rng.sample(case.routes, 8) + rng.sample(case.acls, 4)
    await bench.run([rule.delete() for rule in victims]
                    + [Descriptor.modify(rule.table, rule.handle, 0x5E000000 | n)
                       for n, rule in enumerate(rng.sample(case.chain, 2))]
                    + [rule.insert(action=rule.action ^ 0x10000) for rule in victims],
                    pool=case.pool, label=f"{label}: deletes, modifies and inserts")
    await delete_lowest(bench, case.chain[3:], case.pool, f"{label}: open the five-slot region")
    completions = await bench.run([case.top.insert()], pool=case.pool, label=f"{label}: insert with moves")
    bench.expect(completions[0].reason == Reason.OK and completions[0].moves == 4,
                 f"{label}: {completions[0]}, expected four moves")
    await bench.read_all(label=f"{label}: READ of every handle")
    await bench.check_device()
    await bench.search(case.pool, count=1500)


async def submit_one(bench, desc, pool):
    env = bench.env
    await bench.start_searches(pool)
    index = bench.next_indices(1)[0]
    submit_cycle = env.cycle
    await env.submit([desc])
    return index, submit_cycle


async def wait_fetched(bench, index, limit=20_000):
    """Wait until the last beat of the descriptor at `index` has been read."""
    env = bench.env
    last_beat = env.cmd_entry_address(index) + DESC_BYTES - 8
    start = env.cycle
    while not any(address == last_beat for _, address in bench.read_log):
        if env.cycle - start > limit:
            raise AssertionError(f"descriptor {index} not fetched within {limit} cycles")
        await ClockCycles(bench.dut.clk, 1)


# ----------------------------------------------------------------------------


@cocotb.test()
async def test_reset_in_move_ops(dut):
    """A reset while the second move of a four-move insert is on its
    WRITE_DATA, its WRITE_MASK_VALID and its source INVALIDATE, one case each,
    with searches of every region on every cycle."""
    bench = FaultBench(dut, "test_reset_in_move_ops", latency=7, seed=321, budget=6_000_000)
    case = Case(bench.rng)
    for kind in (TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID, TcamOp.INVALIDATE):
        label = f"reset at move 2 {kind.name}"
        await build(bench, case)
        await delete_lowest(bench, case.chain[3:], case.pool, f"{label}: open the bottom")
        plan = expect_plan(bench, case.top.insert(), "down", 4, label)
        source, target = plan.moves[1]
        slot = source if kind == TcamOp.INVALIDATE else target
        desc = case.top.insert()
        bench.take_ops()
        index, submit_cycle = await submit_one(bench, desc, case.pool)
        op = await bench.wait_op(lambda op, kind=kind, slot=slot: op.op == kind and op.index == slot,
                                 50_000, what=f"{kind.name} {slot}")
        await ClockCycles(dut.clk, bench.rng.randint(0, bench.env.latency + 2))
        bench.log.info("%s: op at %d, reset at %d", label, op.cycle, bench.env.cycle)
        completion = Completion(index=index, opcode=desc.opcode, reason=Reason.OK, handle=desc.handle,
                                slot=plan.slot, moves=len(plan.moves))
        await reset_under_traffic(bench, case, label, (desc, completion, index, submit_cycle))
        await rebuild_and_check(bench, case, label)
    bench.finish()


@cocotb.test()
async def test_reset_in_commands(dut):
    """A reset in the middle of a DELETE (around its INVALIDATE), of a
    MODIFY_ACTION (inside its hold before the action write) and of a
    FLUSH_REGION (after some of its INVALIDATEs), with searches of every
    region on every cycle."""
    bench = FaultBench(dut, "test_reset_in_commands", latency=5, seed=322, budget=6_000_000)
    env = bench.env
    case = Case(bench.rng)
    rng = bench.rng

    # DELETE
    label = "reset in a DELETE"
    await build(bench, case)
    victim = rng.choice(case.routes)
    slot = bench.model.rule_by_handle(victim.handle).slot
    desc = victim.delete()
    bench.take_ops()
    index, submit_cycle = await submit_one(bench, desc, case.pool)
    await bench.wait_op(lambda op: op.op == TcamOp.INVALIDATE and op.index == slot, 50_000,
                        what=f"INVALIDATE {slot}")
    await ClockCycles(dut.clk, rng.randint(0, env.latency + 2))
    completion = Completion(index=index, opcode=desc.opcode, reason=Reason.OK, handle=desc.handle, slot=slot)
    await reset_under_traffic(bench, case, label, (desc, completion, index, submit_cycle))
    await rebuild_and_check(bench, case, label)

    # MODIFY_ACTION
    label = "reset in a MODIFY_ACTION"
    await build(bench, case)
    victim = rng.choice(case.acls)
    slot = bench.model.rule_by_handle(victim.handle).slot
    desc = Descriptor.modify(victim.table, victim.handle, 0x3D000001)
    index, submit_cycle = await submit_one(bench, desc, case.pool)
    await wait_fetched(bench, index)
    await ClockCycles(dut.clk, rng.randint(2, DEVICE_LATENCY_MAX + 6))
    completion = Completion(index=index, opcode=desc.opcode, reason=Reason.OK, handle=desc.handle, slot=slot)
    await reset_under_traffic(bench, case, label, (desc, completion, index, submit_cycle))
    await rebuild_and_check(bench, case, label)

    # FLUSH_REGION
    label = "reset in a FLUSH_REGION"
    await build(bench, case)
    desc = Descriptor.flush(ROUTE.region)
    bench.take_ops()
    index, submit_cycle = await submit_one(bench, desc, case.pool)
    await bench.wait_op(lambda op: op.op == TcamOp.INVALIDATE and op.index < ROUTE.base + ROUTE.size,
                        50_000, what="the flush's first INVALIDATE")
    await ClockCycles(dut.clk, rng.randint(100, 2000))
    completion = Completion(index=index, opcode=desc.opcode, reason=Reason.OK)
    await reset_under_traffic(bench, case, label, (desc, completion, index, submit_cycle))
    await rebuild_and_check(bench, case, label)
    bench.finish()


@cocotb.test()
async def test_reset_in_scrub_work(dut):
    """A reset in the middle of a live scrub repair (between its INVALIDATE
    and its rewrite), and one while the ECC walk is writing back corrected
    words, with searches of every region on every cycle. Searches of the
    repaired region before the reset may answer the fail action."""
    bench = FaultBench(dut, "test_reset_in_scrub_work", latency=9, seed=323, budget=8_000_000)
    env = bench.env
    case = Case(bench.rng)
    rng = bench.rng

    # Live repair
    label = "reset in a scrub repair"
    await build(bench, case)
    target = next(rule for rule in case.routes if not rule.mask & 1)
    slot = bench.model.rule_by_handle(target.handle).slot
    await bench.set_scrub(True)
    await bench.wait_op(lambda op: op.op == TcamOp.READ and (op.index - (slot - 200)) % 4096 < 64,
                        400_000, what=f"a scrub READ near slot {slot - 200}")
    await bench.start_searches(case.pool)
    bench.take_ops()
    await env.device.flip(slot, TcamField.DATA, 0)
    await env.device.flip(slot, TcamField.PARITY)
    op = await bench.wait_op(lambda op: op.index == slot and op.op in (TcamOp.INVALIDATE, TcamOp.WRITE_DATA),
                             400_000, what=f"repair op at slot {slot}")
    await ClockCycles(dut.clk, rng.randint(0, env.latency + 2))
    bench.log.info("%s: %s at slot %d on the bus at %d, reset at %d", label, op.op.name, slot, op.cycle,
                   env.cycle)
    await reset_under_traffic(bench, case, label, loose={ROUTE.region})
    await rebuild_and_check(bench, case, label)

    # ECC write-back
    label = "reset in ECC write-backs"
    await build(bench, case)
    rows = sorted(set(bench.live_slots()))[:48] + rng.sample(range(1024, 4096), 16)
    good = await env.rams.dump(RamAccess.SHADOW)
    for row in rows:
        await bench.ram_single(RamAccess.SHADOW, row)
    for row in sorted(set(bench.live_slots()))[:16]:
        await bench.ram_single(RamAccess.ACTION, row)
    await bench.start_searches(case.pool)
    await bench.set_scrub(True)
    restored = 0
    start = env.cycle
    while env.cycle - start < 600_000:
        await ClockCycles(dut.clk, 500)
        now = await env.rams.dump(RamAccess.SHADOW)
        restored = sum(1 for row in rows if now[row] == good[row])
        if restored:
            break
    bench.expect(0 < restored < len(rows), f"{label}: {restored} of {len(rows)} rows written back "
                 "when the reset came, expected some")
    bench.log.info("%s: %d of %d shadow rows written back, reset at %d", label, restored, len(rows),
                   env.cycle)
    await reset_under_traffic(bench, case, label)
    await rebuild_and_check(bench, case, label)
    bench.finish()
