# Block constants and record layouts

from dataclasses import dataclass, field
from enum import IntEnum

SLOT_COUNT = 4096
KEY_WIDTH = 140
WIDE_KEY_WIDTH = 2 * KEY_WIDTH
WORD_W = KEY_WIDTH + 4
WORD_RESERVED_BIT = WORD_W - 1
TABLE_COUNT = 8
REGION_COUNT = 8
HANDLE_COUNT = 4096
NODE_COUNT = 8192
PRIORITY_COUNT = 256
ROUTE_KEY_MAX = 128
STRAY_MAX = 8
SLOT_PERIOD = 16
DEVICE_LATENCY_MIN = 2
DEVICE_LATENCY_MAX = 12
LOOKUP_EXTRA = 4
LOOKUP_LATENCY_MAX = DEVICE_LATENCY_MAX + 6
RING_LOG2_MIN = 4
RING_LOG2_MAX = 12
DESC_BYTES = 64
ACTION_MASK = (1 << 32) - 1
KEY_MASK = (1 << KEY_WIDTH) - 1
WIDE_KEY_MASK = (1 << WIDE_KEY_WIDTH) - 1
KEY_WIDTH_FIELD_MASK = 0x1FF
WORD64 = (1 << 64) - 1


class Opcode(IntEnum):
    INSERT = 0x01
    DELETE = 0x02
    MODIFY_ACTION = 0x03
    READ = 0x04
    FLUSH_REGION = 0x05
    FENCE = 0x06
    EXTENSION = 0x07
    SWAP = 0x08


class Reason(IntEnum):
    OK = 0x00
    RESERVED_BITS = 0x01
    UNKNOWN_OPCODE = 0x02
    HANDLE_RANGE = 0x03
    UNKNOWN_HANDLE = 0x04
    DUPLICATE_HANDLE = 0x05
    TABLE_INVALID = 0x06
    PREFIX_TOO_LONG = 0x07
    KEY_OUTSIDE_MASK = 0x08
    MASK_NONCONTIG = 0x09
    DUPLICATE_PREFIX = 0x0A
    REGION_FULL = 0x0B
    TRIE_FULL = 0x0C
    REGION_DEGRADED = 0x0D
    FETCH_ERROR = 0x0E
    HANDLE_REGION = 0x0F
    MISSING_EXTENSION = 0x10
    ORPHAN_EXTENSION = 0x11
    EXTENSION_MISMATCH = 0x12
    BAD_TABLE_MAP = 0x13
    STALE_TABLE_MAP = 0x14
    BATCH_FAILED = 0x15
    DEVICE_ERROR = 0x20
    ECC_ERROR = 0x21


class Status(IntEnum):
    OK = 0
    KEY_PARITY = 1
    DEVICE_ERROR = 2
    NO_TABLE = 3
    ECC = 4
    FAIL_CLOSED = 5
    FRAMING = 6


class Csr(IntEnum):
    ID = 0x000
    VERSION = 0x004
    CTRL = 0x008
    STATUS = 0x00C
    DEVICE_LATENCY = 0x010
    GLOBAL_FAIL_ACTION = 0x014
    TABLE_MAP = 0x018
    CMD_BASE_LO = 0x020
    CMD_BASE_HI = 0x024
    CMD_LOG2_SIZE = 0x028
    CMD_PROD = 0x02C
    CMD_CONS = 0x030
    CPL_BASE_LO = 0x040
    CPL_BASE_HI = 0x044
    CPL_LOG2_SIZE = 0x048
    CPL_PROD = 0x04C
    CPL_CONS = 0x050
    ERR_STATUS = 0x060
    IRQ_STATUS = 0x064
    IRQ_ENABLE = 0x068
    FAULT_COUNT = 0x070
    FAULT_OVERFLOW = 0x074
    FAULT_HEAD0 = 0x078
    FAULT_HEAD1 = 0x07C
    FAULT_POP = 0x080
    COUNTER_BASE = 0x200


REGION_CSR_BASE = 0x100
REGION_CSR_STRIDE = 0x20


class RegionCsr(IntEnum):
    CFG = 0x00
    BASE = 0x04
    SIZE = 0x08
    DEFAULT_ACTION = 0x0C
    FAIL_ACTION = 0x10
    STATUS = 0x14


def region_csr(region, reg):
    return REGION_CSR_BASE + REGION_CSR_STRIDE * region + int(reg)


REGION_CFG_ENABLE = 1 << 0
REGION_CFG_ACL = 1 << 1
REGION_CFG_WIDE = 1 << 2
REGION_CFG_KEY_WIDTH_SHIFT = 8

REGION_STATUS_DEGRADED = 1 << 0
REGION_STATUS_FAIL_CLOSED = 1 << 1
REGION_STATUS_FLUSH_ACTIVE = 1 << 2
REGION_STATUS_BATCH_ERROR = 1 << 3
REGION_STATUS_USED_SHIFT = 16

# Table map: entry t (bits 3t+2:3t) names the region that lookup table t searches
TABLE_MAP_ENTRY_BITS = 3
TABLE_MAP_BITS = TABLE_COUNT * TABLE_MAP_ENTRY_BITS
TABLE_MAP_IDENTITY = tuple(range(TABLE_COUNT))
TABLE_MAP_IDENTITY_WORD = 0x00FAC688

# SWAP descriptor, second word: new map, commit set, expected map, reserved byte
SWAP_NEW_MAP_SHIFT = 0
SWAP_COMMIT_SHIFT = 24
SWAP_EXPECTED_MAP_SHIFT = 32
SWAP_RESERVED_SHIFT = 56

CTRL_START = 1 << 0
CTRL_CMD_ENABLE = 1 << 1
CTRL_CPL_ENABLE = 1 << 2
CTRL_QUIESCE = 1 << 3
CTRL_SCRUB_ENABLE = 1 << 4

STATUS_INIT_DONE = 1 << 0
STATUS_STARTED = 1 << 1
STATUS_IDLE = 1 << 2
STATUS_CPL_HALTED = 1 << 3
STATUS_INIT_ERROR = 1 << 4
STATUS_EXEC_BUSY = 1 << 5

ERR_CMD_PROD_ILLEGAL = 1 << 0
ERR_CPL_CONS_ILLEGAL = 1 << 1
ERR_CPL_WRITE_ERROR = 1 << 2
ERR_FETCH_ERROR = 1 << 3

IRQ_COMPLETION = 1 << 0
IRQ_FAULT = 1 << 1

FAULT_CMD_PROD_ILLEGAL = 0x0D
FAULT_CPL_CONS_ILLEGAL = 0x0E
FAULT_FETCH_ERROR = 0x0F
FAULT_INVALIDATE_FAILED = 0x0B
FAULT_KEY_PARITY = 0x01
FAULT_SEARCH_DEVICE_ERROR = 0x02
FAULT_MISSING_RSP = 0x03
FAULT_WRONG_TAG = 0x05
FAULT_FRAMING = 0x15

COUNTER_COMMANDS_OK = 11
COUNTER_COMMANDS_REJECTED = 12
COUNTER_INDEX_ILLEGAL = 18
COUNTER_FETCH_ERRORS = 19
COUNTER_FRAMING = 22
COUNTER_WIDE_SEARCHES = 23
COUNTER_COUNT = 24


class RepairOutcome(IntEnum):
    """Detail of a SCRUB_REPAIR fault record."""

    AGREED = 0
    INVALIDATED = 1
    REWRITTEN = 2
    FAILED = 3
    SKIPPED = 4


class DeviceOp(IntEnum):
    """TCAM bus op codes."""

    SEARCH = 0
    WRITE_DATA = 1
    WRITE_MASK_VALID = 2
    READ = 3
    INVALIDATE = 4
    LOAD_KEY = 5
    SEARCH_WIDE = 6


# Reserved word bit of a wide rule's two device slots
WORD_HEAD = 0
WORD_TAIL = 1

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# Fields each opcode uses; every other descriptor bit is reserved for it
OPCODE_FIELDS = {
    Opcode.INSERT: {"table", "handle", "priority", "action", "key", "mask"},
    Opcode.DELETE: {"table", "handle"},
    Opcode.MODIFY_ACTION: {"table", "handle", "action"},
    Opcode.READ: {"table", "handle"},
    Opcode.FLUSH_REGION: {"table"},
    Opcode.FENCE: set(),
    Opcode.EXTENSION: {"table", "handle", "key", "mask"},
    Opcode.SWAP: set(),
}

# Fields an EXTENSION entry uses, by the opcode of its command
EXTENSION_FIELDS = {
    Opcode.INSERT: {"table", "handle", "key", "mask"},
    Opcode.READ: {"table", "handle"},
}


def region_cfg_word(enable, acl, key_width, wide=False):
    return (
        (int(bool(enable)) << 0)
        | (int(bool(acl)) << 1)
        | (int(bool(wide)) << 2)
        | ((key_width & KEY_WIDTH_FIELD_MASK) << REGION_CFG_KEY_WIDTH_SHIFT)
    )


def pack_table_map(entries):
    """TABLE_MAP word of eight region numbers, entry t at bits 3t+2:3t."""
    entries = list(entries)
    if len(entries) != TABLE_COUNT:
        raise ValueError(f"a table map has {TABLE_COUNT} entries, not {len(entries)}")
    word = 0
    for table, region in enumerate(entries):
        word |= (region & 7) << (TABLE_MAP_ENTRY_BITS * table)
    return word


def unpack_table_map(word):
    """Eight region numbers from a 24-bit map field."""
    return tuple((word >> (TABLE_MAP_ENTRY_BITS * table)) & 7 for table in range(TABLE_COUNT))


def is_permutation(entries):
    return sorted(entries) == list(range(REGION_COUNT))


def swap_entries(table_map, pairs):
    """A map with the entries of each (table a, table b) pair exchanged."""
    entries = list(table_map)
    for first, second in pairs:
        entries[first], entries[second] = entries[second], entries[first]
    return tuple(entries)


def split_wide(value):
    """(bits 279:140, bits 139:0) of a wide key or mask."""
    return (value >> KEY_WIDTH) & KEY_MASK, value & KEY_MASK


def join_wide(head, tail):
    """A wide key or mask from its head half (bits 279:140) and tail half."""
    return ((head & KEY_MASK) << KEY_WIDTH) | (tail & KEY_MASK)


def key_parity(key, table):
    """Parity bit that makes {key, table, parity} even."""
    return (bin(key & KEY_MASK).count("1") + bin(table & 7).count("1")) & 1


def prefix_key_mask(key_width, prefix, length):
    """Key and mask of a route prefix, top-aligned in key[key_width-1:0].

    prefix holds the top `length` bits of the route key as an integer.
    """
    if length == 0:
        return 0, 0
    shift = key_width - length
    key = (prefix & ((1 << length) - 1)) << shift
    mask = ((1 << length) - 1) << shift
    return key, mask


@dataclass
class Descriptor:
    """A command descriptor as the host writes it (eight 64-bit words)."""

    words: list = field(default_factory=lambda: [0] * 8)

    @classmethod
    def build(cls, opcode, table=0, handle=0, priority=0, action=0, key=0, mask=0):
        words = [0] * 8
        words[0] = (opcode & 0xFF) | ((table & 0xFF) << 8) | ((handle & 0xFFFF) << 16)
        words[0] |= (priority & 0xFF) << 32
        words[1] = action & ACTION_MASK
        for base, value in ((2, key), (5, mask)):
            words[base] = value & WORD64
            words[base + 1] = (value >> 64) & WORD64
            words[base + 2] = (value >> 128) & 0xFFF
        return cls(words)

    @classmethod
    def insert(cls, table, handle, key, mask, action, priority=0):
        return cls.build(Opcode.INSERT, table, handle, priority, action, key, mask)

    @classmethod
    def delete(cls, table, handle):
        return cls.build(Opcode.DELETE, table, handle)

    @classmethod
    def modify(cls, table, handle, action):
        return cls.build(Opcode.MODIFY_ACTION, table, handle, action=action)

    @classmethod
    def read(cls, table, handle):
        return cls.build(Opcode.READ, table, handle)

    @classmethod
    def flush(cls, table):
        return cls.build(Opcode.FLUSH_REGION, table)

    @classmethod
    def fence(cls):
        return cls.build(Opcode.FENCE)

    @classmethod
    def extension(cls, table, handle, key=0, mask=0):
        return cls.build(Opcode.EXTENSION, table, handle, key=key, mask=mask)

    @classmethod
    def swap(cls, new_map, commit, expected_map, reserved=0):
        """A SWAP: new_map and expected_map are eight region numbers (or a
        24-bit word), commit a set of tables (or an 8-bit mask), reserved the
        8-bit reserved field of the second word."""
        new_word = new_map if isinstance(new_map, int) else pack_table_map(new_map)
        expected_word = expected_map if isinstance(expected_map, int) else pack_table_map(expected_map)
        if not isinstance(commit, int):
            commit = sum(1 << table for table in set(commit))
        words = [0] * 8
        words[0] = int(Opcode.SWAP)
        words[1] = (
            ((new_word & 0xFFFFFF) << SWAP_NEW_MAP_SHIFT)
            | ((commit & 0xFF) << SWAP_COMMIT_SHIFT)
            | ((expected_word & 0xFFFFFF) << SWAP_EXPECTED_MAP_SHIFT)
            | ((reserved & 0xFF) << SWAP_RESERVED_SHIFT)
        )
        return cls(words)

    @classmethod
    def wide_insert(cls, table, handle, key, mask, action, priority=0):
        """A wide INSERT as its two ring entries: the command with key and mask
        bits 279:140, then its EXTENSION with bits 139:0."""
        key_head, key_tail = split_wide(key)
        mask_head, mask_tail = split_wide(mask)
        return [
            cls.build(Opcode.INSERT, table, handle, priority, action, key_head, mask_head),
            cls.extension(table, handle, key_tail, mask_tail),
        ]

    @classmethod
    def wide_read(cls, table, handle):
        """A wide READ as its two ring entries."""
        return [cls.read(table, handle), cls.extension(table, handle)]

    @classmethod
    def from_bytes(cls, data):
        return cls([int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(8)])

    def to_bytes(self):
        return b"".join((w & WORD64).to_bytes(8, "little") for w in self.words)

    def copy(self):
        return Descriptor(list(self.words))

    def set_bit(self, word, bit, value=1):
        if value:
            self.words[word] |= 1 << bit
        else:
            self.words[word] &= ~(1 << bit)
        return self

    @property
    def opcode(self):
        return self.words[0] & 0xFF

    @property
    def table(self):
        return (self.words[0] >> 8) & 0xFF

    @property
    def handle(self):
        return (self.words[0] >> 16) & 0xFFFF

    @property
    def priority(self):
        return (self.words[0] >> 32) & 0xFF

    @property
    def action(self):
        return self.words[1] & ACTION_MASK

    @property
    def key(self):
        return self.words[2] | (self.words[3] << 64) | ((self.words[4] & 0xFFF) << 128)

    @property
    def mask(self):
        return self.words[5] | (self.words[6] << 64) | ((self.words[7] & 0xFFF) << 128)

    @property
    def swap_new_map(self):
        return unpack_table_map(self.words[1] >> SWAP_NEW_MAP_SHIFT)

    @property
    def swap_commit(self):
        return (self.words[1] >> SWAP_COMMIT_SHIFT) & 0xFF

    @property
    def swap_expected_map(self):
        return unpack_table_map(self.words[1] >> SWAP_EXPECTED_MAP_SHIFT)

    def swap_reserved_set(self):
        """True when a bit a SWAP reserves is set: every bit of word 0 above
        the opcode, bits 63:56 of word 1, and the key and mask words."""
        return bool((self.words[0] >> 8) or (self.words[1] >> SWAP_RESERVED_SHIFT)
                    or any(self.words[2:8]))

    def fixed_reserved_set(self):
        """True when a bit reserved for every opcode is set."""
        return bool(
            (self.words[0] >> 40)
            or (self.words[1] >> 32)
            or (self.words[4] >> 12)
            or (self.words[7] >> 12)
        )

    def unused_fields_set(self, opcode, used=None):
        if used is None:
            used = OPCODE_FIELDS[Opcode(opcode)]
        values = {
            "table": self.table,
            "handle": self.handle,
            "priority": self.priority,
            "action": self.action,
            "key": self.key,
            "mask": self.mask,
        }
        return any(value for name, value in values.items() if name not in used)

    def __str__(self):
        try:
            name = Opcode(self.opcode).name
        except ValueError:
            name = f"opcode 0x{self.opcode:02x}"
        if self.opcode == Opcode.SWAP:
            return (f"SWAP new map 0x{pack_table_map(self.swap_new_map):06x} commit "
                    f"0x{self.swap_commit:02x} expected map "
                    f"0x{pack_table_map(self.swap_expected_map):06x}")
        text = f"{name} table {self.table} handle {self.handle}"
        if self.opcode == Opcode.INSERT:
            text += f" prio {self.priority} key 0x{self.key:x} mask 0x{self.mask:x}"
        if self.opcode == Opcode.EXTENSION and (self.key or self.mask):
            text += f" key 0x{self.key:x} mask 0x{self.mask:x}"
        if self.opcode in (Opcode.INSERT, Opcode.MODIFY_ACTION):
            text += f" action 0x{self.action:08x}"
        return text


@dataclass
class Completion:
    """A 64-byte completion record as read from the completion ring."""

    index: int = 0
    opcode: int = 0
    reason: int = 0
    handle: int = 0
    slot: int = 0
    moves: int = 0
    priority: int = 0
    action: int = 0
    key: int = 0
    mask: int = 0
    spare_bits: int = 0

    @classmethod
    def from_bytes(cls, data):
        words = [int.from_bytes(data[8 * i:8 * i + 8], "little") for i in range(8)]
        key = words[2] | (words[3] << 64) | ((words[4] & 0xFFF) << 128)
        mask = words[5] | (words[6] << 64) | ((words[7] & 0xFFF) << 128)
        spare = ((words[1] >> 24) & 0xFF) | ((words[4] >> 12) << 8) | ((words[7] >> 12) << 60)
        return cls(
            index=words[0] & 0xFFFF,
            opcode=(words[0] >> 16) & 0xFF,
            reason=(words[0] >> 24) & 0xFF,
            handle=(words[0] >> 32) & 0xFFFF,
            slot=(words[0] >> 48) & 0xFFFF,
            moves=words[1] & 0xFFFF,
            priority=(words[1] >> 16) & 0xFF,
            action=(words[1] >> 32) & ACTION_MASK,
            key=key,
            mask=mask,
            spare_bits=spare,
        )

    def to_bytes(self):
        words = [0] * 8
        words[0] = (self.index & 0xFFFF) | ((self.opcode & 0xFF) << 16)
        words[0] |= ((self.reason & 0xFF) << 24) | ((self.handle & 0xFFFF) << 32)
        words[0] |= (self.slot & 0xFFFF) << 48
        words[1] = (self.moves & 0xFFFF) | ((self.priority & 0xFF) << 16)
        words[1] |= (self.action & ACTION_MASK) << 32
        for base, value in ((2, self.key), (5, self.mask)):
            words[base] = value & WORD64
            words[base + 1] = (value >> 64) & WORD64
            words[base + 2] = (value >> 128) & 0xFFF
        return b"".join(w.to_bytes(8, "little") for w in words)

    def __str__(self):
        try:
            reason = Reason(self.reason).name
        except ValueError:
            reason = f"0x{self.reason:02x}"
        return (
            f"index {self.index} opcode 0x{self.opcode:02x} reason {reason} "
            f"handle {self.handle} slot {self.slot} moves {self.moves}"
        )


def ring_distance(new, old, size):
    """(new - old) mod 2*size."""
    return (new - old) % (2 * size)


def cmd_prod_legal(new, old, cons, size):
    """Legality of a host write of CMD_PROD."""
    if new >= 2 * size:
        return False
    pending_new = ring_distance(new, cons, size)
    pending_old = ring_distance(old, cons, size)
    return pending_old <= pending_new <= size


def cpl_cons_legal(new, old, prod, size):
    """Legality of a host write of CPL_CONS."""
    if new >= 2 * size:
        return False
    return ring_distance(new, old, size) <= ring_distance(prod, old, size)
