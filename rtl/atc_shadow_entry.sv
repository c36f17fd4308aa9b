// Shadow entry store

module atc_shadow_entry
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH = atc_pkg::KEY_WIDTH,
    localparam int SLOT_W = $clog2(SLOT_COUNT),
    localparam int ENTRY_W     = 1 + REGION_W + HANDLE_W + PRIORITY_W + NODE_W + ACTION_W + 2 * KEY_WIDTH + 1,
    localparam int WORD_DATA_W = 64,
    localparam int WORD_CODE_W = WORD_DATA_W + atc_secded_check_w(WORD_DATA_W) + 1,
    localparam int WORD_COUNT = (ENTRY_W + WORD_DATA_W - 1) / WORD_DATA_W,
    localparam int ROW_W = WORD_COUNT * WORD_DATA_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 init_done,
    input  logic                                 hold,
    input  logic                                 sweep_write,
    input  logic                [    SLOT_W-1:0] sweep_slot,
           atc_shadow_if.server                  check_port,
           atc_shadow_if.server                  shuf_port,
           atc_shadow_if.server                  scrub_port,
    input  logic                                 maint_req,
    input  logic                                 maint_write,
    input  logic                [    SLOT_W-1:0] maint_slot,
    input  logic                [     ROW_W-1:0] maint_wdata,
    output logic                [     ROW_W-1:0] read_row,
    output logic                [WORD_COUNT-1:0] read_corrected,
    output logic                [WORD_COUNT-1:0] read_uncorrectable,
    output logic                                 read_entry_valid,
    output logic                [  HANDLE_W-1:0] read_handle,
    output logic                                 ecc_valid,
    output logic                [WORD_COUNT-1:0] ecc_corrected,
    output logic                [WORD_COUNT-1:0] ecc_uncorrectable,
    output logic                [    SLOT_W-1:0] ecc_slot,
    output logic                                 ecc_region_known,
    output logic                [  REGION_W-1:0] ecc_region,
    output logic                                 ecc_written,
    output logic                [    SLOT_W-1:0] ecc_written_slot
);

  localparam int PAD_W = ROW_W - ENTRY_W;

  // Valid and region sit in word 0, so a clean word 0 names the region. The tail bit takes
  // the first spare bit above the mask.
  typedef struct packed {
    logic                  tail;
    logic [KEY_WIDTH-1:0]  mask;
    logic [KEY_WIDTH-1:0]  key;
    logic [ACTION_W-1:0]   action;
    logic [NODE_W-1:0]     node;
    logic [PRIORITY_W-1:0] rule_priority;
    logic [HANDLE_W-1:0]   handle;
    logic [REGION_W-1:0]   region;
    logic                  valid;
  } entry_t;

  typedef enum logic [1:0] {
    PORT_NONE,
    PORT_SHUF,
    PORT_CHECK,
    PORT_SCRUB
  } port_e;

  logic                                port_open;
  logic                                shuf_take;
  logic                                check_take;
  logic                                scrub_take;
  logic                                select_req;
  logic                                select_write;
  logic   [                SLOT_W-1:0] select_slot;
  port_e                               select_port;
  entry_t                              write_entry;
  logic   [                 ROW_W-1:0] write_data;
  logic   [WORD_COUNT*WORD_CODE_W-1:0] write_code;

  logic                                ram_req;
  logic                                ram_write;
  logic   [                SLOT_W-1:0] ram_addr;
  logic   [WORD_COUNT*WORD_CODE_W-1:0] ram_wdata;
  logic   [WORD_COUNT*WORD_CODE_W-1:0] ram_rdata;

  logic                                read_valid_q;
  port_e                               read_port_q;
  logic   [                SLOT_W-1:0] read_slot_q;
  entry_t                              read_entry;

  logic                                rsp_shuf_valid_q;
  logic                                rsp_check_valid_q;
  logic                                rsp_scrub_valid_q;
  logic                                rsp_uncorrectable_q;
  entry_t                              rsp_entry_q;
  logic                                write_seen_q;
  logic   [                SLOT_W-1:0] write_slot_q;

  // Grant the shuffler first, then the state checks, then the scrub
  assign port_open = init_done && !hold && !maint_req;
  assign shuf_port.entry_req_ready = port_open;
  assign check_port.entry_req_ready = port_open && !shuf_port.entry_req_valid;
  assign scrub_port.entry_req_ready = port_open && !shuf_port.entry_req_valid &&
      !check_port.entry_req_valid;
  assign shuf_take = shuf_port.entry_req_valid && shuf_port.entry_req_ready;
  assign check_take = check_port.entry_req_valid && check_port.entry_req_ready;
  assign scrub_take = scrub_port.entry_req_valid && scrub_port.entry_req_ready;

  // Select the granted request, the flush and walk first
  always_comb begin
    write_entry  = '0;
    select_req   = 1'b1;
    select_write = 1'b0;
    select_slot  = scrub_port.entry_req_slot;
    select_port  = PORT_NONE;
    if (maint_req) begin
      select_write = maint_write;
      select_slot  = maint_slot;
    end else if (shuf_take) begin
      select_write = shuf_port.entry_req_write;
      select_slot  = shuf_port.entry_req_slot;
      select_port  = PORT_SHUF;
      if (shuf_port.entry_wr_valid) begin
        write_entry.valid = 1'b1;
        write_entry.region = shuf_port.entry_wr_region;
        write_entry.handle = shuf_port.entry_wr_handle;
        write_entry.rule_priority = shuf_port.entry_wr_priority;
        write_entry.node = shuf_port.entry_wr_node;
        write_entry.action = shuf_port.entry_wr_action;
        write_entry.key = shuf_port.entry_wr_key;
        write_entry.mask = shuf_port.entry_wr_mask;
        write_entry.tail = shuf_port.entry_wr_tail;
      end
    end else if (check_take) begin
      select_write = check_port.entry_req_write;
      select_slot  = check_port.entry_req_slot;
      select_port  = PORT_CHECK;
      if (check_port.entry_wr_valid) begin
        write_entry.valid = 1'b1;
        write_entry.region = check_port.entry_wr_region;
        write_entry.handle = check_port.entry_wr_handle;
        write_entry.rule_priority = check_port.entry_wr_priority;
        write_entry.node = check_port.entry_wr_node;
        write_entry.action = check_port.entry_wr_action;
        write_entry.key = check_port.entry_wr_key;
        write_entry.mask = check_port.entry_wr_mask;
        write_entry.tail = check_port.entry_wr_tail;
      end
    end else if (scrub_take) begin
      select_port = PORT_SCRUB;
    end else begin
      select_req = 1'b0;
    end
  end

  // Encode each 64-bit word on its own
  assign write_data = maint_req ? maint_wdata : ROW_W'(write_entry);

  for (genvar word = 0; word < WORD_COUNT; word++) begin : g_word
    atc_secded_enc #(
        .DATA_W(WORD_DATA_W)
    ) u_enc (
        .data(write_data[word*WORD_DATA_W+:WORD_DATA_W]),
        .code(write_code[word*WORD_CODE_W+:WORD_CODE_W])
    );

    atc_secded_dec #(
        .DATA_W(WORD_DATA_W)
    ) u_dec (
        .code         (ram_rdata[word*WORD_CODE_W+:WORD_CODE_W]),
        .data         (read_row[word*WORD_DATA_W+:WORD_DATA_W]),
        .corrected    (read_corrected[word]),
        .uncorrectable(read_uncorrectable[word])
    );
  end

  // Drive the RAM, the init sweep first
  assign ram_req   = sweep_write || select_req;
  assign ram_write = sweep_write || select_write;
  assign ram_addr  = sweep_write ? sweep_slot : select_slot;
  assign ram_wdata = sweep_write ? '0 : write_code;

  atc_ram_1p #(
      .DEPTH(SLOT_COUNT),
      .WIDTH(WORD_COUNT * WORD_CODE_W)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign read_entry = entry_t'(read_row[ENTRY_W-1:0]);
  assign read_entry_valid = read_entry.valid;
  assign read_handle = read_entry.handle;

  // Ignore the padding above the entry
  if (PAD_W > 0) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^read_row[ROW_W-1:ENTRY_W];
  end

  // Track reads to their port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_port_q <= PORT_NONE;
      rsp_shuf_valid_q <= 1'b0;
      rsp_check_valid_q <= 1'b0;
      rsp_scrub_valid_q <= 1'b0;
      ecc_valid <= 1'b0;
      ecc_corrected <= '0;
      ecc_uncorrectable <= '0;
      ecc_region_known <= 1'b0;
    end else begin
      read_valid_q <= !sweep_write && select_req && !select_write;
      read_port_q <= select_port;
      rsp_shuf_valid_q <= read_valid_q && (read_port_q == PORT_SHUF);
      rsp_check_valid_q <= read_valid_q && (read_port_q == PORT_CHECK);
      rsp_scrub_valid_q <= read_valid_q && (read_port_q == PORT_SCRUB);
      ecc_valid <= read_valid_q;
      ecc_corrected <= read_valid_q ? read_corrected : '0;
      ecc_uncorrectable <= read_valid_q ? read_uncorrectable : '0;
      ecc_region_known <= read_valid_q && !read_uncorrectable[0] && read_entry.valid;
    end
  end

  // Register the corrected response
  always_ff @(posedge clk) begin
    read_slot_q <= select_slot;
    if (read_valid_q) begin
      rsp_entry_q <= read_entry;
      rsp_uncorrectable_q <= |read_uncorrectable;
      ecc_slot <= read_slot_q;
      ecc_region <= read_entry.region;
    end
  end

  // Delay each RAM write to the stage that reports read outcomes, so the two stay in RAM
  // access order there
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_seen_q <= 1'b0;
      ecc_written  <= 1'b0;
    end else begin
      write_seen_q <= ram_req && ram_write;
      ecc_written  <= write_seen_q;
    end
  end

  always_ff @(posedge clk) begin
    write_slot_q     <= ram_addr;
    ecc_written_slot <= write_slot_q;
  end

  // Share the response data between the three ports
  assign shuf_port.entry_rsp_valid          = rsp_shuf_valid_q;
  assign check_port.entry_rsp_valid         = rsp_check_valid_q;
  assign scrub_port.entry_rsp_valid         = rsp_scrub_valid_q;
  assign shuf_port.entry_rsp_uncorrectable  = rsp_uncorrectable_q;
  assign check_port.entry_rsp_uncorrectable = rsp_uncorrectable_q;
  assign scrub_port.entry_rsp_uncorrectable = rsp_uncorrectable_q;
  assign shuf_port.entry_rsp_entry_valid    = rsp_entry_q.valid;
  assign check_port.entry_rsp_entry_valid   = rsp_entry_q.valid;
  assign scrub_port.entry_rsp_entry_valid   = rsp_entry_q.valid;
  assign shuf_port.entry_rsp_region         = rsp_entry_q.region;
  assign check_port.entry_rsp_region        = rsp_entry_q.region;
  assign scrub_port.entry_rsp_region        = rsp_entry_q.region;
  assign shuf_port.entry_rsp_key            = rsp_entry_q.key;
  assign check_port.entry_rsp_key           = rsp_entry_q.key;
  assign scrub_port.entry_rsp_key           = rsp_entry_q.key;
  assign shuf_port.entry_rsp_mask           = rsp_entry_q.mask;
  assign check_port.entry_rsp_mask          = rsp_entry_q.mask;
  assign scrub_port.entry_rsp_mask          = rsp_entry_q.mask;
  assign shuf_port.entry_rsp_action         = rsp_entry_q.action;
  assign check_port.entry_rsp_action        = rsp_entry_q.action;
  assign scrub_port.entry_rsp_action        = rsp_entry_q.action;
  assign shuf_port.entry_rsp_handle         = rsp_entry_q.handle;
  assign check_port.entry_rsp_handle        = rsp_entry_q.handle;
  assign scrub_port.entry_rsp_handle        = rsp_entry_q.handle;
  assign shuf_port.entry_rsp_priority       = rsp_entry_q.rule_priority;
  assign check_port.entry_rsp_priority      = rsp_entry_q.rule_priority;
  assign scrub_port.entry_rsp_priority      = rsp_entry_q.rule_priority;
  assign shuf_port.entry_rsp_node           = rsp_entry_q.node;
  assign check_port.entry_rsp_node          = rsp_entry_q.node;
  assign scrub_port.entry_rsp_node          = rsp_entry_q.node;
  assign shuf_port.entry_rsp_tail           = rsp_entry_q.tail;
  assign check_port.entry_rsp_tail          = rsp_entry_q.tail;
  assign scrub_port.entry_rsp_tail          = rsp_entry_q.tail;

  // The scrub port only reads
  logic unused_scrub_write;
  assign unused_scrub_write = ^{
    scrub_port.entry_req_write,
    scrub_port.entry_wr_valid,
    scrub_port.entry_wr_region,
    scrub_port.entry_wr_key,
    scrub_port.entry_wr_mask,
    scrub_port.entry_wr_action,
    scrub_port.entry_wr_handle,
    scrub_port.entry_wr_priority,
    scrub_port.entry_wr_node,
    scrub_port.entry_wr_tail
  };

endmodule
