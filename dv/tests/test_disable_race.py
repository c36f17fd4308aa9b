# Region disable against a command of the region

import cocotb

from atc_defs import KEY_MASK, WIDE_KEY_WIDTH, Descriptor, Reason
from command_bench import CommandBench, RegionSpec, acl_rule, wide_insert
from env.records import PoolEntry
from env.races import DisableRace, sweep_delays
from test_wide_commands import wide_pool, wide_rule

LATENCY = 8

NARROW = RegionSpec(3, base=64, size=16, key_width=140, acl=True, default_action=0xD3, fail_action=0xF3)
WIDE = RegionSpec(3, base=64, size=16, key_width=WIDE_KEY_WIDTH, acl=True, wide=True, default_action=0xD3,
                  fail_action=0xF3)

# Delays of the CMD_PROD write to the disable, over the whole window from
# posting to completion
INSERT_DELAYS = sweep_delays(159)
RULE_DELAYS = sweep_delays(95)
FLUSH_DELAYS = sweep_delays(47, (56, 64, 96, 128, 256, 512, 1024, 2048, 3072, 4096, 4608))


def narrow_rule(rng, handle, action):
    mask = rng.getrandbits(140)
    return acl_rule(NARROW.region, handle, 3, rng.getrandbits(140) & mask, action, mask=mask)


def narrow_pool(rule, rng):
    return [rule.entry(), PoolEntry(rng.getrandbits(140) & KEY_MASK, NARROW.region)]


async def bring_up(bench, spec, pool=()):
    await bench.bring_up([spec], pool=pool)
    if pool:
        await bench.env.lookups.load_pool(pool)
    bench.log.info("region %d enabled and empty at L=%d", spec.region, bench.env.latency)


async def empty_region(bench, race, handle, label):
    """Region enabled and without the handle's rule."""
    await race.enable(label)
    if bench.model.rule_by_handle(handle) is not None:
        cpls = await bench.run([Descriptor.delete(race.spec.region, handle)], label=f"{label}: delete")
        bench.expect(cpls[0].reason == Reason.OK, f"{label}: delete {cpls[0]}")


def expect_both_outcomes(bench, race, label):
    """The sweep crossed the command's entry: some disables took effect first
    and some were refused."""
    kinds = race.summary(label)
    took_effect = any(resp == "OKAY" and "TABLE_INVALID" in reasons for resp, reasons in kinds)
    refused = any(resp == "SLVERR" for resp, _ in kinds)
    bench.expect(took_effect and refused, f"{label}: the sweep did not cross the command's entry: "
                 f"{sorted(kinds)}")


async def insert_sweep(bench, delays, label, rounds=((0.0, 0.0),)):
    """A narrow INSERT into the empty region against a disable at every delay,
    under each (memory, CSR) backpressure of rounds, with searches of its key
    on every cycle."""
    rng = bench.rng
    rule = narrow_rule(rng, 700, 0x3A000001)
    pool = narrow_pool(rule, rng)
    await bring_up(bench, NARROW, pool)
    race = DisableRace(bench, NARROW, pool)
    for axi_pause, axil_pause in rounds:
        bench.env.set_backpressure(axi_pause, axil_pause)
        bench.log.info("%s: sweep of %d delays, backpressure memory %.2f CSR %.2f", label, len(delays),
                       axi_pause, axil_pause)
        for delay in delays:
            await empty_region(bench, race, rule.handle, f"{label}: d={delay}")
            await race.run([rule.insert()], delay, label)
    bench.env.set_backpressure(0.0, 0.0)
    await empty_region(bench, race, rule.handle, f"{label}: end")
    expect_both_outcomes(bench, race, label)
    bench.finish()


async def wide_insert_sweep(bench, delays, label):
    """A wide INSERT and its EXTENSION into the empty ACL_WIDE region against
    a disable at every delay. A rule that was placed is searched before it is
    deleted again."""
    rng = bench.rng
    rule = wide_rule(WIDE.region, 710, 3, rng.getrandbits(WIDE_KEY_WIDTH), rng.getrandbits(WIDE_KEY_WIDTH),
                     0x3B000001, rng)
    pool = wide_pool([rule], misses=[rng.getrandbits(WIDE_KEY_WIDTH)], table=WIDE.region, rng=rng)
    await bench.bring_up([WIDE])
    bench.model.set_key_pool([(rule.table, rule.probe_key)])
    race = DisableRace(bench, WIDE)
    entries = wide_insert(rule.table, rule.handle, rule.key, rule.mask, rule.action, rule.priority)
    for delay in delays:
        await empty_region(bench, race, rule.handle, f"{label}: d={delay}")
        outcome = await race.run(entries, delay, label, searches=False)
        if not outcome.violation and bench.model.rule_by_handle(rule.handle) is not None:
            await bench.search(pool, count=4)
    await empty_region(bench, race, rule.handle, f"{label}: end")
    expect_both_outcomes(bench, race, label)
    bench.finish()


@cocotb.test()
async def test_disable_race_insert(dut):
    """Region 3 (ACL, key width 140, 16 slots) is enabled and empty. An INSERT
    is posted, and d cycles after its CMD_PROD write a REGION_CFG write clears
    ENABLE, for every d from 0 to 159, with searches of the rule's key on
    every cycle. Each pair must end as a refused disable with the INSERT OK,
    or a disable that took effect with the INSERT TABLE_INVALID and no device
    write. Completions, responses, USED, the batch-error flag, the device ops
    and the searches are checked against the model."""
    bench = CommandBench(dut, "test_disable_race_insert", latency=LATENCY, seed=811, budget=1_500_000)
    await insert_sweep(bench, INSERT_DELAYS, "narrow INSERT")


@cocotb.test()
async def test_disable_race_insert_backpressure(dut):
    """The INSERT sweep again with random pauses on the host memory channels,
    then on the CSR port, then on both, so that the fetch and the disable
    move against each other by a few cycles."""
    bench = CommandBench(dut, "test_disable_race_insert_backpressure", latency=LATENCY, seed=812,
                         budget=2_500_000)
    rounds = ((0.3, 0.0), (0.0, 0.3), (0.2, 0.2))
    await insert_sweep(bench, sweep_delays(119), "narrow INSERT under backpressure", rounds)


@cocotb.test()
async def test_disable_race_wide_insert(dut):
    """The same sweep with region 3 ACL_WIDE (key width 280) and a wide
    INSERT with its EXTENSION: both entries complete OK with the disable
    refused, or both TABLE_INVALID with the disable taken and no device
    write."""
    bench = CommandBench(dut, "test_disable_race_wide_insert", latency=LATENCY, seed=813, budget=1_500_000)
    await wide_insert_sweep(bench, INSERT_DELAYS, "wide INSERT")


@cocotb.test()
async def test_disable_race_rule_commands(dut):
    """With one rule in region 3, DELETE, MODIFY_ACTION and READ of it each
    meet a disable at every d from 0 to 95. USED is 1 until the DELETE's
    INVALIDATE has been answered, so the disable is refused until then and
    while the DELETE is in the execute stage, and never takes effect under a
    command that then completes OK."""
    bench = CommandBench(dut, "test_disable_race_rule_commands", latency=LATENCY, seed=814,
                         budget=2_500_000)
    rng = bench.rng
    rule = narrow_rule(rng, 720, 0x3C000001)
    pool = narrow_pool(rule, rng)
    await bring_up(bench, NARROW, pool)
    race = DisableRace(bench, NARROW, pool)
    deletes = DisableRace(bench, NARROW, pool)
    for delay in RULE_DELAYS:
        label = f"rule commands: d={delay}"
        await race.enable(label)
        if bench.model.rule_by_handle(rule.handle) is None:
            cpls = await bench.run([rule.insert()], label=f"{label}: insert")
            bench.expect(cpls[0].reason == Reason.OK, f"{label}: insert {cpls[0]}")
        await deletes.run([rule.delete()], delay, "DELETE")
        await race.enable(label)
        if bench.model.rule_by_handle(rule.handle) is None:
            await bench.run([rule.insert()], label=f"{label}: insert again")
        await race.run([Descriptor.modify(NARROW.region, rule.handle, 0x3C100000 + delay)], delay,
                       "MODIFY_ACTION")
        await race.run([rule.read()], delay, "READ")
    deletes.summary("DELETE")
    race.summary("MODIFY_ACTION and READ")
    refused = sum(outcome.resp != 0 for outcome in deletes.outcomes)
    taken = sum(outcome.resp == 0 for outcome in deletes.outcomes)
    bench.expect(refused and taken, f"DELETE: {refused} disables refused and {taken} taken, so the sweep "
                 "did not reach past the DELETE's completion")
    bench.finish()


@cocotb.test()
async def test_disable_race_flush(dut):
    """FLUSH_REGION of the empty, enabled region 3 against a disable at every
    d from 0 to 47 and at coarser delays up to past its completion. A flush
    that completes OK has invalidated all 16 slots, which it may do only if
    the disable was refused, and one that completes TABLE_INVALID issued
    nothing. The batch-error flag is checked after each run, set by the
    refused flush and cleared by a good one."""
    bench = CommandBench(dut, "test_disable_race_flush", latency=LATENCY, seed=815, budget=3_000_000)
    rng = bench.rng
    rule = narrow_rule(rng, 730, 0x3D000001)
    pool = narrow_pool(rule, rng)
    await bring_up(bench, NARROW, pool)
    race = DisableRace(bench, NARROW, pool)
    for delay in FLUSH_DELAYS:
        await race.enable(f"flush: d={delay}")
        await race.run([Descriptor.flush(NARROW.region)], delay, "FLUSH_REGION")
    expect_both_outcomes(bench, race, "FLUSH_REGION")
    bench.finish()
