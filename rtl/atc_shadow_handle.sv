// Handle map store

module atc_shadow_handle
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT),
    localparam int MAP_W      = 1 + SLOT_W,
    localparam int MAP_CODE_W = MAP_W + atc_secded_check_w(MAP_W) + 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               init_done,
    input  logic                               hold,
    input  logic                               sweep_write,
    input  logic                [HANDLE_W-1:0] sweep_handle,
           atc_shadow_if.server                check_port,
           atc_shadow_if.server                shuf_port,
    input  logic                               maint_req,
    input  logic                               maint_write,
    input  logic                               maint_repair,
    input  logic                [HANDLE_W-1:0] maint_handle,
    input  logic                [   MAP_W-1:0] maint_wdata,
    output logic                [   MAP_W-1:0] read_data,
    output logic                               read_corrected,
    output logic                               read_uncorrectable,
    output logic                               ecc_valid,
    output logic                               ecc_repair,
    output logic                               ecc_corrected,
    output logic                               ecc_uncorrectable,
    output logic                [HANDLE_W-1:0] ecc_handle
);

  typedef struct packed {
    logic              mapped;
    logic [SLOT_W-1:0] slot;
  } map_t;

  logic                  port_open;
  logic                  shuf_take;
  logic                  check_take;
  logic                  select_req;
  logic                  select_write;
  logic [  HANDLE_W-1:0] select_handle;
  map_t                  write_map;
  logic [MAP_CODE_W-1:0] write_code;

  logic                  ram_req;
  logic                  ram_write;
  logic [  HANDLE_W-1:0] ram_addr;
  logic [MAP_CODE_W-1:0] ram_wdata;
  logic [MAP_CODE_W-1:0] ram_rdata;

  logic                  read_valid_q;
  logic                  read_repair_q;
  logic                  read_maint_q;
  logic                  read_to_shuf_q;
  logic [  HANDLE_W-1:0] read_handle_q;
  map_t                  read_map;

  logic                  rsp_shuf_valid_q;
  logic                  rsp_check_valid_q;
  logic                  rsp_uncorrectable_q;
  map_t                  rsp_map_q;

  // Grant the shuffler first
  assign port_open = init_done && !hold && !maint_req;
  assign shuf_port.handle_req_ready = port_open;
  assign check_port.handle_req_ready = port_open && !shuf_port.handle_req_valid;
  assign shuf_take = shuf_port.handle_req_valid && shuf_port.handle_req_ready;
  assign check_take = check_port.handle_req_valid && check_port.handle_req_ready;

  // Select the granted request, the flush and walk first
  always_comb begin
    select_req = 1'b1;
    if (maint_req) begin
      select_write = maint_write;
      select_handle = maint_handle;
      write_map = maint_wdata;
    end else if (shuf_take) begin
      select_write = shuf_port.handle_req_write;
      select_handle = shuf_port.handle_req_handle;
      write_map.mapped = shuf_port.handle_wr_mapped;
      write_map.slot = shuf_port.handle_wr_slot;
    end else begin
      select_req = check_take;
      select_write = check_port.handle_req_write;
      select_handle = check_port.handle_req_handle;
      write_map.mapped = check_port.handle_wr_mapped;
      write_map.slot = check_port.handle_wr_slot;
    end
  end

  atc_secded_enc #(
      .DATA_W(MAP_W)
  ) u_enc (
      .data(write_map),
      .code(write_code)
  );

  // Drive the RAM, the init sweep first
  assign ram_req   = sweep_write || select_req;
  assign ram_write = sweep_write || select_write;
  assign ram_addr  = sweep_write ? sweep_handle : select_handle;
  assign ram_wdata = sweep_write ? '0 : write_code;

  atc_ram_1p #(
      .DEPTH(HANDLE_COUNT),
      .WIDTH(MAP_CODE_W)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  atc_secded_dec #(
      .DATA_W(MAP_W)
  ) u_dec (
      .code         (ram_rdata),
      .data         (read_data),
      .corrected    (read_corrected),
      .uncorrectable(read_uncorrectable)
  );

  assign read_map = map_t'(read_data);

  // Track reads to their port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_repair_q <= 1'b0;
      read_maint_q <= 1'b0;
      read_to_shuf_q <= 1'b0;
      rsp_shuf_valid_q <= 1'b0;
      rsp_check_valid_q <= 1'b0;
      ecc_valid <= 1'b0;
      ecc_repair <= 1'b0;
      ecc_corrected <= 1'b0;
      ecc_uncorrectable <= 1'b0;
    end else begin
      read_valid_q <= !sweep_write && select_req && !select_write;
      read_repair_q <= maint_req && maint_repair;
      read_maint_q <= maint_req;
      read_to_shuf_q <= !maint_req && shuf_take;
      rsp_shuf_valid_q <= read_valid_q && read_to_shuf_q;
      rsp_check_valid_q <= read_valid_q && !read_to_shuf_q && !read_maint_q;
      ecc_valid <= read_valid_q;
      ecc_repair <= read_valid_q && read_repair_q;
      ecc_corrected <= read_valid_q && read_corrected;
      ecc_uncorrectable <= read_valid_q && read_uncorrectable;
    end
  end

  // Register the corrected response
  always_ff @(posedge clk) begin
    read_handle_q <= select_handle;
    if (read_valid_q) begin
      rsp_map_q <= read_map;
      rsp_uncorrectable_q <= read_uncorrectable;
      ecc_handle <= read_handle_q;
    end
  end

  // Share the response data between the two ports
  assign shuf_port.handle_rsp_valid          = rsp_shuf_valid_q;
  assign check_port.handle_rsp_valid         = rsp_check_valid_q;
  assign shuf_port.handle_rsp_uncorrectable  = rsp_uncorrectable_q;
  assign check_port.handle_rsp_uncorrectable = rsp_uncorrectable_q;
  assign shuf_port.handle_rsp_mapped         = rsp_map_q.mapped;
  assign check_port.handle_rsp_mapped        = rsp_map_q.mapped;
  assign shuf_port.handle_rsp_slot           = rsp_map_q.slot;
  assign check_port.handle_rsp_slot          = rsp_map_q.slot;

endmodule
