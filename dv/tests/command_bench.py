# Command-path bench on top of the environment

import logging
import random
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

from atc_defs import (
    CTRL_START,
    DESC_BYTES,
    KEY_MASK,
    KEY_WIDTH,
    Opcode,
    RESP_DECERR,
    RESP_OKAY,
    Csr,
    Descriptor,
    Reason,
    RegionCsr,
    REGION_STATUS_BATCH_ERROR,
    REGION_STATUS_DEGRADED,
    REGION_STATUS_FAIL_CLOSED,
    prefix_key_mask,
    region_csr,
    swap_entries,
    unpack_table_map,
)
from atc_model import AtcModel
from atc_ordering import OrderingChecker, SearchRecord
from env import AtcEnv
from env.records import (
    PoolEntry,
    TcamOp,
    region_cfg_value,
    search_word,
    tcam_mask_word,
    wide_beats,
    wide_head_word,
    wide_mask_words,
    wide_tail_word,
)

# Opcode of the second ring entry of a wide INSERT or READ
OPCODE_EXTENSION = 0x07

CASES = Path(__file__).resolve().parent / "cases"

# Margin on the observed command windows, in cycles, for sampling skew
WINDOW_MARGIN = 2

# Errors logged in full before the rest are only counted
LOG_LIMIT = 40


@dataclass
class RegionSpec:
    region: int
    base: int
    size: int
    key_width: int
    acl: bool = False
    default_action: int = 0
    fail_action: int = 0
    wide: bool = False


def extension(table, handle, key=0, mask=0, priority=0, action=0):
    """EXTENSION ring entry: the low halves of a wide INSERT's key and mask,
    or none for a wide READ. priority and action are reserved."""
    return Descriptor.build(OPCODE_EXTENSION, table, handle, priority, action, key, mask)


def wide_insert(table, handle, key, mask, action, priority=0):
    """The two ring entries of a wide INSERT of a 280-bit key and mask."""
    return [Descriptor.insert(table, handle, key >> KEY_WIDTH & KEY_MASK, mask >> KEY_WIDTH & KEY_MASK,
                              action, priority),
            extension(table, handle, key & KEY_MASK, mask & KEY_MASK)]


def wide_read(table, handle):
    """The two ring entries of a wide READ."""
    return [Descriptor.read(table, handle), extension(table, handle)]


def swap(new_map, commit, expected_map, reserved=0):
    """A SWAP entry. new_map and expected_map are eight region numbers or a
    24-bit map word, commit a set of tables or an 8-bit mask, reserved the
    reserved byte of the second word (bits 63:56)."""
    return Descriptor.swap(new_map, commit, expected_map, reserved)


def exchange(table_map, *pairs):
    """table_map with the regions of each (table, table) pair exchanged."""
    return swap_entries(table_map, pairs)


@dataclass
class RuleSpec:
    """One rule of a rule set file, with a key that hits it. A wide rule has a
    280-bit key and mask and takes two ring entries for INSERT and READ."""

    table: int
    handle: int
    key: int
    mask: int
    action: int
    priority: int = 0
    length: int = -1
    probe_key: int = 0
    wide: bool = False

    def insert_entries(self, handle=None, action=None):
        """Ring entries of the rule's INSERT: one, or two for a wide rule."""
        if self.wide:
            return wide_insert(self.table, self.handle if handle is None else handle, self.key, self.mask,
                               self.action if action is None else action, self.priority)
        return [self.insert(handle, action)]

    def read_entries(self):
        return wide_read(self.table, self.handle) if self.wide else [self.read()]

    def beats(self, gap=0, bad_first=False, bad_second=False):
        """Pool entries that search the rule's probe key: one beat, or the two
        beats of a wide request."""
        if self.wide:
            return wide_beats(self.probe_key, self.table, bad_first, bad_second, gap)
        return [self.entry()]

    def insert(self, handle=None, action=None):
        return Descriptor.insert(
            self.table,
            self.handle if handle is None else handle,
            self.key,
            self.mask,
            self.action if action is None else action,
            self.priority,
        )

    def delete(self):
        return Descriptor.delete(self.table, self.handle)

    def read(self):
        return Descriptor.read(self.table, self.handle)

    def entry(self, bad_parity=False):
        if self.wide:
            raise ValueError("a wide rule is searched with beats()")
        return PoolEntry(self.probe_key, self.table, bad_parity)


def assign_probes(rules, rng, key_width):
    """Give every rule a lookup key inside it, random where its mask is zero."""
    for rule in rules:
        free = ~rule.mask & ((1 << key_width) - 1)
        rule.probe_key = rule.key | (rng.getrandbits(key_width) & free)
    return rules


def load_route_rules(name, table, key_width):
    rules = []
    for line in (CASES / name).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        handle, prefix, length, action = line.split()
        key, mask = prefix_key_mask(key_width, int(prefix, 16), int(length))
        rules.append(RuleSpec(table, int(handle), key, mask, int(action, 16), 0, int(length)))
    return rules


def load_acl_rules(name, table):
    rules = []
    for line in (CASES / name).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        handle, priority, key, mask, action = line.split()
        rules.append(
            RuleSpec(table, int(handle), int(key, 16), int(mask, 16), int(action, 16), int(priority))
        )
    return rules


class CommandBench:
    """Drives commands and searches through the environment and checks both
    against the reference model."""

    def __init__(self, dut, name, latency=12, seed=1, budget=3_000_000, axi_pause=0.0,
                 axil_pause=0.0):
        self.dut = dut
        self.log = logging.getLogger(f"cocotb.{name}")
        self.rng = random.Random(seed)
        self.seed = seed
        self.env = AtcEnv(dut, latency=latency, seed=seed, axi_pause=axi_pause,
                          axil_pause=axil_pause)
        self.model = AtcModel()
        self.checker = OrderingChecker(self.model)
        self.budget = budget
        self.errors = []
        self.commands_checked = 0
        self.observed_windows = 0
        self.check_errors_before = 0
        self.reasons = {}
        self.read_log = []
        self.write_log = []
        self.cons_log = []
        self.read_cursor = 0
        self.cpl_write_cursor = 0
        self.last_batch = None
        self.last_windows = []
        self._decerr_ranges = []
        self._decerr_pending = 0
        self._hook_memory()
        # Device op checking, on for the move tests only: run() then reads the
        # device's op log after every batch and compares it with the model
        self.check_ops = False
        self.expected_ops = []
        self.ops_checked = 0
        self.last_ops = []
        self.invalidated_at = {}
        self.quarantine_gaps = []
        # Wide lookups: beat pairing carried across batches, and the last
        # batch's requests with their results
        self.held_wide = None
        self.pairer = None
        self.last_requests = []

    # Memory hooks

    def _hook_memory(self):
        env = self.env
        read_inner = env.ram.read_if._read
        write_inner = env.ram.write_if._write
        send_inner = env.ram.read_if.r_channel.send

        async def read(address, length):
            self.read_log.append((env.cycle, address))
            for item in self._decerr_ranges:
                low, high, left = item
                if low <= address < high and left != 0:
                    item[2] = left - 1
                    self._decerr_pending += 1
                    raise IOError(f"injected DECERR at 0x{address:x}")
            return await read_inner(address, length)

        async def write(address, data):
            self.write_log.append((env.cycle, address))
            return await write_inner(address, data)

        # AxiRam answers a failed read with SLVERR; turn the marked ones into DECERR
        async def send(beat):
            if self._decerr_pending:
                self._decerr_pending -= 1
                beat.rresp = RESP_DECERR
            await send_inner(beat)

        env.ram.read_if._read = read
        env.ram.write_if._write = write
        env.ram.read_if.r_channel.send = send

    def inject_decerr(self, address, length=8, count=1):
        """Answer DECERR to the next `count` read beats in [address, address+length)."""
        self._decerr_ranges.append([address, address + length, count])

    # Errors

    def fail(self, messages):
        for message in messages:
            if len(self.errors) < LOG_LIMIT:
                self.log.error("%s", message)
            self.errors.append(message)

    def expect(self, condition, message):
        if not condition:
            self.fail([message])

    def finish(self):
        """Final checks of a test: testbench checks and every mismatch seen."""
        self.fail(self.checker.check())
        checks = self.env.check_errors() - self.check_errors_before
        if checks:
            self.fail([f"testbench checks flagged {checks} violations {self.env.lookups.stats()}"])
        reasons = ", ".join(f"{name} {count}" for name, count in sorted(self.reasons.items()))
        self.log.info("completions: %s", reasons)
        self.log.info(
            "searches: %d hits, %d issued inside a command window, %d of them saw the new table",
            self.checker.hits,
            self.checker.in_window,
            self.checker.new_in_window,
        )
        self.log.info(
            "command windows from observed fetch and completion beats: %d of %d",
            self.observed_windows,
            self.commands_checked,
        )
        self.log.info(
            "%d commands and %d searches checked, %d mismatches",
            self.commands_checked,
            self.checker.checked,
            len(self.errors),
        )
        if self.errors:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    # Bring-up

    async def bring_up(self, regions, pool=(), global_fail_action=0xEEEE0000, cmd_log2=6,
                       cpl_log2=6, start=True):
        env = self.env
        self.model.set_key_pool([(entry.table, entry.key) for entry in pool])

        # Count only the testbench check failures from this test on
        await ClockCycles(self.dut.clk, 1)
        self.check_errors_before = env.check_errors()
        await env.reset()
        env.set_watchdog(env.cycle + self.budget)
        await self._discard_old_lookups()
        if not start:
            return
        await self.start()
        await self.csr_write(Csr.GLOBAL_FAIL_ACTION, global_fail_action)
        for spec in regions:
            await self.configure(spec)
        await self.setup_rings(cmd_log2, cpl_log2)

    async def start(self):
        env = self.env
        await env.start()
        self.model.csr_write(Csr.DEVICE_LATENCY, env.latency, RESP_OKAY)
        self.model.csr_write(Csr.CTRL, CTRL_START, RESP_OKAY)

    async def _discard_old_lookups(self):
        # The testbench logs of earlier tests in this simulation are still in
        # the files; read them once and forget their unmatched requests.
        await self.env.lookups.read()
        self.env.lookups._outstanding.clear()
        self.env.lookups._held = None

    async def setup_rings(self, cmd_log2=6, cpl_log2=6):
        await self.env.setup_rings(cmd_log2=cmd_log2, cpl_log2=cpl_log2)
        self.read_log.clear()
        self.write_log.clear()
        self.cons_log.clear()
        self.read_cursor = 0
        self.cpl_write_cursor = 0

    async def configure(self, spec, enable=True):
        await self.csr_write(region_csr(spec.region, RegionCsr.BASE), spec.base)
        await self.csr_write(region_csr(spec.region, RegionCsr.SIZE), spec.size)
        await self.csr_write(region_csr(spec.region, RegionCsr.DEFAULT_ACTION), spec.default_action)
        await self.csr_write(region_csr(spec.region, RegionCsr.FAIL_ACTION), spec.fail_action)
        await self.csr_write(
            region_csr(spec.region, RegionCsr.CFG),
            region_cfg_value(False, spec.acl, spec.key_width, spec.wide),
        )
        if enable:
            await self.csr_write(
                region_csr(spec.region, RegionCsr.CFG),
                region_cfg_value(True, spec.acl, spec.key_width, spec.wide),
            )

    async def csr_write(self, addr, value, exec_may_hold=False):
        """Write a CSR, check its response against the model and apply it."""
        start = self.env.cycle
        resp = await self.env.csr_write_resp(addr, value)
        self.fail(self.model.csr_write(addr, value, resp, start=start, end=self.env.cycle,
                                       exec_may_hold=exec_may_hold))
        return resp

    # Commands

    def _window(self, index, submit_cycle, fallback_end):
        """Observed bounds of where one command may take effect."""
        env = self.env
        last_beat = env.cmd_entry_address(index) + DESC_BYTES - 8
        start = submit_cycle
        for position in range(self.read_cursor, len(self.read_log)):
            cycle, address = self.read_log[position]
            if address == last_beat and cycle >= submit_cycle:
                start = cycle - WINDOW_MARGIN
                self.read_cursor = position + 1
                break
        observed = start != submit_cycle
        end = fallback_end
        cpl_low = env.cpl_base
        cpl_high = env.cpl_base + DESC_BYTES * env.cpl_size
        for position in range(self.cpl_write_cursor, len(self.write_log)):
            cycle, address = self.write_log[position]
            if cpl_low <= address < cpl_high and (address - cpl_low) % DESC_BYTES == 0:
                end = cycle + WINDOW_MARGIN
                self.cpl_write_cursor = position + 1
                self.observed_windows += observed
                break
        return start, end

    def check_completions(self, descriptors, indices, completions, submit_cycle, collect_cycle,
                          fetch_errors=(), device_fault=False, moves_seen=None):
        """Check completions in order against the model, which applies each command."""
        if len(completions) != len(descriptors):
            self.fail([f"{len(completions)} completions for {len(descriptors)} commands"])
        self.last_windows = []
        self.expected_ops = []
        for position, (desc, index, cpl) in enumerate(zip(descriptors, indices, completions)):
            start, end = self._window(index, submit_cycle, collect_cycle)
            self.last_windows.append((start, end))
            self.fail(
                self.model.step(
                    desc,
                    cpl,
                    index,
                    start=start,
                    end=end,
                    fetch_error=position in fetch_errors,
                    device_fault=device_fault,
                    moves_seen=moves_seen,
                )
            )
            # A wide INSERT's ops come with its EXTENSION's step, which applies the pair
            wide = self.region_is_wide(desc.table)
            if wide and desc.opcode in (Opcode.INSERT, Opcode.READ) and position not in fetch_errors:
                self.held_wide = (desc, cpl)
            else:
                held, self.held_wide = self.held_wide, None
                if held is not None and desc.opcode == OPCODE_EXTENSION:
                    desc, cpl = held
                self.expected_ops += [(op, slot, self.commands_checked) for op, slot in
                                      command_ops(desc, cpl, self.model.last_moves, wide)]
            self.commands_checked += 1
            try:
                name = Reason(cpl.reason).name
            except ValueError:
                name = f"0x{cpl.reason:02x}"
            self.reasons[name] = self.reasons.get(name, 0) + 1
        return completions

    def next_indices(self, count):
        env = self.env
        return [(env.cmd_prod + i) % (2 * env.cmd_size) for i in range(count)]

    async def run(self, descriptors, pool=None, rate=1.0, random_order=True, fetch_errors=(),
                  label=None, late=None, plant=(), decerr=()):
        """Submit commands with optional search traffic, collect and check all.

        late maps a position in descriptors to a number of cycles: the entries
        from that position on are posted (CMD_PROD written) only that many
        cycles after the entries before them. plant and decerr list positions
        whose fetch answers SLVERR or DECERR on one beat; they are checked as
        fetch errors with fetch_errors."""
        env = self.env
        descriptors = list(descriptors)
        if label:
            self.log.info("%s: %d commands", label, len(descriptors))
        if pool is not None:
            await self.start_searches(pool, rate, random_order)
        indices = self.next_indices(len(descriptors))
        self.plant_fetch_errors(indices, plant, decerr)
        fetch_errors = set(fetch_errors) | set(plant) | set(decerr)
        submit_cycle = env.cycle
        completions = await self.post_and_collect(descriptors, late)
        collect_cycle = env.cycle
        if pool is not None:
            await self.stop_searches()
        self.check_completions(descriptors, indices, completions, submit_cycle, collect_cycle,
                               fetch_errors)
        self.fail(self.checker.check())
        if self.check_ops:
            self.check_device_ops(label or "batch")
        return completions

    def plant_fetch_errors(self, indices, slverr=(), decerr=()):
        """Make one beat of the fetch of each listed position answer SLVERR
        (slverr) or DECERR (decerr); indices are the ring indices of the batch."""
        env = self.env
        for position in slverr:
            env.inject_read_error(env.cmd_entry_address(indices[position]) + 8 * 3, 8)
        for position in decerr:
            self.inject_decerr(env.cmd_entry_address(indices[position]) + 8 * 5, 8)

    async def post_and_collect(self, descriptors, late=None):
        """Post descriptors, holding back the parts that late names, while the
        completions are collected; returns the completions in order."""
        env = self.env
        descriptors = list(descriptors)
        if not late:
            return await env.run_commands(descriptors)
        collector = cocotb.start_soon(env.collect(len(descriptors)))
        cuts = sorted(position for position in late if 0 < position < len(descriptors))
        first = 0
        for cut in cuts + [len(descriptors)]:
            if first:
                self.log.info("posting entries %d.. of the batch %d cycles late", first, late[first])
                await ClockCycles(self.dut.clk, late[first])
            await env.submit(descriptors[first:cut])
            first = cut
        return await collector

    def slot_words(self, slot):
        """(rule, data word, mask word) that the model puts in a device slot, or
        None for a slot no rule holds; a wide rule holds its head and tail."""
        for region, rules in enumerate(self.model.rules):
            wide = self.region_is_wide(region)
            for rule in rules.values():
                if rule.slot == slot:
                    if wide:
                        return rule, wide_head_word(rule.key, rule.table), wide_mask_words(rule.mask)[0]
                    return rule, search_word(rule.key, rule.table), tcam_mask_word(rule.mask)
                if wide and rule.slot + 1 == slot:
                    return rule, wide_tail_word(rule.key, rule.table), wide_mask_words(rule.mask)[1]
        return None

    def settle_failed_write(self, ops, region, head, key, mask, end, wide=False):
        """Tell the model where the device may have held the rule (key, mask)
        of an INSERT whose WRITE_MASK_VALID at head failed, from the device ops
        of the command: from that write's bus cycle until the cycle before the
        first clean INVALIDATE of the slot (or of either slot of a wide pair)
        after it, or until end when none follows. Call it before the searches
        of the command are checked. Returns the window, or None when no such
        write was issued."""
        write = next((position for position, op in enumerate(ops)
                      if op.op == TcamOp.WRITE_MASK_VALID and op.index == head), None)
        if write is None:
            return None
        slots = (head, head + 1) if wide else (head,)
        rollback = next((op for op in ops[write + 1:]
                         if op.op == TcamOp.INVALIDATE and op.performed and op.index in slots), None)
        window = (ops[write].cycle, end if rollback is None else rollback.cycle - 1)
        self.model.unsettled_write(region, head, key, mask, *window)
        self.log.info("slot %d may hold the failed rule from cycle %d to %s", head, window[0],
                      window[1])
        return window

    def wide_tables(self):
        """Lookup tables that reach a wide region under any table map the
        model has held."""
        maps = {version.table_map for version in self.model.versions}
        return {table for table_map in maps for table, region in enumerate(table_map)
                if self.region_is_wide(region)}

    def region_is_wide(self, region):
        cfg = self.model.regions[region] if 0 <= region < len(self.model.regions) else None
        return bool(getattr(cfg, "wide", False))

    def check_device_ops(self, label, faulted=False):
        """Compare the device's op log since the last batch with the writes the model
        expects, and check the spacing rules: each op of a move or insert after the
        response of the one before, and no write into a slot before every search
        taken ahead of its INVALIDATE has read its action."""
        ops = [op for op in self.env.device.read_ops() if op.op != TcamOp.READ]
        self.last_ops = ops
        latency = self.env.latency
        seen = [(op.op, op.index) for op in ops]
        expected = [(op, slot) for op, slot, _ in self.expected_ops]
        command_of = [number for _, _, number in self.expected_ops]
        self.expected_ops = []
        self.ops_checked += len(ops)
        if seen != expected:
            at = next((i for i, pair in enumerate(zip(seen, expected)) if pair[0] != pair[1]),
                      min(len(seen), len(expected)))
            def show(items):
                return ", ".join(f"{TcamOp(op).name} {slot}" for op, slot in items)
            self.fail([f"{label}: device ops differ from the model at op {at} of {len(seen)} "
                       f"(expected {len(expected)}): seen [{show(seen[at:at + 6])}], expected "
                       f"[{show(expected[at:at + 6])}]"])
        errors = []
        previous = None
        for position, op in enumerate(ops):
            if not op.performed and not faulted:
                errors.append(f"{label}: {op.op.name} {op.index} at cycle {op.cycle} discarded by "
                              "the device with no fault armed")
            if op.op in (TcamOp.WRITE_DATA, TcamOp.WRITE_MASK_VALID):
                freed = self.invalidated_at.get(op.index)
                if freed is not None:
                    gap = op.cycle - freed
                    self.quarantine_gaps.append(gap)
                    if gap < latency + 1:
                        errors.append(f"{label}: {op.op.name} {op.index} at cycle {op.cycle}, "
                                      f"{gap} cycles after its INVALIDATE (needs {latency + 1})")
                    del self.invalidated_at[op.index]
            if op.op == TcamOp.INVALIDATE:
                self.invalidated_at[op.index] = op.cycle
            same_command = (seen == expected and position > 0
                            and command_of[position] == command_of[position - 1])
            if same_command and op.cycle - previous.cycle <= latency:
                errors.append(f"{label}: {op.op.name} {op.index} at cycle {op.cycle} only "
                              f"{op.cycle - previous.cycle} cycles after {previous.op.name} "
                              f"{previous.index}, before its response")
            previous = op
        self.fail(errors)

    def enable_op_checks(self):
        """Check the device's op log after every batch from here on."""
        self.env.device.read_ops()
        self.expected_ops = []
        self.invalidated_at = {}
        self.check_ops = True

    def device_order_errors(self, entries):
        """Ordering invariant read from the device alone: in every enabled route
        region each valid prefix lies below its nearest valid ancestor."""
        errors = []
        for region, cfg in enumerate(self.model.regions):
            if not cfg.enable or cfg.acl:
                continue
            width = cfg.key_width
            field = (1 << width) - 1
            prefixes = {}
            for entry in entries:
                if not entry.valid or entry.table != region or not cfg.holds_slot(entry.slot):
                    continue
                if entry.slot in self.model.stuck[region]:
                    continue
                mask = entry.mask & field
                length = bin(mask).count("1")
                key = entry.data & mask
                if (length, key) in prefixes:
                    errors.append(f"device: region {region} /{length} prefix 0x{key:x} valid at "
                                  f"slots {prefixes[(length, key)]} and {entry.slot}")
                prefixes[(length, key)] = entry.slot
            for (length, key), slot in prefixes.items():
                for shorter in range(length - 1, -1, -1):
                    up_mask = ((1 << shorter) - 1) << (width - shorter) if shorter else 0
                    parent = prefixes.get((shorter, key & up_mask))
                    if parent is None:
                        continue
                    if not slot < parent:
                        errors.append(f"device: region {region} /{length} at slot {slot} not "
                                      f"below its ancestor /{shorter} at slot {parent}")
                    break
        return errors

    async def read_table_map(self):
        """TABLE_MAP as eight region numbers."""
        return unpack_table_map(await self.env.table_map_word())

    async def check_table_map(self, label):
        """TABLE_MAP against the model's map; returns the map read."""
        word = await self.env.table_map_word()
        expected = self.model.table_map_word()
        self.expect(word == expected,
                    f"{label}: TABLE_MAP 0x{word:08x}, expected 0x{expected:08x}")
        return unpack_table_map(word)

    async def check_region_flags(self, label, regions=range(8)):
        """REGION_STATUS DEGRADED, FAIL_CLOSED and BATCH_ERROR of each region
        against the model; returns the batch-error flags read as a mask."""
        bits = REGION_STATUS_DEGRADED | REGION_STATUS_FAIL_CLOSED | REGION_STATUS_BATCH_ERROR
        flags = 0
        for region in regions:
            status = await self.env.region_status(region)
            expected = self.model.region_status_bits(region) & bits
            self.expect(status & bits == expected,
                        f"{label}: region {region} REGION_STATUS 0x{status:08x}, expected bits "
                        f"3:0 0x{expected:x} under mask 0x{bits:x}")
            if status & REGION_STATUS_BATCH_ERROR:
                flags |= 1 << region
        return flags

    def swap_version(self, index):
        """Index of the table version a committed SWAP at ring index `index`
        made, or None."""
        prefix = f"command {index} (SWAP"
        found = [v.index for v in self.model.versions if v.label.startswith(prefix)]
        return found[-1] if found else None

    async def check_usage(self, regions):
        """REGION_STATUS.USED against the slots the model accounts used."""
        for region in regions:
            status = await self.env.region_status(region)
            used = (status >> 16) & 0x1FFF
            expected = self.model.region_used(region)
            self.expect(used == expected,
                        f"region {region}: REGION_STATUS.USED {used}, expected {expected}")

    # Searches

    async def start_searches(self, pool, rate=1.0, random_order=True):
        await self.env.lookups.load_pool(pool)
        await self.env.lookups.start(rate=rate, random_order=random_order,
                                     seed=self.rng.getrandbits(31) + 1)

    async def stop_searches(self):
        env = self.env
        await env.lookups.stop()
        await env.lookups.drain()
        batch = await env.lookups.read()
        self.add_batch(batch)
        self.last_batch = batch
        return batch

    def add_batch(self, batch):
        if batch.lost or batch.orphans or batch.pending:
            self.fail([
                f"lookups: {len(batch.lost)} lost, {len(batch.orphans)} results without a "
                f"request, {len(batch.pending)} still pending"
            ])
        wide_tables = self.wide_tables()
        if self.pairer is not None or any(beat.more for beat in batch.beats) or any(
                beat.table in wide_tables for beat in batch.beats):
            self.add_paired_batch(batch)
            return
        for request, result in batch.pairs():
            entry = request.entry
            if entry is None:
                self.fail([f"search at cycle {request.cycle} has no pool entry"])
                continue
            self.checker.add(
                SearchRecord(
                    cycle=request.cycle,
                    table=entry.table,
                    key=entry.key,
                    hit=result.hit,
                    action=result.action,
                    status=result.status,
                    slot=result.slot,
                    parity_ok=not entry.bad_parity,
                    tag=result.tag,
                )
            )

    def add_paired_batch(self, batch):
        """Pair the batch's beats as the model does and check each request's
        result, found at its issue cycle plus L + 4, against the model."""
        from atc_pairing import BeatPairer

        if self.pairer is None:
            self.pairer = BeatPairer(lambda cycle, table: self.model.config_at(cycle, table))
        requests = []
        for item in batch.beat_stream():
            requests += self.pairer.push(item)
        delay = self.env.latency + 4
        by_cycle = {result.cycle: result for result in batch.results}
        self.last_requests = []
        unmatched = []
        for request in requests:
            result = by_cycle.pop(request.result_cycle(self.env.latency), None)
            if result is None or result.tag != request.tag:
                unmatched.append(f"{request.kind} request issued at {request.issue_cycle} tag "
                                 f"{request.tag}: result {result}")
                continue
            self.last_requests.append((request, result))
            self.checker.add_request(request, result.hit, result.action, result.status, result.slot)
        if unmatched or by_cycle:
            self.fail([f"lookups: {len(unmatched)} requests without their result at issue + {delay}, "
                       f"first {unmatched[:1]}, {len(by_cycle)} results with no request"])

    def reset_pairing(self):
        """Forget the held first beat and held wide command (the block was reset)."""
        if self.pairer is not None:
            self.pairer.reset()
        self.held_wide = None
        self.model.reset_pairing()

    async def search(self, pool, count=None, cycles=None, random_order=True):
        """Searches with no command running, checked against the current table."""
        await self.env.lookups.load_pool(pool)
        batch = await self.env.lookups.run(count=count, cycles=cycles, random_order=random_order,
                                           seed=self.rng.getrandbits(31) + 1)
        self.add_batch(batch)
        self.fail(self.checker.check())
        return batch

    # Whole-state checks

    async def read_all(self, label="READ of every handle"):
        """READ every handle the model holds; the model checks the contents."""
        handles = sorted(self.model.handle_region.items())
        if not handles:
            return
        descriptors = []
        for handle, region in handles:
            if self.region_is_wide(region):
                descriptors += wide_read(region, handle)
            else:
                descriptors.append(Descriptor.read(region, handle))
        await self.run(descriptors, label=label)

    async def check_device(self):
        """Compare the device contents with the model's rules slot by slot."""
        entries = await self.env.device.dump()
        by_slot = {}
        words = {}
        for region in range(len(self.model.rules)):
            wide = self.region_is_wide(region)
            for rule in self.model.rules[region].values():
                by_slot[rule.slot] = rule
                if wide:
                    head_mask, tail_mask = wide_mask_words(rule.mask)
                    words[rule.slot] = (wide_head_word(rule.key, rule.table), head_mask)
                    words[rule.slot + 1] = (wide_tail_word(rule.key, rule.table), tail_mask)
                    by_slot[rule.slot + 1] = rule
                else:
                    words[rule.slot] = (search_word(rule.key, rule.table), tcam_mask_word(rule.mask))
        stranded = set().union(*self.model.stuck)
        mismatches = []
        for entry in entries:
            rule = by_slot.get(entry.slot)
            if rule is None:
                # A stranded copy of a move may be valid or not
                if entry.valid and entry.slot not in stranded:
                    mismatches.append(f"device slot {entry.slot} valid with no rule in the model")
                continue
            data, mask = words[entry.slot]
            if not entry.valid or entry.data != data or entry.mask != mask:
                mismatches.append(
                    f"device slot {entry.slot}: valid {int(entry.valid)} data 0x{entry.data:x} "
                    f"mask 0x{entry.mask:x}, expected handle {rule.handle} data 0x{data:x} "
                    f"mask 0x{mask:x}"
                )
        self.fail(mismatches)
        self.fail(self.device_order_errors(entries))
        for region in range(len(self.model.rules)):
            self.fail(self.model.ordering_errors(region))
        self.log.info("device contents checked, %d rules",
                      sum(len(rules) for rules in self.model.rules))

    async def wait_cycles(self, count):
        await ClockCycles(self.dut.clk, count)


def rule_pool(rules, key_width, rng, extra_tables=(7,)):
    """Lookup pool: a key inside every rule, misses, a bad-parity key and
    keys of tables with no region."""
    entries = [rule.entry() for rule in rules]
    tables = sorted({rule.table for rule in rules})
    for table in tables:
        for _ in range(4):
            entries.append(PoolEntry(rng.getrandbits(key_width), table))
    if rules:
        entries.append(rules[0].entry(bad_parity=True))
    for table in extra_tables:
        entries.append(PoolEntry(rng.getrandbits(64) & KEY_MASK, table))
    return list(dict.fromkeys(entries))


# Device op checks


def command_ops(desc, cpl, moves, wide=False):
    """Device writes the specification gives for one completed command, as (op, slot).

    A move from s to t is WRITE_DATA t, WRITE_MASK_VALID t, INVALIDATE s, and an
    INSERT then writes its own rule. Commands that fail or touch no device slot
    give none (a failed command is checked by its own test). In a wide region
    slots are head slots: a pair is written tail first and head last, and
    invalidated head first; the EXTENSION entry has no ops of its own.
    """
    if cpl.reason != Reason.OK:
        return []
    if wide:
        def write(head):
            return [(TcamOp.WRITE_DATA, head + 1), (TcamOp.WRITE_MASK_VALID, head + 1),
                    (TcamOp.WRITE_DATA, head), (TcamOp.WRITE_MASK_VALID, head)]

        def invalidate(head):
            return [(TcamOp.INVALIDATE, head), (TcamOp.INVALIDATE, head + 1)]
    else:
        def write(slot):
            return [(TcamOp.WRITE_DATA, slot), (TcamOp.WRITE_MASK_VALID, slot)]

        def invalidate(slot):
            return [(TcamOp.INVALIDATE, slot)]
    if desc.opcode == Opcode.INSERT:
        ops = []
        for source, target in moves:
            ops += write(target) + invalidate(source)
        return ops + write(cpl.slot)
    if desc.opcode == Opcode.DELETE:
        return invalidate(cpl.slot)
    return []


def moves_from_ops(ops, wide=False):
    """(source, target) moves seen in a device op log: an INVALIDATE of s after
    a WRITE_MASK_VALID of another slot t that no INVALIDATE has answered yet.
    In a wide region both are head slots: the head's INVALIDATE after the
    head's WRITE_MASK_VALID, with the tails' ops passed over."""
    moves = []
    pending = None
    for op in ops:
        if wide and op.index % 2:
            continue
        if op.op == TcamOp.WRITE_MASK_VALID:
            pending = op.index
        elif op.op == TcamOp.INVALIDATE:
            if pending is not None and op.index != pending:
                moves.append((op.index, pending))
            pending = None
        elif op.op == TcamOp.WRITE_DATA:
            pending = None
    return moves


# Move test builders


def chain_rule(table, handle, address, length, width, action):
    """Route prefix of `address` with a probe key that hits it and no longer
    prefix of the same address (the bit after the prefix is flipped)."""
    key, mask = prefix_key_mask(width, address >> (width - length) if length else 0, length)
    rule = RuleSpec(table, handle, key, mask, action, 0, length)
    rule.probe_key = address ^ (1 << (width - length - 1)) if length < width else address
    return rule


def chain(table, width, address, lengths, first_handle, action_base):
    return [chain_rule(table, first_handle + n, address, length, width, action_base + n)
            for n, length in enumerate(lengths)]


def acl_rule(table, handle, priority, key, action, mask=(1 << 64) - 1):
    rule = RuleSpec(table, handle, key & mask, mask, action, priority)
    rule.probe_key = key & mask
    return rule


def with_misses(rules, table, count=2, width=32, seed=5):
    """Pool of every rule's probe plus keys that no rule of the table holds."""
    entries = [rule.entry() for rule in rules]
    value = seed
    for _ in range(count):
        value = (value * 6364136223846793005 + 1442695040888963407) & ((1 << 64) - 1)
        entries.append(PoolEntry((value >> 3) & ((1 << width) - 1) | (1 << (width - 1)), table))
    return list(dict.fromkeys(entries))


def slot_of(bench, rule):
    found = bench.model.rule_by_handle(rule.handle)
    return None if found is None else found.slot


def expect_plan(bench, desc, direction, moves, label):
    """The model's plan for an INSERT must be the case the test was built for."""
    free, plans, chain_length = bench.model.insert_plans(desc.table, desc)
    shown = [(plan.direction, len(plan.moves), plan.slot) for plan in plans]
    bench.log.info("%s: model plans %s, free in window %s, chain %d", label, shown, free[:4],
                   chain_length)
    match = [plan for plan in plans if plan.direction == direction and len(plan.moves) == moves]
    if free or not match:
        raise AssertionError(f"{label}: the table was not built as planned: plans {shown}, "
                             f"free slots in the window {free[:4]}, wanted {direction} {moves}")
    return match[0]


async def insert_all(bench, rules, pool, label, batch=8):
    for first in range(0, len(rules), batch):
        cpls = await bench.run([rule.insert() for rule in rules[first:first + batch]], pool=pool,
                               label=f"{label} {first}")
        bad = [str(cpl) for cpl in cpls if cpl.reason != Reason.OK]
        bench.expect(not bad, f"{label}: inserts refused {bad}")


async def one(bench, desc, pool, label, reason=Reason.OK):
    cpls = await bench.run([desc], pool=pool, label=label)
    bench.expect(cpls[0].reason == reason, f"{label}: {cpls[0]}, expected {reason.name}")
    return cpls[0]


def _placed(bench, rules, label):
    placed = [rule for rule in rules if slot_of(bench, rule) is not None]
    if not placed:
        raise AssertionError(f"{label}: none of handles {[rule.handle for rule in rules]} "
                             "holds a slot, so the table was not built")
    return placed


async def delete_lowest(bench, rules, pool, label):
    """Delete whichever of the rules sits lowest; returns it."""
    lowest = min(_placed(bench, rules, label), key=lambda rule: slot_of(bench, rule))
    await one(bench, lowest.delete(), pool, f"{label}: delete handle {lowest.handle} at slot "
              f"{slot_of(bench, lowest)}")
    return lowest


async def delete_highest(bench, rules, pool, label):
    highest = max(_placed(bench, rules, label), key=lambda rule: slot_of(bench, rule))
    await one(bench, highest.delete(), pool, f"{label}: delete handle {highest.handle} at slot "
              f"{slot_of(bench, highest)}")
    return highest


def search_coverage(bench, batch, ops, key_entries):
    """Fraction of the cycles between the first and last device op in which a
    search for one of key_entries was taken."""
    if not ops:
        return 0.0, 0
    first, last = ops[0].cycle, ops[-1].cycle
    cycles = {request.cycle for request, _ in batch.pairs()
              if request.entry in key_entries and first - 1 <= request.cycle <= last}
    span = last - first + 1
    return len(cycles) / span, span
