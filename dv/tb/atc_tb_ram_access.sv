// Soft errors and backdoor dumps of the protected RAMs

// Backdoors of the RAM wrappers, one per protected RAM
`define ATC_TB_RAM_SHADOW atc_tb.dut.u_shadow.u_entry.u_ram.backdoor
`define ATC_TB_RAM_ACTION atc_tb.dut.u_shadow.u_action.u_ram.backdoor
`define ATC_TB_RAM_HANDLE atc_tb.dut.u_shadow.u_handle.u_ram.backdoor
// Trie nodes sit in two banks, node n in bank n % 2 at row n / 2
`define ATC_TB_RAM_TRIE0 atc_tb.dut.u_trie.u_nodes.g_bank[0].u_ram.backdoor
`define ATC_TB_RAM_TRIE1 atc_tb.dut.u_trie.u_nodes.g_bank[1].u_ram.backdoor
`define ATC_TB_RAM_BAND atc_tb.dut.u_free.u_band.u_ram.backdoor

module atc_tb_ram_access #(
    parameter string DUMP_FILE = "ram_dump.hex"
) (
    input logic clk,

    // Request, taken when seq changes
    input  logic [31:0] seq,
    input  logic [ 1:0] kind,
    input  logic [ 2:0] ram,
    input  logic [15:0] row,
    input  logic [15:0] bit_a,
    input  logic [15:0] bit_b,
    output logic [31:0] done_seq,
    output logic [31:0] width,
    output logic [31:0] depth
);

  localparam logic [1:0] KIND_FLIP = 2'd0;
  localparam logic [1:0] KIND_DUMP = 2'd1;
  localparam logic [1:0] KIND_SIZE = 2'd2;

  localparam logic [2:0] RAM_SHADOW = 3'd0;
  localparam logic [2:0] RAM_ACTION = 3'd1;
  localparam logic [2:0] RAM_HANDLE = 3'd2;
  localparam logic [2:0] RAM_TRIE = 3'd3;
  localparam logic [2:0] RAM_BAND = 3'd4;

  localparam logic [15:0] NO_BIT = 16'hFFFF;

  initial begin
    done_seq = '0;
    width = '0;
    depth = '0;
  end

`ifdef ATC_TB_NETLIST

  // The netlist keeps no RAM wrapper to reach into. Fail every request, so that a test which needs
  // a soft error or a dump cannot pass on the netlist, then answer it so that the test ends.
  always @(negedge clk) begin
    if (seq !== done_seq) begin
      $error("ram access: no backdoor on the netlist (kind %0d, RAM %0d, row %0d)", kind, ram, row);
      done_seq = seq;
    end
  end

`else

  // Flip one or two bits of a row
  task automatic flip_bits(input logic [2:0] which, input int index, input int first,
                           input int second);
    case (which)
      RAM_SHADOW: begin
        `ATC_TB_RAM_SHADOW.flip(index, first);
        if (second >= 0) `ATC_TB_RAM_SHADOW.flip(index, second);
      end
      RAM_ACTION: begin
        `ATC_TB_RAM_ACTION.flip(index, first);
        if (second >= 0) `ATC_TB_RAM_ACTION.flip(index, second);
      end
      RAM_HANDLE: begin
        `ATC_TB_RAM_HANDLE.flip(index, first);
        if (second >= 0) `ATC_TB_RAM_HANDLE.flip(index, second);
      end
      RAM_TRIE: begin
        if (index % 2 == 0) begin
          `ATC_TB_RAM_TRIE0.flip(index / 2, first);
          if (second >= 0) `ATC_TB_RAM_TRIE0.flip(index / 2, second);
        end else begin
          `ATC_TB_RAM_TRIE1.flip(index / 2, first);
          if (second >= 0) `ATC_TB_RAM_TRIE1.flip(index / 2, second);
        end
      end
      default: begin
        `ATC_TB_RAM_BAND.flip(index, first);
        if (second >= 0) `ATC_TB_RAM_BAND.flip(index, second);
      end
    endcase
  endtask

  // Report the row width and count of one RAM
  task automatic measure(input logic [2:0] which);
    case (which)
      RAM_SHADOW: begin
        width = `ATC_TB_RAM_SHADOW.width();
        depth = `ATC_TB_RAM_SHADOW.depth();
      end
      RAM_ACTION: begin
        width = `ATC_TB_RAM_ACTION.width();
        depth = `ATC_TB_RAM_ACTION.depth();
      end
      RAM_HANDLE: begin
        width = `ATC_TB_RAM_HANDLE.width();
        depth = `ATC_TB_RAM_HANDLE.depth();
      end
      RAM_TRIE: begin
        width = `ATC_TB_RAM_TRIE0.width();
        depth = `ATC_TB_RAM_TRIE0.depth() + `ATC_TB_RAM_TRIE1.depth();
      end
      default: begin
        width = `ATC_TB_RAM_BAND.width();
        depth = `ATC_TB_RAM_BAND.depth();
      end
    endcase
  endtask

  // Write every row of one RAM to the dump file, one hex row a line, trie nodes in node order
  task automatic dump(input logic [2:0] which);
    int file;
    file = $fopen(DUMP_FILE, "w");
    case (which)
      RAM_SHADOW:
      for (int index = 0; index < `ATC_TB_RAM_SHADOW.depth(); index++)
        $fdisplay(file, "%h", `ATC_TB_RAM_SHADOW.peek(index));
      RAM_ACTION:
      for (int index = 0; index < `ATC_TB_RAM_ACTION.depth(); index++)
        $fdisplay(file, "%h", `ATC_TB_RAM_ACTION.peek(index));
      RAM_HANDLE:
      for (int index = 0; index < `ATC_TB_RAM_HANDLE.depth(); index++)
        $fdisplay(file, "%h", `ATC_TB_RAM_HANDLE.peek(index));
      RAM_TRIE:
      for (int index = 0; index < `ATC_TB_RAM_TRIE0.depth(); index++) begin
        $fdisplay(file, "%h", `ATC_TB_RAM_TRIE0.peek(index));
        $fdisplay(file, "%h", `ATC_TB_RAM_TRIE1.peek(index));
      end
      default:
      for (int index = 0; index < `ATC_TB_RAM_BAND.depth(); index++)
        $fdisplay(file, "%h", `ATC_TB_RAM_BAND.peek(index));
    endcase
    $fclose(file);
  endtask

  // Act between clock edges, so no RAM read or write of the same edge races the change
  always @(negedge clk) begin
    if (seq !== done_seq) begin
      measure(ram);
      case (kind)
        KIND_FLIP: flip_bits(ram, int'(row), int'(bit_a), (bit_b == NO_BIT) ? -1 : int'(bit_b));
        KIND_DUMP: dump(ram);
        default:   ;
      endcase
      done_seq = seq;
    end
  end

`endif

endmodule

`undef ATC_TB_RAM_SHADOW
`undef ATC_TB_RAM_ACTION
`undef ATC_TB_RAM_HANDLE
`undef ATC_TB_RAM_TRIE0
`undef ATC_TB_RAM_TRIE1
`undef ATC_TB_RAM_BAND
