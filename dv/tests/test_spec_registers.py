# Register map tests

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    CTRL_CMD_ENABLE,
    CTRL_CPL_ENABLE,
    CTRL_SCRUB_ENABLE,
    CTRL_START,
    ERR_CMD_PROD_ILLEGAL,
    ERR_CPL_CONS_ILLEGAL,
    IRQ_COMPLETION,
    IRQ_FAULT,
    RESP_OKAY,
    RESP_SLVERR,
    STATUS_INIT_DONE,
    STATUS_STARTED,
    Csr,
    Descriptor,
    RegionCsr,
    region_cfg_word,
    region_csr,
)
from command_bench import CommandBench, RegionSpec, chain, rule_pool
from env.records import Counter, FaultCode, FaultRecord, PoolEntry

ROUTE = RegionSpec(0, base=0, size=64, key_width=32, default_action=0xD0000000,
                   fail_action=0xF0000000)
SPARE = 1
GLOBAL_FAIL = 0xEEEE0000
ID_VALUE = 0x41544331
VERSION_VALUE = 0x00010001

# Offsets inside the map that name no register
UNMAPPED = (0x01C, 0x034, 0x03C, 0x054, 0x05C, 0x06C, 0x084, 0x0FC, 0x118, 0x11C, 0x1F8,
            0x1FC, 0x258, 0x25C, 0x3FC, 0x800, 0xFFC)

# Registers that only the block writes
READ_ONLY = (Csr.ID, Csr.VERSION, Csr.STATUS, Csr.CMD_CONS, Csr.CPL_PROD, Csr.FAULT_COUNT,
             Csr.FAULT_HEAD0, Csr.FAULT_HEAD1, region_csr(0, RegionCsr.STATUS))

RING_SETUP = (Csr.CMD_BASE_LO, Csr.CMD_BASE_HI, Csr.CMD_LOG2_SIZE, Csr.CPL_BASE_LO,
              Csr.CPL_BASE_HI, Csr.CPL_LOG2_SIZE)


def route_chain(table=0, handle=1):
    return chain(table, 32, 0x0A0B0C0D, (8, 12, 16, 20, 24), handle, 0x11000000)


async def expect_read(bench, addr, value, label):
    seen = await bench.env.csr_read(addr)
    bench.expect(seen == value, f"{label}: 0x{addr:03x} reads 0x{seen:08x}, expected 0x{value:08x}")
    return seen


async def snapshot(bench, addresses):
    return {addr: await bench.env.csr_read(addr) for addr in addresses}


async def ctrl_write(bench, value):
    """CTRL through the model, which keeps the ring enables."""
    resp = await bench.csr_write(Csr.CTRL, value)
    bench.expect(resp == RESP_OKAY, f"CTRL <= 0x{value:x}: response {resp}")


@cocotb.test()
async def test_reset_values_and_read_only(dut):
    """Reset values, STARTED and START, writes to read-only registers, and
    CTRL fields read back."""
    bench = CommandBench(dut, "test_reset_values_and_read_only", latency=4, seed=601,
                         budget=400_000)
    env = bench.env
    await bench.bring_up([], start=False)

    bench.log.info("reset values before START")
    await expect_read(bench, Csr.ID, ID_VALUE, "ID")
    await expect_read(bench, Csr.VERSION, VERSION_VALUE, "VERSION")
    await expect_read(bench, Csr.DEVICE_LATENCY, 12, "DEVICE_LATENCY reset")
    await expect_read(bench, Csr.GLOBAL_FAIL_ACTION, 0, "GLOBAL_FAIL_ACTION reset")
    await expect_read(bench, Csr.CMD_LOG2_SIZE, 4, "CMD_LOG2_SIZE reset")
    await expect_read(bench, Csr.CPL_LOG2_SIZE, 4, "CPL_LOG2_SIZE reset")
    await expect_read(bench, Csr.IRQ_ENABLE, 0, "IRQ_ENABLE reset")
    await expect_read(bench, Csr.IRQ_STATUS, 0, "IRQ_STATUS after reset")
    await expect_read(bench, Csr.ERR_STATUS, 0, "ERR_STATUS after reset")
    await expect_read(bench, Csr.FAULT_COUNT, 0, "FAULT_COUNT after reset")
    await expect_read(bench, Csr.FAULT_HEAD0, 0, "FAULT_HEAD0 of an empty queue")
    await expect_read(bench, Csr.FAULT_HEAD1, 0, "FAULT_HEAD1 of an empty queue")
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & (STATUS_STARTED | STATUS_INIT_DONE) == 0,
                 f"STATUS 0x{status:x} before START")
    pins = (int(env.dut.irq_completion.value), int(env.dut.irq_fault.value))
    bench.expect(pins == (0, 0), f"interrupt outputs {pins} after reset")

    bench.log.info("START, then a CTRL write without it")
    await bench.start()
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & STATUS_STARTED, f"STATUS 0x{status:x} after START without STARTED")
    await ctrl_write(bench, CTRL_SCRUB_ENABLE)
    await expect_read(bench, Csr.CTRL, CTRL_START | CTRL_SCRUB_ENABLE, "CTRL after a write of SCRUB_ENABLE")
    await ctrl_write(bench, 0)
    await expect_read(bench, Csr.CTRL, CTRL_START, "CTRL after a write of 0")
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & STATUS_STARTED, f"STATUS 0x{status:x}: STARTED cleared by a CTRL write")

    bench.log.info("one region, rings and a few rules, so the read-only registers hold values")
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL)
    await bench.configure(ROUTE)
    await bench.setup_rings(cmd_log2=4, cpl_log2=4)
    bench.model.csr_write(Csr.CTRL, CTRL_START | CTRL_CMD_ENABLE | CTRL_CPL_ENABLE, RESP_OKAY)
    rules = route_chain()
    pool = rule_pool(rules, 32, bench.rng, extra_tables=())
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    await env.drain_faults()
    resp = await env.csr_write_resp(Csr.CMD_PROD, 0x1FFF)
    bench.expect(resp == RESP_SLVERR, f"CMD_PROD <= 0x1FFF: response {resp}")

    bench.log.info("writes to read-only registers")
    held = await snapshot(bench, READ_ONLY)
    region_status = held[region_csr(0, RegionCsr.STATUS)]
    bench.expect(held[Csr.FAULT_COUNT] == 1 and region_status >> 16 == len(rules),
                 f"FAULT_COUNT {held[Csr.FAULT_COUNT]}, REGION_STATUS 0x{region_status:08x} "
                 f"with {len(rules)} rules")
    for addr in READ_ONLY:
        for value in (0xFFFFFFFF, 0):
            resp = await env.csr_write_resp(addr, value)
            bench.expect(resp == RESP_OKAY, f"write 0x{value:x} to read-only 0x{addr:03x}: response {resp}")
    after = await snapshot(bench, READ_ONLY)
    for addr in READ_ONLY:
        bench.expect(after[addr] == held[addr],
                     f"read-only 0x{addr:03x} changed from 0x{held[addr]:08x} to 0x{after[addr]:08x}")
    await bench.run([rule.read() for rule in rules], pool=pool, label="READ after the writes")
    await bench.check_device()
    bench.finish()


@cocotb.test()
async def test_unmapped_addresses_and_strobes(dut):
    """Unmapped addresses read 0 and take writes with OKAY and no effect, and
    a write with some byte strobes clear still writes the whole register."""
    bench = CommandBench(dut, "test_unmapped_addresses_and_strobes", latency=4, seed=602,
                         budget=400_000)
    env = bench.env
    await bench.bring_up([ROUTE], global_fail_action=GLOBAL_FAIL)
    await env.csr_write(Csr.IRQ_ENABLE, IRQ_COMPLETION)
    watched = [Csr.CTRL, Csr.DEVICE_LATENCY, Csr.GLOBAL_FAIL_ACTION, Csr.CMD_BASE_LO,
               Csr.CMD_LOG2_SIZE, Csr.CPL_BASE_LO, Csr.CPL_LOG2_SIZE, Csr.IRQ_ENABLE,
               Csr.ERR_STATUS, Csr.IRQ_STATUS, Csr.FAULT_COUNT]
    watched += [region_csr(region, reg) for region in (0, 7) for reg in RegionCsr]
    watched += [Csr.COUNTER_BASE + 4 * int(counter) for counter in Counter]
    held = await snapshot(bench, watched)

    bench.log.info("%d unmapped addresses", len(UNMAPPED))
    for addr in UNMAPPED:
        value, resp = await env.csr_read_resp(addr)
        bench.expect((value, resp) == (0, RESP_OKAY), f"unmapped 0x{addr:03x} reads 0x{value:x} resp {resp}")
        resp = await env.csr_write_resp(addr, 0xFFFFFFFF)
        bench.expect(resp == RESP_OKAY, f"write to unmapped 0x{addr:03x}: response {resp}")
        value, resp = await env.csr_read_resp(addr)
        bench.expect((value, resp) == (0, RESP_OKAY),
                     f"unmapped 0x{addr:03x} reads 0x{value:x} resp {resp} after a write")
    after = await snapshot(bench, watched)
    for addr in watched:
        bench.expect(after[addr] == held[addr],
                     f"0x{addr:03x} changed from 0x{held[addr]:08x} to 0x{after[addr]:08x} "
                     "by writes to unmapped addresses")

    bench.log.info("byte strobes")
    await env.csr_write(Csr.GLOBAL_FAIL_ACTION, 0x11223344)
    await env.axil.write(Csr.GLOBAL_FAIL_ACTION, b"\xab")
    await expect_read(bench, Csr.GLOBAL_FAIL_ACTION, 0x000000AB, "one-byte write")
    await env.csr_write(Csr.GLOBAL_FAIL_ACTION, 0x11223344)
    await env.axil.write(Csr.GLOBAL_FAIL_ACTION, b"\xcd\xef")
    await expect_read(bench, Csr.GLOBAL_FAIL_ACTION, 0x0000EFCD, "two-byte write")
    action = region_csr(ROUTE.region, RegionCsr.DEFAULT_ACTION)
    await env.axil.write(action, b"\x5a")
    await expect_read(bench, action, 0x0000005A, "one-byte write of a region's default action")
    await env.csr_write(action, ROUTE.default_action)
    await env.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL)
    bench.finish()


@cocotb.test()
async def test_ring_register_rules(dut):
    """LOG2_SIZE range, base and size writable only while their ring is
    disabled, and enabling a ring restarting both of its indices at 0."""
    bench = CommandBench(dut, "test_ring_register_rules", latency=4, seed=603, budget=600_000)
    env = bench.env
    await bench.bring_up([ROUTE], global_fail_action=GLOBAL_FAIL, start=True)
    await ctrl_write(bench, 0)

    bench.log.info("LOG2_SIZE range with both rings disabled")
    for register in (Csr.CMD_LOG2_SIZE, Csr.CPL_LOG2_SIZE):
        await bench.csr_write(register, 6)
        for value in (0, 1, 3, 13, 15):
            resp = await bench.csr_write(register, value)
            bench.expect(resp == RESP_SLVERR, f"{Csr(register).name} <= {value}: response {resp}")
            await expect_read(bench, register, 6, f"{Csr(register).name} after a refused {value}")
        for value in (12, 4, 5):
            resp = await bench.csr_write(register, value)
            bench.expect(resp == RESP_OKAY, f"{Csr(register).name} <= {value}: response {resp}")
            await expect_read(bench, register, value, f"{Csr(register).name} <= {value}")

    bench.log.info("ring bases and sizes")
    values = {Csr.CMD_BASE_LO: 0x00010000, Csr.CMD_BASE_HI: 0, Csr.CMD_LOG2_SIZE: 5,
              Csr.CPL_BASE_LO: 0x00080000, Csr.CPL_BASE_HI: 0, Csr.CPL_LOG2_SIZE: 4}
    for register, value in values.items():
        await bench.csr_write(register, value)
        await expect_read(bench, register, value, f"{Csr(register).name} <= 0x{value:x}")
    env.cmd_base, env.cmd_size, env.cmd_prod = 0x10000, 32, 0
    env.cpl_base, env.cpl_size, env.cpl_cons = 0x80000, 16, 0
    env.next_command = 0
    await ctrl_write(bench, CTRL_CMD_ENABLE | CTRL_CPL_ENABLE)
    bench.read_log.clear()
    bench.write_log.clear()
    bench.read_cursor = 0
    bench.cpl_write_cursor = 0

    bench.log.info("base and size writes refused while the rings are enabled")
    others = {Csr.CMD_BASE_LO: 0x00020000, Csr.CMD_BASE_HI: 1, Csr.CMD_LOG2_SIZE: 6,
              Csr.CPL_BASE_LO: 0x00090000, Csr.CPL_BASE_HI: 1, Csr.CPL_LOG2_SIZE: 6}
    for register in RING_SETUP:
        for value in (others[register], values[register]):
            resp = await bench.csr_write(register, value)
            bench.expect(resp == RESP_SLVERR,
                         f"{Csr(register).name} <= 0x{value:x} with the ring enabled: response {resp}")
        await expect_read(bench, register, values[register], f"{Csr(register).name} after refused writes")

    rules = route_chain()
    pool = rule_pool(rules, 32, bench.rng, extra_tables=())
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    batch = [rule.insert() for rule in rules] + [Descriptor.fence()] * 15 + [rules[0].read()]
    await bench.run(batch, pool=pool, label="21 commands")
    await expect_read(bench, Csr.CMD_CONS, 21, "CMD_CONS after 21 commands")
    await expect_read(bench, Csr.CPL_PROD, 21, "CPL_PROD after 21 commands")

    bench.log.info("command ring disabled: its registers writable, the completion ring's not")
    await ctrl_write(bench, CTRL_CPL_ENABLE)
    for register in (Csr.CMD_BASE_LO, Csr.CMD_LOG2_SIZE):
        resp = await bench.csr_write(register, others[register])
        bench.expect(resp == RESP_OKAY, f"{Csr(register).name} with the command ring disabled: {resp}")
        await bench.csr_write(register, values[register])
    resp = await bench.csr_write(Csr.CPL_BASE_LO, others[Csr.CPL_BASE_LO])
    bench.expect(resp == RESP_SLVERR, f"CPL_BASE_LO with the completion ring enabled: response {resp}")
    await ctrl_write(bench, CTRL_CMD_ENABLE | CTRL_CPL_ENABLE)
    await expect_read(bench, Csr.CMD_PROD, 0, "CMD_PROD after the command ring is enabled")
    await expect_read(bench, Csr.CMD_CONS, 0, "CMD_CONS after the command ring is enabled")
    await expect_read(bench, Csr.CPL_PROD, 21, "CPL_PROD kept while only the command ring restarts")
    env.cmd_prod = 0
    bench.read_log.clear()
    bench.read_cursor = 0

    bench.log.info("completion ring disabled and enabled")
    await ctrl_write(bench, CTRL_CMD_ENABLE)
    resp = await bench.csr_write(Csr.CPL_LOG2_SIZE, 5)
    bench.expect(resp == RESP_OKAY, f"CPL_LOG2_SIZE with the completion ring disabled: {resp}")
    await ctrl_write(bench, CTRL_CMD_ENABLE | CTRL_CPL_ENABLE)
    env.cpl_size, env.cpl_cons = 32, 0
    await expect_read(bench, Csr.CPL_PROD, 0, "CPL_PROD after the completion ring is enabled")
    await expect_read(bench, Csr.CPL_CONS, 0, "CPL_CONS after the completion ring is enabled")
    bench.write_log.clear()
    bench.cpl_write_cursor = 0

    cpls = await bench.run([rule.read() for rule in rules] + [Descriptor.fence()] * 3, pool=pool,
                           label="commands after both rings restarted")
    bench.expect([cpl.index for cpl in cpls] == list(range(8)),
                 f"completion indices {[cpl.index for cpl in cpls]} after the restart")
    bench.finish()


@cocotb.test()
async def test_error_and_interrupt_bits(dut):
    """ERR_STATUS and IRQ_STATUS clear by writing ones, the interrupt outputs
    follow IRQ_STATUS and IRQ_ENABLE, the index fault records carry the
    refused value and the index kept, and a counter clears on any write."""
    bench = CommandBench(dut, "test_error_and_interrupt_bits", latency=4, seed=604, budget=600_000)
    env = bench.env
    rules = route_chain()
    pool = rule_pool(rules, 32, bench.rng, extra_tables=())
    await bench.bring_up([ROUTE], pool=pool, global_fail_action=GLOBAL_FAIL, cmd_log2=6, cpl_log2=6)
    await bench.run([rule.insert() for rule in rules] + [Descriptor.fence()] * 2, pool=pool,
                    label="seven commands")
    await env.drain_faults()
    await env.csr_write(Csr.ERR_STATUS, 0xFFFFFFFF)
    await env.csr_write(Csr.IRQ_STATUS, 0xFFFFFFFF)
    await expect_read(bench, Csr.IRQ_STATUS, 0, "IRQ_STATUS after clearing")
    indices_before = await env.read_counter(Counter.INDEX_ILLEGAL)

    bench.log.info("two refused index writes")
    resp = await env.csr_write_resp(Csr.CMD_PROD, 0x1ABC)
    bench.expect(resp == RESP_SLVERR, f"CMD_PROD <= 0x1ABC: response {resp}")
    resp = await env.csr_write_resp(Csr.CPL_CONS, 0x1F00)
    bench.expect(resp == RESP_SLVERR, f"CPL_CONS <= 0x1F00: response {resp}")
    records = await env.drain_faults()
    expected = [FaultRecord(FaultCode.CMD_PROD_ILLEGAL, 0, False, 0, 0x1ABC | (7 << 16)),
                FaultRecord(FaultCode.CPL_CONS_ILLEGAL, 0, False, 0, 0x1F00 | (7 << 16))]
    seen = [(r.code, r.region_valid, r.slot, r.detail) for r in records]
    want = [(r.code, r.region_valid, r.slot, r.detail) for r in expected]
    bench.expect(seen == want, f"index fault records {[str(r) for r in records]}, expected "
                               f"{[str(r) for r in expected]}")
    both = ERR_CMD_PROD_ILLEGAL | ERR_CPL_CONS_ILLEGAL
    await expect_read(bench, Csr.ERR_STATUS, both, "ERR_STATUS after both refusals")
    counter = await env.read_counter(Counter.INDEX_ILLEGAL)
    bench.expect(counter == indices_before + 2, f"INDEX_ILLEGAL {counter}, expected {indices_before + 2}")

    bench.log.info("ERR_STATUS clears by writing ones")
    await env.csr_write(Csr.ERR_STATUS, 0)
    await expect_read(bench, Csr.ERR_STATUS, both, "ERR_STATUS after a write of 0")
    await env.csr_write(Csr.ERR_STATUS, ERR_CMD_PROD_ILLEGAL)
    await expect_read(bench, Csr.ERR_STATUS, ERR_CPL_CONS_ILLEGAL, "ERR_STATUS after clearing bit 0")
    await env.csr_write(Csr.ERR_STATUS, 0xFFFFFFFF)
    await expect_read(bench, Csr.ERR_STATUS, 0, "ERR_STATUS after clearing every bit")

    bench.log.info("interrupt outputs against IRQ_STATUS and IRQ_ENABLE")
    await bench.run([Descriptor.fence()], label="one completion")
    await expect_read(bench, Csr.IRQ_STATUS, IRQ_COMPLETION | IRQ_FAULT, "IRQ_STATUS")
    await check_pins(bench, 0, 0, "IRQ_ENABLE 0")
    await env.csr_write(Csr.IRQ_STATUS, 0)
    await expect_read(bench, Csr.IRQ_STATUS, IRQ_COMPLETION | IRQ_FAULT, "IRQ_STATUS after a write of 0")
    await env.csr_write(Csr.IRQ_ENABLE, IRQ_COMPLETION)
    await check_pins(bench, 1, 0, "COMPLETION enabled")
    await env.csr_write(Csr.IRQ_ENABLE, IRQ_FAULT)
    await check_pins(bench, 0, 1, "FAULT enabled")
    await env.csr_write(Csr.IRQ_ENABLE, IRQ_COMPLETION | IRQ_FAULT)
    await check_pins(bench, 1, 1, "both enabled")
    await env.csr_write(Csr.IRQ_STATUS, IRQ_COMPLETION)
    await expect_read(bench, Csr.IRQ_STATUS, IRQ_FAULT, "IRQ_STATUS after clearing COMPLETION")
    await check_pins(bench, 0, 1, "COMPLETION cleared")
    await env.csr_write(Csr.IRQ_STATUS, IRQ_FAULT)
    await check_pins(bench, 0, 0, "both cleared")
    await bench.run([rules[0].read()], label="another completion")
    await check_pins(bench, 1, 0, "a new completion")
    await env.csr_write(Csr.IRQ_STATUS, IRQ_COMPLETION)

    bench.log.info("counters clear on any write")
    for counter, value in ((Counter.INDEX_ILLEGAL, 0xDEAD0001), (Counter.COMMANDS_OK, 0),
                           (Counter.SEARCHES, 0xFFFFFFFF)):
        before = await env.read_counter(counter)
        bench.expect(before != 0, f"counter {counter.name} is 0 before its clear")
        await env.csr_write(Csr.COUNTER_BASE + 4 * int(counter), value)
        await expect_read(bench, Csr.COUNTER_BASE + 4 * int(counter), 0,
                          f"counter {counter.name} after a write of 0x{value:x}")
    await bench.run([Descriptor.fence()] * 3, label="three completions")
    await expect_read(bench, Csr.COUNTER_BASE + 4 * int(Counter.COMMANDS_OK), 3,
                      "COMMANDS_OK after the clear")
    bench.finish()


async def check_pins(bench, completion, fault, label):
    await ClockCycles(bench.dut.clk, 2)
    pins = (int(bench.dut.irq_completion.value), int(bench.dut.irq_fault.value))
    bench.expect(pins == (completion, fault),
                 f"{label}: irq_completion, irq_fault {pins}, expected {(completion, fault)}")


@cocotb.test()
async def test_fault_queue_depth_and_order(dut):
    """The fault queue keeps 32 records in order, counts the ones dropped,
    and FAULT_POP of an empty queue does nothing."""
    bench = CommandBench(dut, "test_fault_queue_depth_and_order", latency=4, seed=605,
                         budget=600_000)
    env = bench.env
    await bench.bring_up([ROUTE], global_fail_action=GLOBAL_FAIL, cmd_log2=6, cpl_log2=6)
    await env.drain_faults()
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    await env.csr_write(Csr.IRQ_STATUS, IRQ_FAULT)
    await expect_read(bench, Csr.FAULT_OVERFLOW, 0, "FAULT_OVERFLOW after its clear")

    bench.log.info("FAULT_POP of an empty queue")
    await env.csr_write(Csr.FAULT_POP, 1)
    await expect_read(bench, Csr.FAULT_COUNT, 0, "FAULT_COUNT after a pop of an empty queue")
    await expect_read(bench, Csr.FAULT_OVERFLOW, 0, "FAULT_OVERFLOW after a pop of an empty queue")
    await expect_read(bench, Csr.IRQ_STATUS, 0, "IRQ_STATUS after a pop of an empty queue")

    bench.log.info("34 refused CMD_PROD writes")
    values = [0x80 + 37 * number for number in range(34)]
    for value in values:
        resp = await env.csr_write_resp(Csr.CMD_PROD, value)
        bench.expect(resp == RESP_SLVERR, f"CMD_PROD <= 0x{value:x}: response {resp}")
    await expect_read(bench, Csr.FAULT_COUNT, 32, "FAULT_COUNT of a full queue")
    await expect_read(bench, Csr.FAULT_OVERFLOW, 2, "FAULT_OVERFLOW")
    await expect_read(bench, Csr.IRQ_STATUS, IRQ_FAULT, "IRQ_STATUS")
    await env.csr_write(Csr.FAULT_OVERFLOW, 0xFFFFFFFF)
    await expect_read(bench, Csr.FAULT_OVERFLOW, 0, "FAULT_OVERFLOW after a write")
    await expect_read(bench, Csr.FAULT_COUNT, 32, "FAULT_COUNT after FAULT_OVERFLOW was cleared")

    records = await env.drain_faults(limit=40)
    details = [record.detail & 0xFFFF for record in records]
    bench.expect(details == values[:32], f"records hold {details}, expected the first 32 values in order")
    bench.expect(all(record.code == FaultCode.CMD_PROD_ILLEGAL and record.detail >> 16 == 0
                     for record in records),
                 f"records {[str(record) for record in records[:4]]}")
    await expect_read(bench, Csr.FAULT_COUNT, 0, "FAULT_COUNT after 32 pops")
    await expect_read(bench, Csr.FAULT_HEAD0, 0, "FAULT_HEAD0 after the last pop")
    await expect_read(bench, Csr.FAULT_HEAD1, 0, "FAULT_HEAD1 after the last pop")
    await env.csr_write(Csr.FAULT_POP, 1)
    await expect_read(bench, Csr.FAULT_COUNT, 0, "FAULT_COUNT after one more pop")

    bench.log.info("one more refusal after the queue emptied")
    await env.csr_write_resp(Csr.CMD_PROD, 0x1FFF)
    records = await env.drain_faults()
    bench.expect([(r.code, r.detail & 0xFFFF) for r in records] == [(FaultCode.CMD_PROD_ILLEGAL, 0x1FFF)],
                 f"records {[str(record) for record in records]}")
    await expect_read(bench, Csr.FAULT_OVERFLOW, 0, "FAULT_OVERFLOW after a record the queue took")
    bench.finish()


@cocotb.test()
async def test_region_register_rules(dut):
    """Enabling a region is refused for a zero size, a range past slot 4,095, a
    key width of 0, over 140, or over 128 for a route region, and an overlap.
    An enabled region refuses BASE and SIZE writes, even of the value held,
    and CFG writes that change ACL or KEY_WIDTH, while its actions stay
    writable."""
    bench = CommandBench(dut, "test_region_register_rules", latency=4, seed=606, budget=600_000)
    env = bench.env
    rules = route_chain()
    pool = rule_pool(rules, 32, bench.rng, extra_tables=())
    pool += [PoolEntry(0x12345678, SPARE), PoolEntry(0x0A0B0C0D, SPARE)]
    await bench.bring_up([ROUTE], pool=pool, global_fail_action=GLOBAL_FAIL)
    await bench.run([rule.insert() for rule in rules], pool=pool, label="rules")
    cfg_addr = region_csr(SPARE, RegionCsr.CFG)
    await bench.csr_write(region_csr(SPARE, RegionCsr.DEFAULT_ACTION), 0xD0000001)
    await bench.csr_write(region_csr(SPARE, RegionCsr.FAIL_ACTION), 0xF0000001)

    cases = (
        ("size 0", 100, 0, False, 32, RESP_SLVERR),
        ("base + size 4,097", 4000, 97, False, 32, RESP_SLVERR),
        ("base + size 4,096", 4000, 96, False, 32, RESP_OKAY),
        ("ACL key width 0", 100, 16, True, 0, RESP_SLVERR),
        ("ACL key width 141", 100, 16, True, 141, RESP_SLVERR),
        ("ACL key width 140", 100, 16, True, 140, RESP_OKAY),
        ("route key width 129", 100, 16, False, 129, RESP_SLVERR),
        ("route key width 128", 100, 16, False, 128, RESP_OKAY),
        ("overlap of one slot", 63, 10, False, 32, RESP_SLVERR),
        ("overlap from below", 0, 1, True, 8, RESP_SLVERR),
        ("next to region 0", 64, 10, False, 32, RESP_OKAY),
    )
    for label, base, size, acl, width, want in cases:
        await bench.csr_write(region_csr(SPARE, RegionCsr.BASE), base)
        await bench.csr_write(region_csr(SPARE, RegionCsr.SIZE), size)
        await bench.csr_write(cfg_addr, region_cfg_word(False, acl, width))
        resp = await bench.csr_write(cfg_addr, region_cfg_word(True, acl, width))
        bench.expect(resp == want, f"enable with {label}: response {resp}, expected {want}")
        cfg = await env.csr_read(cfg_addr)
        wanted_cfg = region_cfg_word(want == RESP_OKAY, acl, width)
        bench.expect(cfg == wanted_cfg, f"{label}: REGION_CFG reads 0x{cfg:x}, expected 0x{wanted_cfg:x}")
        await bench.search(pool, count=64)
        if want == RESP_OKAY:
            await bench.csr_write(cfg_addr, region_cfg_word(False, acl, width))
        bench.log.info("enable with %s: response %d", label, resp)

    bench.log.info("writes to an enabled region")
    cfg_zero = region_csr(ROUTE.region, RegionCsr.CFG)
    refused = (
        ("BASE of the value held", region_csr(ROUTE.region, RegionCsr.BASE), ROUTE.base),
        ("SIZE of the value held", region_csr(ROUTE.region, RegionCsr.SIZE), ROUTE.size),
        ("BASE", region_csr(ROUTE.region, RegionCsr.BASE), 100),
        ("SIZE", region_csr(ROUTE.region, RegionCsr.SIZE), 32),
        ("CFG to ACL", cfg_zero, region_cfg_word(True, True, ROUTE.key_width)),
        ("CFG to key width 24", cfg_zero, region_cfg_word(True, False, 24)),
        ("CFG disabled with ACL", cfg_zero, region_cfg_word(False, True, ROUTE.key_width)),
    )
    for label, addr, value in refused:
        resp = await bench.csr_write(addr, value)
        bench.expect(resp == RESP_SLVERR, f"{label} while enabled: response {resp}, expected SLVERR")
    for reg, value in ((RegionCsr.CFG, region_cfg_word(True, False, ROUTE.key_width)),
                       (RegionCsr.BASE, ROUTE.base), (RegionCsr.SIZE, ROUTE.size)):
        await expect_read(bench, region_csr(ROUTE.region, reg), value, f"region 0 {reg.name}")
    resp = await bench.csr_write(cfg_zero, region_cfg_word(True, False, ROUTE.key_width))
    bench.expect(resp == RESP_OKAY, f"CFG rewritten unchanged while enabled: response {resp}")
    for reg, value in ((RegionCsr.DEFAULT_ACTION, 0xD00D0001), (RegionCsr.FAIL_ACTION, 0xFA110001)):
        resp = await bench.csr_write(region_csr(ROUTE.region, reg), value)
        bench.expect(resp == RESP_OKAY, f"{reg.name} while enabled: response {resp}")
        await expect_read(bench, region_csr(ROUTE.region, reg), value, f"region 0 {reg.name}")
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, 0xEEEE0001)
    await bench.search(pool, count=400)
    await bench.run([rule.read() for rule in rules], pool=pool, label="READ after the refusals")
    await bench.check_device()
    bench.finish()
