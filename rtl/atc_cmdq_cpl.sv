// Completion writer

module atc_cmdq_cpl
  import atc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        cpl_valid,
    output logic                        cpl_ready,
    input  atc_cpl_t                    cpl,
    input  logic                        cpl_enable,
    input  logic     [  AXI_ADDR_W-1:0] cpl_base,
    input  logic     [             3:0] cpl_log2_size,
    input  logic     [RING_INDEX_W-1:0] cpl_prod,
    input  logic     [RING_INDEX_W-1:0] cpl_cons,
    input  logic                        quiesce,
    output logic                        aw_valid,
    input  logic                        aw_ready,
    output logic     [  AXI_ADDR_W-1:0] aw_addr,
    output logic                        w_valid,
    input  logic                        w_ready,
    output logic     [  AXI_DATA_W-1:0] w_data,
    output logic                        w_last,
    input  logic                        b_valid,
    output logic                        b_ready,
    input  logic     [             1:0] b_resp,
    output logic                        advance,
    output logic                        halted,
    output logic                        error_event,
    output logic     [RING_INDEX_W-1:0] error_index,
    output logic     [             1:0] error_resp,
    output logic                        active
);

  localparam int BEAT_W = $clog2(DESC_BEATS);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(DESC_BEATS - 1);

  // Ring state
  logic                    cpl_enable_q;
  logic [RING_INDEX_W-1:0] ring_size;
  logic [RING_INDEX_W-1:0] wrap_mask;
  logic [RING_INDEX_W-1:0] pending;
  logic                    room;
  logic [  AXI_ADDR_W-1:0] entry_addr;

  // Write in progress
  logic                    can_write;
  logic                    take;
  logic                    retake;
  logic                    start;
  logic                    retry_q;
  logic                    aw_valid_q;
  logic                    w_valid_q;
  logic [      BEAT_W-1:0] beat;
  logic [      DESC_W-1:0] image;
  logic [RING_INDEX_W-1:0] write_index;
  logic                    response_taken;

  // Check room in the completion ring
  assign ring_size = RING_INDEX_W'(1) << cpl_log2_size;
  assign wrap_mask = (ring_size << 1) - RING_INDEX_W'(1);
  assign pending = (cpl_prod - cpl_cons) & wrap_mask;
  assign room = pending < ring_size;

  atc_cmdq_addr u_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .base     (cpl_base),
      .log2_size(cpl_log2_size),
      .index    (cpl_prod),
      .addr     (entry_addr)
  );

  // Take a completion only when it can be written at once
  assign can_write = !active && !advance && cpl_enable && !halted && !quiesce && room;
  assign cpl_ready = can_write && !retry_q;
  assign take = cpl_valid && cpl_ready;

  // Write a refused completion again once the ring is enabled again, so none is lost
  assign retake = can_write && retry_q;
  assign start = take || retake;
  assign response_taken = b_valid && b_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_enable_q <= 1'b0;
      active <= 1'b0;
      aw_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      beat <= '0;
      aw_addr <= '0;
      write_index <= '0;
      advance <= 1'b0;
      halted <= 1'b0;
      retry_q <= 1'b0;
    end else begin
      cpl_enable_q <= cpl_enable;
      advance <= 1'b0;
      if (retake) begin
        retry_q <= 1'b0;
      end
      if (start) begin
        active <= 1'b1;
        aw_valid_q <= 1'b1;
        w_valid_q <= 1'b1;
        beat <= '0;
        aw_addr <= entry_addr;
        write_index <= cpl_prod;
      end
      if (aw_valid_q && aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (w_valid_q && w_ready) begin
        beat <= beat + BEAT_W'(1);
        if (beat == LAST_BEAT) begin
          w_valid_q <= 1'b0;
        end
      end
      if (response_taken) begin
        active <= 1'b0;
        if (b_resp == AXI_RESP_OKAY) begin
          advance <= 1'b1;
        end else begin
          halted  <= 1'b1;
          retry_q <= 1'b1;
        end
      end else if (cpl_enable && !cpl_enable_q) begin
        halted <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      image <= atc_cpl_pack(cpl);
    end
  end

  // Drive the write channels, low in reset
  assign aw_valid = rst_n & aw_valid_q;
  assign w_valid = rst_n & w_valid_q;
  assign w_data = image[beat*AXI_DATA_W+:AXI_DATA_W];
  assign w_last = beat == LAST_BEAT;
  assign b_ready = rst_n & active & !aw_valid_q & !w_valid_q;

  // Report a refused completion write
  assign error_event = response_taken && b_resp != AXI_RESP_OKAY;
  assign error_index = write_index;
  assign error_resp = b_resp;

endmodule
