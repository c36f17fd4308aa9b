# Host records and testbench codes

from dataclasses import dataclass
from enum import IntEnum

# Descriptor and completion layouts live with the transaction model, so both
# sides of a comparison encode and decode the 64-byte records the same way.
from atc_defs import (  # noqa: F401
    ACTION_MASK,
    DESC_BYTES,
    DEVICE_LATENCY_MAX,
    DEVICE_LATENCY_MIN,
    KEY_MASK,
    KEY_WIDTH,
    LOOKUP_EXTRA,
    SLOT_COUNT,
    SLOT_PERIOD,
    WORD_W,
    CTRL_CMD_ENABLE,
    CTRL_CPL_ENABLE,
    CTRL_QUIESCE,
    CTRL_SCRUB_ENABLE,
    CTRL_START,
    STATUS_INIT_DONE,
    STATUS_STARTED,
    STATUS_IDLE,
    STATUS_CPL_HALTED,
    STATUS_INIT_ERROR,
    STATUS_EXEC_BUSY,
    RESP_OKAY,
    RESP_SLVERR,
    RESP_DECERR,
    Completion,
    Csr,
    Descriptor,
    Opcode,
    Reason,
    RegionCsr,
    Status,
    key_parity,
    prefix_key_mask,
    region_cfg_word,
    region_csr,
)

COUNTER_COUNT = 24

# Wide rules and lookups: a 280-bit key in two 140-bit halves
WIDE_KEY_WIDTH = 2 * KEY_WIDTH
WIDE_KEY_MASK = (1 << WIDE_KEY_WIDTH) - 1
WORD_HEAD = 0
WORD_TAIL = 1
STATUS_FRAMING = 6
REGION_CFG_WIDE = 1 << 2


def region_cfg_value(enable, acl, key_width, wide=False):
    """REGION_CFG: [0] ENABLE, [1] ACL, [2] WIDE, [16:8] KEY_WIDTH."""
    if not wide:
        return region_cfg_word(enable, acl, key_width)
    return int(bool(enable)) | (int(bool(acl)) << 1) | REGION_CFG_WIDE | ((key_width & 0x1FF) << 8)


class Counter(IntEnum):
    SEARCHES = 0
    KEY_PARITY = 1
    SEARCH_DEVICE_ERROR = 2
    NO_TABLE = 3
    ACTION_ECC = 4
    FAIL_CLOSED_RESULTS = 5
    MISSING_RSP = 6
    EXTRA_RSP = 7
    WRONG_TAG = 8
    ECC_CORRECTED = 9
    ECC_UNCORRECTABLE = 10
    COMMANDS_OK = 11
    COMMANDS_REJECTED = 12
    COMMANDS_FAILED = 13
    MOVES = 14
    UPDATE_DEVICE_ERROR = 15
    SCRUB_READS = 16
    SCRUB_REPAIRS = 17
    INDEX_ILLEGAL = 18
    FETCH_ERRORS = 19
    SCRUB_MISMATCHES = 20
    SCRUB_PASSES = 21
    FRAMING = 22
    WIDE_SEARCHES = 23


class FaultCode(IntEnum):
    KEY_PARITY = 0x01
    SEARCH_DEVICE_ERROR = 0x02
    MISSING_RSP = 0x03
    EXTRA_RSP = 0x04
    WRONG_TAG = 0x05
    ECC_ACTION = 0x06
    ECC_SHADOW = 0x07
    ECC_HANDLE = 0x08
    ECC_TRIE = 0x09
    ECC_BAND = 0x0A
    INVALIDATE_FAILED = 0x0B
    UPDATE_DEVICE_ERROR = 0x0C
    CMD_PROD_ILLEGAL = 0x0D
    CPL_CONS_ILLEGAL = 0x0E
    FETCH_ERROR = 0x0F
    CPL_WRITE_ERROR = 0x10
    SCRUB_REPAIR = 0x11
    SCRUB_MISMATCH = 0x12
    INIT_SWEEP_ERROR = 0x13
    SCRUB_UNREADABLE = 0x14
    FRAMING = 0x15


class TcamOp(IntEnum):
    SEARCH = 0
    WRITE_DATA = 1
    WRITE_MASK_VALID = 2
    READ = 3
    INVALIDATE = 4
    LOAD_KEY = 5
    SEARCH_WIDE = 6


class ScrubCause(IntEnum):
    """Bits of a SCRUB_MISMATCH record's detail field."""

    DATA = 1 << 0
    MASK = 1 << 1
    VALID = 1 << 2
    PARITY = 1 << 3


class RepairOutcome(IntEnum):
    """Detail field of a SCRUB_REPAIR record."""

    AGREED = 0
    INVALIDATED = 1
    REWRITTEN = 2
    FAILED = 3
    SKIPPED = 4


class TcamField(IntEnum):
    DATA = 0
    MASK = 1
    VALID = 2
    PARITY = 3


@dataclass
class FaultRecord:
    """One fault queue record, as FAULT_HEAD0 and FAULT_HEAD1 show it."""

    code: int
    region: int
    region_valid: bool
    slot: int
    detail: int

    @classmethod
    def from_heads(cls, head0, head1):
        return cls(
            code=head0 & 0xFF,
            region=(head0 >> 8) & 0x7,
            region_valid=bool((head0 >> 11) & 1),
            slot=(head0 >> 16) & 0xFFF,
            detail=head1,
        )

    def __str__(self):
        try:
            name = FaultCode(self.code).name
        except ValueError:
            name = f"code 0x{self.code:02x}"
        region = f"region {self.region}" if self.region_valid else "no region"
        return f"{name} {region} slot {self.slot} detail 0x{self.detail:08x}"


@dataclass(frozen=True)
class PoolEntry:
    """One lookup beat in the driver's key pool.

    bad_parity sends the beat with its parity bit inverted. more drives
    lookup_more (the first beat of a wide request). follow sends the entry
    right after the one before it in the pool, also in random order, and with
    that beat's tag unless new_tag is set. gap holds valid low for that many
    cycles before the beat is presented (0 to 255), and pause holds it further
    until ``LookupTraffic.release()``. A narrow request is one entry with
    every new field at its default.
    """

    key: int
    table: int
    bad_parity: bool = False
    more: bool = False
    follow: bool = False
    new_tag: bool = False
    pause: bool = False
    gap: int = 0

    def image(self):
        """160-bit pool word {gap, pause, new_tag, follow, more, bad, table, key}
        as the driver loads it."""
        if not 0 <= self.gap < 256:
            raise ValueError(f"gap {self.gap} outside 0..255")
        return (
            (self.gap << (WORD_W + 4))
            | (int(self.pause) << (WORD_W + 3))
            | (int(self.new_tag) << (WORD_W + 2))
            | (int(self.follow) << (WORD_W + 1))
            | (int(self.more) << WORD_W)
            | (int(self.bad_parity) << (KEY_WIDTH + 3))
            | ((self.table & 7) << KEY_WIDTH)
            | (self.key & KEY_MASK)
        )


def wide_beats(key, table, bad_first=False, bad_second=False, gap=0, second_table=None,
               new_tag=False, pause=False, follow=False):
    """The two pool entries of one wide request for a 280-bit key: the first
    beat (more high) with key[279:140], then key[139:0] sent right after it,
    `gap` cycles later, on `second_table` when given, and with a tag of its
    own when new_tag. pause holds the second beat until release(). follow
    chains the first beat to the entry before it, with a tag of its own."""
    first = PoolEntry(key >> KEY_WIDTH & KEY_MASK, table, bad_first, more=True, follow=follow,
                      new_tag=follow)
    second = PoolEntry(key & KEY_MASK, table if second_table is None else second_table, bad_second,
                       follow=True, new_tag=new_tag, pause=pause, gap=gap)
    return [first, second]


@dataclass
class TcamEntry:
    """One device slot read through the backdoor."""

    slot: int
    data: int
    mask: int
    valid: bool
    parity_ok: bool

    @property
    def table(self):
        return (self.data >> KEY_WIDTH) & 7

    def matches(self, word):
        """Device match rule for a 144-bit search word."""
        return self.valid and ((word ^ self.data) & self.mask) == 0


def search_word(key, table):
    """144-bit search word {1'b0, table, key}."""
    return ((table & 7) << KEY_WIDTH) | (key & KEY_MASK)


def tcam_data_word(key, table):
    """Data word the block writes for a rule."""
    return search_word(key, table)


def tcam_mask_word(mask):
    """Mask word the block writes for a rule: reserved and table bits compared."""
    return (0xF << KEY_WIDTH) | (mask & KEY_MASK)


def wide_head_word(key, table):
    """Data word of a wide rule's head slot: {WORD_HEAD, table, key[279:140]}."""
    return (WORD_HEAD << (KEY_WIDTH + 3)) | search_word(key >> KEY_WIDTH, table)


def wide_tail_word(key, table):
    """Data word of a wide rule's tail slot: {WORD_TAIL, table, key[139:0]}."""
    return (WORD_TAIL << (KEY_WIDTH + 3)) | search_word(key, table)


def wide_mask_words(mask):
    """Mask words of a wide rule's head and tail slots."""
    return tcam_mask_word(mask >> KEY_WIDTH), tcam_mask_word(mask)
