# Top-level test environment

import logging
import os
import random
import warnings
from dataclasses import dataclass, field
from operator import itemgetter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge, Timer, ValueChange
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam

from atc_defs import REGION_STATUS_BATCH_ERROR

from .records import (
    COUNTER_COUNT,
    CTRL_CMD_ENABLE,
    CTRL_CPL_ENABLE,
    CTRL_START,
    DESC_BYTES,
    LOOKUP_EXTRA,
    RESP_OKAY,
    STATUS_INIT_DONE,
    Completion,
    Csr,
    FaultRecord,
    PoolEntry,
    RegionCsr,
    TcamEntry,
    TcamOp,
    region_cfg_value,
    region_csr,
)

__all__ = [
    "AtcEnv",
    "EnvTimeout",
    "CsrError",
    "LookupTraffic",
    "LookupBatch",
    "LookupBeat",
    "LookupRequest",
    "LookupResult",
    "RamAccess",
    "TcamDevice",
    "clock_edges",
]

# Names of the files the testbench exchanges with Python
POOL_FILE = "lookup_pool.hex"
REQUEST_LOG = "lookup_requests.log"
RESULT_LOG = "lookup_results.log"
DUMP_FILE = "tcam_dump.hex"
OP_LOG = "tcam_ops.log"
RAM_DUMP_FILE = "ram_dump.hex"
POOL_DEPTH = 16384
RESULT_WORDS = 7

# Clock of 64 MHz, high for the odd picosecond
CLOCK_PERIOD_PS = 15625
CLOCK_HIGH_PS = 7813


class EnvTimeout(Exception):
    """A wait in the environment ran past its cycle limit."""


class CsrError(AssertionError):
    """A CSR access answered with an unexpected response."""


_LOG_READERS = {}

# Clock task, one for the whole test
_CLOCK = {"task": None}

# Request numbers of the testbench's control ports, kept for the whole run
_SEQUENCES = {"fault": 0, "pool": 0, "flush": 0, "ram": 0, "release": 0}


def _log_reader(name):
    """One reader per log for the whole simulation, so each line is read once."""
    if name not in _LOG_READERS:
        _LOG_READERS[name] = open(os.path.join(os.getcwd(), name))
    return _LOG_READERS[name]


def _start_clock(dut):
    """Start the clock unless an environment of this test already did."""
    task = _CLOCK["task"]
    if task is None or task.done():
        clock = Clock(dut.clk, CLOCK_PERIOD_PS, "ps", impl="gpi", period_high=CLOCK_HIGH_PS)
        _CLOCK["task"] = clock.start(start_high=False)


async def clock_edges(clock, count):
    """Return at the count-th next rising edge of the clock, in the same phase
    as ClockCycles(clock, count), with three wake-ups however long the wait.

    The wait sleeps from the first edge until a quarter period before the
    last one, which holds because the clock keeps its period for the whole
    test.
    """
    if count <= 3:
        await ClockCycles(clock, count)
        return
    await RisingEdge(clock)
    await Timer((count - 1) * CLOCK_PERIOD_PS - CLOCK_PERIOD_PS // 4, "ps")
    await RisingEdge(clock)


def _pause_generator(rng, busy):
    """Random pause pattern: paused on roughly `busy` of the cycles."""
    while True:
        yield rng.random() < busy


# ----------------------------------------------------------------------------
# TCAM device model


@dataclass
class DeviceStats:
    """Ops the device model executed, by type, since time 0."""

    search: int
    write_data: int
    write_mask_valid: int
    read: int
    invalidate: int
    parity_discards: int
    faults_fired: int
    load_key: int = 0
    search_wide: int = 0


@dataclass
class DeviceOp:
    """One op the device executed (performed False: discarded)."""

    cycle: int
    op: TcamOp
    index: int
    performed: bool


@dataclass
class FiredFault:
    """One injected fault as it fired."""

    cycle: int
    kind: int
    op: TcamOp


class TcamDevice:
    """Fault injection and backdoor of the behavioural TCAM device.

    A fault on ops (force_parity, drop_response, corrupt_tag) fires on the
    next `count` ops that match its op type (``op=None``: any op) and, when
    ``index`` is given, its slot. ``pending()`` tells which armed faults have
    not finished firing, ``wait_fired()`` waits until none is pending, and
    ``read_fired()`` lists where each one fired.
    """

    KIND_FLIP = 0
    KIND_FORCE_PARITY = 1
    KIND_DROP = 2
    KIND_EXTRA = 3
    KIND_TAG = 4
    KIND_CLEAR = 5
    KIND_SCRAMBLE = 6
    KIND_DUMP = 7

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self._ops = []
        self._fired = []

    async def _command(self, kind, slot=0, field=0, bit=0, op=None, perform=True, tag=0, count=1, index=None):
        dut = self.dut
        dut.fault_count.value = count
        dut.fault_index_only.value = int(index is not None)
        if index is not None:
            slot = index
        dut.fault_kind.value = kind
        dut.fault_slot.value = slot
        dut.fault_field.value = int(field)
        dut.fault_bit.value = bit
        dut.fault_op.value = 0 if op is None else int(op)
        dut.fault_any_op.value = int(op is None)
        dut.fault_perform.value = int(bool(perform))
        dut.fault_tag.value = tag
        self.env.sequence["fault"] += 1
        dut.fault_seq.value = self.env.sequence["fault"]
        await ClockCycles(dut.clk, 2)

    async def flip(self, slot, field, bit=0):
        """Invert one stored bit of a slot: TcamField.DATA or MASK (bit 0..143),
        VALID or PARITY (bit ignored). The stored parity bit is not updated, so
        a data, mask or valid flip alone is seen as an array parity error; flip
        PARITY as well for a silent corruption."""
        await self._command(self.KIND_FLIP, slot=slot, field=field, bit=bit)

    async def flip_with_parity(self, slot, field, bit=0):
        """Invert one stored bit of a slot and its parity bit in the same cycle,
        so that the slot reads back changed with good parity."""
        await self._command(self.KIND_FLIP, slot=slot, field=field, bit=bit, perform=False)

    async def set_entry(self, slot, data, mask, valid=True):
        """Give a slot these data and mask words and valid bit behind the
        block's back, one bit flip at a time with the parity bit taken along,
        so the stored parity stays good. Returns the entry read back."""
        entry = await self.peek(slot)
        for field, old, new in ((0, entry.data, data), (1, entry.mask, mask)):
            changed = old ^ new
            for bit in range(changed.bit_length()):
                if changed >> bit & 1:
                    await self._command(self.KIND_FLIP, slot=slot, field=field, bit=bit, perform=False)
        if entry.valid != bool(valid):
            await self._command(self.KIND_FLIP, slot=slot, field=2, perform=False)
        entry = await self.peek(slot)
        # A slot that started with a bad parity bit (random start values) keeps it through the
        # flips above, so set the parity bit on its own
        if not entry.parity_ok:
            await self._command(self.KIND_FLIP, slot=slot, field=3)
            entry = await self.peek(slot)
        if (entry.data, entry.mask, entry.valid, entry.parity_ok) != (data, mask, bool(valid), True):
            raise AssertionError(f"slot {slot} not set: {entry}")
        return entry

    async def force_parity(self, op=None, perform=True, count=1, index=None):
        """Raise the parity-error flag on the next `count` ops of type `op`
        (TcamOp or None for any), only on ops at slot `index` when given.
        perform=False discards those ops (no state change)."""
        await self._command(self.KIND_FORCE_PARITY, op=op, perform=perform, count=count, index=index)

    async def drop_response(self, op=None, count=1, index=None):
        """Suppress the responses of the next `count` ops of type `op` (None:
        any), only ops at slot `index` when given."""
        await self._command(self.KIND_DROP, op=op, count=count, index=index)

    async def extra_response(self, tag=0):
        """Send one response in the next cycle that has none due."""
        await self._command(self.KIND_EXTRA, tag=tag)

    async def corrupt_tag(self, op=None, xor=1, count=1, index=None):
        """XOR the tags of the responses to the next `count` ops of type `op`,
        only ops at slot `index` when given."""
        await self._command(self.KIND_TAG, op=op, tag=xor, count=count, index=index)

    def fired_cycle(self):
        """Cycle of the last fault that fired. For a command fault it is the
        cycle the op was on the bus, so a search op fired at cycle c belongs to
        the lookup request accepted at c - 1."""
        return int(self.dut.fault_fired_cycle.value)

    async def clear_faults(self):
        """Disarm every pending fault."""
        await self._command(self.KIND_CLEAR)

    async def scramble(self):
        """Fill every slot with random data, mask and valid bits (the state of
        a device that was not reset with the block)."""
        await self._command(self.KIND_SCRAMBLE)

    def pending(self):
        """Bit vector of armed faults not yet fired: bit 0 force parity, 1 drop,
        2 extra, 3 tag."""
        return int(self.dut.fault_pending.value)

    async def wait_fired(self, limit=10000):
        """Wait until every armed fault has fired."""
        dut = self.dut
        deadline = self.env.cycle + limit
        # Sleep until the pending bits change, then take the next edge, which is
        # where a poll on every edge would have seen them clear
        while self.pending() != 0:
            if self.env.cycle >= deadline:
                raise EnvTimeout(f"device faults still pending (0x{self.pending():x}) after {limit} cycles")
            left = deadline - self.env.cycle
            await First(ValueChange(dut.fault_pending), Timer(left * CLOCK_PERIOD_PS, "ps"))
            await RisingEdge(dut.clk)

    async def peek(self, slot):
        """Backdoor read of one slot."""
        dut = self.dut
        dut.peek_slot.value = slot
        await ClockCycles(dut.clk, 2)
        await ReadOnly()
        entry = TcamEntry(
            slot=slot,
            data=int(dut.peek_data.value),
            mask=int(dut.peek_mask.value),
            valid=bool(int(dut.peek_valid.value)),
            parity_ok=bool(int(dut.peek_parity_ok.value)),
        )
        await RisingEdge(dut.clk)
        return entry

    async def dump(self):
        """Backdoor read of every slot, through a file the model writes."""
        path = os.path.join(os.getcwd(), DUMP_FILE)
        if os.path.exists(path):
            os.remove(path)
        await self._command(self.KIND_DUMP)
        entries = []
        with open(path) as handle:
            for slot, line in enumerate(handle):
                valid, parity_ok, data, mask = line.split()
                entries.append(TcamEntry(slot, int(data, 16), int(mask, 16), valid == "1", parity_ok == "1"))
        # A build may have fewer slots than the full-size one
        slots = 1 << len(self.dut.tcam_cmd_index)
        if len(entries) != slots:
            raise AssertionError(f"device dump has {len(entries)} slots, the build {slots}")
        return entries

    def _poll(self):
        for line in _log_reader(OP_LOG).read().splitlines():
            parts = line.split()
            if parts[0] == "F":
                self._fired.append(FiredFault(int(parts[1]), int(parts[2]), TcamOp(int(parts[3]))))
            else:
                _, cycle, op, index, performed = parts
                self._ops.append(DeviceOp(int(cycle), TcamOp(int(op)), int(index), performed == "1"))

    def read_ops(self):
        """Device ops other than SEARCH executed since the last call, as
        DeviceOp records. cycle is the op's bus cycle: a search accepted at
        cycle c is on the bus at c + 1, so it sees the op's effect when
        c + 1 > cycle."""
        self._poll()
        ops, self._ops = self._ops, []
        return ops

    def read_fired(self):
        """Faults that fired since the last call, as FiredFault records (kind
        is KIND_FORCE_PARITY, KIND_DROP, KIND_EXTRA or KIND_TAG; cycle is the
        bus cycle of the op hit, or of the extra response)."""
        self._poll()
        fired, self._fired = self._fired, []
        return fired

    def stats(self):
        dut = self.dut
        return DeviceStats(
            search=int(dut.dev_search_count.value),
            write_data=int(dut.dev_write_data_count.value),
            write_mask_valid=int(dut.dev_write_mask_valid_count.value),
            read=int(dut.dev_read_count.value),
            invalidate=int(dut.dev_invalidate_count.value),
            parity_discards=int(dut.dev_parity_discard_count.value),
            faults_fired=int(dut.dev_fault_fired_count.value),
            load_key=int(dut.dev_load_key_count.value),
            search_wide=int(dut.dev_search_wide_count.value),
        )


# ----------------------------------------------------------------------------
# Protected RAMs


class RamAccess:
    """Soft errors and dumps of the five protected RAMs through the RAM models.

    ``ram`` is a Ram number (SHADOW, ACTION, HANDLE, TRIE, BAND), which
    follows the order of the block's ECC walk. A row is one RAM word as the
    model stores it, check bits included, so flipping one bit of a row makes a
    correctable error and flipping two bits of one SECDED word an
    uncorrectable one. Which bits form one SECDED word inside a wide row is the
    block's business; ``flip`` with two adjacent low bits stays within the
    first word of any row.
    """

    SHADOW = 0
    ACTION = 1
    HANDLE = 2
    TRIE = 3
    BAND = 4
    NAMES = ("shadow", "action", "handle", "trie", "band")

    KIND_FLIP = 0
    KIND_DUMP = 1
    KIND_SIZE = 2
    NO_BIT = 0xFFFF

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self._sizes = {}

    async def _request(self, kind, ram, row=0, bit_a=0, bit_b=NO_BIT):
        dut = self.dut
        dut.ram_kind.value = kind
        dut.ram_select.value = ram
        dut.ram_row.value = row
        dut.ram_bit_a.value = bit_a
        dut.ram_bit_b.value = bit_b
        self.env.sequence["ram"] += 1
        dut.ram_seq.value = self.env.sequence["ram"]
        for _ in range(8):
            await RisingEdge(dut.clk)
            if int(dut.ram_done_seq.value) == self.env.sequence["ram"]:
                return
        raise EnvTimeout("RAM backdoor request not taken")

    async def size(self, ram):
        """(row width in bits, row count) of one RAM."""
        if ram not in self._sizes:
            await self._request(self.KIND_SIZE, ram)
            self._sizes[ram] = (int(self.dut.ram_width.value), int(self.dut.ram_depth.value))
        return self._sizes[ram]

    async def flip(self, ram, row, bits):
        """Invert one or two bits of a row (a single-bit or a double-bit error)."""
        bits = list(bits)
        if not 1 <= len(bits) <= 2:
            raise ValueError("flip one or two bits")
        width, depth = await self.size(ram)
        if not 0 <= row < depth or not all(0 <= bit < width for bit in bits):
            raise ValueError(f"{self.NAMES[ram]} row {row} bits {bits} outside {depth} x {width}")
        second = bits[1] if len(bits) == 2 else self.NO_BIT
        await self._request(self.KIND_FLIP, ram, row, bits[0], second)
        self.env.log.info("RAM %s row %d: flipped bits %s", self.NAMES[ram], row, bits)

    async def dump(self, ram):
        """Every row of one RAM as an integer (None for a row with unknown bits)."""
        path = os.path.join(os.getcwd(), RAM_DUMP_FILE)
        if os.path.exists(path):
            os.remove(path)
        await self._request(self.KIND_DUMP, ram)
        rows = []
        with open(path) as handle:
            for line in handle:
                text = line.strip()
                try:
                    rows.append(int(text, 16))
                except ValueError:
                    rows.append(None)
        _, depth = await self.size(ram)
        if len(rows) != depth:
            raise AssertionError(f"{self.NAMES[ram]} dump has {len(rows)} rows, expected {depth}")
        return rows


# ----------------------------------------------------------------------------
# Lookup traffic


@dataclass
class LookupBeat:
    """One beat accepted by the block (valid & ready), as the model's pairing
    takes it: more is lookup_more, key_half the 140 key bits sent, parity_ok
    False for a beat sent with bad parity."""

    cycle: int
    more: bool
    table: int
    key_half: int
    parity_ok: bool
    tag: int
    seq: int
    pool_index: int

    def as_tuple(self):
        """(cycle, more, table, key_half, parity_ok, tag)."""
        return (self.cycle, self.more, self.table, self.key_half, self.parity_ok, self.tag)


@dataclass
class LookupRequest:
    """One request: an accepted narrow beat, or the beats that make one result.

    For a narrow beat seq, pool_index, cycle and entry are the beat's own. A
    request of several beats (a pair, or a held first beat that a later first
    beat ended) takes seq, pool_index, cycle and entry from the beat that
    gives its result cycle, its issue beat; beats lists every beat it used in
    order and tag is the tag its result carries.
    """

    seq: int
    pool_index: int
    cycle: int
    entry: PoolEntry = None
    more: bool = False
    beat_tag: int = None
    beats: list = None

    @property
    def tag(self):
        return self.seq & 0xFFFF if self.beat_tag is None else self.beat_tag

    @property
    def wide(self):
        """True for a request of more than one beat or with a first beat in it."""
        return self.beats is not None and (len(self.beats) > 1 or self.beats[0].more)


@dataclass
class LookupResult:
    """One result seen on the result port."""

    cycle: int
    tag: int
    hit: int
    slot: int
    action: int
    status: int


@dataclass
class LookupBatch:
    """Requests accepted and results seen since the previous read.

    ``pairs()`` matches results to requests by tag in order. ``lost`` holds
    requests that got no result (only legal across a reset), ``orphans``
    results with no request.
    """

    requests: list = field(default_factory=list)
    results: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    events: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    ready_cycles: list = field(default_factory=list)
    matched: list = field(default_factory=list)
    lost: list = field(default_factory=list)
    orphans: list = field(default_factory=list)
    pending: list = field(default_factory=list)

    def pairs(self):
        return self.matched

    def beat_stream(self):
        """Accepted beats and resets in cycle order, for the model's pairing:
        a beat as its (cycle, more, table, key_half, parity_ok, tag) tuple, a
        reset as ("reset", cycle)."""
        return [("reset", item) if isinstance(item, int) else item.as_tuple() for item in self.events]

    def latencies(self):
        return sorted({res.cycle - req.cycle for req, res in self.matched})


class LookupTraffic:
    """Lookup driver and result collector of the testbench.

    The pool holds up to ``pool_depth`` entries. The driver walks the pool in
    order (or at random), presents a request on every cycle (or with
    probability ``rate``), holds it until accepted, and tags it with its
    sequence number. The testbench checks on its own that any 16 cycles with
    the request held valid after INIT_DONE accept exactly 15, and that every
    result comes LOOKUP_EXTRA + L cycles after its request; see
    ``AtcEnv.check_errors()``.

    Wide requests are two pool entries (``records.wide_beats``). The entry
    fields of ``PoolEntry`` give gaps between beats, a pause for a reset or
    a register write between them (``wait_paused`` and ``release``), beats of
    another table or tag, and lost beats (leave the entry out). The testbench
    and ``read()`` pair the beats by lookup_more alone: a first beat is held,
    a first beat over a held one ends the held one, and any other beat ends
    what is held with itself or goes alone, each with one result at L + 4
    after the beat that ends it. Which of these results are FRAMING is the
    model's to say, from ``LookupBatch.beat_stream()``.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.pool = []
        self.pool_depth = POOL_DEPTH
        self._outstanding = []
        self._held = None

    async def load_pool(self, entries):
        """Replace the key pool. Entries are PoolEntry (key, table, bad_parity)."""
        entries = list(entries)
        if not entries or len(entries) > self.pool_depth:
            raise ValueError(f"pool of {len(entries)} entries (1..{self.pool_depth})")
        with open(os.path.join(os.getcwd(), POOL_FILE), "w") as handle:
            for entry in entries:
                handle.write(f"{entry.image():040x}\n")
        self.pool = entries
        dut = self.dut
        dut.drv_pool_size.value = len(entries)
        self.env.sequence["pool"] += 1
        dut.pool_load_seq.value = self.env.sequence["pool"]
        await ClockCycles(dut.clk, 2)
        if int(dut.pool_loaded_size.value) != len(entries):
            raise AssertionError("testbench did not load the key pool")

    async def start(self, count=0, rate=1.0, random_order=False, seed=1):
        """Start issuing. count 0 runs until stop()."""
        dut = self.dut
        if not self.pool:
            raise ValueError("load a pool first")
        dut.drv_count.value = count
        dut.drv_rate.value = max(0, min(256, int(round(rate * 256))))
        dut.drv_random.value = int(bool(random_order))
        dut.drv_seed.value = seed & 0xFFFFFFFF
        dut.drv_enable.value = 1
        # Two edges, so that the driver has restarted its count before any read
        await ClockCycles(dut.clk, 2)

    def paused(self):
        """True while the driver holds a beat back at its pause."""
        return bool(int(self.dut.drv_paused.value))

    async def wait_paused(self, limit=100000):
        """Wait until the driver stops at an entry with pause set."""
        deadline = self.env.cycle + limit
        while not self.paused():
            if self.env.cycle >= deadline:
                raise EnvTimeout(f"lookup driver not paused after {limit} cycles")
            await clock_edges(self.dut.clk, 4)

    async def release(self):
        """Let the paused driver present its beat."""
        self.env.sequence["release"] = self.env.sequence.get("release", 0) + 1
        self.dut.drv_release_seq.value = self.env.sequence["release"]
        await RisingEdge(self.dut.clk)

    async def stop(self, limit=1000, drop_cut=False):
        """Stop issuing. A beat presented and not yet taken is withdrawn, but a
        wide request whose first beat was taken is finished first, so the block
        holds no first beat afterwards.

        drop_cut drops instead the rest of a wide request that a reset cut
        after its first beat was taken. The block dropped that beat at the
        reset, and lookup_ready stays low until the next start-up sweep ends,
        so the rest could not be taken. A request begun after the reset is
        still finished.

        Returns at the falling edge after the edge that took the last beat,
        with the number of cut requests dropped (0 or 1).
        """
        dut = self.dut
        drops = int(dut.drv_cut_drops.value)
        dut.drv_drop_cut.value = int(bool(drop_cut))
        dut.drv_enable.value = 0
        deadline = self.env.cycle + limit + 1
        # Read the driver's open-request flag at the falling edge, after the
        # rising edge's updates. At the rising edge it may still hold its
        # value from before an edge that took a first beat.
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        while int(dut.group_open.value):
            if self.env.cycle >= deadline:
                dut.drv_drop_cut.value = 0
                raise EnvTimeout(f"lookup driver still inside a wide request {limit} cycles after stop")
            await FallingEdge(dut.clk)
        dut.drv_drop_cut.value = 0
        return int(dut.drv_cut_drops.value) - drops

    async def drain(self):
        """Wait for the results of every accepted request."""
        await clock_edges(self.dut.clk, self.env.latency + LOOKUP_EXTRA + 4)

    async def wait_issued(self, count, limit):
        """Wait until the driver has had `count` requests accepted since start."""
        dut = self.dut
        deadline = self.env.cycle + limit
        # Sleep until the testbench flags the count, then take the next edge,
        # which is where a poll on every edge would have seen it
        while int(dut.drv_issued.value) < count:
            left = deadline - self.env.cycle
            if left <= 0:
                raise EnvTimeout(f"{int(dut.drv_issued.value)} of {count} lookups accepted after {limit} cycles")
            dut.drv_issued_wait.value = count
            await First(RisingEdge(dut.drv_issued_reached), Timer(left * CLOCK_PERIOD_PS, "ps"))
            dut.drv_issued_wait.value = 0xFFFFFFFF
            await RisingEdge(dut.clk)

    async def run(self, count=None, cycles=None, rate=1.0, random_order=False, seed=1, limit=None):
        """Issue `count` requests (or run for `cycles`), drain, and read back."""
        if (count is None) == (cycles is None):
            raise ValueError("give count or cycles")
        await self.start(count=count or 0, rate=rate, random_order=random_order, seed=seed)
        if count is not None:
            await self.wait_issued(count, limit or (count * 4 + 1000) * max(1, int(1 / max(rate, 1e-3))))
        else:
            await clock_edges(self.dut.clk, cycles)
        await self.stop()
        await self.drain()
        return await self.read()

    async def discard(self):
        """Drop everything logged so far (the start of a new test)."""
        await self.read()
        self._outstanding.clear()
        self._held = None

    async def _flush(self):
        dut = self.dut
        self.env.sequence["flush"] += 1
        dut.log_flush_seq.value = self.env.sequence["flush"]
        await ClockCycles(dut.clk, 2)

    async def read(self):
        """Read every request and result logged since the last read."""
        await self._flush()
        batch = LookupBatch()
        pool = self.pool
        requests = batch.requests
        for line in _log_reader(REQUEST_LOG).read().splitlines():
            parts = line.split()
            if parts[0] == "Q":
                seq, pool_index, cycle = int(parts[1]), int(parts[2]), int(parts[3])
                more, tag = bool(int(parts[4])), int(parts[5])
                entry = pool[pool_index] if pool_index < len(pool) else None
                request = LookupRequest(seq, pool_index, cycle, entry, more, tag)
                if entry is not None:
                    beat = LookupBeat(cycle, more, entry.table, entry.key, not entry.bad_parity, tag, seq,
                                      pool_index)
                    request.beats = [beat]
                    batch.beats.append(beat)
                    batch.events.append(beat)
                requests.append(request)
            elif parts[0] == "X":
                batch.resets.append(int(parts[1]))
                batch.events.append(int(parts[1]))
            elif parts[0] == "I":
                batch.ready_cycles.append(int(parts[1]))

        # Take the result log as one list of words, seven to a line
        words = _log_reader(RESULT_LOG).read().split()
        if len(words) % RESULT_WORDS or words[::RESULT_WORDS].count("R") != len(words) // RESULT_WORDS:
            raise AssertionError(f"unparsed lines in {RESULT_LOG}")
        values = iter(words)
        batch.results = [
            LookupResult(int(cycle), int(tag), int(hit), int(slot), int(action), int(status))
            for _, cycle, tag, hit, slot, action, status in zip(*[values] * RESULT_WORDS)
        ]
        self._match(batch)
        return batch

    def _match(self, batch):
        # Merge requests, results and resets in cycle order; results match the
        # oldest outstanding request with their tag. Beats are grouped into
        # requests by lookup_more alone, as the testbench's latency check does.
        events = [(req.cycle, 1, req) for req in batch.requests]
        events += [(res.cycle, 2, res) for res in batch.results]
        events += [(cycle, 0, None) for cycle in batch.resets]
        events.sort(key=itemgetter(0, 1))
        outstanding = self._outstanding
        for _, kind, item in events:
            if kind == 0:
                batch.lost.extend(outstanding)
                outstanding.clear()
                if self._held is not None:
                    batch.lost.append(self._held)
                    self._held = None
            elif kind == 1:
                outstanding.extend(self._group(item))
            else:
                for position, req in enumerate(outstanding):
                    if req.tag == item.tag:
                        batch.lost.extend(outstanding[:position])
                        del outstanding[: position + 1]
                        batch.matched.append((req, item))
                        break
                else:
                    batch.orphans.append(item)
        batch.pending = list(outstanding)

    def _group(self, beat):
        """Requests that end at this beat: none for a first beat with nothing
        held, the held beat alone for a first beat over it (its result in this
        beat's result cycle), the pair for a last beat over a held one, or the
        beat itself."""
        held = self._held
        if beat.more:
            self._held = beat
            if held is None:
                return []
            ended = LookupRequest(held.seq, held.pool_index, beat.cycle, held.entry, True, held.tag,
                                  list(held.beats or []))
            return [ended]
        self._held = None
        if held is None:
            return [beat]
        return [LookupRequest(beat.seq, beat.pool_index, beat.cycle, beat.entry, False, beat.tag,
                              list(held.beats or []) + list(beat.beats or []))]

    def stats(self):
        """Testbench lookup counters since time 0."""
        dut = self.dut
        return {
            "accepted": int(dut.stat_accepted.value),
            "results": int(dut.stat_results.value),
            "windows": int(dut.stat_windows.value),
            "window_errors": int(dut.stat_window_errors.value),
            "latency_errors": int(dut.stat_latency_errors.value),
            "reset_errors": int(dut.stat_reset_errors.value),
        }


# ----------------------------------------------------------------------------
# Environment


class AtcEnv:
    """The environment of one top-level test on the testbench top atc_tb.

    The testbench holds the TCAM device model, the lookup driver with its key
    pool and the result collector. This class drives the clock, reset, the
    CSRs (AxiLiteMaster), host memory (AxiRam), the rings and the device's
    fault injection (``device``), and exchanges lookup traffic with the
    testbench in batches (``lookups``). Every wait has a cycle limit
    and raises EnvTimeout past it.

    Typical use::

        env = AtcEnv(dut, latency=7)
        await env.reset()
        await env.start()
        await env.configure_region(0, base=0, size=1024, key_width=32)
        await env.setup_rings()
        cpls = await env.run_commands([Descriptor.insert(0, 1, key, mask, 0x11)])
        await env.lookups.load_pool([PoolEntry(key, 0)])
        batch = await env.lookups.run(count=1000)
        for request, result in batch.pairs():
            ...

    latency: device latency L used for the model and DEVICE_LATENCY.
    axi_pause / axil_pause: fraction of cycles each AXI channel is paused
    (random backpressure on every channel of AxiRam and AxiLiteMaster).
    """

    def __init__(self, dut, latency=12, seed=1, axi_pause=0.0, axil_pause=0.0, ram_size=1 << 22):
        self.dut = dut
        self.log = logging.getLogger("cocotb.env")
        self.sequence = _SEQUENCES
        self.rng = random.Random(seed)
        self.latency = latency

        # Drive the clock from cocotb, through VPI, and not from the testbench.
        # Verilator reports an edge of a clock made in the testbench only after
        # the flops on that edge have updated, so the AXI models would sample
        # one edge late and lose handshakes under backpressure. The clock runs
        # in cocotb's C layer, so Python does not wake on every edge for it.
        _start_clock(dut)

        for name in ("m_axi", "s_axil"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        warnings.filterwarnings("ignore", category=DeprecationWarning, module="cocotbext")
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False, size=ram_size)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
        self.ram.write_if.log.setLevel(logging.WARNING)
        self.ram.read_if.log.setLevel(logging.WARNING)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)
        self.device = TcamDevice(self)
        self.rams = RamAccess(self)
        self.lookups = LookupTraffic(self)
        self.submitted = {}
        self._read_errors = []
        self._write_errors = []
        self._install_error_hooks()
        self._pause_task = None
        self.set_backpressure(axi_pause, axil_pause)
        self.cmd_base = 0
        self.cmd_size = 0
        self.cmd_prod = 0
        self.cpl_base = 0
        self.cpl_size = 0
        self.cpl_cons = 0
        self.next_command = 0
        dut.rst_n.value = 0
        dut.device_latency.value = latency
        dut.expected_latency.value = latency + LOOKUP_EXTRA
        dut.drv_enable.value = 0

    # Clock, cycles and reset

    @property
    def cycle(self):
        """Cycle counter of the testbench (posedges since time 0)."""
        return int(self.dut.cycle.value)

    async def cycles(self, count):
        await clock_edges(self.dut.clk, count)

    def set_watchdog(self, cycles):
        """Stop the simulation with $fatal once the cycle counter passes this."""
        self.dut.watchdog_limit.value = cycles

    async def reset(self, cycles=8, latency=None, keep_logs=False):
        """Hold rst_n low for `cycles` (AxiRam and AxiLiteMaster reset with it).
        Ring bookkeeping of the environment restarts as well. Lookup traffic
        logged so far is dropped unless keep_logs (a reset under traffic, whose
        requests and results are read afterwards)."""
        if latency is not None:
            self.set_latency(latency)
        self.dut.rst_n.value = 0
        await clock_edges(self.dut.clk, cycles)
        if not keep_logs:
            await self.lookups.discard()
        self.dut.rst_n.value = 1
        self.cmd_prod = 0
        self.cpl_cons = 0
        self.cmd_size = 0
        self.cpl_size = 0
        await RisingEdge(self.dut.clk)

    def set_latency(self, latency):
        """Device latency of the model and the testbench's latency check. The
        block must be told the same through DEVICE_LATENCY before START."""
        self.latency = latency
        self.dut.device_latency.value = latency
        self.dut.expected_latency.value = latency + LOOKUP_EXTRA

    def check_errors(self):
        """Violations the testbench's own checks have flagged with $error."""
        return int(self.dut.check_errors.value)

    def assert_no_check_errors(self):
        errors = self.check_errors()
        if errors:
            raise AssertionError(f"testbench checks flagged {errors} violations {self.lookups.stats()}")

    # Host memory

    def set_backpressure(self, axi_pause=0.0, axil_pause=0.0):
        """Random pauses on every channel of the AXI memory and CSR port."""
        paused = []
        for group, pause in ((self.ram, axi_pause), (self.axil, axil_pause)):
            for port in (group.write_if, group.read_if):
                names = ("aw_channel", "w_channel", "b_channel") if port is group.write_if else ("ar_channel", "r_channel")
                for name in names:
                    channel = getattr(port, name)
                    channel.clear_pause_generator()
                    channel.pause = False
                    if pause:
                        paused.append((channel, _pause_generator(random.Random(self.rng.random()), pause)))
        if self._pause_task is not None and not self._pause_task.done():
            self._pause_task.cancel()
        self._pause_task = cocotb.start_soon(self._drive_pauses(paused)) if paused else None

    async def _drive_pauses(self, paused):
        # One task steps the pause pattern of every channel, where each channel's
        # own generator task would wake on every edge
        edge = RisingEdge(self.dut.clk)
        while True:
            for channel, pattern in paused:
                channel.pause = next(pattern)
            await edge

    def _install_error_hooks(self):
        read_original = self.ram.read_if._read
        write_original = self.ram.write_if._write

        def take(errors, address):
            for item in errors:
                low, high, left = item
                if low <= address < high and left != 0:
                    item[2] = left - 1
                    return True
            return False

        async def read(address, length):
            if take(self._read_errors, address):
                raise IOError(f"injected read error at 0x{address:x}")
            return await read_original(address, length)

        async def write(address, data):
            if take(self._write_errors, address):
                raise IOError(f"injected write error at 0x{address:x}")
            return await write_original(address, data)

        self.ram.read_if._read = read
        self.ram.write_if._write = write

    def inject_read_error(self, address, length=DESC_BYTES, count=1):
        """Answer SLVERR to the next `count` read beats in [address, address+length)
        (count -1: every one). AxiRam can give SLVERR only, never DECERR."""
        self._read_errors.append([address, address + length, count])

    def inject_write_error(self, address, length=DESC_BYTES, count=1):
        """Answer BRESP SLVERR to writes into [address, address+length)."""
        self._write_errors.append([address, address + length, count])

    def clear_memory_errors(self):
        self._read_errors.clear()
        self._write_errors.clear()

    # CSRs

    async def csr_write_resp(self, addr, value):
        """Write a CSR and return its BRESP."""
        resp = await self.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(resp.resp)

    async def csr_read_resp(self, addr):
        """Read a CSR and return (value, RRESP)."""
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def csr_write(self, addr, value, expect=RESP_OKAY):
        resp = await self.csr_write_resp(addr, value)
        if resp != expect:
            raise CsrError(f"write 0x{addr:03x} <- 0x{value:08x}: resp {resp}, expected {expect}")
        return resp

    async def csr_read(self, addr, expect=RESP_OKAY):
        value, resp = await self.csr_read_resp(addr)
        if resp != expect:
            raise CsrError(f"read 0x{addr:03x}: resp {resp}, expected {expect}")
        return value

    async def wait_status(self, mask, value, limit):
        """Poll STATUS until (STATUS & mask) == value, within `limit` cycles."""
        start = self.cycle
        while True:
            status = await self.csr_read(Csr.STATUS)
            if status & mask == value:
                return status
            if self.cycle - start > limit:
                raise EnvTimeout(f"STATUS 0x{status:x} & 0x{mask:x} != 0x{value:x} after {limit} cycles")
            await clock_edges(self.dut.clk, 16)

    async def start(self, latency=None, limit=40000):
        """Write DEVICE_LATENCY, set CTRL.START and wait for INIT_DONE.
        Returns the cycle at which INIT_DONE was seen."""
        if latency is not None:
            self.set_latency(latency)
        await self.csr_write(Csr.DEVICE_LATENCY, self.latency)
        await self.csr_write(Csr.CTRL, CTRL_START)
        await self.wait_status(STATUS_INIT_DONE, STATUS_INIT_DONE, limit)
        self.log.info("init done at cycle %d (L=%d)", self.cycle, self.latency)
        return self.cycle

    async def configure_region(
        self, region, base, size, key_width, acl=False, default_action=0, fail_action=0, enable=True, expect=RESP_OKAY,
        wide=False,
    ):
        """Program a region with the region disabled, then enable it. expect is
        the response wanted for the enabling write. wide sets REGION_CFG.WIDE
        (an ACL_WIDE region with acl)."""
        await self.csr_write(region_csr(region, RegionCsr.BASE), base)
        await self.csr_write(region_csr(region, RegionCsr.SIZE), size)
        await self.csr_write(region_csr(region, RegionCsr.DEFAULT_ACTION), default_action)
        await self.csr_write(region_csr(region, RegionCsr.FAIL_ACTION), fail_action)
        await self.csr_write(region_csr(region, RegionCsr.CFG), region_cfg_value(False, acl, key_width, wide))
        if enable:
            await self.csr_write(region_csr(region, RegionCsr.CFG), region_cfg_value(True, acl, key_width, wide), expect)

    async def disable_region(self, region, expect=RESP_OKAY):
        cfg = await self.csr_read(region_csr(region, RegionCsr.CFG))
        await self.csr_write(region_csr(region, RegionCsr.CFG), cfg & ~1, expect)

    async def region_status(self, region):
        return await self.csr_read(region_csr(region, RegionCsr.STATUS))

    async def table_map_word(self):
        """The TABLE_MAP register as read."""
        return await self.csr_read(Csr.TABLE_MAP)

    async def table_map(self):
        """TABLE_MAP as eight region numbers, table t at index t."""
        word = await self.table_map_word()
        return tuple((word >> (3 * table)) & 7 for table in range(8))

    async def batch_error_flags(self, regions=range(8)):
        """REGION_STATUS.BATCH_ERROR of each region, as a bit mask by region."""
        flags = 0
        for region in regions:
            if await self.region_status(region) & REGION_STATUS_BATCH_ERROR:
                flags |= 1 << region
        return flags

    # Rings

    async def setup_rings(self, cmd_base=0x10000, cmd_log2=6, cpl_base=0x80000, cpl_log2=6):
        """Program both rings and enable them (CTRL START kept set)."""
        ctrl = await self.csr_read(Csr.CTRL)
        await self.csr_write(Csr.CTRL, ctrl & ~(CTRL_CMD_ENABLE | CTRL_CPL_ENABLE))
        await self.csr_write(Csr.CMD_BASE_LO, cmd_base & 0xFFFFFFFF)
        await self.csr_write(Csr.CMD_BASE_HI, cmd_base >> 32)
        await self.csr_write(Csr.CMD_LOG2_SIZE, cmd_log2)
        await self.csr_write(Csr.CPL_BASE_LO, cpl_base & 0xFFFFFFFF)
        await self.csr_write(Csr.CPL_BASE_HI, cpl_base >> 32)
        await self.csr_write(Csr.CPL_LOG2_SIZE, cpl_log2)
        self.cmd_base, self.cmd_size, self.cmd_prod = cmd_base, 1 << cmd_log2, 0
        self.cpl_base, self.cpl_size, self.cpl_cons = cpl_base, 1 << cpl_log2, 0
        self.next_command = 0
        await self.csr_write(Csr.CTRL, ctrl | CTRL_START | CTRL_CMD_ENABLE | CTRL_CPL_ENABLE)

    def cmd_entry_address(self, index):
        return self.cmd_base + DESC_BYTES * (index % self.cmd_size)

    def cpl_entry_address(self, index):
        return self.cpl_base + DESC_BYTES * (index % self.cpl_size)

    async def submit(self, descriptors, limit=200000):
        """Write descriptors into the command ring and advance CMD_PROD once for
        the batch, waiting for ring room. Returns their ring indices."""
        indices = []
        start = self.cycle
        pending = list(descriptors)
        while pending:
            cons = await self.csr_read(Csr.CMD_CONS)
            used = (self.cmd_prod - cons) % (2 * self.cmd_size)
            room = self.cmd_size - used
            if room == 0:
                if self.cycle - start > limit:
                    raise EnvTimeout(f"command ring full for {limit} cycles")
                await clock_edges(self.dut.clk, 32)
                continue
            chunk, pending = pending[:room], pending[room:]
            for desc in chunk:
                data = desc.to_bytes() if hasattr(desc, "to_bytes") else bytes(desc)
                self.ram.write(self.cmd_entry_address(self.cmd_prod), data)
                self.submitted[self.cmd_prod] = self.cycle
                indices.append(self.cmd_prod)
                self.cmd_prod = (self.cmd_prod + 1) % (2 * self.cmd_size)
            await self.csr_write(Csr.CMD_PROD, self.cmd_prod)
        return indices

    async def collect(self, count, limit=200000):
        """Read `count` completions in ring order, advancing CPL_CONS after each
        batch. Returns Completion records, each with two extra attributes:
        submit_cycle (cycle before its CMD_PROD write) and done_cycle (cycle at
        which CPL_PROD showed it), which bound where the command took effect."""
        completions = []
        start = self.cycle
        while len(completions) < count:
            prod = await self.csr_read(Csr.CPL_PROD)
            ready = (prod - self.cpl_cons) % (2 * self.cpl_size)
            if ready == 0:
                if self.cycle - start > limit:
                    raise EnvTimeout(f"{len(completions)} of {count} completions after {limit} cycles")
                await clock_edges(self.dut.clk, 16)
                continue
            ready = min(ready, count - len(completions))
            for _ in range(ready):
                data = self.ram.read(self.cpl_entry_address(self.cpl_cons), DESC_BYTES)
                completion = Completion.from_bytes(data)
                completion.submit_cycle = self.submitted.get(completion.index, None)
                completion.done_cycle = self.cycle
                completions.append(completion)
                self.cpl_cons = (self.cpl_cons + 1) % (2 * self.cpl_size)
            await self.csr_write(Csr.CPL_CONS, self.cpl_cons)
        return completions

    async def run_commands(self, descriptors, limit=400000):
        """Submit and collect concurrently; returns the completions in order."""
        descriptors = list(descriptors)
        collector = cocotb.start_soon(self.collect(len(descriptors), limit))
        await self.submit(descriptors, limit)
        return await collector

    # Fault queue and counters

    async def drain_faults(self, limit=64):
        """Pop every queued fault record (at most `limit`)."""
        records = []
        for _ in range(limit):
            count = await self.csr_read(Csr.FAULT_COUNT)
            if count == 0:
                break
            head0 = await self.csr_read(Csr.FAULT_HEAD0)
            head1 = await self.csr_read(Csr.FAULT_HEAD1)
            records.append(FaultRecord.from_heads(head0, head1))
            await self.csr_write(Csr.FAULT_POP, 1)
        return records

    async def read_counter(self, index):
        return await self.csr_read(Csr.COUNTER_BASE + 4 * int(index))

    async def read_counters(self):
        """All event counters, as a list indexed by Counter."""
        return [await self.read_counter(index) for index in range(COUNTER_COUNT)]

    async def clear_counters(self):
        for index in range(COUNTER_COUNT):
            await self.csr_write(Csr.COUNTER_BASE + 4 * index, 0)
