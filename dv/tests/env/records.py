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

COUNTER_COUNT = 22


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


class TcamOp(IntEnum):
    SEARCH = 0
    WRITE_DATA = 1
    WRITE_MASK_VALID = 2
    READ = 3
    INVALIDATE = 4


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
    """One lookup request in the driver's key pool.

    bad_parity sends the request with its parity bit inverted.
    """

    key: int
    table: int
    bad_parity: bool = False

    def image(self):
        """144-bit pool word {bad, table, key} as the driver loads it."""
        return (
            (int(self.bad_parity) << (KEY_WIDTH + 3))
            | ((self.table & 7) << KEY_WIDTH)
            | (self.key & KEY_MASK)
        )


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
