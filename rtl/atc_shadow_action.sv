// Action bank

module atc_shadow_action
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT    = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W        = $clog2(SLOT_COUNT),
    localparam int ACTION_CODE_W = ACTION_W + atc_secded_check_w(ACTION_W) + 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           sweep_write,
    input  logic              [SLOT_W-1:0] sweep_slot,
           atc_action_if.bank              action,
    output logic                           ecc_corrected
);

  logic [ACTION_CODE_W-1:0] write_code;
  logic                     ram_write;
  logic [       SLOT_W-1:0] ram_waddr;
  logic [ACTION_CODE_W-1:0] ram_wdata;
  logic [ACTION_CODE_W-1:0] ram_rdata;
  logic                     read_valid_q;
  logic                     read_corrected;

  atc_secded_enc #(
      .DATA_W(ACTION_W)
  ) u_enc (
      .data(action.wr_action),
      .code(write_code)
  );

  // Write port, the init sweep first
  assign ram_write = sweep_write || action.wr_valid;
  assign ram_waddr = sweep_write ? sweep_slot : action.wr_slot;
  assign ram_wdata = sweep_write ? '0 : write_code;

  atc_ram_1r1w #(
      .DEPTH(SLOT_COUNT),
      .WIDTH(ACTION_CODE_W)
  ) u_ram (
      .clk  (clk),
      .write(ram_write),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .read (action.rd_valid),
      .raddr(action.rd_slot),
      .rdata(ram_rdata)
  );

  // Decode straight from the RAM output for the lookup pipeline
  atc_secded_dec #(
      .DATA_W(ACTION_W)
  ) u_dec (
      .code         (ram_rdata),
      .data         (action.rd_action),
      .corrected    (read_corrected),
      .uncorrectable(action.rd_uncorrectable)
  );

  // Count corrected reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= action.rd_valid;
    end
  end

  assign ecc_corrected = read_valid_q && read_corrected;

endmodule
