// Action bank

module atc_shadow_action
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT    = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W        = $clog2(SLOT_COUNT),
    localparam int ACTION_CODE_W = ACTION_W + atc_secded_check_w(ACTION_W) + 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             sweep_write,
    input  logic              [  SLOT_W-1:0] sweep_slot,
           atc_action_if.bank                action,
    input  logic                             flush_write,
    input  logic              [  SLOT_W-1:0] flush_slot,
    input  logic                             walk_read,
    input  logic              [  SLOT_W-1:0] walk_read_slot,
    input  logic                             walk_write,
    input  logic              [  SLOT_W-1:0] walk_write_slot,
    input  logic              [ACTION_W-1:0] walk_write_action,
    output logic                             read_corrected,
    output logic                             read_uncorrectable,
    output logic                             ecc_corrected,
    output logic                             ecc_lookup_uncorrectable
);

  logic [     ACTION_W-1:0] write_action;
  logic [ACTION_CODE_W-1:0] write_code;
  logic                     ram_write;
  logic [       SLOT_W-1:0] ram_waddr;
  logic [ACTION_CODE_W-1:0] ram_wdata;
  logic                     ram_read;
  logic [       SLOT_W-1:0] ram_raddr;
  logic [ACTION_CODE_W-1:0] ram_rdata;
  logic                     read_valid_q;
  logic                     lookup_read_q;

  // The walk writes back only in a cycle with no action write
  assign write_action = action.wr_valid ? action.wr_action : walk_write_action;

  atc_secded_enc #(
      .DATA_W(ACTION_W)
  ) u_enc (
      .data(write_action),
      .code(write_code)
  );

  // Write port, the init sweep first, then the shuffler, a flush and the walk
  always_comb begin
    ram_write = sweep_write || action.wr_valid || flush_write || walk_write;
    ram_waddr = walk_write_slot;
    ram_wdata = write_code;
    if (sweep_write) begin
      ram_waddr = sweep_slot;
      ram_wdata = '0;
    end else if (action.wr_valid) begin
      ram_waddr = action.wr_slot;
    end else if (flush_write) begin
      ram_waddr = flush_slot;
      ram_wdata = '0;
    end
  end

  // Read port, the walk only in a cycle with no lookup read
  assign ram_read  = action.rd_valid || walk_read;
  assign ram_raddr = action.rd_valid ? action.rd_slot : walk_read_slot;

  atc_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH(ACTION_CODE_W)
  ) u_ram (
      .clk  (clk),
      .write(ram_write),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .read (ram_read),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // Decode straight from the RAM output for the lookup pipeline and the walk
  atc_secded_dec #(
      .DATA_W(ACTION_W)
  ) u_dec (
      .code         (ram_rdata),
      .data         (action.rd_action),
      .corrected    (read_corrected),
      .uncorrectable(read_uncorrectable)
  );

  assign action.rd_uncorrectable = read_uncorrectable;

  // Count corrected reads, and the uncorrectable words that lookups read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      lookup_read_q <= 1'b0;
    end else begin
      read_valid_q  <= ram_read;
      lookup_read_q <= action.rd_valid;
    end
  end

  assign ecc_corrected = read_valid_q && read_corrected;
  assign ecc_lookup_uncorrectable = lookup_read_q && read_uncorrectable;

endmodule
