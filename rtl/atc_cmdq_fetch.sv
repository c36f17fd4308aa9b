// Descriptor fetcher

module atc_cmdq_fetch
  import atc_pkg::*;
#(
    localparam int FETCH_CAUSE_W = 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          ar_valid,
    input  logic                          ar_ready,
    output logic      [   AXI_ADDR_W-1:0] ar_addr,
    input  logic                          r_valid,
    output logic                          r_ready,
    input  logic      [     AXI_ID_W-1:0] r_id,
    input  logic      [   AXI_DATA_W-1:0] r_data,
    input  logic      [              1:0] r_resp,
    input  logic                          r_last,
    input  logic                          cmd_enable,
    input  logic      [   AXI_ADDR_W-1:0] cmd_base,
    input  logic      [              3:0] cmd_log2_size,
    input  logic      [ RING_INDEX_W-1:0] cmd_prod,
    input  logic      [ RING_INDEX_W-1:0] cmd_cons,
    input  logic                          fetch_allowed,
    output logic                          desc_valid,
    input  logic                          desc_ready,
    output logic      [  CMD_INDEX_W-1:0] desc_index,
    output logic                          desc_fetch_error,
    output atc_desc_t                     desc,
    output logic                          error_event,
    output logic      [ RING_INDEX_W-1:0] error_index,
    output logic      [              1:0] error_resp,
    output logic      [FETCH_CAUSE_W-1:0] error_cause,
    output logic                          outstanding
);

  localparam int BUFFER_W = $clog2(FETCH_DEPTH);
  localparam int ALLOC_W = BUFFER_W + 1;
  localparam int BEAT_W = $clog2(DESC_BEATS);
  localparam logic [ALLOC_W-1:0] ALLOC_FULL = ALLOC_W'(FETCH_DEPTH);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(DESC_BEATS - 1);
  localparam logic [AXI_ID_W-1:0] FETCH_ID = '0;
  localparam int FETCH_CAUSE_ID = 0;
  localparam int FETCH_CAUSE_LAST = 1;
  localparam int FETCH_CAUSE_STRAY = 2;

  // Ring position and request register
  logic                                      cmd_enable_q;
  logic [RING_INDEX_W-1:0]                   fetch_ptr;
  logic [RING_INDEX_W-1:0]                   ring_size;
  logic [RING_INDEX_W-1:0]                   wrap_mask;
  logic [  AXI_ADDR_W-1:0]                   entry_addr;
  logic                                      can_fetch;
  logic                                      load_request;
  logic                                      request_done;
  logic                                      ar_valid_q;

  // Descriptor buffer
  logic [ FETCH_DEPTH-1:0][      DESC_W-1:0] buffer;
  logic [ FETCH_DEPTH-1:0][RING_INDEX_W-1:0] buffer_index;
  logic [ FETCH_DEPTH-1:0]                   buffer_done;
  logic [ FETCH_DEPTH-1:0]                   buffer_error;
  logic [    BUFFER_W-1:0]                   alloc_slot;
  logic [    BUFFER_W-1:0]                   fill_slot;
  logic [    BUFFER_W-1:0]                   read_slot;
  logic [     ALLOC_W-1:0]                   alloc_count;
  logic [     ALLOC_W-1:0]                   wait_count;

  // Read beat register
  logic                                      beat_valid_q;
  logic [  AXI_DATA_W-1:0]                   beat_data_q;
  logic [             1:0]                   beat_resp_q;
  logic [    AXI_ID_W-1:0]                   beat_id_q;
  logic                                      beat_last_q;

  // Burst being filled
  logic [      BEAT_W-1:0]                   beat;
  logic                                      beat_taken;
  logic                                      beat_stray;
  logic                                      beat_accept;
  logic                                      beat_error;
  logic                                      beat_wrong_id;
  logic                                      beat_wrong_last;
  logic                                      burst_end;
  logic                                      burst_error;
  logic [             1:0]                   burst_resp;
  logic                                      burst_wrong_id;
  logic                                      burst_wrong_last;
  logic                                      hand_over;

  // Decode ring size
  assign ring_size = RING_INDEX_W'(1) << cmd_log2_size;
  assign wrap_mask = (ring_size << 1) - RING_INDEX_W'(1);

  atc_cmdq_addr u_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .base     (cmd_base),
      .log2_size(cmd_log2_size),
      .index    (fetch_ptr),
      .addr     (entry_addr)
  );

  // Start a fetch while the ring holds unfetched entries and a buffer is free
  assign can_fetch = cmd_enable && cmd_enable_q && fetch_allowed && fetch_ptr != cmd_prod &&
      alloc_count != ALLOC_FULL;
  assign load_request = (!ar_valid_q || ar_ready) && can_fetch;
  assign request_done = ar_valid_q && ar_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_enable_q <= 1'b0;
      fetch_ptr <= '0;
      ar_valid_q <= 1'b0;
      ar_addr <= '0;
      alloc_slot <= '0;
    end else begin
      cmd_enable_q <= cmd_enable;
      if (cmd_enable && !cmd_enable_q) begin
        fetch_ptr <= cmd_cons;
      end else if (load_request) begin
        fetch_ptr <= (fetch_ptr + RING_INDEX_W'(1)) & wrap_mask;
      end
      if (load_request) begin
        ar_valid_q <= 1'b1;
        ar_addr <= entry_addr;
        alloc_slot <= alloc_slot + BUFFER_W'(1);
      end else if (ar_ready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_request) begin
      buffer_index[alloc_slot] <= fetch_ptr;
    end
  end

  assign ar_valid  = rst_n & ar_valid_q;

  // Take every beat, since each request owns its buffer
  assign r_ready   = rst_n;
  assign hand_over = desc_valid && desc_ready;

  // Register each beat before it is checked. The manager may drive an unknown
  // payload while r_valid is low, so the response, ID and last flag are reset and
  // loaded only with a beat, to keep such a value out of the burst state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_resp_q <= AXI_RESP_OKAY;
      beat_id_q <= FETCH_ID;
      beat_last_q <= 1'b0;
    end else begin
      beat_valid_q <= r_valid;
      if (r_valid) begin
        beat_resp_q <= r_resp;
        beat_id_q   <= r_id;
        beat_last_q <= r_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      beat_data_q <= r_data;
    end
  end

  assign beat_taken = beat_valid_q;

  // Drop a beat that no read asked for, and check the ID and last flag of the others
  assign beat_stray = beat_taken && (wait_count == '0);
  assign beat_accept = beat_taken && !beat_stray;
  assign beat_error = beat_resp_q != AXI_RESP_OKAY;
  assign beat_wrong_id = beat_id_q != FETCH_ID;
  assign beat_wrong_last = beat_last_q != (beat == LAST_BEAT);

  // End the burst at RLAST or at its eighth beat, whichever comes first
  assign burst_end = beat_accept && (beat_last_q || (beat == LAST_BEAT));

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      buffer[fill_slot][beat*AXI_DATA_W+:AXI_DATA_W] <= beat_data_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
      burst_error <= 1'b0;
      burst_resp <= AXI_RESP_OKAY;
      burst_wrong_id <= 1'b0;
      burst_wrong_last <= 1'b0;
      fill_slot <= '0;
      read_slot <= '0;
      buffer_done <= '0;
      buffer_error <= '0;
      alloc_count <= '0;
      wait_count <= '0;
    end else begin
      if (beat_accept) begin
        beat <= beat + BEAT_W'(1);
        if (beat_error && !burst_error) begin
          burst_resp <= beat_resp_q;
        end
        burst_error <= burst_error | beat_error;
        burst_wrong_id <= burst_wrong_id | beat_wrong_id;
        burst_wrong_last <= burst_wrong_last | beat_wrong_last;
      end
      if (burst_end) begin
        beat <= '0;
        burst_error <= 1'b0;
        burst_resp <= AXI_RESP_OKAY;
        burst_wrong_id <= 1'b0;
        burst_wrong_last <= 1'b0;
        buffer_done[fill_slot] <= 1'b1;
        buffer_error[fill_slot] <= burst_error | beat_error | burst_wrong_id | beat_wrong_id |
            burst_wrong_last | beat_wrong_last;
        fill_slot <= fill_slot + BUFFER_W'(1);
      end
      if (hand_over) begin
        buffer_done[read_slot] <= 1'b0;
        read_slot <= read_slot + BUFFER_W'(1);
      end
      alloc_count <= alloc_count + ALLOC_W'(load_request) - ALLOC_W'(hand_over);
      wait_count  <= wait_count + ALLOC_W'(request_done) - ALLOC_W'(burst_end);
    end
  end

  // Report a failed burst once its last beat is in, and a stray beat at once
  assign error_event = (burst_end && (burst_error || beat_error || burst_wrong_id ||
      beat_wrong_id || burst_wrong_last || beat_wrong_last)) || beat_stray;
  assign error_index = beat_stray ? '0 : buffer_index[fill_slot];
  assign error_resp = burst_error ? burst_resp : beat_resp_q;
  assign error_cause[FETCH_CAUSE_ID] = beat_accept && (burst_wrong_id || beat_wrong_id);
  assign error_cause[FETCH_CAUSE_LAST] = beat_accept && (burst_wrong_last || beat_wrong_last);
  assign error_cause[FETCH_CAUSE_STRAY] = beat_stray;

  // Hand descriptors on in ring order
  assign desc_valid = buffer_done[read_slot];
  assign desc_index = CMD_INDEX_W'(buffer_index[read_slot]);
  assign desc_fetch_error = buffer_error[read_slot];
  assign desc = atc_desc_t'(buffer[read_slot]);

  assign outstanding = ar_valid_q || wait_count != '0;

endmodule
