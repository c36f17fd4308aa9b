/* Astypalea-TCAM register map and host records */

#ifndef ATC_REGS_H
#define ATC_REGS_H

#include <stdint.h>

/* Identification */
#define ATC_ID_VALUE      0x41544331u
#define ATC_VERSION_VALUE 0x00010001u

/* Register offsets */
#define ATC_ID                 0x000u
#define ATC_VERSION            0x004u
#define ATC_CTRL               0x008u
#define ATC_STATUS             0x00Cu
#define ATC_DEVICE_LATENCY     0x010u
#define ATC_GLOBAL_FAIL_ACTION 0x014u
#define ATC_TABLE_MAP          0x018u
#define ATC_CMD_BASE_LO        0x020u
#define ATC_CMD_BASE_HI        0x024u
#define ATC_CMD_LOG2_SIZE      0x028u
#define ATC_CMD_PROD           0x02Cu
#define ATC_CMD_CONS           0x030u
#define ATC_CPL_BASE_LO        0x040u
#define ATC_CPL_BASE_HI        0x044u
#define ATC_CPL_LOG2_SIZE      0x048u
#define ATC_CPL_PROD           0x04Cu
#define ATC_CPL_CONS           0x050u
#define ATC_ERR_STATUS         0x060u
#define ATC_IRQ_STATUS         0x064u
#define ATC_IRQ_ENABLE         0x068u
#define ATC_FAULT_COUNT        0x070u
#define ATC_FAULT_OVERFLOW     0x074u
#define ATC_FAULT_HEAD0        0x078u
#define ATC_FAULT_HEAD1        0x07Cu
#define ATC_FAULT_POP          0x080u

/* Region blocks, r = 0..7 */
#define ATC_REGION_COUNT              8u
#define ATC_REGION_BLOCK(r)           (0x100u + 0x20u * (uint32_t)(r))
#define ATC_REGION_CFG(r)             (ATC_REGION_BLOCK(r) + 0x00u)
#define ATC_REGION_BASE(r)            (ATC_REGION_BLOCK(r) + 0x04u)
#define ATC_REGION_SIZE(r)            (ATC_REGION_BLOCK(r) + 0x08u)
#define ATC_REGION_DEFAULT_ACTION(r)  (ATC_REGION_BLOCK(r) + 0x0Cu)
#define ATC_REGION_FAIL_ACTION(r)     (ATC_REGION_BLOCK(r) + 0x10u)
#define ATC_REGION_STATUS(r)          (ATC_REGION_BLOCK(r) + 0x14u)

/* Event counters, i = 0..23 */
#define ATC_COUNTER_COUNT  24u
#define ATC_COUNTER(i)     (0x200u + 4u * (uint32_t)(i))

/* CTRL */
#define ATC_CTRL_START_SHIFT         0
#define ATC_CTRL_START_MASK          0x00000001u
#define ATC_CTRL_CMD_ENABLE_SHIFT    1
#define ATC_CTRL_CMD_ENABLE_MASK     0x00000002u
#define ATC_CTRL_CPL_ENABLE_SHIFT    2
#define ATC_CTRL_CPL_ENABLE_MASK     0x00000004u
#define ATC_CTRL_QUIESCE_SHIFT       3
#define ATC_CTRL_QUIESCE_MASK        0x00000008u
#define ATC_CTRL_SCRUB_ENABLE_SHIFT  4
#define ATC_CTRL_SCRUB_ENABLE_MASK   0x00000010u

/* STATUS */
#define ATC_STATUS_INIT_DONE_SHIFT   0
#define ATC_STATUS_INIT_DONE_MASK    0x00000001u
#define ATC_STATUS_STARTED_SHIFT     1
#define ATC_STATUS_STARTED_MASK      0x00000002u
#define ATC_STATUS_IDLE_SHIFT        2
#define ATC_STATUS_IDLE_MASK         0x00000004u
#define ATC_STATUS_CPL_HALTED_SHIFT  3
#define ATC_STATUS_CPL_HALTED_MASK   0x00000008u
#define ATC_STATUS_INIT_ERROR_SHIFT  4
#define ATC_STATUS_INIT_ERROR_MASK   0x00000010u
#define ATC_STATUS_EXEC_BUSY_SHIFT   5
#define ATC_STATUS_EXEC_BUSY_MASK    0x00000020u

/* DEVICE_LATENCY */
#define ATC_DEVICE_LATENCY_SHIFT     0
#define ATC_DEVICE_LATENCY_MASK      0x0000000Fu
#define ATC_DEVICE_LATENCY_MIN       2u
#define ATC_DEVICE_LATENCY_MAX       12u
#define ATC_DEVICE_LATENCY_RESET     12u

/* Ring registers */
#define ATC_RING_BASE_LO_MASK        0xFFFFFFC0u
#define ATC_RING_LOG2_SIZE_SHIFT     0
#define ATC_RING_LOG2_SIZE_MASK      0x0000000Fu
#define ATC_RING_LOG2_SIZE_MIN       4u
#define ATC_RING_LOG2_SIZE_MAX       12u
#define ATC_RING_LOG2_SIZE_RESET     4u
#define ATC_RING_INDEX_SHIFT         0
#define ATC_RING_INDEX_MASK          0x00001FFFu
#define ATC_RING_ENTRY_BYTES         64u

/* ERR_STATUS (write 1 to clear) */
#define ATC_ERR_CMD_PROD_ILLEGAL_SHIFT  0
#define ATC_ERR_CMD_PROD_ILLEGAL_MASK   0x00000001u
#define ATC_ERR_CPL_CONS_ILLEGAL_SHIFT  1
#define ATC_ERR_CPL_CONS_ILLEGAL_MASK   0x00000002u
#define ATC_ERR_CPL_WRITE_ERROR_SHIFT   2
#define ATC_ERR_CPL_WRITE_ERROR_MASK    0x00000004u
#define ATC_ERR_FETCH_ERROR_SHIFT       3
#define ATC_ERR_FETCH_ERROR_MASK        0x00000008u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define ATC_IRQ_COMPLETION_SHIFT  0
#define ATC_IRQ_COMPLETION_MASK   0x00000001u
#define ATC_IRQ_FAULT_SHIFT       1
#define ATC_IRQ_FAULT_MASK        0x00000002u

/* Fault queue */
#define ATC_FAULT_DEPTH                 32u
#define ATC_FAULT_COUNT_SHIFT           0
#define ATC_FAULT_COUNT_MASK            0x0000003Fu
#define ATC_FAULT_HEAD0_CODE_SHIFT      0
#define ATC_FAULT_HEAD0_CODE_MASK       0x000000FFu
#define ATC_FAULT_HEAD0_REGION_SHIFT    8
#define ATC_FAULT_HEAD0_REGION_MASK     0x00000700u
#define ATC_FAULT_HEAD0_REGION_VALID_SHIFT 11
#define ATC_FAULT_HEAD0_REGION_VALID_MASK  0x00000800u
#define ATC_FAULT_HEAD0_SLOT_SHIFT      16
#define ATC_FAULT_HEAD0_SLOT_MASK       0x0FFF0000u

/* REGION_CFG */
#define ATC_REGION_CFG_ENABLE_SHIFT     0
#define ATC_REGION_CFG_ENABLE_MASK      0x00000001u
#define ATC_REGION_CFG_ACL_SHIFT        1
#define ATC_REGION_CFG_ACL_MASK         0x00000002u
#define ATC_REGION_CFG_WIDE_SHIFT       2
#define ATC_REGION_CFG_WIDE_MASK        0x00000004u
#define ATC_REGION_CFG_KEY_WIDTH_SHIFT  8
#define ATC_REGION_CFG_KEY_WIDTH_MASK   0x0001FF00u
#define ATC_REGION_KEY_WIDTH_MAX        140u
#define ATC_REGION_WIDE_KEY_WIDTH_MAX   280u
#define ATC_REGION_ROUTE_KEY_WIDTH_MAX  128u

/* REGION_BASE and REGION_SIZE */
#define ATC_REGION_BASE_SHIFT  0
#define ATC_REGION_BASE_MASK   0x00000FFFu
#define ATC_REGION_SIZE_SHIFT  0
#define ATC_REGION_SIZE_MASK   0x00001FFFu
#define ATC_SLOT_COUNT         4096u

/* REGION_STATUS */
#define ATC_REGION_STATUS_DEGRADED_SHIFT      0
#define ATC_REGION_STATUS_DEGRADED_MASK       0x00000001u
#define ATC_REGION_STATUS_FAIL_CLOSED_SHIFT   1
#define ATC_REGION_STATUS_FAIL_CLOSED_MASK    0x00000002u
#define ATC_REGION_STATUS_FLUSH_ACTIVE_SHIFT  2
#define ATC_REGION_STATUS_FLUSH_ACTIVE_MASK   0x00000004u
#define ATC_REGION_STATUS_BATCH_ERROR_SHIFT   3
#define ATC_REGION_STATUS_BATCH_ERROR_MASK    0x00000008u
#define ATC_REGION_STATUS_USED_SHIFT          16
#define ATC_REGION_STATUS_USED_MASK           0x1FFF0000u

/* Counter indices */
#define ATC_EV_SEARCHES             0u
#define ATC_EV_KEY_PARITY           1u
#define ATC_EV_SEARCH_DEVICE_ERROR  2u
#define ATC_EV_NO_TABLE             3u
#define ATC_EV_ACTION_ECC           4u
#define ATC_EV_FAIL_CLOSED_RESULTS  5u
#define ATC_EV_MISSING_RSP          6u
#define ATC_EV_EXTRA_RSP            7u
#define ATC_EV_WRONG_TAG            8u
#define ATC_EV_ECC_CORRECTED        9u
#define ATC_EV_ECC_UNCORRECTABLE    10u
#define ATC_EV_COMMANDS_OK          11u
#define ATC_EV_COMMANDS_REJECTED    12u
#define ATC_EV_COMMANDS_FAILED      13u
#define ATC_EV_MOVES                14u
#define ATC_EV_UPDATE_DEVICE_ERROR  15u
#define ATC_EV_SCRUB_READS          16u
#define ATC_EV_SCRUB_REPAIRS        17u
#define ATC_EV_INDEX_ILLEGAL        18u
#define ATC_EV_FETCH_ERRORS         19u
#define ATC_EV_SCRUB_MISMATCHES     20u
#define ATC_EV_SCRUB_PASSES         21u
#define ATC_EV_FRAMING              22u
#define ATC_EV_WIDE_SEARCHES        23u

/* Fault codes (FAULT_HEAD0 code field) */
#define ATC_FLT_KEY_PARITY           0x01u
#define ATC_FLT_SEARCH_DEVICE_ERROR  0x02u
#define ATC_FLT_MISSING_RSP          0x03u
#define ATC_FLT_EXTRA_RSP            0x04u
#define ATC_FLT_WRONG_TAG            0x05u
#define ATC_FLT_ECC_ACTION           0x06u
#define ATC_FLT_ECC_SHADOW           0x07u
#define ATC_FLT_ECC_HANDLE           0x08u
#define ATC_FLT_ECC_TRIE             0x09u
#define ATC_FLT_ECC_BAND             0x0Au
#define ATC_FLT_INVALIDATE_FAILED    0x0Bu
#define ATC_FLT_UPDATE_DEVICE_ERROR  0x0Cu
#define ATC_FLT_CMD_PROD_ILLEGAL     0x0Du
#define ATC_FLT_CPL_CONS_ILLEGAL     0x0Eu
#define ATC_FLT_FETCH_ERROR          0x0Fu
#define ATC_FLT_CPL_WRITE_ERROR      0x10u
#define ATC_FLT_SCRUB_REPAIR         0x11u
#define ATC_FLT_SCRUB_MISMATCH       0x12u
#define ATC_FLT_INIT_SWEEP_ERROR     0x13u
#define ATC_FLT_SCRUB_UNREADABLE     0x14u
#define ATC_FLT_FRAMING              0x15u

/* Command opcodes (descriptor word 0 bits 7:0) */
#define ATC_OPC_INSERT         0x01u
#define ATC_OPC_DELETE         0x02u
#define ATC_OPC_MODIFY_ACTION  0x03u
#define ATC_OPC_READ           0x04u
#define ATC_OPC_FLUSH_REGION   0x05u
#define ATC_OPC_FENCE          0x06u
#define ATC_OPC_EXTENSION      0x07u
#define ATC_OPC_SWAP           0x08u

/* Completion reason codes (completion word 0 bits 31:24) */
#define ATC_RSN_OK                0x00u
#define ATC_RSN_RESERVED_BITS     0x01u
#define ATC_RSN_UNKNOWN_OPCODE    0x02u
#define ATC_RSN_HANDLE_RANGE      0x03u
#define ATC_RSN_UNKNOWN_HANDLE    0x04u
#define ATC_RSN_DUPLICATE_HANDLE  0x05u
#define ATC_RSN_TABLE_INVALID     0x06u
#define ATC_RSN_PREFIX_TOO_LONG   0x07u
#define ATC_RSN_KEY_OUTSIDE_MASK  0x08u
#define ATC_RSN_MASK_NONCONTIG    0x09u
#define ATC_RSN_DUPLICATE_PREFIX  0x0Au
#define ATC_RSN_REGION_FULL       0x0Bu
#define ATC_RSN_TRIE_FULL         0x0Cu
#define ATC_RSN_REGION_DEGRADED   0x0Du
#define ATC_RSN_FETCH_ERROR       0x0Eu
#define ATC_RSN_HANDLE_REGION     0x0Fu
#define ATC_RSN_MISSING_EXTENSION  0x10u
#define ATC_RSN_ORPHAN_EXTENSION   0x11u
#define ATC_RSN_EXTENSION_MISMATCH 0x12u
#define ATC_RSN_BAD_TABLE_MAP      0x13u
#define ATC_RSN_STALE_TABLE_MAP    0x14u
#define ATC_RSN_BATCH_FAILED       0x15u
#define ATC_RSN_DEVICE_ERROR      0x20u
#define ATC_RSN_ECC_ERROR         0x21u

/* SCRUB_MISMATCH fault detail bits */
#define ATC_SCRUB_CAUSE_DATA    0x1u
#define ATC_SCRUB_CAUSE_MASK    0x2u
#define ATC_SCRUB_CAUSE_VALID   0x4u
#define ATC_SCRUB_CAUSE_PARITY  0x8u

/* SCRUB_REPAIR fault detail values */
#define ATC_REPAIR_AGREED       0u
#define ATC_REPAIR_INVALIDATED  1u
#define ATC_REPAIR_REWRITTEN    2u
#define ATC_REPAIR_FAILED       3u
#define ATC_REPAIR_SKIPPED      4u

/* ECC_SHADOW fault detail, one bit per 64-bit shadow entry word */
#define ATC_ECC_SHADOW_WORD_COUNT  6u
#define ATC_ECC_SHADOW_WORD_MASK   0x0000003Fu

/* ECC_TRIE fault detail */
#define ATC_ECC_TRIE_NODE_SHIFT    0
#define ATC_ECC_TRIE_NODE_MASK     0x00001FFFu

/* ECC_BAND fault detail fields and step values */
#define ATC_ECC_BAND_PRIORITY_SHIFT  0
#define ATC_ECC_BAND_PRIORITY_MASK   0x000000FFu
#define ATC_ECC_BAND_STEP_SHIFT      8
#define ATC_ECC_BAND_STEP_MASK       0x00000F00u
#define ATC_BAND_STEP_WALK           0u
#define ATC_BAND_STEP_WINDOW         3u
#define ATC_BAND_STEP_ADD            4u
#define ATC_BAND_STEP_REMOVE         5u
#define ATC_BAND_STEP_NEXT           8u

/* Lookup result status codes (result_status port) */
#define ATC_ST_OK            0u
#define ATC_ST_KEY_PARITY    1u
#define ATC_ST_DEVICE_ERROR  2u
#define ATC_ST_NO_TABLE      3u
#define ATC_ST_ECC           4u
#define ATC_ST_FAIL_CLOSED   5u
#define ATC_ST_FRAMING       6u

/* Key and mask words: 140 bits over three 64-bit words, the last holding bits 139:128 */
#define ATC_KEY_BITS       140u

/* Wide rules: the command entry holds key and mask bits 279:140, its EXTENSION entry bits 139:0 */
#define ATC_WIDE_KEY_BITS  280u
#define ATC_KEY_TOP_MASK   0x0000000000000FFFull

/* Command descriptor, 64 bytes, little-endian words */
#define ATC_DESC_OPCODE_SHIFT    0
#define ATC_DESC_OPCODE_MASK     0x00000000000000FFull
#define ATC_DESC_TABLE_SHIFT     8
#define ATC_DESC_TABLE_MASK      0x000000000000FF00ull
#define ATC_DESC_HANDLE_SHIFT    16
#define ATC_DESC_HANDLE_MASK     0x00000000FFFF0000ull
#define ATC_DESC_PRIORITY_SHIFT  32
#define ATC_DESC_PRIORITY_MASK   0x000000FF00000000ull
#define ATC_DESC_ACTION_SHIFT    0
#define ATC_DESC_ACTION_MASK     0x00000000FFFFFFFFull

typedef struct {
  uint64_t word0;  /* opcode, table, handle, priority */
  uint64_t action; /* bits 31:0 */
  uint64_t key[3];
  uint64_t mask[3];
} atc_desc_t;

/* Completion record, 64 bytes, little-endian words */
#define ATC_CPL_INDEX_SHIFT     0
#define ATC_CPL_INDEX_MASK      0x000000000000FFFFull
#define ATC_CPL_OPCODE_SHIFT    16
#define ATC_CPL_OPCODE_MASK     0x0000000000FF0000ull
#define ATC_CPL_REASON_SHIFT    24
#define ATC_CPL_REASON_MASK     0x00000000FF000000ull
#define ATC_CPL_HANDLE_SHIFT    32
#define ATC_CPL_HANDLE_MASK     0x0000FFFF00000000ull
#define ATC_CPL_SLOT_SHIFT      48
#define ATC_CPL_SLOT_MASK       0xFFFF000000000000ull
#define ATC_CPL_MOVES_SHIFT     0
#define ATC_CPL_MOVES_MASK      0x000000000000FFFFull
#define ATC_CPL_PRIORITY_SHIFT  16
#define ATC_CPL_PRIORITY_MASK   0x0000000000FF0000ull
#define ATC_CPL_ACTION_SHIFT    32
#define ATC_CPL_ACTION_MASK     0xFFFFFFFF00000000ull

typedef struct {
  uint64_t word0; /* index, opcode, reason, handle, slot */
  uint64_t word1; /* moves, priority, action */
  uint64_t key[3];
  uint64_t mask[3];
} atc_cpl_t;

/* TABLE_MAP and the maps of a SWAP: 3 bits per lookup table t, naming its region */
#define ATC_TABLE_MAP_ENTRY_BITS     3u
#define ATC_TABLE_MAP_ENTRY_MASK     0x7u
#define ATC_TABLE_MAP_SHIFT(t)       (3u * (uint32_t)(t))
#define ATC_TABLE_MAP_IDENTITY       0x00FAC688u

/* SWAP descriptor, second 64-bit word: new map in bits 23:0, commit set (one bit per table) in
   bits 31:24, expected map in bits 55:32; every other descriptor bit is reserved */
#define ATC_SWAP_NEW_MAP_SHIFT       0
#define ATC_SWAP_COMMIT_SHIFT        24
#define ATC_SWAP_EXPECTED_MAP_SHIFT  32

#endif /* ATC_REGS_H */
