// SRAM array cut point for proofs

// The array is a black box here, so its read data is free in every cycle.
// Only the band table engine reads an SRAM macro, and the proofs cut that engine.
(* blackbox *)
module atc_sram_model #(
    parameter  int WORDS     = 1024,
    parameter  int BITS      = 16,
    parameter  bit TWO_PORTS = 1'b0,
    localparam int ADDR_W    = $clog2(WORDS)
) (
    input  logic              a_clk,
    input  logic              a_men,
    input  logic              a_wen,
    input  logic              a_ren,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [  BITS-1:0] a_din,
    input  logic [  BITS-1:0] a_bm,
    input  logic              a_dly,
    input  logic              a_bist_en,
    output logic [  BITS-1:0] a_dout,
    input  logic              b_clk,
    input  logic              b_men,
    input  logic              b_wen,
    input  logic              b_ren,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [  BITS-1:0] b_din,
    input  logic [  BITS-1:0] b_bm,
    input  logic              b_dly,
    input  logic              b_bist_en,
    output logic [  BITS-1:0] b_dout
);
endmodule
