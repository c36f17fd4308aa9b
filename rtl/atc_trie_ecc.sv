// Trie node ECC walk

module atc_trie_ecc
  import atc_pkg::*;
#(
    parameter  int NODE_COUNT = atc_pkg::NODE_COUNT,
    parameter  int DATA_W     = 256,
    localparam int NODE_ID_W  = $clog2(NODE_COUNT)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           grant,
    input  atc_walk_ram_e                  req_ram,
    input  logic          [WALK_ROW_W-1:0] req_row,
    output logic                           busy,
    output logic                           read_req,
    output logic          [ NODE_ID_W-1:0] read_addr,
    output logic                           write_req,
    output logic          [ NODE_ID_W-1:0] write_addr,
    output logic          [    DATA_W-1:0] write_data,
    input  logic          [    DATA_W-1:0] read_data,
    input  logic                           read_corrected,
    input  logic                           read_uncorrectable,
    output logic                           rsp_valid,
    output logic                           rsp_corrected,
    output logic                           rsp_uncorrectable,
    output logic                           rsp_dropped,
    output logic                           fault_valid,
    output logic          [ NODE_ID_W-1:0] fault_node
);

  logic                 row_legal;
  logic                 read_q;
  logic                 load_q;
  logic                 check_q;
  logic [NODE_ID_W-1:0] row_q;
  logic [   DATA_W-1:0] data_q;
  logic                 corrected_q;
  logic                 uncorrectable_q;

  // Serve only node rows; any other request is answered with nothing done
  if (NODE_COUNT < (1 << WALK_ROW_W)) begin : g_row_check
    assign row_legal = (req_ram == WALK_TRIE) && (req_row < WALK_ROW_W'(NODE_COUNT));
  end else begin : g_row_any
    assign row_legal = req_ram == WALK_TRIE;
  end

  // Read, then correct and write back with the store locked in between
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      load_q <= 1'b0;
      check_q <= 1'b0;
      corrected_q <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      read_q  <= grant && row_legal;
      load_q  <= read_q;
      check_q <= load_q || (grant && !row_legal);
      if (grant) begin
        row_q <= NODE_ID_W'(req_row);
        corrected_q <= 1'b0;
        uncorrectable_q <= 1'b0;
      end
      if (load_q) begin
        data_q <= read_data;
        corrected_q <= read_corrected;
        uncorrectable_q <= read_uncorrectable;
      end
    end
  end

  assign busy = read_q || load_q || check_q;
  assign read_req = grant && row_legal;
  assign read_addr = NODE_ID_W'(req_row);
  assign write_req = check_q && corrected_q;
  assign write_addr = row_q;
  assign write_data = data_q;

  // Answer once the write-back is issued
  assign rsp_valid = rst_n && check_q;
  assign rsp_corrected = rst_n && check_q && corrected_q;
  assign rsp_uncorrectable = rst_n && check_q && uncorrectable_q;
  assign rsp_dropped = 1'b0;
  assign fault_valid = check_q && uncorrectable_q;
  assign fault_node = row_q;

endmodule
