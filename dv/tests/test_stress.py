# Stress runs that combine moves, flushes, faults, ring wraps and resets

import logging
import random

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    CTRL_CPL_ENABLE,
    CTRL_QUIESCE,
    CTRL_START,
    DESC_BYTES,
    DEVICE_LATENCY_MAX,
    ERR_CPL_WRITE_ERROR,
    RESP_SLVERR,
    SLOT_PERIOD,
    STATUS_CPL_HALTED,
    STATUS_IDLE,
    STATUS_INIT_DONE,
    STATUS_INIT_ERROR,
    Completion,
    Csr,
    Descriptor,
    Opcode,
    Reason,
    RegionCsr,
    Status,
    region_cfg_word,
    region_csr,
)
from atc_model import AtcModel
from atc_ordering import OrderingChecker
from command_bench import RegionSpec, RuleSpec, acl_rule, chain_rule, moves_from_ops, wide_read
from env import EnvTimeout, RamAccess, TcamDevice
from env.fault_bench import FaultBench, REGION_DEGRADED, REGION_FAIL_CLOSED
from env.records import WIDE_KEY_WIDTH, Counter, FaultCode, PoolEntry, TcamOp
from test_random_long import RandomBench, wide_candidates, wide_groups

CHIP_ID = 0x41544331
GLOBAL_FAIL = 0xEEEE0000

# Regions at both ends of the slot range, a full ACL band table and two flush targets
BOTTOM = RegionSpec(0, base=0, size=12, key_width=32, default_action=0xD0000000, fail_action=0xF0000000)
TOP = RegionSpec(7, base=4084, size=12, key_width=128, default_action=0xD0000007, fail_action=0xF0000007)
BANDS = RegionSpec(1, base=600, size=16, key_width=64, acl=True, default_action=0xD0000001,
                   fail_action=0xF0000001)
WIDE = RegionSpec(2, base=1024, size=96, key_width=32, default_action=0xD0000002, fail_action=0xF0000002)
WIDE_ACL = RegionSpec(3, base=2048, size=48, key_width=140, acl=True, default_action=0xD0000003,
                      fail_action=0xF0000003)

# Hang bounds from the specification. One device op of a command waits at
# most 2 x SLOT_PERIOD - 1 cycles for the bus, then the device latency, and
# a few cycles to register and decode the response. An INVALIDATE may be
# tried four times.
OP_CYCLES = 2 * SLOT_PERIOD - 1 + DEVICE_LATENCY_MAX + 8
ATTEMPTS = 4
# Fetch, checks, the MODIFY_ACTION or FENCE hold and the completion write of
# one command, with AXI backpressure
COMMAND_CYCLES = 800
# Sweeps of a FLUSH_REGION: shadow entries and handle map, the handle map
# rebuilt, and the trie node RAM of a route region
FLUSH_SWEEPS = 4100 + 4100 + 8200

CHAIN_ADDRESS = 0x0A0B0C0D
CHAIN6_ADDRESS = 0x2001_0DB8_85A3_0042_1000_8A2E_0370_7334

# Counters that only the faults of a batch may move
FAULT_COUNTERS = (Counter.KEY_PARITY, Counter.SEARCH_DEVICE_ERROR, Counter.NO_TABLE, Counter.ACTION_ECC,
                  Counter.FAIL_CLOSED_RESULTS, Counter.MISSING_RSP, Counter.EXTRA_RSP, Counter.WRONG_TAG,
                  Counter.ECC_CORRECTED, Counter.ECC_UNCORRECTABLE, Counter.UPDATE_DEVICE_ERROR,
                  Counter.INDEX_ILLEGAL, Counter.FETCH_ERRORS, Counter.SCRUB_MISMATCHES,
                  Counter.SCRUB_REPAIRS)


def command_bound(desc, regions):
    """Cycles within which one command must complete, from its fetch."""
    spec = regions.get(desc.table)
    size = spec.size if spec is not None else 0
    if desc.opcode == Opcode.INSERT:
        # Every move writes twice and invalidates, then the rule's own two
        # writes, a read-back and an INVALIDATE after a failure
        ops = size * (2 + ATTEMPTS) + 3 + ATTEMPTS
        return COMMAND_CYCLES + ops * OP_CYCLES
    if desc.opcode == Opcode.DELETE:
        return COMMAND_CYCLES + ATTEMPTS * OP_CYCLES
    if desc.opcode == Opcode.FLUSH_REGION:
        return COMMAND_CYCLES + FLUSH_SWEEPS + size * ATTEMPTS * OP_CYCLES
    return COMMAND_CYCLES + OP_CYCLES


def nested_chain(table, width, address, lengths, first_handle, action_base):
    return [chain_rule(table, first_handle + number, address, length, width, action_base + number)
            for number, length in enumerate(lengths)]


def bottom_rules():
    """A /8 to /30 chain that fills the bottom region, and rules under its /30."""
    rules = nested_chain(BOTTOM.region, 32, CHAIN_ADDRESS, range(8, 31, 2), 100, 0x10000000)
    rules += nested_chain(BOTTOM.region, 32, CHAIN_ADDRESS ^ 1, (31, 32), 120, 0x10000100)
    rules.append(chain_rule(BOTTOM.region, 122, CHAIN_ADDRESS ^ 2, 32, 32, 0x10000102))
    rules.append(chain_rule(BOTTOM.region, 123, CHAIN_ADDRESS ^ 0x80, 25, 32, 0x10000103))
    return rules


def top_rules():
    """An IPv6 chain from /0 to /128 and siblings for the region that ends at slot 4095."""
    lengths = (0, 16, 32, 48, 64, 80, 96, 112, 120, 126, 127, 128)
    rules = nested_chain(TOP.region, 128, CHAIN6_ADDRESS, lengths, 200, 0x20000000)
    rules += nested_chain(TOP.region, 128, CHAIN6_ADDRESS ^ 1, (128,), 220, 0x20000100)
    rules += nested_chain(TOP.region, 128, CHAIN6_ADDRESS ^ (1 << 20), (110, 128), 221, 0x20000101)
    rules += nested_chain(TOP.region, 128, (1 << 128) - 1, (1, 128), 223, 0x20000103)
    return rules


def band_rules(rng, spec=BANDS, first_handle=300, count=24):
    """ACL rules over a few bands, keys overlapping so that priority decides."""
    priorities = (0, 1, 1, 2, 3, 3, 3, 7, 7, 40, 200, 255)
    rules = []
    common = rng.getrandbits(spec.key_width)
    for number in range(count):
        mask = 0
        for low in range(0, spec.key_width, 8):
            if rng.random() < 0.4:
                mask |= 0xFF << low
        mask &= (1 << spec.key_width) - 1
        rules.append(acl_rule(spec.region, first_handle + number, priorities[number % len(priorities)],
                              common, 0x30000000 + (spec.region << 16) + number, mask))
    return rules


def wide_rules(rng, first_handle=1000, count=64):
    rules = []
    for number in range(count):
        length = rng.choice((8, 16, 20, 24, 24, 28, 32))
        address = rng.getrandbits(32)
        rules.append(chain_rule(WIDE.region, first_handle + number, address, length, 32, 0x40000000 + number))
    unique = {}
    for rule in rules:
        unique.setdefault((rule.key, rule.mask), rule)
    return list(unique.values())


def pool_of(rules, regions, rng, misses=3):
    entries = [rule.entry() for rule in rules]
    for spec in regions:
        for _ in range(misses):
            entries.append(PoolEntry(rng.getrandbits(spec.key_width), spec.region))
    return list(dict.fromkeys(entries))


class Stress:
    """A fault bench with a region set, candidate rules and the checks of one
    batch: completions, every search, counters, fault records and a bound
    on how long the batch may take."""

    def __init__(self, dut, name, seed, latency, regions, axi_pause=0.0, axil_pause=0.0,
                 budget=12_000_000, rings=(4, 4)):
        self.bench = FaultBench(dut, name, latency=latency, seed=seed, budget=budget,
                                axi_pause=axi_pause, axil_pause=axil_pause)
        self.env = self.bench.env
        self.log = self.bench.log
        self.rng = random.Random(seed)
        self.regions = {spec.region: spec for spec in regions}
        # LOG2_SIZE of the command and completion rings
        self.rings = rings
        self.candidates = {spec.region: [] for spec in regions}
        self.pool = []
        self.stats = {"batches": 0, "commands": 0, "moves": 0, "searches": 0, "faults": 0,
                      "fetch_errors": 0, "flushes": 0}
        # Rules left in two slots by a failed move, regions that an armed fault
        # will degrade, and (source, target) of moves that will leave two copies
        self.strands = []
        self.quiesce_in_halt = False
        # Single-bit RAM errors are put in, so corrected words may be counted
        self.soft_errors = False
        self.degrading = set()
        self.stranded_targets = []

    def add_candidates(self, rules):
        for rule in rules:
            self.candidates[rule.table].append(rule)

    def make_pool(self, misses=3):
        rules = [rule for group in self.candidates.values() for rule in group]
        self.pool = pool_of(rules, self.regions.values(), self.rng, misses)
        self.bench.model.set_key_pool([(entry.table, entry.key) for entry in self.pool])

    async def bring_up(self):
        bench = self.bench
        await bench.bring_up(list(self.regions.values()), pool=self.pool, global_fail_action=GLOBAL_FAIL,
                             cmd_log2=self.rings[0], cpl_log2=self.rings[1])
        await bench.enable_interrupts()
        await bench.set_scrub(True)
        await bench.pull_records()
        bench.take_records()

    # Model bookkeeping

    def live(self, region):
        return sorted(h for h, r in self.bench.model.handle_region.items() if r == region)

    def absent(self, region):
        live = set(self.bench.model.handle_region)
        return [rule for rule in self.candidates[region] if rule.handle not in live]

    def rule_at(self, region, slot):
        return next((rule for rule in self.bench.model.rules[region].values() if rule.slot == slot), None)

    def candidate(self, handle):
        return next(rule for group in self.candidates.values() for rule in group if rule.handle == handle)

    def bound(self, descriptors):
        return sum(command_bound(desc, self.regions) for desc in descriptors)

    # One checked batch

    async def batch(self, descriptors, label, arm=None, faulted=(), fetch_errors=(), stray_beats=0,
                    invalidate_failed=0, stranded=(), rate=1.0, pool=None, records_allowed=(),
                    search_faults=False, fetch_faults=(), cpl_error=None, during=None, illegal=(0, 0),
                    slack=0):
        """Run descriptors with searches of the pool and check everything.

        arm(device) arms device faults before the batch. faulted names the
        regions whose commands may meet them: only there may a command
        complete DEVICE_ERROR. invalidate_failed is the number of INVALIDATEs
        expected to fail on every attempt, which degrade their region.
        stranded lists (region, source slot) of a move whose source
        INVALIDATE fails for good. fetch_faults lists (position, kind, beat)
        of descriptor fetches to fail, cpl_error (position, kind) a
        completion write to refuse, during a coroutine function run beside
        the commands, illegal the (CMD_PROD, CPL_CONS) writes it makes that
        must be refused, and slack the cycles it may hold the block up.
        Returns the completions."""
        bench = self.bench
        env = self.env
        descriptors = list(descriptors)
        self.log.info("%s: %d commands", label, len(descriptors))
        await bench.pull_records()
        bench.take_records()
        await env.csr_write(Csr.FAULT_OVERFLOW, 0)
        before = await bench.counters()
        env.device.read_ops()
        env.device.read_fired()
        if search_faults:
            # Send the extra response before any response is dropped, because
            # one sent in the cycle of a dropped response is a wrong tag
            await env.device.extra_response(tag=0x15)
            await env.device.wait_fired(limit=100)
        if arm is not None:
            await arm(env.device)
        indices = bench.next_indices(len(descriptors))
        for position, kind, beat in fetch_faults:
            self.fail_fetch(env.cmd_entry_address(indices[position]) + 8 * beat, kind)
        fetch_errors = tuple(fetch_errors) + tuple(position for position, _, _ in fetch_faults)
        if stray_beats:
            for _ in range(stray_beats):
                await bench.send_stray_beat()
            await ClockCycles(bench.dut.clk, 20)
        await bench.start_searches(pool or self.pool, rate)
        submit_cycle = env.cycle
        stop = {"now": False}
        searcher = None
        if search_faults:
            searcher = cocotb.start_soon(search_faults_task(env.device, bench.dut.clk, stop))
        helper = cocotb.start_soon(during()) if during is not None else None
        bound = self.bound(descriptors) + slack
        try:
            if cpl_error is None:
                completions = await env.run_commands(descriptors, limit=bound)
            else:
                completions = await self.run_refused(descriptors, indices, cpl_error, bound, label)
        except EnvTimeout as error:
            raise AssertionError(f"{label}: hang, commands not completed within {bound} cycles "
                                 f"({error})") from error
        collect_cycle = env.cycle
        if helper is not None:
            await helper
        if searcher is not None:
            stop["now"] = True
            await searcher
        await env.lookups.stop()
        await env.lookups.drain()
        lookups = await env.lookups.read()
        ops = env.device.read_ops()
        fired = env.device.read_fired()
        pending = env.device.pending()
        if pending:
            await env.device.clear_faults()

        # Completions, each checked by the model in ring order
        self.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle, ops,
                               faulted, fetch_errors, stranded, label)

        # Searches, those whose own bus cycle met a device fault marked
        search_faults = {fault.cycle for fault in fired
                         if fault.op == TcamOp.SEARCH and fault.kind != TcamDevice.KIND_EXTRA}
        if lookups.lost or lookups.orphans or lookups.pending:
            bench.fail([f"{label}: lookups lost {len(lookups.lost)}, orphans {len(lookups.orphans)}, "
                        f"pending {len(lookups.pending)}"])
        statuses = {}
        for request, result in lookups.pairs():
            entry = request.entry
            statuses[result.status] = statuses.get(result.status, 0) + 1
            bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action,
                                     result.status, result.slot, parity_ok=not entry.bad_parity,
                                     device_error=request.cycle + 1 in search_faults)
        bench.fail(bench.checker.check())

        # Counters and fault records against what was injected
        await ClockCycles(bench.dut.clk, 40)
        deltas = bench.deltas(before, await bench.counters())
        kinds = [fault.kind for fault in fired]
        update_faults = sum(1 for fault in fired if fault.kind != TcamDevice.KIND_EXTRA
                            and fault.op not in (TcamOp.SEARCH, TcamOp.READ))
        reasons = [completion.reason for completion in completions]
        ok = reasons.count(Reason.OK)
        failed = sum(1 for reason in reasons if reason in (Reason.DEVICE_ERROR, Reason.ECC_ERROR))
        moves = sum(completion.moves for completion in completions)
        exact = {
            Counter.SEARCHES: len(lookups.requests),
            Counter.KEY_PARITY: statuses.get(Status.KEY_PARITY, 0),
            Counter.SEARCH_DEVICE_ERROR: statuses.get(Status.DEVICE_ERROR, 0),
            Counter.NO_TABLE: statuses.get(Status.NO_TABLE, 0),
            Counter.ACTION_ECC: statuses.get(Status.ECC, 0),
            Counter.FAIL_CLOSED_RESULTS: statuses.get(Status.FAIL_CLOSED, 0),
            Counter.MISSING_RSP: kinds.count(TcamDevice.KIND_DROP),
            Counter.WRONG_TAG: kinds.count(TcamDevice.KIND_TAG),
            Counter.EXTRA_RSP: kinds.count(TcamDevice.KIND_EXTRA),
            Counter.UPDATE_DEVICE_ERROR: update_faults,
            Counter.COMMANDS_OK: ok,
            Counter.COMMANDS_FAILED: failed,
            Counter.COMMANDS_REJECTED: len(reasons) - ok - failed,
            Counter.FETCH_ERRORS: len(fetch_errors) + stray_beats,
            Counter.INDEX_ILLEGAL: sum(illegal),
        }
        quiet = FAULT_COUNTERS
        if self.soft_errors:
            quiet = tuple(c for c in quiet if c != Counter.ECC_CORRECTED)
            self.stats["corrected"] = self.stats.get("corrected", 0) + deltas[Counter.ECC_CORRECTED]
        if invalidate_failed:
            # A degraded region's copies left behind are reported by the scrub
            quiet = tuple(c for c in quiet if c != Counter.SCRUB_MISMATCHES)
        bench.check_counter_deltas(label, deltas, exact, quiet=quiet)
        # A move whose source stays valid may or may not count in MOVES
        bench.expect(moves <= deltas[Counter.MOVES] <= moves + len(stranded),
                     f"{label}: counter MOVES moved by {deltas[Counter.MOVES]}, completions report {moves}")
        await bench.pull_records()
        records = bench.take_records()
        expected_records = {
            FaultCode.MISSING_RSP: exact[Counter.MISSING_RSP],
            FaultCode.WRONG_TAG: exact[Counter.WRONG_TAG],
            FaultCode.EXTRA_RSP: exact[Counter.EXTRA_RSP],
            FaultCode.SEARCH_DEVICE_ERROR: exact[Counter.SEARCH_DEVICE_ERROR],
            FaultCode.UPDATE_DEVICE_ERROR: update_faults,
            FaultCode.FETCH_ERROR: exact[Counter.FETCH_ERRORS],
            FaultCode.INVALIDATE_FAILED: invalidate_failed,
            FaultCode.CMD_PROD_ILLEGAL: illegal[0],
            FaultCode.CPL_CONS_ILLEGAL: illegal[1],
            FaultCode.CPL_WRITE_ERROR: int(cpl_error is not None),
        }
        allowed = tuple(records_allowed)
        if invalidate_failed:
            allowed += (FaultCode.SCRUB_MISMATCH,)
        bench.check_record_codes(label, records, {code: count for code, count in expected_records.items()},
                                 allowed=allowed)
        overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
        bench.expect(overflow == 0, f"{label}: {overflow} fault records dropped")
        bench.expect(not pending, f"{label}: armed device faults never fired (0x{pending:x})")

        self.stats["batches"] += 1
        self.stats["commands"] += len(descriptors)
        self.stats["moves"] += moves
        self.stats["searches"] += len(lookups.requests)
        self.stats["faults"] += len(fired)
        self.stats["fetch_errors"] += len(fetch_errors)
        self.stats["flushes"] += sum(1 for desc in descriptors if desc.opcode == Opcode.FLUSH_REGION)
        self.log.info("%s: %s, %d moves, %d searches, faults fired %s", label,
                      ", ".join(f"{Reason(r).name}" for r in reasons), moves, len(lookups.requests),
                      [(TcamOp(f.op).name, f.kind, f.cycle) for f in fired][:12])
        return completions

    def fail_fetch(self, address, kind):
        """Fail the fetch of one descriptor beat: SLVERR, DECERR, or an R beat
        with a wrong RID, an early RLAST or no RLAST at the last beat."""
        if kind == "SLVERR":
            self.env.inject_read_error(address, length=8)
        elif kind == "DECERR":
            self.bench.inject_decerr(address, length=8)
        else:
            self.bench.mark_read_beat(address, kind)

    async def run_refused(self, descriptors, indices, cpl_error, bound, label):
        """Run a batch whose completion write at `position` is refused: the
        ring halts with nothing written or fetched, and once it is enabled
        again the refused completion comes first, at entry 0."""
        bench = self.bench
        env = self.env
        position, kind = cpl_error
        address = env.cpl_entry_address(env.cpl_cons + position)
        if kind == "SLVERR":
            env.inject_write_error(address, length=DESC_BYTES, count=1)
        else:
            bench.inject_write_decerr(address, length=DESC_BYTES, count=1)
        self.log.info("%s: completion write %s at ring entry %d", label, kind,
                      (env.cpl_cons + position) % env.cpl_size)
        await env.csr_write(Csr.ERR_STATUS, ERR_CPL_WRITE_ERROR)
        submitter = cocotb.start_soon(env.submit(descriptors, limit=bound))
        completions = await env.collect(position, limit=bound)
        await env.wait_status(STATUS_CPL_HALTED, STATUS_CPL_HALTED, bound)
        halted = env.cycle
        cmd_cons = await env.csr_read(Csr.CMD_CONS)
        await ClockCycles(bench.dut.clk, 600)
        prod = await env.csr_read(Csr.CPL_PROD)
        bench.expect(prod == env.cpl_cons, f"{label}: CPL_PROD {prod} moved on a halted ring")
        later = await env.csr_read(Csr.CMD_CONS)
        bench.expect(later == cmd_cons, f"{label}: CMD_CONS moved from {cmd_cons} to {later} on a halted ring")
        low, high = env.cmd_base, env.cmd_base + DESC_BYTES * env.cmd_size
        fetched = [cycle for cycle, where in bench.read_log if cycle > halted + 64 and low <= where < high]
        bench.expect(not fetched, f"{label}: {len(fetched)} descriptor beats read on a halted ring")
        err = await env.csr_read(Csr.ERR_STATUS)
        bench.expect(err & ERR_CPL_WRITE_ERROR, f"{label}: ERR_STATUS 0x{err:x} without CPL_WRITE_ERROR")

        # The refused write is no completion, so the command windows skip it
        for number in range(len(bench.write_log) - 1, bench.cpl_write_cursor - 1, -1):
            cycle, where = bench.write_log[number]
            if where == address and cycle <= halted:
                del bench.write_log[number]
                break

        ctrl = await env.csr_read(Csr.CTRL)
        if self.quiesce_in_halt:
            await self.quiesce(f"{label}: ring halted")
            ctrl |= CTRL_QUIESCE
        await env.csr_write(Csr.CTRL, (ctrl & ~CTRL_CPL_ENABLE) | CTRL_START)
        await env.csr_write(Csr.CTRL, ctrl | CTRL_START | CTRL_CPL_ENABLE)
        env.cpl_cons = 0
        status = await env.csr_read(Csr.STATUS)
        bench.expect(not status & STATUS_CPL_HALTED, f"{label}: STATUS 0x{status:x} after the ring was enabled again")
        if self.quiesce_in_halt:
            await self.quiet_hold(f"{label}: ring enabled again while quiesced")
            await self.resume(label)
        rest = await env.collect(len(descriptors) - position, limit=bound)
        await submitter
        bench.expect(rest and rest[0].index == indices[position],
                     f"{label}: first completion after the ring was enabled again has index "
                     f"{rest[0].index if rest else None}, expected the refused one, {indices[position]}")
        return completions + rest

    async def quiesce(self, label, limit=4000):
        """Set CTRL.QUIESCE and wait for STATUS.IDLE."""
        env = self.env
        ctrl = await env.csr_read(Csr.CTRL)
        await env.csr_write(Csr.CTRL, ctrl | CTRL_QUIESCE | CTRL_START)
        try:
            await env.wait_status(STATUS_IDLE, STATUS_IDLE, limit)
        except EnvTimeout as error:
            raise AssertionError(f"{label}: hang, STATUS.IDLE not set within {limit} cycles of QUIESCE "
                                 f"({error})") from error
        self.log.info("%s: idle at cycle %d", label, env.cycle)

    async def quiet_hold(self, label, cycles=800):
        """While quiesced and idle, no AXI transaction starts and neither
        ring index moves."""
        bench = self.bench
        env = self.env
        reads, writes = len(bench.read_log), len(bench.write_log)
        prod = await env.csr_read(Csr.CPL_PROD)
        cons = await env.csr_read(Csr.CMD_CONS)
        await ClockCycles(bench.dut.clk, cycles)
        bench.expect(len(bench.read_log) == reads and len(bench.write_log) == writes,
                     f"{label}: {len(bench.read_log) - reads} read and {len(bench.write_log) - writes} write "
                     "beats while quiesced and idle")
        status = await env.csr_read(Csr.STATUS)
        bench.expect(status & STATUS_IDLE, f"{label}: STATUS 0x{status:x} lost IDLE while quiesced")
        later = (await env.csr_read(Csr.CPL_PROD), await env.csr_read(Csr.CMD_CONS))
        bench.expect(later == (prod, cons), f"{label}: CPL_PROD and CMD_CONS moved from {(prod, cons)} to "
                                            f"{later} while quiesced")

    async def resume(self, label):
        env = self.env
        ctrl = await env.csr_read(Csr.CTRL)
        await env.csr_write(Csr.CTRL, (ctrl & ~CTRL_QUIESCE) | CTRL_START)
        self.log.info("%s: QUIESCE cleared at cycle %d", label, env.cycle)

    def check_completions(self, descriptors, indices, completions, submit_cycle, collect_cycle, ops,
                          faulted, fetch_errors, stranded, label):
        bench = self.bench
        model = bench.model
        if len(completions) != len(descriptors):
            bench.fail([f"{label}: {len(completions)} completions for {len(descriptors)} commands"])
        bench.last_windows = []
        for position, (desc, index, completion) in enumerate(zip(descriptors, indices, completions)):
            start, end = bench._window(index, submit_cycle, collect_cycle)
            bench.last_windows.append((start, end))
            region_faulted = desc.table in faulted and position not in fetch_errors
            moves_seen = None
            if region_faulted and desc.opcode == Opcode.INSERT and completion.reason == Reason.DEVICE_ERROR:
                spec = self.regions[desc.table]
                mine = [op for op in ops if op.op != TcamOp.READ and spec.base <= op.index < spec.base + spec.size]
                moves_seen = moves_from_ops(mine)[:completion.moves]
            sources = [slot for region, slot in stranded if region == desc.table]
            mover = None
            if sources and desc.opcode == Opcode.INSERT:
                mover = self.rule_at(desc.table, sources[0])
            bench.fail([f"{label}: {error}" for error in model.step(
                desc, completion, index, start=start, end=end, fetch_error=position in fetch_errors,
                device_fault=region_faulted, moves_seen=moves_seen)])
            bench.commands_checked += 1
            try:
                name = Reason(completion.reason).name
            except ValueError:
                name = f"0x{completion.reason:02x}"
            bench.reasons[name] = bench.reasons.get(name, 0) + 1
            if completion.reason == Reason.DEVICE_ERROR and desc.table in faulted:
                self.after_failure(desc, start, end, mover, sources)

    def after_failure(self, desc, start, end, mover, sources):
        """Mirror in the model what a failed command left: a region degraded by
        an INVALIDATE that failed every attempt, and a rule whose move left it
        in two slots."""
        region = desc.table
        if mover is not None:
            self.strands.append((mover, sources[0]))
        if region in self.degrading:
            self.bench.model.set_region_flags(region, start=start, end=end, degraded=True, fail_closed=True)
            self.degrading.discard(region)

    async def settle_strands(self, label):
        """READ each rule whose move left two copies: the block names one slot,
        and the other is a copy that stays accounted used."""
        bench = self.bench
        model = bench.model
        strands, self.strands = self.strands, []
        for mover, source in strands:
            target = dict(self.stranded_targets).get(source)
            # The model cannot tell which copy the block names, so this READ
            # is run directly and its answer taken as the rule's slot
            completions = await self.env.run_commands([Descriptor.read(mover.table, mover.handle)])
            bench.read_cursor = len(bench.read_log)
            bench.cpl_write_cursor = len(bench.write_log)
            named = completions[0].slot
            bench.expect(completions[0].reason == Reason.OK and named in (source, target),
                         f"{label}: READ of handle {mover.handle} {completions[0]}, expected slot "
                         f"{source} or {target}")
            if named in (source, target):
                if model.rule_by_handle(mover.handle).slot != named:
                    model.set_rule_slot(mover.handle, named)
                model.strand_copy(mover.table, target if named == source else source)
            self.log.info("%s: handle %d named at slot %d, the copy at slot %d stays used", label,
                          mover.handle, named, target if named == source else source)

    async def sync_flags(self, label):
        """REGION_STATUS against the model, with USED."""
        bench = self.bench
        for spec in self.regions.values():
            status = await self.env.region_status(spec.region)
            cfg = bench.model.regions[spec.region]
            seen = (bool(status & REGION_DEGRADED), bool(status & REGION_FAIL_CLOSED))
            bench.expect(seen == (cfg.degraded, cfg.fail_closed),
                         f"{label}: region {spec.region} REGION_STATUS 0x{status:x}, model degraded "
                         f"{cfg.degraded} fail-closed {cfg.fail_closed}")
        await bench.check_usage(list(self.regions))

    async def check_all(self, label, read=True):
        """Region flags and use, READ of every handle and the device against the model."""
        await self.sync_flags(label)
        if read:
            handles = sorted(self.bench.model.handle_region.items())
            descriptors = [Descriptor.read(region, handle) for handle, region in handles]
            for first in range(0, len(descriptors), 16):
                await self.batch(descriptors[first:first + 16], f"{label}: READ of every handle")
        await self.bench.check_device()

    # Command mixes

    def planner(self):
        """A copy of the model's rule table that predicts a batch while it is built."""
        model = self.bench.model
        copy = AtcModel()
        copy.regions = list(model.regions)
        copy.rules = [dict(rules) for rules in model.rules]
        copy.handle_region = dict(model.handle_region)
        copy.stuck = [set(slots) for slots in model.stuck]
        copy.trie_aside = model.trie_aside
        return copy

    @staticmethod
    def predict(copy, desc, start=None, end=None):
        """Apply desc to the copy as if it completed OK where the model allows
        it, or with its one rejection; returns the plan's moves of an INSERT,
        or None when the outcome is not certain."""
        reasons = copy.expected_reasons(desc)
        if len(reasons) != 1:
            return None
        if Reason.OK not in reasons:
            return ()
        slot, moves = 0, ()
        if desc.opcode == Opcode.INSERT:
            free, plans, _ = copy.insert_plans(desc.table, desc)
            if free:
                slot = free[len(free) // 2]
            else:
                slot, moves = plans[0].slot, plans[0].moves
        elif desc.opcode in (Opcode.DELETE, Opcode.MODIFY_ACTION, Opcode.READ):
            slot = copy.rule_by_handle(desc.handle).slot
        completion = Completion(index=0, opcode=desc.opcode, reason=Reason.OK, handle=desc.handle,
                                slot=slot, moves=len(moves))
        if desc.opcode == Opcode.READ:
            rule = copy.rule_by_handle(desc.handle)
            completion.priority, completion.action = rule.priority, rule.action
            completion.key, completion.mask = rule.key, rule.mask
        copy.step(desc, completion, 0, start=start, end=end)
        return moves

    def churn(self, copy, region, count):
        """Commands that keep a small region full and make every insert move
        rules: a DELETE of the rule at the top or bottom slot, then the absent
        rule whose insert moves the most, with a MODIFY_ACTION of a rule that
        it moves just ahead of it half the time, and a MODIFY_ACTION, READ or
        DELETE of a rule that it moved at once behind it."""
        rng = self.rng
        spec = self.regions[region]
        descriptors = []
        while len(descriptors) < count:
            rules = list(copy.rules[region].values())
            if len(rules) + len(copy.stuck[region]) >= spec.size:
                victim = (max if rng.random() < 0.5 else min)(rules, key=lambda rule: rule.slot)
                desc = Descriptor.delete(region, victim.handle)
                self.predict(copy, desc)
                descriptors.append(desc)
                continue
            best, most = None, -1
            for rule in self.candidates[region]:
                if rule.handle in copy.handle_region:
                    continue
                desc = rule.insert(action=rng.getrandbits(32))
                if copy.expected_reasons(desc) != {Reason.OK}:
                    continue
                free, plans, _ = copy.insert_plans(region, desc)
                moves = 0 if free else len(plans[0].moves)
                if moves > most or (moves == most and rng.random() < 0.5):
                    best, most = desc, moves
            if best is None:
                break

            # Half the time a MODIFY_ACTION of a rule the insert will move goes
            # just ahead of it, so the move must copy the new action
            free, plans, _ = copy.insert_plans(region, best)
            sources = {source for source, _ in plans[0].moves} if plans and not free else set()
            ahead = [rule for rule in copy.rules[region].values() if rule.slot in sources]
            if ahead and rng.random() < 0.5:
                modify = Descriptor.modify(region, rng.choice(ahead).handle, rng.getrandbits(32))
                self.predict(copy, modify)
                descriptors.append(modify)
            moves = self.predict(copy, best) or ()
            descriptors.append(best)
            moved = [copy.rules[region][handle] for handle in copy.rules[region]
                     if any(copy.rules[region][handle].slot == target for _, target in moves)]
            if moved:
                rule = rng.choice(moved)
                follow = rng.choice((Descriptor.modify(region, rule.handle, rng.getrandbits(32)),
                                     Descriptor.read(region, rule.handle),
                                     Descriptor.delete(region, rule.handle)))
                self.predict(copy, follow)
                descriptors.append(follow)
        return descriptors


async def fill(stress, region, count, label):
    """Insert absent candidates of a region until it holds count rules."""
    rules = stress.absent(region)[:max(0, count - len(stress.live(region)))]
    for first in range(0, len(rules), 16):
        completions = await stress.batch([rule.insert() for rule in rules[first:first + 16]],
                                         f"{label}: fill region {region}")
        refused = [str(c) for c in completions if c.reason != Reason.OK]
        stress.bench.expect(not refused, f"{label}: inserts refused {refused}")


def interleave(rng, groups):
    """Merge command lists, keeping the order inside each."""
    groups = [list(group) for group in groups if group]
    merged = []
    while groups:
        group = rng.choice(groups)
        merged.append(group.pop(0))
        if not group:
            groups.remove(group)
    return merged


# ----------------------------------------------------------------------------
# Moves beside flushes


@cocotb.test()
async def test_stress_moves_beside_flushes(dut):
    """Inserts that shift a route chain at slot 0 and an IPv6 chain ending at
    slot 4095, and ACL inserts across a full band table, ring-ordered around
    FLUSH_REGIONs of a 96-slot route region and a 48-slot ACL region of key
    width 140, which are then filled again at once from their quarantined
    slots. INVALIDATEs of each flush fail at its top, middle and bottom slot
    (a dropped response, a wrong tag, three parity errors) and are retried.
    The scrub runs, searches of every region come on every cycle, and a
    command ring of 16 entries and a completion ring of 32 wrap. After each round the completions, every
    search, the counters, the fault records, the region status, READ of every
    handle and the device contents are checked against the model."""
    stress = Stress(dut, "test_stress_moves_beside_flushes", seed=911, latency=12,
                    regions=(BOTTOM, TOP, BANDS, WIDE, WIDE_ACL), axi_pause=0.3, axil_pause=0.2, rings=(4, 5))
    bench = stress.bench
    rng = stress.rng
    stress.add_candidates(bottom_rules())
    stress.add_candidates(top_rules())
    stress.add_candidates(band_rules(rng))
    stress.add_candidates(wide_rules(rng, count=24))
    stress.add_candidates(band_rules(rng, WIDE_ACL, first_handle=1200, count=20))
    stress.make_pool(misses=2)
    await stress.bring_up()
    await fill(stress, BOTTOM.region, 12, "start")
    await fill(stress, TOP.region, 12, "start")
    await fill(stress, BANDS.region, 15, "start")
    await fill(stress, WIDE.region, len(stress.candidates[WIDE.region]), "start")
    await fill(stress, WIDE_ACL.region, 16, "start")
    await stress.check_all("filled", read=False)

    for number in range(2):
        label = f"round {number}"
        copy = stress.planner()
        small = interleave(rng, [stress.churn(copy, BOTTOM.region, 6), stress.churn(copy, TOP.region, 5),
                                 stress.churn(copy, BANDS.region, 4)])
        refill = [rule.insert(action=rng.getrandbits(32)) for rule in stress.candidates[WIDE.region][:12]]
        refill_acl = [rule.insert() for rule in stress.candidates[WIDE_ACL.region][:8]]
        descriptors = (small[:5] + [Descriptor.flush(WIDE.region)] + small[5:9] + refill[:6]
                       + [Descriptor.flush(WIDE_ACL.region)] + small[9:] + refill_acl + refill[6:]
                       + [Descriptor.fence()])

        # The flush INVALIDATEs of the top, a middle and the bottom slot fail
        # and are retried, one of them three times
        spec = (WIDE, WIDE_ACL)[number % 2]
        slots = (spec.base + spec.size - 1, spec.base + spec.size // 2, spec.base)

        async def arm(device, slots=slots):
            await device.drop_response(op=TcamOp.INVALIDATE, index=slots[0])
            await device.corrupt_tag(op=TcamOp.INVALIDATE, xor=0x6, index=slots[1])
            await device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=3, index=slots[2])

        completions = await stress.batch(descriptors, label, arm=arm, faulted={spec.region})
        flushes = [completion for desc, completion in zip(descriptors, completions)
                   if desc.opcode == Opcode.FLUSH_REGION]
        bench.expect(all(completion.reason == Reason.OK for completion in flushes),
                     f"{label}: flushes with retried INVALIDATEs: {[str(c) for c in flushes]}")
        await stress.check_all(label, read=number == 1)
        await fill(stress, WIDE.region, len(stress.candidates[WIDE.region]), label)

    stress.log.info("totals %s", stress.stats)
    bench.expect(stress.stats["moves"] > 20, f"only {stress.stats['moves']} moves")
    bench.finish()


# ----------------------------------------------------------------------------
# Device faults in moves and rollbacks


def pick_insert(stress, region, min_moves=2):
    """The absent rule whose insert needs the most moves, with one plan only."""
    model = stress.bench.model
    best = None
    for rule in stress.absent(region):
        desc = rule.insert()
        if model.expected_reasons(desc) != {Reason.OK}:
            continue
        free, plans, _ = model.insert_plans(region, desc)
        if free or not plans or len({plan.moves for plan in plans}) != 1:
            continue
        if len(plans[0].moves) >= min_moves and (best is None or len(plans[0].moves) > len(best[1].moves)):
            best = (rule, plans[0])
    return best


# Faults on one insert with moves: (name, faults as (method, op, slot, options)).
# The slot is taken from the plan: "target" and "source" of the second move,
# "first_target" of the first, and "own" for the new rule's slot.
MOVE_FAULTS = (
    ("move WRITE_MASK_VALID parity, performed",
     [("force_parity", TcamOp.WRITE_MASK_VALID, "target", {"perform": True})]),
    ("move WRITE_DATA response dropped",
     [("drop_response", TcamOp.WRITE_DATA, "target", {})]),
    ("move WRITE_DATA wrong tag",
     [("corrupt_tag", TcamOp.WRITE_DATA, "target", {"xor": 3})]),
    ("move WRITE_MASK_VALID parity, discarded",
     [("force_parity", TcamOp.WRITE_MASK_VALID, "target", {"perform": False})]),
    ("first move WRITE_DATA response dropped, rollback INVALIDATE fails twice",
     [("drop_response", TcamOp.WRITE_DATA, "first_target", {}),
      ("force_parity", TcamOp.INVALIDATE, "first_target", {"perform": False, "count": 2})]),
    ("move source INVALIDATE response dropped",
     [("drop_response", TcamOp.INVALIDATE, "source", {})]),
    ("rule WRITE_MASK_VALID parity, performed",
     [("force_parity", TcamOp.WRITE_MASK_VALID, "own", {"perform": True})]),
    ("move source INVALIDATE wrong tag",
     [("corrupt_tag", TcamOp.INVALIDATE, "source", {"xor": 5})]),
    ("rule WRITE_MASK_VALID parity, discarded",
     [("force_parity", TcamOp.WRITE_MASK_VALID, "own", {"perform": False})]),
)

STRANDING = ("move source INVALIDATE fails four times",
             [("force_parity", TcamOp.INVALIDATE, "source", {"perform": False, "count": 4})])


def fault_slots(plan):
    moves = plan.moves
    second = moves[1] if len(moves) > 1 else moves[0]
    return {"target": second[1], "source": second[0], "first_target": moves[0][1], "own": plan.slot}


async def arm_faults(device, faults, slots):
    for method, op, where, options in faults:
        await getattr(device, method)(op=op, index=slots[where], **options)


# Pending bits of the device's fault kinds, one armed fault of each at a time
KIND_BITS = {"force_parity": 1 << 0, "drop_response": 1 << 1, "extra_response": 1 << 2, "corrupt_tag": 1 << 3}


def kinds_of(faults):
    bits = 0
    for method, _, _, _ in faults:
        bits |= KIND_BITS[method]
    return bits


async def search_faults_task(device, clock, stop):
    """Faults on searches beside the update faults: two parity errors, a
    dropped and a wrong-tag response, one at a time once the update fault of
    the same kind has fired. Stops arming once stop["now"] is set, but lets a
    fault already armed fire."""
    steps = ((device.force_parity, KIND_BITS["force_parity"], {"count": 2}),
             (device.drop_response, KIND_BITS["drop_response"], {}),
             (device.corrupt_tag, KIND_BITS["corrupt_tag"], {"xor": 0x11}))
    for method, bit, options in steps:
        while device.pending() & bit:
            if stop["now"]:
                return
            await ClockCycles(clock, 1)
        if stop["now"]:
            return
        await method(op=TcamOp.SEARCH, **options)
        while device.pending() & bit:
            await ClockCycles(clock, 1)


async def open_regions(stress, regions, label):
    """Fill each region and free one slot at its top or bottom, so that the
    next insert shifts a chain or moves a rule of every band between."""
    model = stress.bench.model
    descriptors = []
    for region in regions:
        await fill(stress, region, stress.regions[region].size - len(model.stuck[region]), label)
        rules = list(model.rules[region].values())
        victim = (max if stress.rng.random() < 0.5 else min)(rules, key=lambda rule: rule.slot)
        descriptors.append(Descriptor.delete(region, victim.handle))
    await stress.batch(descriptors, f"{label}: open a slot")


def followers(stress, region, plan, stranded_source=None):
    """MODIFY_ACTION, READ and DELETE of rules the insert moves, behind it."""
    rng = stress.rng
    model = stress.bench.model
    movers = [model.rules[region][h] for h in model.rules[region]
              if any(model.rules[region][h].slot == source for source, _ in plan.moves)]
    movers = [rule for rule in movers if rule.slot != stranded_source]
    rng.shuffle(movers)
    descriptors = []
    if movers:
        descriptors.append(Descriptor.modify(region, movers[0].handle, rng.getrandbits(32)))
        descriptors.append(Descriptor.read(region, movers[0].handle))
    if len(movers) > 1:
        descriptors.append(Descriptor.delete(region, movers[1].handle))
    return descriptors


@cocotb.test()
async def test_stress_device_faults_in_moves(dut):
    """Device faults on the moves of inserts that shift a route chain at slot
    0, an IPv6 chain ending at slot 4095 and ACL bands, all three in one ring
    at once: parity errors on a move's writes (op performed or discarded), a
    dropped and a wrong-tag response, a rollback whose INVALIDATE fails twice,
    a source INVALIDATE retried, the new rule's mask write failing, and at the
    end a source INVALIDATE that fails four times, which leaves two copies and
    a degraded region that FLUSH_REGION recovers. MODIFY_ACTION, READ and
    DELETE of the moved rules follow each insert at once, then the insert
    again. Searches meet parity errors, a dropped and a wrong-tag response and
    an extra response meanwhile, the scrub runs and every AXI channel is
    paused at random. Every result, completion, counter and fault record is
    checked, and the device after each round."""
    stress = Stress(dut, "test_stress_device_faults_in_moves", seed=912, latency=5,
                    regions=(BOTTOM, TOP, BANDS), axi_pause=0.2, axil_pause=0.2, rings=(5, 4))
    bench = stress.bench
    stress.add_candidates(bottom_rules())
    stress.add_candidates(top_rules())
    stress.add_candidates(band_rules(stress.rng))
    stress.make_pool(misses=3)
    await stress.bring_up()
    for spec in (BOTTOM, TOP, BANDS):
        await fill(stress, spec.region, spec.size, "start")

    regions = (BOTTOM.region, TOP.region, BANDS.region)
    faults = list(MOVE_FAULTS)
    round_number = 0
    while faults:
        label = f"round {round_number}"
        await open_regions(stress, regions, label)
        descriptors = []
        armed = []
        faulted = set()
        names = []
        used_kinds = 0
        for region in regions:
            if not faults:
                break
            picked = pick_insert(stress, region)
            if picked is None:
                stress.log.info("%s: region %d has no insert with moves", label, region)
                continue
            rule, plan = picked
            choice = next((item for item in faults if not kinds_of(item[1]) & used_kinds), None)
            if choice is None:
                continue
            faults.remove(choice)
            name, items = choice
            used_kinds |= kinds_of(items)
            slots = fault_slots(plan)
            armed.append((items, slots))
            faulted.add(region)
            names.append(f"region {region}: {name} ({len(plan.moves)} moves, slots {slots})")
            descriptors.append([rule.insert()] + followers(stress, region, plan) + [rule.insert()])
        bench.expect(armed, f"{label}: no insert with moves to fault")
        if not armed:
            break
        stress.log.info("%s: %s", label, "; ".join(names))

        async def arm(device, armed=armed):
            for items, slots in armed:
                await arm_faults(device, items, slots)

        await stress.batch(interleave(stress.rng, descriptors), label, arm=arm, faulted=faulted,
                           search_faults=True)
        await stress.check_all(label, read=not faults)
        round_number += 1

    # A source INVALIDATE that fails on every attempt leaves two copies
    label = "stranded move"
    await open_regions(stress, (BOTTOM.region,), label)
    picked = pick_insert(stress, BOTTOM.region)
    if picked is None:
        raise AssertionError(f"{label}: region {BOTTOM.region} has no insert with moves to fault")
    rule, plan = picked
    name, items = STRANDING
    slots = fault_slots(plan)
    stress.degrading.add(BOTTOM.region)
    stress.stranded_targets.append((slots["source"], slots["target"]))

    async def arm_strand(device):
        await arm_faults(device, items, slots)

    completions = await stress.batch([rule.insert()] + followers(stress, BOTTOM.region, plan, slots["source"]),
                                     f"{label}: {name}", arm=arm_strand, faulted={BOTTOM.region},
                                     search_faults=True,
                                     invalidate_failed=1, stranded=[(BOTTOM.region, slots["source"])])
    bench.expect(completions[0].reason == Reason.DEVICE_ERROR, f"{label}: {completions[0]}")
    await stress.settle_strands(label)
    await stress.check_all(label)
    await stress.batch([Descriptor.flush(BOTTOM.region)] + [r.insert() for r in stress.candidates[BOTTOM.region][:12]],
                       f"{label}: FLUSH_REGION and the chain again")
    await stress.check_all(f"{label}: recovered")
    stress.log.info("totals %s", stress.stats)
    bench.expect(stress.stats["moves"] > 30, f"only {stress.stats['moves']} moves")
    bench.finish()


# ----------------------------------------------------------------------------
# Fields at their limits

# A one-bit route region at slot 0, an IPv6 region, a one-slot region, a
# one-bit ACL region and a 140-bit ACL region that ends at slot 4095
BIT_ROUTE = RegionSpec(0, base=0, size=3, key_width=1, default_action=0xFFFFFFFF, fail_action=0x00000000)
BIT_ACL = RegionSpec(4, base=3, size=2, key_width=1, acl=True, default_action=0x00000000,
                     fail_action=0xFFFFFFFF)
ONE_SLOT = RegionSpec(5, base=3000, size=1, key_width=32, default_action=0xD0000005, fail_action=0xF0000005)
WIDE_V6 = RegionSpec(6, base=2000, size=8, key_width=128, default_action=0xD0000006, fail_action=0xF0000006)
FULL_KEY = RegionSpec(7, base=4088, size=8, key_width=140, acl=True, default_action=0xD0000007,
                      fail_action=0xF0000007)
UNUSED_TABLE = 2
ALL_ONES = (1 << 140) - 1


def limit_rules():
    rules = [
        RuleSpec(BIT_ROUTE.region, 0, 0, 0, 0xFFFFFFFF, 255, 0, probe_key=0),
        RuleSpec(BIT_ROUTE.region, 4095, 1, 1, 0x00000000, 0, 1, probe_key=1),
        RuleSpec(BIT_ROUTE.region, 1, 0, 1, 0x80000000, 128, 1, probe_key=0),
        RuleSpec(BIT_ACL.region, 4094, 1, 1, 0x00000001, 255, probe_key=1),
        RuleSpec(BIT_ACL.region, 4093, 0, 0, 0xFFFFFFFE, 0, probe_key=0),
        RuleSpec(BIT_ACL.region, 4092, 0, 1, 0x7FFFFFFF, 255, probe_key=0),
        RuleSpec(ONE_SLOT.region, 4091, 0xFFFFFFFF, 0xFFFFFFFF, 0x55555555, 0, 32, probe_key=0xFFFFFFFF),
        RuleSpec(ONE_SLOT.region, 4090, 0, 0, 0x66666666, 0, 0, probe_key=1),
    ]
    ones128 = (1 << 128) - 1
    for number, (length, key) in enumerate(((0, 0), (128, ones128), (128, 0), (127, ones128 - 1), (1, 1 << 127),
                                            (64, ones128 & ~((1 << 64) - 1)), (126, ones128 - 3),
                                            (2, 3 << 126), (96, ones128 & ~((1 << 32) - 1)))):
        mask = ((1 << length) - 1) << (128 - length) if length else 0
        probe = key | (1 << (127 - length)) if 0 < length < 128 else key
        if length == 0:
            probe = 1 << 60
        rules.append(RuleSpec(WIDE_V6.region, 3000 + number, key & mask, mask, 0xA0000000 + number, 255 - number,
                              length, probe_key=probe))
    acl = ((0, ALL_ONES, ALL_ONES), (255, 0, 0), (0, 1 << 139, 1 << 139), (255, ALL_ONES, ALL_ONES),
           (128, 0, ALL_ONES), (0, ALL_ONES >> 1, ALL_ONES >> 1), (1, 1 << 139, 1 << 139), (254, 0, 0),
           (255, 1, 1), (3, 1 << 139, ALL_ONES))
    for number, (priority, key, mask) in enumerate(acl):
        rules.append(RuleSpec(FULL_KEY.region, 3100 + number, key & mask, mask, 0xFFFFFFFF - number, priority,
                              probe_key=key | (ALL_ONES & ~mask & 0x5A5A)))
    return rules


def limit_pool(rules):
    entries = [rule.entry() for rule in rules]
    entries += [PoolEntry(ALL_ONES, BIT_ROUTE.region), PoolEntry(ALL_ONES - 1, BIT_ROUTE.region),
                PoolEntry(1 << 139, BIT_ACL.region), PoolEntry(0, ONE_SLOT.region),
                PoolEntry(ALL_ONES, WIDE_V6.region), PoolEntry(0, WIDE_V6.region),
                PoolEntry(ALL_ONES, FULL_KEY.region), PoolEntry(0, FULL_KEY.region),
                PoolEntry(ALL_ONES, UNUSED_TABLE)]
    return list(dict.fromkeys(entries))


def rejections(rules):
    """Commands with a field just past its limit, each refused for one reason."""
    route = rules[1]
    acl = next(rule for rule in rules if rule.table == FULL_KEY.region)
    wide = Descriptor.insert(BIT_ROUTE.region, 7, 2, 2, 1)
    return [
        Descriptor.insert(BIT_ROUTE.region, 4096, 0, 1, 1),
        Descriptor.insert(BIT_ROUTE.region, 0xFFFF, 0, 1, 1),
        Descriptor.insert(8, 5, 0, 0, 1),
        Descriptor.insert(0xFF, 5, 0, 0, 1),
        Descriptor.build(0, BIT_ROUTE.region, 5),
        Descriptor.build(7, BIT_ROUTE.region, 5),
        Descriptor.build(0xFF, BIT_ROUTE.region, 5),
        wide,
        Descriptor.insert(BIT_ROUTE.region, 8, 1, 3, 1),
        Descriptor.insert(BIT_ROUTE.region, 9, 1, 0, 1),
        Descriptor.insert(BIT_ROUTE.region, 10, 0, 1, 1),
        Descriptor.insert(ONE_SLOT.region, 11, 0, 0, 1),
        Descriptor.insert(FULL_KEY.region, 12, 1 << 139, 0, 1),
        acl.insert().set_bit(4, 12),
        acl.insert().set_bit(7, 63),
        Descriptor.fence().set_bit(0, 8),
        Descriptor.read(BIT_ROUTE.region, 4095).set_bit(1, 31),
        Descriptor.delete(BIT_ROUTE.region, 4095).set_bit(0, 39),
        Descriptor.modify(FULL_KEY.region, 4095, 0xFFFFFFFF),
        Descriptor.read(UNUSED_TABLE, 4095),
        route.insert(),
    ]


async def search_phase(stress, pool, count, label):
    """Searches walked through the pool in order with no command running,
    bad-parity keys included, each checked by the model, with the counters
    and one KEY_PARITY record per bad key."""
    bench = stress.bench
    env = stress.env
    await bench.pull_records()
    bench.take_records()
    before = await bench.counters()
    await env.lookups.load_pool(pool)
    lookups = await env.lookups.run(count=count)
    bench.add_batch(lookups)
    bench.fail(bench.checker.check())
    await ClockCycles(bench.dut.clk, 40)
    deltas = bench.deltas(before, await bench.counters())
    statuses = [result.status for _, result in lookups.pairs()]
    bench.check_counter_deltas(label, deltas, {
        Counter.SEARCHES: len(lookups.requests),
        Counter.KEY_PARITY: statuses.count(Status.KEY_PARITY),
        Counter.NO_TABLE: statuses.count(Status.NO_TABLE),
    }, quiet=FAULT_COUNTERS)
    await bench.pull_records()
    bench.check_record_codes(label, bench.take_records(),
                             {FaultCode.KEY_PARITY: statuses.count(Status.KEY_PARITY)})
    stress.log.info("%s: %d searches, %d with bad parity, %d hits", label, len(statuses),
                    statuses.count(Status.KEY_PARITY), sum(result.hit for _, result in lookups.pairs()))


@cocotb.test()
async def test_stress_field_limits(dut):
    """Every field at its limit, at the minimum device latency: a one-bit route
    region at slot 0 holding /0 and both /1, a one-bit ACL region, a one-slot
    region, an IPv6 region with /0, /128 of all ones and of all zeros, and a
    140-bit ACL region that ends at slot 4095 with priorities 0 and 255, masks
    of all ones and none, handles 0 and 4095, actions 0 and 0xFFFFFFFF. Region
    registers just past their limits are refused. Commands one past each
    limit are refused for the right reason, inserts at the limits shift rules
    at both ends of the slot range, and searches with keys of all ones and
    zeros, bits above the key width, a disabled table and bad parity are
    checked, with READ of every handle and the device."""
    stress = Stress(dut, "test_stress_field_limits", seed=913, latency=2,
                    regions=(BIT_ROUTE, BIT_ACL, ONE_SLOT, WIDE_V6, FULL_KEY), axi_pause=0.1)
    bench = stress.bench
    rules = limit_rules()
    stress.add_candidates(rules)
    stress.pool = limit_pool(rules)
    bench.model.set_key_pool([(entry.table, entry.key) for entry in stress.pool])
    await stress.bring_up()

    # Region registers one past their limits
    label = "region registers"
    for spec in (RegionSpec(1, base=4090, size=7, key_width=32), RegionSpec(1, base=100, size=0, key_width=32),
                 RegionSpec(1, base=100, size=4, key_width=129), RegionSpec(1, base=100, size=4, key_width=141,
                                                                            acl=True),
                 RegionSpec(1, base=100, size=4, key_width=0, acl=True), RegionSpec(1, base=4087, size=2,
                                                                                    key_width=140, acl=True),
                 RegionSpec(1, base=4095, size=1, key_width=128), RegionSpec(1, base=3500, size=596,
                                                                           key_width=128)):
        await bench.configure(spec)
        if bench.model.regions[1].enable:
            await bench.csr_write(region_csr(1, RegionCsr.CFG), region_cfg_word(False, spec.acl, spec.key_width))
    status = await stress.env.region_status(1)
    bench.expect(status == 0 and not bench.model.regions[1].enable,
                 f"{label}: REGION_STATUS 0x{status:x}, the last region written was not enabled and disabled")

    for spec in (BIT_ROUTE, BIT_ACL, ONE_SLOT, WIDE_V6, FULL_KEY):
        await fill(stress, spec.region, spec.size, "start")
    await search_phase(stress, stress.pool, 600, "filled")
    await stress.batch(rejections(rules), "one past each limit")
    await stress.check_all("after the rejections")

    # Moves at both ends of the slot range
    for number in range(3):
        label = f"moves at the ends {number}"
        copy = stress.planner()
        descriptors = interleave(stress.rng, [stress.churn(copy, FULL_KEY.region, 6),
                                              stress.churn(copy, WIDE_V6.region, 6),
                                              stress.churn(copy, BIT_ROUTE.region, 2),
                                              stress.churn(copy, BIT_ACL.region, 2)])
        descriptors += [Descriptor.modify(FULL_KEY.region, handle, 0xFFFFFFFF * (number % 2))
                        for handle in copy.handle_region if copy.handle_region[handle] == FULL_KEY.region][:2]
        await stress.batch(descriptors, label)
    await stress.check_all("after the moves")

    # Bad parity and a disabled table, walked in pool order
    bad = [PoolEntry(entry.key, entry.table, True) for entry in stress.pool[:3]]
    pool = stress.pool + bad
    bench.model.set_key_pool([(entry.table, entry.key) for entry in pool])
    await search_phase(stress, pool, 2 * len(pool), "bad parity")

    # A handle that changes region between moves
    label = "handle 4095 in another region"
    route = stress.candidate(4095)
    acl = RuleSpec(FULL_KEY.region, 4095, 1 << 139, 1 << 139, 0xFFFFFFFF, 0, probe_key=1 << 139)
    copy = stress.planner()
    stress.predict(copy, Descriptor.delete(BIT_ROUTE.region, 4095))
    descriptors = [Descriptor.delete(BIT_ROUTE.region, 4095)] + stress.churn(copy, FULL_KEY.region, 2)
    highest = max(copy.rules[FULL_KEY.region].values(), key=lambda rule: rule.slot)
    descriptors += [Descriptor.delete(FULL_KEY.region, highest.handle)]
    descriptors += [acl.insert(), Descriptor.modify(BIT_ROUTE.region, 4095, 1), Descriptor.read(FULL_KEY.region, 4095),
                    Descriptor.delete(BIT_ROUTE.region, 4095), Descriptor.delete(FULL_KEY.region, 4095),
                    Descriptor.insert(BIT_ROUTE.region, 4095, route.key, route.mask, 0xFFFFFFFF, 255),
                    Descriptor.read(BIT_ROUTE.region, 4095)]
    await stress.batch(descriptors, label)
    await stress.check_all(label, read=False)

    # The fault queue at its limit keeps the oldest 32 records in order
    label = "fault queue full"
    env = stress.env
    await bench.pull_records()
    bench.take_records()
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    flood = [PoolEntry(entry.key, entry.table, True) for entry in stress.pool[::2]] + stress.pool[1::2]
    bench.model.set_key_pool([(entry.table, entry.key) for entry in flood])
    await env.lookups.load_pool(flood)
    lookups = await env.lookups.run(count=300)
    bench.add_batch(lookups)
    bench.fail(bench.checker.check())
    await ClockCycles(dut.clk, 40)
    parity = [result for _, result in lookups.pairs() if result.status == Status.KEY_PARITY]
    count = await env.csr_read(Csr.FAULT_COUNT)
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
    bench.expect(count == 32 and overflow == len(parity) - 32,
                 f"{label}: FAULT_COUNT {count} and FAULT_OVERFLOW {overflow} after {len(parity)} KEY_PARITY "
                 "results, expected 32 and the rest")
    records = await env.drain_faults(limit=40)
    tags = [record.detail & 0xFFFF for record in records]
    wanted = [result.tag for result in parity[:32]]
    bench.expect(all(record.code == FaultCode.KEY_PARITY for record in records) and tags == wanted,
                 f"{label}: records {[str(r) for r in records[:4]]}..., tags {tags[:6]}, expected {wanted[:6]}")
    stress.log.info("%s: %d KEY_PARITY results, %d records kept in order, %d counted as dropped", label,
                    len(parity), len(records), overflow)

    # Records of the lookup and update paths in the same cycles: every record
    # made is either queued or counted as dropped
    label = "records from two units"
    await env.csr_write(Csr.FAULT_OVERFLOW, 0)
    mixed = [PoolEntry(entry.key, entry.table, True) for entry in stress.pool[::4]] + stress.pool
    bench.model.set_key_pool([(entry.table, entry.key) for entry in mixed])
    victim = next(rule for rule in bench.model.rules[FULL_KEY.region].values())
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=2, index=victim.slot)
    await env.device.drop_response(op=TcamOp.SEARCH)
    before = await bench.counters()
    env.device.read_fired()
    await env.lookups.load_pool(mixed)
    await env.lookups.start(seed=stress.rng.getrandbits(31) + 1)
    desc = Descriptor.delete(FULL_KEY.region, victim.handle)
    indices = bench.next_indices(1)
    submit_cycle = env.cycle
    completions = await env.run_commands([desc], limit=stress.bound([desc]))
    await ClockCycles(dut.clk, 40)
    await env.lookups.stop()
    await env.lookups.drain()
    lookups = await env.lookups.read()
    fired = {fault.cycle for fault in env.device.read_fired() if fault.op == TcamOp.SEARCH}
    bench.check_completions([desc], indices, completions, submit_cycle, env.cycle, device_fault=True)
    for request, result in lookups.pairs():
        entry = request.entry
        bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action, result.status,
                                 result.slot, parity_ok=not entry.bad_parity,
                                 device_error=request.cycle + 1 in fired)
    bench.fail(bench.checker.check())
    await ClockCycles(dut.clk, 40)
    deltas = bench.deltas(before, await bench.counters())
    made = sum(deltas[counter] for counter in (Counter.KEY_PARITY, Counter.SEARCH_DEVICE_ERROR,
                                               Counter.MISSING_RSP, Counter.UPDATE_DEVICE_ERROR))
    count = await env.csr_read(Csr.FAULT_COUNT)
    overflow = await env.csr_read(Csr.FAULT_OVERFLOW)
    bench.expect(deltas[Counter.UPDATE_DEVICE_ERROR] == 2 and deltas[Counter.MISSING_RSP] == 1,
                 f"{label}: UPDATE_DEVICE_ERROR +{deltas[Counter.UPDATE_DEVICE_ERROR]} and MISSING_RSP "
                 f"+{deltas[Counter.MISSING_RSP]}, expected 2 and 1")
    bench.expect(count + overflow == made, f"{label}: FAULT_COUNT {count} and FAULT_OVERFLOW {overflow} after "
                                           f"{made} records made")
    records = await env.drain_faults(limit=40)
    stress.log.info("%s: %d records made, %d queued, %d counted as dropped, codes %s", label, made, count,
                    overflow, sorted({FaultCode(record.code).name for record in records}))
    stress.log.info("totals %s", stress.stats)
    bench.expect(stress.stats["moves"] > 10, f"only {stress.stats['moves']} moves")
    bench.finish()


# ----------------------------------------------------------------------------
# Ring wraps with AXI faults and refused completion writes

FETCH_KINDS = ("SLVERR", "wrong_id", "DECERR", "early_last", "no_last")


def wrap_positions(stress, count):
    """Positions of the batch whose command ring entries are 15 and 0, where
    both rings wrap."""
    indices = stress.bench.next_indices(count)
    size = stress.env.cmd_size
    return [position for position, index in enumerate(indices[:size]) if index % size in (size - 1, 0)]


@cocotb.test()
async def test_stress_rings_and_axi_faults(dut):
    """Both rings at their smallest size of 16 wrap many times while inserts
    shift the route chains at both ends of the slot range and move ACL rules.
    Every AXI channel is paused at random. Descriptor fetches at the ring
    entries where the rings wrap fail by SLVERR, DECERR, a wrong RID, an early
    RLAST and a missing RLAST, an R beat comes with no read outstanding,
    CMD_PROD and CPL_CONS writes that go backwards or out of range are
    refused while commands run, and completion writes at the wrap are refused
    with SLVERR and DECERR, which halts the completion ring until it is
    enabled again. Every completion, search, counter and fault record is
    checked, and READ of every handle and the device at the end."""
    stress = Stress(dut, "test_stress_rings_and_axi_faults", seed=914, latency=8,
                    regions=(BOTTOM, TOP, BANDS), axi_pause=0.5, axil_pause=0.3)
    bench = stress.bench
    env = stress.env
    rng = stress.rng
    stress.add_candidates(bottom_rules())
    stress.add_candidates(top_rules())
    stress.add_candidates(band_rules(rng))
    stress.make_pool(misses=3)
    await stress.bring_up()
    for spec in (BOTTOM, TOP, BANDS):
        await fill(stress, spec.region, spec.size - 1, "start")

    async def illegal_writes():
        """Backward and out-of-range index writes in the middle of the batch."""
        await ClockCycles(dut.clk, 400)
        size = env.cmd_size
        for address, value in ((Csr.CMD_PROD, (env.cmd_prod - 2) % (2 * size)), (Csr.CMD_PROD, 2 * size),
                               (Csr.CPL_CONS, (env.cpl_cons - 2) % (2 * env.cpl_size))):
            resp = await env.csr_write_resp(address, value)
            bench.expect(resp == RESP_SLVERR, f"index write 0x{address:03x} <- {value}: response {resp}, "
                                              "expected SLVERR")
            await ClockCycles(dut.clk, rng.randint(20, 200))

    kinds = list(FETCH_KINDS)
    for number in range(5):
        label = f"round {number}"
        copy = stress.planner()
        descriptors = interleave(rng, [stress.churn(copy, BOTTOM.region, 8), stress.churn(copy, TOP.region, 6),
                                       stress.churn(copy, BANDS.region, 6)])
        descriptors.append(Descriptor.fence())
        faults = []
        if number != 3:
            for position in wrap_positions(stress, len(descriptors)):
                kind = kinds.pop(0)
                kinds.append(kind)
                beat = 7 if kind == "no_last" else rng.randrange(7 if kind == "early_last" else 8)
                faults.append((position, kind, beat))
        cpl_error = None
        if number in (3, 4):
            position = (env.cpl_size - 1 - env.cpl_cons) % env.cpl_size
            cpl_error = (position, "SLVERR" if number == 3 else "DECERR")
        stress.log.info("%s: fetch faults %s, completion write error %s", label, faults, cpl_error)
        await stress.batch(descriptors, label, fetch_faults=faults, cpl_error=cpl_error,
                           stray_beats=int(number == 1),
                           during=illegal_writes if number in (2, 4) else None,
                           illegal=(2, 1) if number in (2, 4) else (0, 0))
        if number in (2, 4):
            err = await env.csr_read(Csr.ERR_STATUS)
            bench.expect(err & 0x3 == 0x3, f"{label}: ERR_STATUS 0x{err:x} without both index errors")
            await env.csr_write(Csr.ERR_STATUS, 0xF)
        cons = await env.csr_read(Csr.CMD_CONS)
        bench.expect(cons == env.cmd_prod, f"{label}: CMD_CONS {cons}, CMD_PROD {env.cmd_prod}")
    await stress.check_all("end")
    stress.log.info("totals %s", stress.stats)
    bench.expect(stress.stats["moves"] > 30, f"only {stress.stats['moves']} moves")
    bench.expect(stress.stats["fetch_errors"] >= 8, f"only {stress.stats['fetch_errors']} fetch errors")
    bench.finish()


# ----------------------------------------------------------------------------
# Reset in the middle of all that


async def restart(stress, label):
    """Start the block after a reset with two failing INVALIDATEs and a
    dropped response armed for the start-up sweep, which must repeat its pass
    and still leave every slot invalid."""
    bench = stress.bench
    env = stress.env
    await env.device.clear_faults()
    await env.device.force_parity(op=TcamOp.INVALIDATE, perform=False, count=2)
    await env.device.drop_response(op=TcamOp.INVALIDATE)
    bench.model = AtcModel()
    bench.model.set_key_pool([(entry.table, entry.key) for entry in stress.pool])
    bench.checker = OrderingChecker(bench.model)
    await bench.start()
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & STATUS_INIT_DONE and not status & STATUS_INIT_ERROR,
                 f"{label}: STATUS 0x{status:x} after start-up with two failed sweep INVALIDATEs")
    pending = env.device.pending()
    bench.expect(not pending, f"{label}: sweep faults never fired (0x{pending:x})")
    await bench.pull_records()
    records = bench.take_records()
    bench.expect(not any(record.code == FaultCode.INIT_SWEEP_ERROR for record in records),
                 f"{label}: INIT_SWEEP_ERROR after two failed sweep INVALIDATEs: {[str(r) for r in records]}")
    await bench.check_device()


async def configure_again(stress):
    bench = stress.bench
    await bench.csr_write(Csr.GLOBAL_FAIL_ACTION, GLOBAL_FAIL)
    for spec in stress.regions.values():
        await bench.configure(spec)
    await bench.setup_rings(cmd_log2=stress.rings[0], cpl_log2=stress.rings[1])
    await bench.enable_interrupts()
    await bench.set_scrub(True)
    await bench.pull_records()
    bench.take_records()


async def interrupted(stress, descriptors, extra, wait, label):
    """Submit a ring with device faults armed and searches on every cycle,
    collect nothing, and reset the block once wait() returns. The completions
    written before the reset are checked by the model, and the searches up to
    the fetch of the first command with no completion. After the reset the
    CSRs answer in the first cycle, the held lookup request goes in the first
    ready cycle, and a restart finds a clean device."""
    bench = stress.bench
    env = stress.env
    old_model, old_checker = bench.model, bench.checker
    env.device.read_ops()
    env.device.read_fired()
    await env.device.drop_response(op=TcamOp.INVALIDATE)
    await env.device.corrupt_tag(op=TcamOp.SEARCH, xor=0x9)
    indices = bench.next_indices(len(descriptors) + len(extra))
    await bench.start_searches(stress.pool)
    submit_cycle = env.cycle
    await env.submit(descriptors)
    await wait()
    if extra:
        await env.submit(extra)
        await ClockCycles(bench.dut.clk, 1500)
    fired = env.device.read_fired()

    # Completions written so far, in ring order, checked by the model with
    # their windows. A completion written after this scan is not checked.
    scan_at = env.cycle
    written = [(cycle, address) for cycle, address in bench.write_log[bench.cpl_write_cursor:]
               if env.cpl_base <= address < env.cpl_base + DESC_BYTES * env.cpl_size
               and (address - env.cpl_base) % DESC_BYTES == 0]
    everything = list(descriptors) + list(extra)
    stalled = len(written) >= env.cpl_size
    checked = min(len(written), len(everything))
    for position, (desc, index) in enumerate(zip(everything[:checked], indices)):
        completion = Completion.from_bytes(env.ram.read(env.cpl_entry_address(env.cpl_cons + position),
                                                        DESC_BYTES))
        start, end = bench._window(index, submit_cycle, scan_at)
        bench.fail([f"{label}: {error}" for error in old_model.step(
            desc, completion, index, start=start, end=end, device_fault=True)])
    fetched = {}
    for cycle, address in bench.read_log:
        if cycle >= submit_cycle:
            fetched.setdefault(address, cycle)
    unfinished = []
    for desc, index in zip(everything[checked:], indices[checked:]):
        cycle = fetched.get(env.cmd_entry_address(index) + DESC_BYTES - 8)
        if cycle is None:
            break
        unfinished.append((desc, cycle))
    until = unfinished[0][1] - 2 if unfinished else scan_at

    # Commands fetched but not completed may have taken effect before the
    # reset, in ring order. Each is applied as the model predicts it, as a
    # change that may or may not have happened.
    for desc, cycle in unfinished:
        Stress.predict(old_model, desc, start=cycle - 2, end=float("inf"))

    reset_at = env.cycle
    pulse = stress.rng.randint(1, 8)
    await env.reset(cycles=pulse, keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == CHIP_ID, f"{label}: ID 0x{ident:08x} in the first cycle after reset")
    status = await env.csr_read(Csr.STATUS)
    bench.expect(status & 0x3 == 0, f"{label}: STATUS 0x{status:x} right after reset")
    bench.expect(int(bench.dut.lookup_ready.value) == 0, f"{label}: lookup_ready high right after reset")

    # The searches of both sides of the reset
    await restart(stress, label)
    await env.lookups.stop()
    await env.lookups.drain()
    lookups = await env.lookups.read()
    reset_cycle = lookups.resets[0] if lookups.resets else reset_at
    faults = {fault.cycle for fault in fired if fault.op == TcamOp.SEARCH}
    before = [(request, result) for request, result in lookups.pairs() if result.cycle < reset_cycle]
    after = [(request, result) for request, result in lookups.pairs() if result.cycle > reset_cycle]
    late = [request for request in lookups.lost if request.cycle < reset_cycle - env.latency - 8]
    bench.expect(not late and not lookups.orphans,
                 f"{label}: {len(late)} searches taken well before the reset got no result, "
                 f"{len(lookups.orphans)} results without a request")
    # Searches before the first unfinished command by rule and slot, and
    # the rest by hit and action against the commands that may have run
    loose = OrderingChecker(old_model, check_slots=False)
    for request, result in before:
        entry = request.entry
        checker = old_checker if request.cycle < until else loose
        checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action, result.status,
                           result.slot, device_error=request.cycle + 1 in faults)
    bench.fail([f"{label}: before the reset: {error}" for error in old_checker.check(until_cycle=until)])
    bench.fail([f"{label}: before the reset, after cycle {until}: {error}" for error in loose.check()])
    ready = [cycle for cycle in lookups.ready_cycles if cycle > reset_cycle]
    bench.expect(len(ready) >= 1 and after and after[0][0].cycle == ready[0],
                 f"{label}: first search after reset at {after[0][0].cycle if after else None}, "
                 f"lookup_ready rose at {ready[:2]}")
    for request, result in after:
        entry = request.entry
        bench.checker.add_result(request.cycle, entry.table, entry.key, result.hit, result.action, result.status,
                                 result.slot)
    bench.fail(bench.checker.check())
    stress.log.info("%s: reset of %d cycles at %d with %d of %d completions written (ring full: %s) and %d more "
                    "commands fetched, %d searches checked before it up to cycle %d, %d up to the reset, "
                    "%d after it", label, pulse, reset_cycle, checked, len(everything), stalled, len(unfinished),
                    sum(1 for request, _ in before if request.cycle < until), until,
                    sum(1 for request, _ in before if request.cycle >= until), len(after))
    bench.expect(len(before) > 50, f"{label}: only {len(before)} searches before the reset")
    bench.read_log.clear()
    bench.write_log.clear()
    bench.read_cursor = 0
    bench.cpl_write_cursor = 0
    await configure_again(stress)


@cocotb.test()
async def test_stress_reset_mid_everything(dut):
    """Three resets under full-rate searches, with the scrub on, AXI
    backpressure and device faults armed, each in the middle of a ring of
    inserts that shift the chain at slot 0, ACL band moves,
    MODIFY_ACTION and DELETE of moved rules and a FLUSH_REGION: one while the
    flush runs, one while a move's writes are on the bus, and one while the
    completion ring is full and commands wait behind it. After each, the
    commands and searches before the reset are checked, the block restarts
    through a start-up sweep that meets failing INVALIDATEs, and is filled
    and checked again."""
    stress = Stress(dut, "test_stress_reset_mid_everything", seed=915, latency=7,
                    regions=(BOTTOM, BANDS, WIDE), axi_pause=0.3, axil_pause=0.2)
    bench = stress.bench
    env = stress.env
    rng = stress.rng
    stress.add_candidates(bottom_rules())
    stress.add_candidates(band_rules(rng))
    stress.add_candidates(wide_rules(rng, count=40))
    stress.make_pool(misses=2)
    await stress.bring_up()

    async def flush_running():
        for _ in range(400):
            if await env.region_status(WIDE.region) & 0x4:
                await ClockCycles(dut.clk, rng.randint(100, 1500))
                return
            await ClockCycles(dut.clk, 8)
        bench.fail(["the flush never showed FLUSH_ACTIVE"])

    async def move_writing():
        spec = BOTTOM
        await bench.wait_op(lambda op: op.op == TcamOp.WRITE_DATA and spec.base <= op.index < spec.base + spec.size,
                            60_000, "move write in region 0")
        await ClockCycles(dut.clk, rng.randint(0, env.latency + 2))

    async def ring_full():
        for _ in range(2000):
            prod = await env.csr_read(Csr.CPL_PROD)
            if (prod - env.cpl_cons) % (2 * env.cpl_size) == env.cpl_size:
                return
            await ClockCycles(dut.clk, 32)
        bench.fail(["the completion ring never filled"])

    for number, (wait, name) in enumerate(((flush_running, "flush running"), (move_writing, "move writing"),
                                           (ring_full, "completion ring full"))):
        label = f"reset {number}, {name}"
        for spec in (BOTTOM, BANDS):
            await fill(stress, spec.region, spec.size - 1, label)
        await fill(stress, WIDE.region, 16, label)
        copy = stress.planner()
        ring = interleave(rng, [stress.churn(copy, BOTTOM.region, 8), stress.churn(copy, BANDS.region, 7)])[:14]

        # Sixteen commands fill both rings. The flush runs early, except where
        # the reset waits for a move.
        at = len(ring) if number == 1 else 4
        ring = ring[:at] + [Descriptor.flush(WIDE.region)] + ring[at:] + [Descriptor.fence()]
        bench.expect(len(ring) == 16, f"{label}: a ring of {len(ring)} commands")
        extra = []
        if number == 2:
            extra = interleave(rng, [stress.churn(copy, BOTTOM.region, 3), stress.churn(copy, BANDS.region, 3)])
        await interrupted(stress, ring, extra, wait, label)
        for spec in (BOTTOM, BANDS):
            await fill(stress, spec.region, spec.size, label)
        copy = stress.planner()
        await stress.batch(interleave(rng, [stress.churn(copy, BOTTOM.region, 5), stress.churn(copy, BANDS.region, 5)]),
                           f"{label}: after the restart")
        await stress.check_all(label, read=number == 2)
    stress.log.info("totals %s", stress.stats)
    bench.finish()


# ----------------------------------------------------------------------------
# QUIESCE in mid traffic and on a halted completion ring


@cocotb.test()
async def test_stress_quiesce_and_halt(dut):
    """CTRL.QUIESCE set in the middle of rings of inserts with moves, with
    fetch faults, AXI backpressure, searches on every cycle and the scrub on:
    STATUS.IDLE must come, no AXI transaction may start and neither ring
    index may move while it holds, and once it is cleared every command
    completes. Then a completion write is refused, QUIESCE is set while the
    ring is halted, the ring is enabled again under QUIESCE, which must write
    nothing until QUIESCE is cleared, and the refused completion comes first.
    A reset follows a last QUIESCE, and the block starts clean."""
    stress = Stress(dut, "test_stress_quiesce_and_halt", seed=916, latency=10,
                    regions=(BOTTOM, TOP, BANDS), axi_pause=0.4, axil_pause=0.2, rings=(4, 6))
    bench = stress.bench
    env = stress.env
    rng = stress.rng
    stress.add_candidates(bottom_rules())
    stress.add_candidates(top_rules())
    stress.add_candidates(band_rules(rng))
    stress.make_pool(misses=3)
    await stress.bring_up()
    for spec in (BOTTOM, TOP, BANDS):
        await fill(stress, spec.region, spec.size - 1, "start")

    for number in range(1, 2):
        label = f"quiesce {number}"
        copy = stress.planner()
        descriptors = interleave(rng, [stress.churn(copy, BOTTOM.region, 7), stress.churn(copy, TOP.region, 6),
                                       stress.churn(copy, BANDS.region, 6)])
        positions = wrap_positions(stress, len(descriptors))
        faults = [(positions[0], ("early_last", "DECERR")[number], 3)] if positions else []

        async def hold(label=label, number=number):
            await ClockCycles(dut.clk, rng.randint(200, 2500) if number else 900)
            await stress.quiesce(label)
            await stress.quiet_hold(label)
            await stress.resume(label)

        await stress.batch(descriptors, label, fetch_faults=faults, during=hold, slack=6000)

    label = "quiesce on a halted ring"
    stress.quiesce_in_halt = True
    copy = stress.planner()
    descriptors = interleave(rng, [stress.churn(copy, BOTTOM.region, 6), stress.churn(copy, BANDS.region, 6)])
    position = (env.cpl_size - 1 - env.cpl_cons) % env.cpl_size
    await stress.batch(descriptors, label, cpl_error=(min(position, len(descriptors) - 1), "SLVERR"), slack=6000)
    stress.quiesce_in_halt = False
    await stress.check_all(label)

    # A last QUIESCE with commands queued, then a reset of the idle block
    label = "reset after quiesce"
    copy = stress.planner()
    await bench.start_searches(stress.pool)
    await env.submit(interleave(rng, [stress.churn(copy, BOTTOM.region, 4), stress.churn(copy, TOP.region, 4)]))
    await ClockCycles(dut.clk, 600)
    await stress.quiesce(label)
    await env.reset(cycles=3, keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == CHIP_ID, f"{label}: ID 0x{ident:08x} in the first cycle after reset")
    await env.lookups.stop()
    await env.lookups.drain()
    await env.lookups.read()
    env.lookups._outstanding.clear()
    bench.read_log.clear()
    bench.write_log.clear()
    bench.read_cursor = 0
    bench.cpl_write_cursor = 0
    await restart(stress, label)
    await configure_again(stress)
    for spec in (BOTTOM, TOP, BANDS):
        await fill(stress, spec.region, spec.size, label)
    await stress.check_all(label)
    stress.log.info("totals %s", stress.stats)
    bench.finish()


# ----------------------------------------------------------------------------
# Soft errors in the protected RAMs while rules move


async def flip_rows(stress, ram, rows, bits):
    """Flip one bit of each row, always the same bit of a row, so that a row
    flipped again before it is corrected goes back to its value and never
    holds two errors."""
    width, depth = await stress.env.rams.size(ram)
    level = stress.env.log.level
    stress.env.log.setLevel(logging.WARNING)
    flipped = 0
    for row in rows:
        if 0 <= row < depth:
            bit = bits.setdefault((ram, row), stress.rng.randrange(width))
            await stress.env.rams.flip(ram, row, [bit])
            flipped += 1
    stress.env.log.setLevel(level)
    stress.log.info("one bit flipped in %d %s rows", flipped, RamAccess.NAMES[ram])


@cocotb.test()
async def test_stress_soft_errors_under_moves(dut):
    """Single-bit errors in the action, shadow, handle map, band table and
    trie node rows of a full route chain at slot 0 and a full ACL band table,
    put in again every round, while inserts shift the chain and move ACL
    rules, each followed at once by a MODIFY_ACTION, READ or DELETE of a rule
    it moved. The scrub's walk writes corrected words back while the moves
    rewrite the same rows. Every search, completion and READ must be exact,
    no word may become uncorrectable, no fault record may appear, and the
    device must match the model."""
    stress = Stress(dut, "test_stress_soft_errors_under_moves", seed=917, latency=3,
                    regions=(BOTTOM, BANDS), axi_pause=0.2, axil_pause=0.1)
    bench = stress.bench
    rng = stress.rng
    stress.add_candidates(bottom_rules())
    stress.add_candidates(band_rules(rng))
    stress.make_pool(misses=3)
    stress.soft_errors = True
    await stress.bring_up()
    for spec in (BOTTOM, BANDS):
        await fill(stress, spec.region, spec.size - 1, "start")

    bits = {}
    slots = list(range(BOTTOM.base, BOTTOM.base + BOTTOM.size)) + list(range(BANDS.base, BANDS.base + BANDS.size))
    handles = [rule.handle for group in stress.candidates.values() for rule in group]
    bands = [BANDS.region * 256 + priority for priority in range(256)]
    _, nodes = await stress.env.rams.size(RamAccess.TRIE)
    trie_rows = rng.sample(range(nodes), 48)
    for number in range(4):
        label = f"round {number}"
        await flip_rows(stress, RamAccess.ACTION, slots, bits)
        await flip_rows(stress, RamAccess.SHADOW, slots, bits)
        await flip_rows(stress, RamAccess.HANDLE, handles, bits)
        await flip_rows(stress, RamAccess.BAND, rng.sample(bands, 24), bits)
        await flip_rows(stress, RamAccess.TRIE, trie_rows, bits)
        copy = stress.planner()
        descriptors = interleave(rng, [stress.churn(copy, BOTTOM.region, 8), stress.churn(copy, BANDS.region, 8)])
        await stress.batch(descriptors, label)
        if number % 2 == 1:
            await stress.check_all(label, read=number == 3)
    stress.log.info("totals %s", stress.stats)
    bench.expect(stress.stats.get("corrected", 0) > 0, "no corrected word was counted")
    bench.expect(stress.stats["moves"] > 30, f"only {stress.stats['moves']} moves")
    bench.finish()


# ----------------------------------------------------------------------------
# Resets of one cycle


@cocotb.test()
async def test_stress_reset_one_cycle(dut):
    """Resets of one and two cycles in mid traffic, with searches on every
    cycle, fault records in the queue or none, and the two-cycle one with the
    completion ring full and commands waiting behind it. In the first cycle after each
    reset the CSRs answer and the fault queue is empty. The block restarts
    with a clean device and READ of every handle and the device match the
    model."""
    stress = Stress(dut, "test_stress_reset_one_cycle", seed=918, latency=4, regions=(BOTTOM,))
    bench = stress.bench
    env = stress.env
    rng = stress.rng
    stress.add_candidates(bottom_rules())
    stress.make_pool(misses=3)
    await stress.bring_up()
    cases = ((1, True, False), (1, False, False), (2, True, True))
    for number, (pulse, records, ring_full) in enumerate(cases):
        label = f"reset {number} of {pulse} cycles"
        await fill(stress, BOTTOM.region, BOTTOM.size, label)
        if records:
            await env.device.corrupt_tag(op=TcamOp.SEARCH, xor=0x9)
            await env.device.drop_response(op=TcamOp.SEARCH)
        await bench.start_searches(stress.pool)
        live = stress.live(BOTTOM.region)
        if ring_full:
            reads = [Descriptor.read(BOTTOM.region, handle) for handle in live][:env.cpl_size]
            reads += [Descriptor.fence()] * (env.cpl_size - len(reads))
            await env.submit(reads)
            start = env.cycle
            while True:
                prod = await env.csr_read(Csr.CPL_PROD)
                if (prod - env.cpl_cons) % (2 * env.cpl_size) == env.cpl_size:
                    break
                if env.cycle - start >= 20_000:
                    bench.fail([f"{label}: the completion ring never filled"])
                    break
                await ClockCycles(dut.clk, 16)
            await env.submit(stress.churn(stress.planner(), BOTTOM.region, 4))
        else:
            await env.submit(stress.churn(stress.planner(), BOTTOM.region, 6))
        await ClockCycles(dut.clk, rng.randint(300, 900))
        queued = await env.csr_read(Csr.FAULT_COUNT)
        bench.expect(queued > 0 or not records, f"{label}: no fault record queued before the reset")
        stress.log.info("%s: %d fault records queued, reset at cycle %d", label, queued, env.cycle)
        await env.reset(cycles=pulse, keep_logs=True)
        ident = await env.csr_read(Csr.ID)
        bench.expect(ident == CHIP_ID, f"{label}: ID 0x{ident:08x} in the first cycle after reset")
        heads = [await env.csr_read(address) for address in (Csr.FAULT_COUNT, Csr.FAULT_HEAD0, Csr.FAULT_HEAD1)]
        bench.expect(heads == [0, 0, 0], f"{label}: FAULT_COUNT, FAULT_HEAD0 and FAULT_HEAD1 {heads} after reset")
        await env.lookups.stop()
        await env.lookups.drain()
        await env.lookups.read()
        env.lookups._outstanding.clear()
        bench.read_log.clear()
        bench.write_log.clear()
        bench.read_cursor = 0
        bench.cpl_write_cursor = 0
        await restart(stress, label)
        await configure_again(stress)
    await fill(stress, BOTTOM.region, BOTTOM.size, "end")
    await stress.check_all("end")
    bench.finish()


# ----------------------------------------------------------------------------
# A wide ACL region at its last free pair

PAIRS = RegionSpec(5, base=2200, size=16, key_width=WIDE_KEY_WIDTH, acl=True, wide=True,
                   default_action=0xD0000005, fail_action=0xF0000005)

# Device faults on the ops of a pair write or INVALIDATE: parity flag with the
# op performed or not, or the response dropped
PAIR_FAULTS = tuple((op, kind) for op in (TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID, TcamOp.INVALIDATE)
                    for kind in ("performed", "not performed", "dropped"))


async def pair_command(bench, entries, pool, label, faulted=False, fetch_fault=None):
    """One command of the wide region (its ring entries) with searches on
    every cycle, checked by the model with the pair moves the device saw.
    fetch_fault (position, kind, beat) fails the fetch of one entry."""
    env = bench.env
    env.device.read_ops()
    indices = bench.next_indices(len(entries))
    fetch_errors = ()
    if fetch_fault is not None:
        position, kind, beat = fetch_fault
        address = env.cmd_entry_address(indices[position]) + 8 * beat
        if kind == "SLVERR":
            env.inject_read_error(address, length=8)
        elif kind == "DECERR":
            bench.inject_decerr(address, length=8)
        else:
            bench.mark_read_beat(address, kind)
        fetch_errors = (position,)
    await bench.start_searches(pool)
    submit_cycle = env.cycle
    completions = await env.run_commands(entries)
    collect_cycle = env.cycle
    await bench.stop_searches()
    ops = [op for op in env.device.read_ops()
           if op.op != TcamOp.READ and PAIRS.base <= op.index < PAIRS.base + PAIRS.size]
    bench.check_completions(entries, indices, completions, submit_cycle, collect_cycle, fetch_errors=fetch_errors,
                            device_fault=faulted, moves_seen=moves_from_ops(ops, wide=True))
    bench.fail(bench.checker.check())
    bench.log.info("%s: %s", label, completions[0] if completions else "no completion")
    return completions


@cocotb.test()
async def test_stress_wide_pairs_at_full(dut):
    """An ACL_WIDE region of eight pairs beside a narrow ACL band region,
    with wide and narrow searches on every cycle (some wide ones with a gap
    between the beats) and AXI backpressure. The wide region is filled to its
    last pair and one more wide INSERT completes REGION_FULL. Then, with
    every kind of device fault armed in turn on the pair writes and
    INVALIDATEs, rules are deleted and inserted one at a time at the last
    free pair, with MODIFY_ACTION and wide READ of moved rules, so that pairs
    move between bands, and every other round the fetch of a wide INSERT or
    of its EXTENSION fails by SLVERR, DECERR, a wrong RID, an early RLAST or
    a missing RLAST. A reset follows while a pair is written, with
    an access in the first cycle after it, and the block is filled again.
    Every completion, search and the device are checked against the model.
    Fails unless pairs moved, the faults fired, and wide searches were made
    and hit."""
    seed = 919
    bench = RandomBench(dut, "test_stress_wide_pairs_at_full", latency=11, seed=seed, budget=20_000_000,
                        axi_pause=0.3, axil_pause=0.2)
    env = bench.env
    rng = random.Random(seed)
    wide = wide_candidates(rng, count=14, spec=PAIRS, first_handle=2500)
    narrow = band_rules(rng)
    groups = wide_groups(wide, rng, spec=PAIRS)
    pool = [rule.entry() for rule in narrow] + [entry for _, beats in groups for entry in beats]
    keys = [(rule.table, rule.probe_key) for rule in narrow] + [(PAIRS.region, key) for key, _ in groups]
    stats = {"pair moves": 0, "faults fired": 0, "full": 0, "fetch errors": 0}
    kinds = list(FETCH_KINDS)

    def live():
        return sorted(h for h, r in bench.model.handle_region.items() if r == PAIRS.region)

    def absent():
        held = set(bench.model.handle_region)
        return [rule for rule in wide if rule.handle not in held]

    def note(entries, completions):
        if entries[0].opcode == Opcode.INSERT and completions[0].reason == Reason.OK:
            stats["pair moves"] += completions[0].moves

    async def bring_up(label):
        bench.forget_pairing()
        await bench.bring_up([BANDS, PAIRS], pool=pool, global_fail_action=GLOBAL_FAIL)
        bench.model.set_key_pool(keys)
        await bench.enable_interrupts()
        await bench.set_scrub(True)
        await bench.run([rule.insert() for rule in narrow[:BANDS.size - 1]], pool=pool, label=f"{label}: bands")
        for rule in list(absent()):
            if bench.model.region_used(PAIRS.region) >= PAIRS.size:
                break
            completions = await pair_command(bench, rule.insert_entries(), pool, f"{label}: insert {rule.handle}")
            note(rule.insert_entries(), completions)
        bench.expect(bench.model.region_used(PAIRS.region) == PAIRS.size,
                     f"{label}: wide region holds {bench.model.region_used(PAIRS.region)} slots of {PAIRS.size}")

    await bring_up("start")
    spare = absent()[0]
    completions = await pair_command(bench, spare.insert_entries(), pool, "one past full")
    bench.expect(all(c.reason == Reason.REGION_FULL for c in completions),
                 f"one past full: {[str(c) for c in completions]}, expected REGION_FULL")
    stats["full"] += completions[0].reason == Reason.REGION_FULL

    def churn():
        """A wide INSERT into the last free pair: when the region is full, the
        DELETE of the rule furthest in priority from the newcomer comes first,
        so that the pairs between them move."""
        newcomer = rng.choice(absent())
        mine = live()
        commands = []
        if mine and bench.model.region_used(PAIRS.region) >= PAIRS.size:
            victim = max(mine, key=lambda h: (abs(bench.model.rule_by_handle(h).priority - newcomer.priority),
                                              rng.random()))
            commands.append([Descriptor.delete(PAIRS.region, victim)])
        return commands + [newcomer.insert_entries(action=rng.getrandbits(32))]

    # Churn at the last free pair with every fault kind armed in turn
    for number, (op, kind) in enumerate(PAIR_FAULTS * 2):
        label = f"round {number}, {kind} {op.name}"
        if kind == "dropped":
            await env.device.drop_response(op=op)
        else:
            await env.device.force_parity(op=op, perform=kind == "performed", count=1)
        for entries in churn():
            completions = await pair_command(bench, entries, pool, label, faulted=True)
            note(entries, completions)
        if not env.device.pending():
            stats["faults fired"] += 1
        await env.device.clear_faults()
        # Every other round, fail the fetch of the INSERT or of its EXTENSION
        for entries in churn():
            fault = None
            if number % 2 and len(entries) == 2:
                kind = kinds.pop(0)
                kinds.append(kind)
                beat = 7 if kind == "no_last" else rng.randrange(7 if kind == "early_last" else 8)
                fault = (number // 2 % 2, kind, beat)
                stats["fetch errors"] += 1
            note(entries, await pair_command(bench, entries, pool, f"{label}: no device fault, fetch fault {fault}",
                                             fetch_fault=fault))

        # Touch a rule that may have moved
        moved = live()
        if moved:
            handle = rng.choice(moved)
            await pair_command(bench, [Descriptor.modify(PAIRS.region, handle, rng.getrandbits(32))], pool,
                               f"{label}: modify {handle}")
            await pair_command(bench, wide_read(PAIRS.region, rng.choice(moved)), pool, f"{label}: read")
        for spec in (BANDS, PAIRS):
            if bench.model.regions[spec.region].degraded:
                await bench.run([Descriptor.flush(spec.region)], pool=pool, label=f"{label}: flush")
        await bench.check_usage([BANDS.region, PAIRS.region])
    await bench.check_device()

    # A reset while a pair is written, then the block filled again
    label = "reset in a pair write"
    mine = live()
    for handle in mine[:2]:
        await pair_command(bench, [Descriptor.delete(PAIRS.region, handle)], pool, f"{label}: delete {handle}")
    entries = [entry for rule in absent()[:2] for entry in rule.insert_entries()]
    await bench.start_searches(pool)
    await env.submit(entries)
    await bench.wait_op(lambda op: op.op == TcamOp.WRITE_DATA and PAIRS.base <= op.index < PAIRS.base + PAIRS.size,
                        60_000, "pair write")
    await ClockCycles(dut.clk, rng.randint(0, env.latency + 2))
    await env.reset(cycles=rng.randint(1, 4), keep_logs=True)
    ident = await env.csr_read(Csr.ID)
    bench.expect(ident == CHIP_ID, f"{label}: ID 0x{ident:08x} in the first cycle after reset")
    dropped = await env.lookups.stop(drop_cut=True)
    bench.log.info("%s: %d wide request cut by the reset dropped at the stop", label, dropped)
    bench.model = AtcModel()
    bench.checker = OrderingChecker(bench.model)
    await bring_up("after the reset")
    await bench.read_all(label="READ of every handle")
    await bench.check_device()

    bench.log.info("totals %s, %d wide searches, %d of them hits", stats, bench.wide_searches, bench.wide_hits)
    bench.expect(stats["pair moves"] > 0, "no pair moved")
    bench.expect(stats["faults fired"] > 0, "no armed device fault fired")
    bench.expect(stats["fetch errors"] >= 5, f"only {stats['fetch errors']} fetch faults")
    bench.expect(bench.wide_searches > 0 and bench.wide_hits > 0,
                 f"{bench.wide_searches} wide searches, {bench.wide_hits} hits")
    bench.finish()
