// Fault queue and event counters

module atc_csr_fault
  import atc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                write_commit,
    input  logic             [ AXIL_ADDR_W-1:2] write_addr,
    input  logic             [ AXIL_ADDR_W-1:2] read_addr,
    output logic             [ AXIL_DATA_W-1:0] read_data,
           atc_fault_if.sink                    fault_arb,
           atc_fault_if.sink                    fault_lkp,
           atc_fault_if.sink                    fault_shadow,
           atc_fault_if.sink                    fault_trie,
           atc_fault_if.sink                    fault_free,
           atc_fault_if.sink                    fault_shuf,
           atc_fault_if.sink                    fault_cmdq,
           atc_fault_if.sink                    fault_scrub,
    input  logic                                own_rec_valid,
    output logic                                own_rec_ready,
    input  atc_fault_t                          own_rec,
    input  logic                                index_illegal,
    output logic                                record_queued,
    output logic             [REGION_COUNT-1:0] degrade_request,
    output logic             [REGION_COUNT-1:0] fail_close_request,
    output logic             [REGION_COUNT-1:0] recover_request
);

  // Eight units and the register file itself
  localparam int UNIT_COUNT = 8;
  localparam int SOURCE_COUNT = UNIT_COUNT + 1;
  localparam int SOURCE_W = $clog2(SOURCE_COUNT);
  localparam int OWN_SOURCE = UNIT_COUNT;
  localparam int PTR_W = $clog2(FAULT_DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int COUNTER_W = 32;
  localparam int COUNTER_SEL_W = 7;
  localparam int COUNTER_SEL_LSB = 2;
  localparam int COUNTER_BLOCK_LSB = COUNTER_SEL_LSB + COUNTER_SEL_W;
  localparam int DROP_SUM_W = $clog2(SOURCE_COUNT + 1);
  localparam int EVENT_SUM_W = $clog2(SOURCE_COUNT + 1);
  localparam logic [COUNT_W-1:0] QUEUE_FULL = COUNT_W'(FAULT_DEPTH);

  // FAULT_HEAD0 fields
  localparam int HEAD_CODE_LSB = 0;
  localparam int HEAD_REGION_LSB = 8;
  localparam int HEAD_REGION_VALID = 11;
  localparam int HEAD_SLOT_LSB = 16;
  localparam int HEAD_SLOT_W = 12;

  // Gathered sources
  logic       [SOURCE_COUNT-1:0]                  source_valid;
  atc_fault_t [SOURCE_COUNT-1:0]                  source_rec;
  logic       [SOURCE_COUNT-1:0]                  source_ready;
  logic       [  UNIT_COUNT-1:0]                  unit_drop;

  // Events per cycle
  logic       [SOURCE_COUNT-1:0][EVENT_COUNT-1:0] source_event;
  logic       [ EVENT_COUNT-1:0][EVENT_SUM_W-1:0] event_sum;
  logic       [ EVENT_COUNT-1:0][EVENT_SUM_W-1:0] event_sum_q;

  // Arbiter
  logic       [SOURCE_COUNT-1:0]                  valid_from_first;
  logic       [    SOURCE_W-1:0]                  next_first;
  logic       [    SOURCE_W-1:0]                  grant_index;
  logic                                           grant_any;

  // Queue
  atc_fault_t [ FAULT_DEPTH-1:0]                  queue_q;
  logic       [       PTR_W-1:0]                  head;
  logic       [       PTR_W-1:0]                  tail;
  logic       [     COUNT_W-1:0]                  count;
  logic                                           push;
  logic                                           pop;
  logic                                           drop_full;
  logic                                           drop_full_q;
  logic       [  UNIT_COUNT-1:0]                  unit_drop_q;
  logic       [  DROP_SUM_W-1:0]                  drop_sum;
  logic       [   COUNTER_W-1:0]                  overflow;
  atc_fault_t                                     head_rec;
  atc_fault_t                                     grant_rec;

  // Counters
  logic       [ EVENT_COUNT-1:0][  COUNTER_W-1:0] counter_q;
  logic       [ EVENT_COUNT-1:0]                  counter_clear;

  // Write strobes
  logic                                           write_pop;
  logic                                           write_overflow;

  // Gather the sources
  assign source_valid = {
    own_rec_valid,
    fault_scrub.rec_valid,
    fault_cmdq.rec_valid,
    fault_shuf.rec_valid,
    fault_free.rec_valid,
    fault_trie.rec_valid,
    fault_shadow.rec_valid,
    fault_lkp.rec_valid,
    fault_arb.rec_valid
  };
  assign source_rec = {
    own_rec,
    fault_scrub.rec,
    fault_cmdq.rec,
    fault_shuf.rec,
    fault_free.rec,
    fault_trie.rec,
    fault_shadow.rec,
    fault_lkp.rec,
    fault_arb.rec
  };
  assign unit_drop = {
    fault_scrub.rec_drop,
    fault_cmdq.rec_drop,
    fault_shuf.rec_drop,
    fault_free.rec_drop,
    fault_trie.rec_drop,
    fault_shadow.rec_drop,
    fault_lkp.rec_drop,
    fault_arb.rec_drop
  };

  // Merge region requests and event strobes
  assign degrade_request = fault_arb.degrade | fault_lkp.degrade | fault_shadow.degrade |
      fault_trie.degrade | fault_free.degrade | fault_shuf.degrade | fault_cmdq.degrade |
      fault_scrub.degrade;
  assign fail_close_request = fault_arb.fail_close | fault_lkp.fail_close |
      fault_shadow.fail_close | fault_trie.fail_close | fault_free.fail_close |
      fault_shuf.fail_close | fault_cmdq.fail_close | fault_scrub.fail_close;
  assign recover_request = fault_arb.recover | fault_lkp.recover | fault_shadow.recover |
      fault_trie.recover | fault_free.recover | fault_shuf.recover | fault_cmdq.recover |
      fault_scrub.recover;

  // Add up the sources that strobe each event, since several units count the same event
  assign source_event = {
    EVENT_COUNT'(index_illegal) << EV_INDEX_ILLEGAL,
    fault_scrub.event_strobe,
    fault_cmdq.event_strobe,
    fault_shuf.event_strobe,
    fault_free.event_strobe,
    fault_trie.event_strobe,
    fault_shadow.event_strobe,
    fault_lkp.event_strobe,
    fault_arb.event_strobe
  };

  always_comb begin
    for (int i = 0; i < EVENT_COUNT; i++) begin
      event_sum[i] = '0;
      for (int k = 0; k < SOURCE_COUNT; k++) begin
        event_sum[i] = event_sum[i] + EVENT_SUM_W'(source_event[k][i]);
      end
    end
  end

  // Register the sums before the counters, since many strobes come late in
  // the cycle from RAM reads and register writes. A clear then keeps the
  // events of the cycle before its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_sum_q <= '0;
    end else begin
      event_sum_q <= event_sum;
    end
  end

  // Pick the first valid source at or after the round-robin pointer, else the first one
  assign valid_from_first = source_valid & ~((SOURCE_COUNT'(1) << next_first) - SOURCE_COUNT'(1));

  always_comb begin
    grant_index = '0;
    for (int k = SOURCE_COUNT - 1; k >= 0; k--) begin
      if (valid_from_first != '0 ? valid_from_first[k] : source_valid[k]) begin
        grant_index = SOURCE_W'(k);
      end
    end
  end

  assign grant_any = |source_valid;
  assign source_ready = grant_any ? (SOURCE_COUNT'(1) << grant_index) : '0;

  assign fault_arb.rec_ready = source_ready[0];
  assign fault_lkp.rec_ready = source_ready[1];
  assign fault_shadow.rec_ready = source_ready[2];
  assign fault_trie.rec_ready = source_ready[3];
  assign fault_free.rec_ready = source_ready[4];
  assign fault_shuf.rec_ready = source_ready[5];
  assign fault_cmdq.rec_ready = source_ready[6];
  assign fault_scrub.rec_ready = source_ready[7];
  assign own_rec_ready = source_ready[OWN_SOURCE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_first <= '0;
    end else if (grant_any) begin
      next_first <= (grant_index == SOURCE_W'(SOURCE_COUNT - 1)) ? '0 : grant_index + SOURCE_W'(1);
    end
  end

  // Decode queue writes
  assign write_pop = write_commit && write_addr == CSR_FAULT_POP[AXIL_ADDR_W-1:2];
  assign write_overflow = write_commit && write_addr == CSR_FAULT_OVERFLOW[AXIL_ADDR_W-1:2];

  // Push the granted record, dropping it when the queue stays full
  assign pop = write_pop && count != '0;
  assign push = grant_any && (count != QUEUE_FULL || pop);
  assign drop_full = grant_any && !push;
  assign record_queued = push;

  // Register the drops before they are counted, since a unit's drop can come late
  // in the cycle from a RAM read. A clear then keeps the drops of the cycle before its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_full_q <= 1'b0;
      unit_drop_q <= '0;
    end else begin
      drop_full_q <= drop_full;
      unit_drop_q <= unit_drop;
    end
  end

  always_comb begin
    drop_sum = DROP_SUM_W'(drop_full_q);
    for (int u = 0; u < UNIT_COUNT; u++) begin
      drop_sum = drop_sum + DROP_SUM_W'(unit_drop_q[u]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      count <= '0;
      overflow <= '0;
    end else begin
      if (push) begin
        tail <= tail + PTR_W'(1);
      end
      if (pop) begin
        head <= head + PTR_W'(1);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
      overflow <= (write_overflow ? '0 : overflow) + COUNTER_W'(drop_sum);
    end
  end

  // Select the granted record
  always_comb begin
    grant_rec = '0;
    for (int k = 0; k < SOURCE_COUNT; k++) begin
      if (source_ready[k]) begin
        grant_rec = source_rec[k];
      end
    end
  end

  // Store records in flops
  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[tail] <= grant_rec;
    end
  end

  assign head_rec = (count != '0) ? queue_q[head] : '0;

  // Count events
  always_comb begin
    for (int i = 0; i < EVENT_COUNT; i++) begin
      counter_clear[i] = write_commit &&
          write_addr[AXIL_ADDR_W-1:COUNTER_BLOCK_LSB] ==
          CSR_COUNTER_BASE[AXIL_ADDR_W-1:COUNTER_BLOCK_LSB] &&
          write_addr[COUNTER_SEL_LSB+:COUNTER_SEL_W] == COUNTER_SEL_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int i = 0; i < EVENT_COUNT; i++) begin
        counter_q[i] <= counter_clear[i] ? COUNTER_W'(event_sum_q[i]) :
            counter_q[i] + COUNTER_W'(event_sum_q[i]);
      end
    end
  end

  // Read the queue and the counters
  always_comb begin
    read_data = '0;
    if (read_addr[AXIL_ADDR_W-1:COUNTER_BLOCK_LSB] ==
        CSR_COUNTER_BASE[AXIL_ADDR_W-1:COUNTER_BLOCK_LSB]) begin
      if (read_addr[COUNTER_SEL_LSB+:COUNTER_SEL_W] < COUNTER_SEL_W'(EVENT_COUNT)) begin
        read_data = counter_q[read_addr[COUNTER_SEL_LSB+:COUNTER_SEL_W]];
      end
    end else begin
      unique case (read_addr)
        CSR_FAULT_COUNT[AXIL_ADDR_W-1:2]: read_data[COUNT_W-1:0] = count;
        CSR_FAULT_OVERFLOW[AXIL_ADDR_W-1:2]: read_data = overflow;
        CSR_FAULT_HEAD0[AXIL_ADDR_W-1:2]: begin
          read_data[HEAD_CODE_LSB+:FAULT_CODE_W] = head_rec.code;
          read_data[HEAD_REGION_LSB+:REGION_W] = head_rec.region;
          read_data[HEAD_REGION_VALID] = head_rec.region_valid;
          read_data[HEAD_SLOT_LSB+:HEAD_SLOT_W] = head_rec.slot;
        end
        CSR_FAULT_HEAD1[AXIL_ADDR_W-1:2]: read_data = head_rec.detail;
        default: ;
      endcase
    end
  end

endmodule
