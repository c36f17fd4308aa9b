// Region registers, table map and interlocks

module atc_csr_region
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 write_commit,
    input  logic            [ AXIL_ADDR_W-1:2]                   write_addr,
    input  logic            [ AXIL_DATA_W-1:0]                   write_data,
    output logic                                                 write_error,
    input  logic            [ AXIL_ADDR_W-1:2]                   read_addr,
    output logic            [ AXIL_DATA_W-1:0]                   read_data,
    input  logic            [REGION_COUNT-1:0][RING_INDEX_W-1:0] used_count,
    input  logic                                                 exec_busy,
    input  logic            [    REGION_W-1:0]                   exec_region,
    input  logic                                                 exec_swap,
    input  logic                                                 exec_repair,
    input  logic                                                 stray_lost,
    input  logic                                                 startup_active,
    input  logic            [REGION_COUNT-1:0]                   flush,
    input  logic            [REGION_COUNT-1:0]                   degrade_request,
    input  logic            [REGION_COUNT-1:0]                   fail_close_request,
    input  logic            [REGION_COUNT-1:0]                   recover_request,
    input  logic                                                 swap_commit,
    input  atc_table_map_t                                       swap_table_map,
    input  logic            [REGION_COUNT-1:0]                   batch_set,
    input  logic            [REGION_COUNT-1:0]                   batch_clear,
    output atc_region_cfg_t [REGION_COUNT-1:0]                   cfg,
    output logic            [REGION_COUNT-1:0]                   degraded,
    output logic            [REGION_COUNT-1:0]                   fail_closed,
    output atc_table_map_t                                       table_map,
    output logic            [REGION_COUNT-1:0]                   batch_error
);

  localparam int USED_W = RING_INDEX_W;
  localparam int BASE_W = 12;
  localparam int SIZE_W = 13;
  localparam int REG_SEL_LSB = 2;
  localparam int REG_SEL_W = 3;
  localparam int CFG_ENABLE = 0;
  localparam int CFG_ACL = 1;
  localparam int CFG_WIDE = 2;
  localparam int CFG_KEY_WIDTH_LSB = 8;
  localparam int STATUS_DEGRADED = 0;
  localparam int STATUS_FAIL_CLOSED = 1;
  localparam int STATUS_FLUSH_ACTIVE = 2;
  localparam int STATUS_BATCH_ERROR = REGION_STATUS_BATCH_ERROR;
  localparam int STATUS_USED_LSB = 16;
  localparam int TABLE_MAP_W = $bits(atc_table_map_t);
  localparam logic [SIZE_W-1:0] SLOT_LIMIT = SIZE_W'(SLOT_COUNT);
  localparam logic [KEY_WIDTH_W-1:0] KEY_WIDTH_LIMIT = KEY_WIDTH_W'(KEY_WIDTH);
  localparam logic [KEY_WIDTH_W-1:0] WIDE_KEY_LIMIT = KEY_WIDTH_W'(WIDE_KEY_WIDTH);
  localparam logic [KEY_WIDTH_W-1:0] ROUTE_KEY_LIMIT = KEY_WIDTH_W'(ROUTE_KEY_MAX);

  // Register selectors inside a region block
  localparam logic [REG_SEL_W-1:0] SEL_CFG = REG_SEL_W'(CSR_REGION_CFG >> 2);
  localparam logic [REG_SEL_W-1:0] SEL_BASE = REG_SEL_W'(CSR_REGION_BASE >> 2);
  localparam logic [REG_SEL_W-1:0] SEL_SIZE = REG_SEL_W'(CSR_REGION_SIZE >> 2);
  localparam logic [REG_SEL_W-1:0] SEL_DEFAULT = REG_SEL_W'(CSR_REGION_DEFAULT_ACTION >> 2);
  localparam logic [REG_SEL_W-1:0] SEL_FAIL = REG_SEL_W'(CSR_REGION_FAIL_ACTION >> 2);
  localparam logic [REG_SEL_W-1:0] SEL_STATUS = REG_SEL_W'(CSR_REGION_STATUS >> 2);

  // Region block address fields
  localparam int REGION_LSB = $clog2(int'(CSR_REGION_STRIDE));
  localparam int BLOCK_LSB = REGION_LSB + REGION_W;

  atc_region_cfg_t [REGION_COUNT-1:0]           region_q;
  logic            [REGION_COUNT-1:0][SIZE_W:0] region_end;

  // Write decode
  logic                                         write_in_block;
  logic            [    REGION_W-1:0]           write_region;
  logic            [   REG_SEL_W-1:0]           write_sel;
  logic                                         target_enable;
  logic                                         target_acl;
  logic                                         target_wide;
  logic            [ KEY_WIDTH_W-1:0]           target_key_width;
  logic            [      BASE_W-1:0]           target_base;
  logic            [      SIZE_W-1:0]           target_size;
  logic                                         new_enable;
  logic                                         new_acl;
  logic                                         new_wide;
  logic            [ KEY_WIDTH_W-1:0]           new_key_width;
  logic            [ KEY_WIDTH_W-1:0]           width_limit;
  logic                                         wide_legal;
  logic                                         shape_changed;
  logic                                         overlap;
  logic                                         enable_legal;
  logic                                         disable_legal;
  logic                                         cfg_error;
  logic                                         cfg_apply;
  logic                                         range_locked;

  // Batch-error events
  logic            [REGION_COUNT-1:0]           region_moved;
  logic            [REGION_COUNT-1:0]           batch_set_any;
  logic            [REGION_COUNT-1:0]           batch_clear_any;

  // Read decode
  logic                                         read_table_map;
  logic                                         read_in_block;
  logic            [    REGION_W-1:0]           read_region;
  logic            [   REG_SEL_W-1:0]           read_sel;
  atc_region_cfg_t                              read_target;

  // Split the write address
  assign write_in_block = write_addr[AXIL_ADDR_W-1:BLOCK_LSB] ==
      CSR_REGION_BASE_ADDR[AXIL_ADDR_W-1:BLOCK_LSB];
  assign write_region = write_addr[REGION_LSB+:REGION_W];
  assign write_sel = write_addr[REG_SEL_LSB+:REG_SEL_W];
  assign target_enable = region_q[write_region].enable;
  assign target_acl = region_q[write_region].acl;
  assign target_wide = region_q[write_region].wide;
  assign target_key_width = region_q[write_region].key_width;
  assign target_base = region_q[write_region].base;
  assign target_size = region_q[write_region].size;
  assign new_enable = write_data[CFG_ENABLE];
  assign new_acl = write_data[CFG_ACL];
  assign new_wide = write_data[CFG_WIDE];
  assign new_key_width = write_data[CFG_KEY_WIDTH_LSB+:KEY_WIDTH_W];

  // Compute each region end once
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      region_end[r] = {1'b0, SIZE_W'(region_q[r].base)} + {1'b0, region_q[r].size};
    end
  end

  // Compare the target range against the other enabled regions
  always_comb begin
    overlap = 1'b0;
    for (int r = 0; r < REGION_COUNT; r++) begin
      if (REGION_W'(r) != write_region && region_q[r].enable &&
          ({1'b0, SIZE_W'(target_base)} < region_end[r]) &&
          ({1'b0, SIZE_W'(region_q[r].base)} < region_end[write_region])) begin
        overlap = 1'b1;
      end
    end
  end

  // Pick the key width limit of the region type
  always_comb begin
    if (!new_acl) begin
      width_limit = ROUTE_KEY_LIMIT;
    end else if (new_wide) begin
      width_limit = WIDE_KEY_LIMIT;
    end else begin
      width_limit = KEY_WIDTH_LIMIT;
    end
  end

  // Allow a wide region only as ACL on whole aligned pairs
  assign wide_legal = !new_wide || (new_acl && !target_base[0] && !target_size[0]);

  // Judge a configuration write
  assign shape_changed = (new_acl != target_acl) || (new_wide != target_wide) ||
      (new_key_width != target_key_width);

  // A scrub repair takes its slot's region from these registers when it starts, and the free map
  // counts its hold or release in the region that holds the slot at the end. Refuse every enable
  // and disable in between, so the two always name the same region. The start-up sweep's kept
  // slots are counted in the region that holds them, so refuse both during start-up as well.
  // Refuse every enable once a kept slot found the stray list full, since no region's USED could
  // count that slot.
  assign enable_legal = (target_size != '0) && (region_end[write_region] <= {1'b0, SLOT_LIMIT}) &&
      (new_key_width != '0) && (new_key_width <= width_limit) && wide_legal && !overlap &&
      !exec_repair && !startup_active && !stray_lost;
  assign disable_legal = (used_count[write_region] == '0) &&
      !(exec_busy && exec_region == write_region) && !exec_swap && !exec_repair &&
      !startup_active;

  always_comb begin
    cfg_error = 1'b0;
    if (target_enable) begin
      cfg_error = shape_changed || (!new_enable && !disable_legal);
    end else if (new_enable) begin
      cfg_error = !enable_legal;
    end
  end

  assign cfg_apply = write_commit && write_in_block && write_sel == SEL_CFG && !cfg_error;
  assign range_locked = target_enable && (write_sel == SEL_BASE || write_sel == SEL_SIZE);
  assign write_error = write_commit && write_in_block &&
      ((write_sel == SEL_CFG && cfg_error) || range_locked);

  // Update the region registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_q <= '0;
    end else if (write_commit && write_in_block) begin
      unique case (write_sel)
        SEL_CFG: begin
          if (cfg_apply) begin
            region_q[write_region].enable <= new_enable;
            region_q[write_region].acl <= new_acl;
            region_q[write_region].wide <= new_wide;
            region_q[write_region].key_width <= new_key_width;
          end
        end
        SEL_BASE: begin
          if (!target_enable) begin
            region_q[write_region].base <= write_data[BASE_W-1:0];
          end
        end
        SEL_SIZE: begin
          if (!target_enable) begin
            region_q[write_region].size <= write_data[SIZE_W-1:0];
          end
        end
        SEL_DEFAULT: region_q[write_region].default_action <= write_data;
        SEL_FAIL: region_q[write_region].fail_action <= write_data;
        default: ;
      endcase
    end
  end

  // Keep degraded and fail-closed until recovered, a new request winning
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      degraded <= '0;
      fail_closed <= '0;
    end else begin
      degraded <= degrade_request | (degraded & ~recover_request);
      fail_closed <= fail_close_request | (fail_closed & ~recover_request);
    end
  end

  // Load the whole table map at a commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_map <= TABLE_MAP_IDENTITY;
    end else if (swap_commit) begin
      table_map <= swap_table_map;
    end
  end

  // Find the regions whose table the commit changes
  always_comb begin
    region_moved = '0;
    for (int t = 0; t < REGION_COUNT; t++) begin
      if (swap_table_map[t] != table_map[t]) begin
        region_moved[table_map[t]] = 1'b1;
      end
    end
  end

  // Keep each batch-error flag until cleared, a set winning
  assign batch_set_any   = batch_set | degrade_request;
  assign batch_clear_any = batch_clear | (swap_commit ? region_moved : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_error <= '0;
    end else begin
      batch_error <= batch_set_any | (batch_error & ~batch_clear_any);
    end
  end

  assign cfg = region_q;

  // Read the table map or a region register
  assign read_table_map = read_addr == CSR_TABLE_MAP[AXIL_ADDR_W-1:2];
  assign read_in_block = read_addr[AXIL_ADDR_W-1:BLOCK_LSB] ==
      CSR_REGION_BASE_ADDR[AXIL_ADDR_W-1:BLOCK_LSB];
  assign read_region = read_addr[REGION_LSB+:REGION_W];
  assign read_sel = read_addr[REG_SEL_LSB+:REG_SEL_W];
  assign read_target = region_q[read_region];

  always_comb begin
    read_data = '0;
    if (read_table_map) begin
      read_data[TABLE_MAP_W-1:0] = table_map;
    end
    if (read_in_block) begin
      unique case (read_sel)
        SEL_CFG: begin
          read_data[CFG_ENABLE] = read_target.enable;
          read_data[CFG_ACL] = read_target.acl;
          read_data[CFG_WIDE] = read_target.wide;
          read_data[CFG_KEY_WIDTH_LSB+:KEY_WIDTH_W] = read_target.key_width;
        end
        SEL_BASE: read_data[BASE_W-1:0] = read_target.base;
        SEL_SIZE: read_data[SIZE_W-1:0] = read_target.size;
        SEL_DEFAULT: read_data = read_target.default_action;
        SEL_FAIL: read_data = read_target.fail_action;
        SEL_STATUS: begin
          read_data[STATUS_DEGRADED] = degraded[read_region];
          read_data[STATUS_FAIL_CLOSED] = fail_closed[read_region];
          read_data[STATUS_FLUSH_ACTIVE] = flush[read_region];
          read_data[STATUS_BATCH_ERROR] = batch_error[read_region];
          read_data[STATUS_USED_LSB+:USED_W] = used_count[read_region];
        end
        default: ;
      endcase
    end
  end

endmodule
