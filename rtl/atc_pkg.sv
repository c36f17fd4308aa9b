// Shared definitions

package atc_pkg;

  // Sizes
  localparam int SLOT_COUNT = 4096;
  localparam int KEY_WIDTH = 140;
  localparam int WIDE_KEY_WIDTH = 2 * KEY_WIDTH;
  localparam int TABLE_W = 3;
  localparam int SLOT_PERIOD = 16;
  localparam int DEVICE_LATENCY_MAX = 12;
  localparam int DEVICE_LATENCY_MIN = 2;
  localparam int LATENCY_W = 4;
  localparam int TCAM_TAG_W = 5;
  localparam int TCAM_OP_W = 3;
  localparam int ACTION_W = 32;
  localparam int HANDLE_COUNT = 4096;
  localparam int HANDLE_W = 12;
  localparam int HANDLE_FIELD_W = 16;
  localparam int PRIORITY_W = 8;
  localparam int PRIORITY_COUNT = 256;
  localparam int REGION_COUNT = 8;
  localparam int REGION_W = 3;
  localparam int NODE_COUNT = 8192;
  localparam int NODE_W = 13;
  localparam int ROUTE_KEY_MAX = 128;
  localparam int KEY_WIDTH_W = 9;
  localparam int MOVE_MAX = 256;
  localparam int MOVE_COUNT_W = 9;
  localparam int FAULT_DEPTH = 32;
  localparam int QUARANTINE_CYCLES = 4;
  localparam int QUARANTINE_DEPTH = 8;
  localparam int INVALIDATE_ATTEMPTS = 4;
  localparam int SWEEP_PASSES = 4;
  localparam int LOOKUP_EXTRA = 4;
  localparam int LOOKUP_LATENCY_MAX = DEVICE_LATENCY_MAX + 6;
  localparam int RING_INDEX_W = 13;
  localparam int RING_LOG2_MIN = 4;
  localparam int RING_LOG2_MAX = 12;
  localparam int CMD_INDEX_W = 16;
  localparam int FETCH_DEPTH = 4;
  localparam int DESC_W = 512;
  localparam int DESC_BEATS = 8;
  localparam int TAG_W = 16;
  localparam int STATUS_W = 3;
  localparam int REASON_W = 8;
  localparam int OPCODE_W = 8;
  localparam int FAULT_CODE_W = 8;
  localparam int FAULT_DETAIL_W = 32;
  localparam int EVENT_COUNT = 24;
  localparam int SCRUB_CREDIT_MAX = 4;
  localparam int SCRUB_CREDIT_PERIODS = 4;

  // TCAM word layout
  localparam int WORD_RESERVED_BIT = KEY_WIDTH + TABLE_W;
  localparam int WORD_W = KEY_WIDTH + TABLE_W + 1;

  // AXI
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_DATA_W = 64;
  localparam int AXI_ID_W = 1;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_8B = 3'd3;
  localparam logic [7:0] AXI_LEN_DESC = 8'd7;

  // TCAM device ops
  typedef enum logic [TCAM_OP_W-1:0] {
    TCAM_SEARCH           = 3'd0,
    TCAM_WRITE_DATA       = 3'd1,
    TCAM_WRITE_MASK_VALID = 3'd2,
    TCAM_READ             = 3'd3,
    TCAM_INVALIDATE       = 3'd4,
    TCAM_LOAD_KEY         = 3'd5,
    TCAM_SEARCH_WIDE      = 3'd6
  } atc_tcam_op_e;

  // Reserved word bit: low in a narrow entry and a wide head, high in a wide tail
  localparam logic WORD_HEAD = 1'b0;
  localparam logic WORD_TAIL = 1'b1;

  localparam logic WORD_SEL_DATA = 1'b0;
  localparam logic WORD_SEL_MASK = 1'b1;

  // Host command opcodes
  typedef enum logic [OPCODE_W-1:0] {
    OPC_NONE          = 8'h00,
    OPC_INSERT        = 8'h01,
    OPC_DELETE        = 8'h02,
    OPC_MODIFY_ACTION = 8'h03,
    OPC_READ          = 8'h04,
    OPC_FLUSH_REGION  = 8'h05,
    OPC_FENCE         = 8'h06,
    OPC_EXTENSION     = 8'h07,
    OPC_SWAP          = 8'h08
  } atc_opcode_e;

  // Completion reason codes
  typedef enum logic [REASON_W-1:0] {
    RSN_OK                 = 8'h00,
    RSN_RESERVED_BITS      = 8'h01,
    RSN_UNKNOWN_OPCODE     = 8'h02,
    RSN_HANDLE_RANGE       = 8'h03,
    RSN_UNKNOWN_HANDLE     = 8'h04,
    RSN_DUPLICATE_HANDLE   = 8'h05,
    RSN_TABLE_INVALID      = 8'h06,
    RSN_PREFIX_TOO_LONG    = 8'h07,
    RSN_KEY_OUTSIDE_MASK   = 8'h08,
    RSN_MASK_NONCONTIG     = 8'h09,
    RSN_DUPLICATE_PREFIX   = 8'h0A,
    RSN_REGION_FULL        = 8'h0B,
    RSN_TRIE_FULL          = 8'h0C,
    RSN_REGION_DEGRADED    = 8'h0D,
    RSN_FETCH_ERROR        = 8'h0E,
    RSN_HANDLE_REGION      = 8'h0F,
    RSN_MISSING_EXTENSION  = 8'h10,
    RSN_ORPHAN_EXTENSION   = 8'h11,
    RSN_EXTENSION_MISMATCH = 8'h12,
    RSN_BAD_TABLE_MAP      = 8'h13,
    RSN_STALE_TABLE_MAP    = 8'h14,
    RSN_BATCH_FAILED       = 8'h15,
    RSN_DEVICE_ERROR       = 8'h20,
    RSN_ECC_ERROR          = 8'h21
  } atc_reason_e;

  // Lookup result status
  typedef enum logic [STATUS_W-1:0] {
    ST_OK           = 3'd0,
    ST_KEY_PARITY   = 3'd1,
    ST_DEVICE_ERROR = 3'd2,
    ST_NO_TABLE     = 3'd3,
    ST_ECC          = 3'd4,
    ST_FAIL_CLOSED  = 3'd5,
    ST_FRAMING      = 3'd6
  } atc_status_e;

  // Fault record codes
  typedef enum logic [FAULT_CODE_W-1:0] {
    FLT_NONE                = 8'h00,
    FLT_KEY_PARITY          = 8'h01,
    FLT_SEARCH_DEVICE_ERROR = 8'h02,
    FLT_MISSING_RSP         = 8'h03,
    FLT_EXTRA_RSP           = 8'h04,
    FLT_WRONG_TAG           = 8'h05,
    FLT_ECC_ACTION          = 8'h06,
    FLT_ECC_SHADOW          = 8'h07,
    FLT_ECC_HANDLE          = 8'h08,
    FLT_ECC_TRIE            = 8'h09,
    FLT_ECC_BAND            = 8'h0A,
    FLT_INVALIDATE_FAILED   = 8'h0B,
    FLT_UPDATE_DEVICE_ERROR = 8'h0C,
    FLT_CMD_PROD_ILLEGAL    = 8'h0D,
    FLT_CPL_CONS_ILLEGAL    = 8'h0E,
    FLT_FETCH_ERROR         = 8'h0F,
    FLT_CPL_WRITE_ERROR     = 8'h10,
    FLT_SCRUB_REPAIR        = 8'h11,
    FLT_SCRUB_MISMATCH      = 8'h12,
    FLT_INIT_SWEEP_ERROR    = 8'h13,
    FLT_SCRUB_UNREADABLE    = 8'h14,
    FLT_FRAMING             = 8'h15
  } atc_fault_code_e;

  // Event counter ids and the units that strobe them; a counter adds one for
  // every unit that strobes its event in a cycle
  typedef enum int {
    EV_SEARCHES            = 0,   // atc_lkp
    EV_KEY_PARITY          = 1,   // atc_lkp
    EV_SEARCH_DEVICE_ERROR = 2,   // atc_lkp
    EV_NO_TABLE            = 3,   // atc_lkp
    EV_ACTION_ECC          = 4,   // atc_lkp
    EV_FAIL_CLOSED_RESULTS = 5,   // atc_lkp
    EV_MISSING_RSP         = 6,   // atc_arb
    EV_EXTRA_RSP           = 7,   // atc_arb
    EV_WRONG_TAG           = 8,   // atc_arb
    EV_ECC_CORRECTED       = 9,   // atc_shadow, atc_trie, atc_free
    EV_ECC_UNCORRECTABLE   = 10,  // atc_shadow, atc_trie, atc_free
    EV_COMMANDS_OK         = 11,  // atc_shuf
    EV_COMMANDS_REJECTED   = 12,  // atc_shuf
    EV_COMMANDS_FAILED     = 13,  // atc_shuf
    EV_MOVES               = 14,  // atc_shuf
    EV_UPDATE_DEVICE_ERROR = 15,  // atc_shuf
    EV_SCRUB_READS         = 16,  // atc_scrub
    EV_SCRUB_REPAIRS       = 17,  // atc_scrub
    EV_INDEX_ILLEGAL       = 18,  // atc_csr
    EV_FETCH_ERRORS        = 19,  // atc_cmdq
    EV_SCRUB_MISMATCHES    = 20,  // atc_scrub
    EV_SCRUB_PASSES        = 21,  // atc_scrub
    EV_FRAMING             = 22,  // atc_lkp
    EV_WIDE_SEARCHES       = 23   // atc_lkp
  } atc_event_e;

  // Trie operations
  typedef enum logic [2:0] {
    TRIE_WALK     = 3'd0,
    TRIE_INSERT   = 3'd1,
    TRIE_DELETE   = 3'd2,
    TRIE_SET_SLOT = 3'd3,
    TRIE_MAX_DESC = 3'd4,
    TRIE_FLUSH    = 3'd5
  } atc_trie_op_e;

  // Free-map operations
  typedef enum logic [3:0] {
    FREE_FIND        = 4'd0,
    FREE_ALLOC       = 4'd1,
    FREE_RELEASE     = 4'd2,
    FREE_BAND_WINDOW = 4'd3,
    FREE_BAND_ADD    = 4'd4,
    FREE_BAND_REMOVE = 4'd5,
    FREE_FLUSH_SLOT  = 4'd6,
    FREE_FLUSH_BANDS = 4'd7,
    FREE_BAND_NEXT   = 4'd8,
    FREE_HOLD        = 4'd9
  } atc_free_op_e;

  // Slots kept as used after a failed INVALIDATE while no enabled region held them
  localparam int STRAY_MAX = 8;

  // Protected RAMs of the ECC walk
  localparam int WALK_ROW_W = 13;

  typedef enum logic [2:0] {
    WALK_SHADOW = 3'd0,
    WALK_ACTION = 3'd1,
    WALK_HANDLE = 3'd2,
    WALK_TRIE   = 3'd3,
    WALK_BAND   = 3'd4
  } atc_walk_ram_e;

  // Scrub mismatch causes, one bit each
  localparam int SCRUB_CAUSE_W = 4;
  localparam int CAUSE_DATA = 0;
  localparam int CAUSE_MASK = 1;
  localparam int CAUSE_VALID = 2;
  localparam int CAUSE_PARITY = 3;

  // Outcome of a scrub repair
  typedef enum logic [2:0] {
    REPAIR_AGREED      = 3'd0,
    REPAIR_INVALIDATED = 3'd1,
    REPAIR_REWRITTEN   = 3'd2,
    REPAIR_FAILED      = 3'd3,
    REPAIR_SKIPPED     = 3'd4
  } atc_repair_e;

  // Region configuration, one per table id
  typedef struct packed {
    logic                   enable;
    logic                   acl;
    logic                   wide;
    logic [KEY_WIDTH_W-1:0] key_width;
    logic [11:0]            base;
    logic [12:0]            size;
    logic [ACTION_W-1:0]    default_action;
    logic [ACTION_W-1:0]    fail_action;
  } atc_region_cfg_t;

  // Table map: entry t names the region that lookup table t searches
  typedef logic [REGION_COUNT-1:0][REGION_W-1:0] atc_table_map_t;

  localparam atc_table_map_t TABLE_MAP_IDENTITY = {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};

  // SWAP descriptor fields: the new map and commit set in the action word, the expected map in
  // the low bits of the word's reserved half
  localparam int SWAP_MAP_W = REGION_COUNT * REGION_W;
  localparam int SWAP_NEW_MAP_LSB = 0;
  localparam int SWAP_COMMIT_LSB = 24;
  localparam int SWAP_EXPECTED_MAP_LSB = 0;
  localparam int SWAP_ACTION_RESERVED_LSB = 24;

  // Fault record
  typedef struct packed {
    atc_fault_code_e           code;
    logic [REGION_W-1:0]       region;
    logic                      region_valid;
    logic [11:0]               slot;
    logic [FAULT_DETAIL_W-1:0] detail;
  } atc_fault_t;

  // Host descriptor, decoded view of the 64-byte record
  typedef struct packed {
    logic [63:12]          mask_reserved;
    logic [KEY_WIDTH-1:0]  mask;
    logic [63:12]          key_reserved;
    logic [KEY_WIDTH-1:0]  key;
    logic [31:0]           action_reserved;
    logic [ACTION_W-1:0]   action;
    logic [63:40]          word0_reserved;
    logic [PRIORITY_W-1:0] rule_priority;
    logic [15:0]           handle;
    logic [7:0]            table_id;
    logic [OPCODE_W-1:0]   opcode;
  } atc_desc_t;

  // Completion record
  typedef struct packed {
    logic [CMD_INDEX_W-1:0] index;
    logic [OPCODE_W-1:0]    opcode;
    logic [REASON_W-1:0]    reason;
    logic [15:0]            handle;
    logic [15:0]            slot;
    logic [15:0]            moves;
    logic [PRIORITY_W-1:0]  rule_priority;
    logic [ACTION_W-1:0]    action;
    logic [KEY_WIDTH-1:0]   key;
    logic [KEY_WIDTH-1:0]   mask;
  } atc_cpl_t;

  // Completion record to its 64-byte memory image
  function automatic logic [DESC_W-1:0] atc_cpl_pack(atc_cpl_t cpl);
    logic [DESC_W-1:0] image;
    image = '0;
    image[15:0] = cpl.index;
    image[23:16] = cpl.opcode;
    image[31:24] = cpl.reason;
    image[47:32] = cpl.handle;
    image[63:48] = cpl.slot;
    image[64+:16] = cpl.moves;
    image[64+16+:PRIORITY_W] = cpl.rule_priority;
    image[64+32+:ACTION_W] = cpl.action;
    image[128+:KEY_WIDTH] = cpl.key;
    image[320+:KEY_WIDTH] = cpl.mask;
    return image;
  endfunction

  // CSR byte addresses
  localparam logic [11:0] CSR_ID = 12'h000;
  localparam logic [11:0] CSR_VERSION = 12'h004;
  localparam logic [11:0] CSR_CTRL = 12'h008;
  localparam logic [11:0] CSR_STATUS = 12'h00C;
  localparam logic [11:0] CSR_DEVICE_LATENCY = 12'h010;
  localparam logic [11:0] CSR_GLOBAL_FAIL_ACTION = 12'h014;
  localparam logic [11:0] CSR_TABLE_MAP = 12'h018;
  localparam logic [11:0] CSR_CMD_BASE_LO = 12'h020;
  localparam logic [11:0] CSR_CMD_BASE_HI = 12'h024;
  localparam logic [11:0] CSR_CMD_LOG2_SIZE = 12'h028;
  localparam logic [11:0] CSR_CMD_PROD = 12'h02C;
  localparam logic [11:0] CSR_CMD_CONS = 12'h030;
  localparam logic [11:0] CSR_CPL_BASE_LO = 12'h040;
  localparam logic [11:0] CSR_CPL_BASE_HI = 12'h044;
  localparam logic [11:0] CSR_CPL_LOG2_SIZE = 12'h048;
  localparam logic [11:0] CSR_CPL_PROD = 12'h04C;
  localparam logic [11:0] CSR_CPL_CONS = 12'h050;
  localparam logic [11:0] CSR_ERR_STATUS = 12'h060;
  localparam logic [11:0] CSR_IRQ_STATUS = 12'h064;
  localparam logic [11:0] CSR_IRQ_ENABLE = 12'h068;
  localparam logic [11:0] CSR_FAULT_COUNT = 12'h070;
  localparam logic [11:0] CSR_FAULT_OVERFLOW = 12'h074;
  localparam logic [11:0] CSR_FAULT_HEAD0 = 12'h078;
  localparam logic [11:0] CSR_FAULT_HEAD1 = 12'h07C;
  localparam logic [11:0] CSR_FAULT_POP = 12'h080;
  localparam logic [11:0] CSR_REGION_BASE_ADDR = 12'h100;
  localparam logic [11:0] CSR_REGION_STRIDE = 12'h020;
  localparam logic [11:0] CSR_REGION_CFG = 12'h000;
  localparam logic [11:0] CSR_REGION_BASE = 12'h004;
  localparam logic [11:0] CSR_REGION_SIZE = 12'h008;
  localparam logic [11:0] CSR_REGION_DEFAULT_ACTION = 12'h00C;
  localparam logic [11:0] CSR_REGION_FAIL_ACTION = 12'h010;
  localparam logic [11:0] CSR_REGION_STATUS = 12'h014;
  localparam logic [11:0] CSR_COUNTER_BASE = 12'h200;

  localparam logic [31:0] ATC_ID_VALUE = 32'h4154_4331;
  localparam logic [31:0] ATC_VERSION_VALUE = 32'h0001_0001;

  // CTRL, STATUS, ERR_STATUS and IRQ bits
  localparam int CTRL_START = 0;
  localparam int CTRL_CMD_ENABLE = 1;
  localparam int CTRL_CPL_ENABLE = 2;
  localparam int CTRL_QUIESCE = 3;
  localparam int CTRL_SCRUB_ENABLE = 4;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_STARTED = 1;
  localparam int STATUS_IDLE = 2;
  localparam int STATUS_CPL_HALTED = 3;
  localparam int STATUS_INIT_ERROR = 4;
  localparam int STATUS_EXEC_BUSY = 5;
  localparam int ERR_CMD_PROD_ILLEGAL = 0;
  localparam int ERR_CPL_CONS_ILLEGAL = 1;
  localparam int ERR_CPL_WRITE_ERROR = 2;
  localparam int ERR_FETCH_ERROR = 3;
  localparam int REGION_STATUS_DEGRADED = 0;
  localparam int REGION_STATUS_FAIL_CLOSED = 1;
  localparam int REGION_STATUS_FLUSH_ACTIVE = 2;
  localparam int REGION_STATUS_BATCH_ERROR = 3;
  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_FAULT = 1;

  // Check bits of a SECDED code over data_w bits, without the overall parity bit
  function automatic int atc_secded_check_w(int data_w);
    int check_w;
    check_w = 1;
    while ((1 << check_w) < data_w + check_w + 1) check_w++;
    return check_w;
  endfunction

  // Every region named exactly once
  function automatic logic atc_map_is_permutation(atc_table_map_t map);
    logic [REGION_COUNT-1:0] seen;
    seen = '0;
    for (int entry = 0; entry < REGION_COUNT; entry++) begin
      seen[map[entry]] = 1'b1;
    end
    return &seen;
  endfunction

  // Even parity of a search request
  function automatic logic atc_key_parity_ok(logic [KEY_WIDTH-1:0] key,
                                             logic [TABLE_W-1:0] table_id, logic parity);
    return ~(^{key, table_id, parity});
  endfunction

endpackage
