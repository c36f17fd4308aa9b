# Bench for the scrub, flush and fault-path tests

from cocotb.triggers import First, RisingEdge, Timer, ValueChange

from atc_defs import (
    CTRL_CMD_ENABLE,
    CTRL_CPL_ENABLE,
    CTRL_SCRUB_ENABLE,
    CTRL_START,
    IRQ_COMPLETION,
    IRQ_FAULT,
    RESP_DECERR,
    Csr,
    Reason,
)
from command_bench import CommandBench
from env import CLOCK_PERIOD_PS, EnvTimeout, RamAccess, clock_edges
from env.records import (
    COUNTER_COUNT,
    Counter,
    FaultCode,
    TcamField,
    TcamOp,
)

# SECDED words are at most 72 bits wide, so a pair of adjacent bits at a
# multiple of 72 falls inside one word of a wide row whether the row keeps
# each word's check bits beside its data or all check bits at the end.
SECDED_WORD_BITS = 72

REGION_DEGRADED = 1 << 0
REGION_FAIL_CLOSED = 1 << 1
REGION_FLUSH_ACTIVE = 1 << 2


def clean_pool(entries):
    """A key pool without bad-parity keys, whose KEY_PARITY records would
    crowd out the records a test looks for."""
    return [entry for entry in entries if not entry.bad_parity]


def fault_name(code):
    try:
        return FaultCode(code).name
    except ValueError:
        return f"0x{code:02x}"


class FaultBench(CommandBench):
    """Command bench with the scrub control, the fault queue kept as a log,
    counter deltas, RAM soft errors, AXI protocol faults and backdoor checks
    of device slots against the model."""

    def __init__(self, dut, name, **kwargs):
        super().__init__(dut, name, **kwargs)
        self.records = []
        self.scrub_on = False
        self._beat_address = None
        self._read_faults = {}
        self._bresp_decerr = []
        self._hook_protocol()

    # Hooks on host memory

    def _hook_protocol(self):
        env = self.env
        read_inner = env.ram.read_if._read
        send_inner = env.ram.read_if.r_channel.send
        b_send_inner = env.ram.write_if.b_channel.send
        write_inner = env.ram.write_if._write
        self._send_raw = send_inner

        # Forget the beats an early RLAST cut off once a beat outside them is read, so
        # that a later fetch of the same entry is sent whole
        async def read(address, length):
            self._beat_address = address
            low, high = self._drop_range
            if not low < address < high:
                self._drop_range = (0, 0)
            return await read_inner(address, length)

        # Protocol faults on the R beat of a marked address. An early RLAST
        # ends the burst there: the beats after it are never sent.
        async def send(beat):
            address = self._beat_address
            low, high = self._drop_range
            if address is not None and low < address < high:
                return
            action = self._read_faults.pop(address, None)
            if action == "wrong_id":
                beat.rid = int(beat.rid) ^ 1
            elif action == "early_last":
                beat.rlast = 1
                self._drop_range = (address, address - address % 64 + 64)
            elif action == "no_last":
                beat.rlast = 0
            if action:
                self.log.info("R beat at 0x%x sent with %s", address, action)
            await send_inner(beat)

        # DECERR on the write response of a marked completion entry
        async def write(address, data):
            for item in self._bresp_decerr:
                low, high, left = item
                if low <= address < high and left:
                    item[2] = left - 1
                    self._decerr_b_pending += 1
            return await write_inner(address, data)

        async def b_send(beat):
            if self._decerr_b_pending:
                self._decerr_b_pending -= 1
                beat.bresp = RESP_DECERR
            await b_send_inner(beat)

        self._decerr_b_pending = 0
        self._drop_range = (0, 0)
        env.ram.read_if._read = read
        env.ram.read_if.r_channel.send = send
        env.ram.write_if._write = write
        env.ram.write_if.b_channel.send = b_send

    def mark_read_beat(self, address, action):
        """Send the R beat of `address` with a protocol fault: wrong_id,
        early_last (RLAST before the last beat) or no_last (last beat without
        RLAST)."""
        self._read_faults[address] = action

    async def send_stray_beat(self, data=0x5A5A5A5A5A5A5A5A, last=True):
        """Send one R beat with no read outstanding."""
        beat = self.env.ram.read_if.r_channel._transaction_obj()
        beat.rid = 0
        beat.rdata = data
        beat.rresp = 0
        beat.rlast = int(last)
        await self._send_raw(beat)

    def inject_write_decerr(self, address, length=64, count=1):
        """Answer DECERR to the write of a completion entry."""
        self._bresp_decerr.append([address, address + length, count])

    # Commands that may meet an armed fault

    def check_completions_faulty(self, *args, ecc_fault=False, **kwargs):
        """check_completions with ECC_ERROR also allowed where ecc_fault."""
        step = self.model.step
        self.model.step = lambda *a, **k: step(*a, ecc_fault=ecc_fault, **k)
        try:
            return self.check_completions(*args, **kwargs)
        finally:
            del self.model.step

    async def run_faulty(self, descriptors, pool=None, label=None, device_fault=False,
                         ecc_fault=False, fetch_errors=(), failing_invalidate=False):
        """run() for commands that may meet an injected device or RAM fault.
        failing_invalidate: an INVALIDATE fails for good, so a command that
        completes DEVICE_ERROR leaves its region degraded and fail-closed."""
        env = self.env
        descriptors = list(descriptors)
        if label:
            self.log.info("%s: %d commands", label, len(descriptors))
        if pool is not None:
            await self.start_searches(pool)
        indices = self.next_indices(len(descriptors))
        submit_cycle = env.cycle
        completions = await env.run_commands(descriptors)
        collect_cycle = env.cycle
        if pool is not None:
            await self.stop_searches()
        self.check_completions_faulty(descriptors, indices, completions, submit_cycle, collect_cycle,
                                      fetch_errors=fetch_errors, device_fault=device_fault,
                                      ecc_fault=ecc_fault)
        if failing_invalidate:
            for desc, completion, (start, end) in zip(descriptors, completions, self.last_windows):
                if completion.reason == Reason.DEVICE_ERROR:
                    self.model.set_region_flags(desc.table, start=start, end=end, degraded=True,
                                                fail_closed=True)
        self.fail(self.checker.check())
        return completions

    # Scrub and interrupts

    async def set_scrub(self, enable):
        ctrl = await self.env.csr_read(Csr.CTRL)
        ctrl = (ctrl | CTRL_SCRUB_ENABLE) if enable else (ctrl & ~CTRL_SCRUB_ENABLE)
        await self.env.csr_write(Csr.CTRL, ctrl | CTRL_START)
        self.scrub_on = enable
        self.log.info("scrub %s at cycle %d", "enabled" if enable else "disabled", self.env.cycle)

    async def enable_interrupts(self):
        await self.env.csr_write(Csr.IRQ_ENABLE, IRQ_COMPLETION | IRQ_FAULT)

    async def clear_irq(self):
        await self.env.csr_write(Csr.IRQ_STATUS, IRQ_COMPLETION | IRQ_FAULT)

    def irq_pins(self):
        return int(self.dut.irq_completion.value), int(self.dut.irq_fault.value)

    # Fault queue, kept in order

    async def pull_records(self):
        """Pop every queued fault record into self.records; return the new ones."""
        new = await self.env.drain_faults(limit=40)
        for record in new:
            self.log.info("fault record: %s", record)
        self.records += new
        return new

    async def wait_record(self, predicate, limit, poll=256, what="fault record"):
        """Poll the fault queue until a record satisfies predicate; return it and its cycle."""
        start = self.env.cycle
        while True:
            for record in await self.pull_records():
                if predicate(record):
                    return record, self.env.cycle
            if self.env.cycle - start > limit:
                raise EnvTimeout(f"no {what} within {limit} cycles")
            await clock_edges(self.dut.clk, poll)

    def take_records(self):
        records, self.records = self.records, []
        return records

    # Counters

    async def counters(self):
        return await self.env.read_counters()

    @staticmethod
    def deltas(before, after):
        return [(new - old) & 0xFFFFFFFF for new, old in zip(after, before)]

    def check_counter_deltas(self, label, deltas, exact, quiet=()):
        """exact: {Counter: value}; quiet: counters that must not move."""
        for counter, value in exact.items():
            self.expect(deltas[counter] == value,
                        f"{label}: counter {counter.name} moved by {deltas[counter]}, expected {value}")
        for counter in quiet:
            if counter in exact:
                continue
            self.expect(deltas[counter] == 0,
                        f"{label}: counter {counter.name} moved by {deltas[counter]}, expected 0")

    def check_record_codes(self, label, records, exact, allowed=()):
        """exact: {FaultCode: count}; allowed: codes that may also appear."""
        codes = [record.code for record in records]
        shown = [str(record) for record in records]
        for code, count in exact.items():
            self.expect(codes.count(code) == count,
                        f"{label}: {codes.count(code)} {code.name} records, expected {count}: {shown}")
        others = [str(record) for record in records if record.code not in exact and record.code not in allowed]
        self.expect(not others, f"{label}: unexpected fault records {others}")

    # Device slots against the model

    def slot_owner(self, slot):
        """The rule that holds a device slot (a wide rule holds its head and tail)."""
        found = self.slot_words(slot)
        return None if found is None else found[0]

    def live_slots(self):
        slots = []
        for region, rules in enumerate(self.model.rules):
            halves = 2 if self.region_is_wide(region) else 1
            slots += [rule.slot + half for rule in rules.values() for half in range(halves)]
        return sorted(slots)

    async def check_slot_clean(self, label, slot):
        """The device slot holds exactly what the model says: the rule's words,
        valid and good parity, or invalid with good parity."""
        entry = await self.env.device.peek(slot)
        found = self.slot_words(slot)
        if found is None:
            ok = not entry.valid and entry.parity_ok
            expected = "invalid, parity good"
        else:
            rule, data, mask = found
            ok = entry.valid and entry.parity_ok and entry.data == data and entry.mask == mask
            expected = f"handle {rule.handle} data 0x{data:x} mask 0x{mask:x}, valid, parity good"
        self.expect(ok, f"{label}: device slot {slot} valid {int(entry.valid)} parity_ok "
                        f"{int(entry.parity_ok)} data 0x{entry.data:x} mask 0x{entry.mask:x}, "
                        f"expected {expected}")
        return ok

    async def check_device_parity(self):
        """Every slot's stored parity is good (a dump also compares the rules)."""
        entries = await self.env.device.dump()
        bad = [entry.slot for entry in entries if not entry.parity_ok]
        self.expect(not bad, f"device slots with bad stored parity: {bad[:16]}")

    # Device ops

    def ops_at(self, ops, slot, kinds=None):
        return [op for op in ops if op.index == slot and (kinds is None or op.op in kinds)]

    async def wait_op(self, predicate, limit, what="device op"):
        """Wait until the device executes an op that satisfies predicate; return it.
        Ops read here are kept in self.op_log."""
        dut = self.dut
        start = self.env.cycle
        while True:
            for op in self.env.device.read_ops():
                self.op_log.append(op)
                if predicate(op):
                    return op
            left = start + limit - self.env.cycle
            if left < 0:
                raise EnvTimeout(f"no {what} within {limit} cycles")
            # Sleep until the device logs an op, then take the next edge, where
            # a read on every edge would have found it
            await First(ValueChange(dut.dev_logged_ops), Timer((left + 1) * CLOCK_PERIOD_PS, "ps"))
            await RisingEdge(dut.clk)

    @property
    def op_log(self):
        if not hasattr(self, "_op_log"):
            self._op_log = []
        return self._op_log

    def take_ops(self):
        ops = self.op_log + self.env.device.read_ops()
        self._op_log = []
        return ops

    # RAM soft errors

    async def ram_single(self, ram, row, bit=None):
        """One flipped bit in a row: a correctable error."""
        width, _ = await self.env.rams.size(ram)
        bit = self.rng.randrange(width) if bit is None else bit
        await self.env.rams.flip(ram, row, [bit])
        return bit

    async def ram_double(self, ram, row, every_word=True):
        """Two flipped bits in one SECDED word, in every word of the row when
        every_word: an uncorrectable error whichever word the block reads."""
        width, _ = await self.env.rams.size(ram)
        starts = range(0, width - 1, SECDED_WORD_BITS) if every_word else [0]
        for start in starts:
            await self.env.rams.flip(ram, row, [start, start + 1])

    async def ram_rows_changed(self, ram, before):
        after = await self.env.rams.dump(ram)
        return [row for row, (old, new) in enumerate(zip(before, after)) if old != new], after


def corruption_causes(live, field, silent):
    """Cause bits a SCRUB_MISMATCH record must hold, and bits it may hold, for
    one injected corruption. A flip of a data, mask or valid bit leaves the
    stored parity bit as it was, so the READs report a parity error too, unless
    the parity bit was flipped with it (silent)."""
    from env.records import ScrubCause

    parity = 0 if silent else ScrubCause.PARITY
    if field == TcamField.PARITY:
        return ScrubCause.PARITY, 0
    if live:
        main = {TcamField.DATA: ScrubCause.DATA, TcamField.MASK: ScrubCause.MASK,
                TcamField.VALID: ScrubCause.VALID}[field]
        return main | parity, 0
    # A free slot must read invalid; its data and mask words are not compared
    if field == TcamField.VALID:
        return ScrubCause.VALID | parity, ScrubCause.DATA | ScrubCause.MASK
    return parity, ScrubCause.DATA | ScrubCause.MASK


__all__ = [
    "FaultBench",
    "Counter",
    "FaultCode",
    "RamAccess",
    "Reason",
    "TcamField",
    "TcamOp",
    "clean_pool",
    "corruption_causes",
    "fault_name",
    "REGION_DEGRADED",
    "REGION_FAIL_CLOSED",
    "REGION_FLUSH_ACTIVE",
    "COUNTER_COUNT",
    "CTRL_CMD_ENABLE",
    "CTRL_CPL_ENABLE",
]
