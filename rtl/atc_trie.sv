// Route prefix trie

module atc_trie
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    parameter int KEY_WIDTH  = atc_pkg::KEY_WIDTH,
    parameter int NODE_COUNT = atc_pkg::NODE_COUNT
) (
    input logic               clk,
    input logic               rst_n,
          atc_trie_if.server  plan_port,
          atc_trie_if.server  shuf_port,
          atc_usage_if.trie   usage,
          atc_region_if.unit  region,
          atc_init_if.trie    init,
          atc_walk_if.owner   walk,
          atc_fault_if.source fault
);

  localparam int SLOT_W = $clog2(SLOT_COUNT);
  localparam int PREFIX_W = (KEY_WIDTH < ROUTE_KEY_MAX) ? KEY_WIDTH : ROUTE_KEY_MAX;
  localparam int PREFIX_LEN_W = $clog2(PREFIX_W + 1);
  localparam int NODE_ID_W = $clog2(NODE_COUNT);
  localparam int COUNT_W = NODE_W + 1;
  localparam int CHILD_COUNT = 2;
  localparam logic OWNER_PLAN = 1'b0;
  localparam logic OWNER_SHUF = 1'b1;

  // Node word, also the free-list link (child 0) while the node is free. The owner fields
  // (region, is_prefix, child_valid) come first, so that they share one SECDED word
  typedef struct packed {
    logic [REGION_W-1:0]                   region;
    logic                                  is_prefix;
    logic [CHILD_COUNT-1:0]                child_valid;
    logic [PREFIX_LEN_W-1:0]               len;
    logic [SLOT_W-1:0]                     slot;
    logic [CHILD_COUNT-1:0][NODE_ID_W-1:0] child;
    logic [CHILD_COUNT-1:0]                max_valid;
    logic [CHILD_COUNT-1:0][SLOT_W-1:0]    child_max;
    logic [PREFIX_W-1:0]                   prefix;
  } node_t;

  localparam int NODE_DATA_W = $bits(node_t);
  localparam int WORD_COUNT = (NODE_DATA_W + 63) / 64;
  localparam int OWNER_W = REGION_W + 1 + CHILD_COUNT;
  localparam int OWNER_LAST_WORD = (NODE_DATA_W - 1) / 64;
  localparam int OWNER_FIRST_WORD = (NODE_DATA_W - OWNER_W) / 64;

  // ECC event tallies: new requests wait while either holds TALLY_HOLD or more,
  // and one request reads each node at most twice, so the tally cannot wrap
  localparam int TALLY_HOLD = 128;
  localparam int TALLY_W = $clog2(TALLY_HOLD + (2 * NODE_COUNT + 4) * WORD_COUNT + 1);
  localparam int INCREMENT_W = $clog2(WORD_COUNT + 1);

  logic                            port_request;
  logic                            engine_idle;
  logic                            engine_ready;
  logic                            start_ready;
  logic                            accept_plan;
  logic                            accept_shuf;
  logic                            accept;
  atc_trie_op_e                    accept_op;
  logic         [    REGION_W-1:0] accept_region;
  logic         [    PREFIX_W-1:0] accept_prefix;
  logic         [PREFIX_LEN_W-1:0] accept_len;
  logic         [      SLOT_W-1:0] accept_slot;
  logic         [      NODE_W-1:0] accept_node;
  logic         [MOVE_COUNT_W-1:0] accept_count;
  logic                            owner_q;
  logic                            done;
  logic                            chain_valid;
  logic         [      SLOT_W-1:0] chain_slot;
  logic         [   NODE_ID_W-1:0] chain_node;
  logic                            rsp_duplicate;
  logic                            rsp_lo_valid;
  logic         [      SLOT_W-1:0] rsp_lo;
  logic                            rsp_hi_valid;
  logic         [      SLOT_W-1:0] rsp_hi;
  logic         [   NODE_ID_W-1:0] rsp_node;
  logic                            rsp_full;
  logic                            rsp_uncorrectable;
  logic                            rsp_capped;

  // Node store ports
  logic                            store_read_req;
  logic         [   NODE_ID_W-1:0] store_read_addr;
  logic                            store_write_req;
  logic         [   NODE_ID_W-1:0] store_write_addr;
  node_t                           store_write_node;
  logic                            store_read_valid;
  logic         [ NODE_DATA_W-1:0] store_read_data;
  node_t                           store_read_node;
  logic                            store_read_corrected;
  logic                            store_read_uncorrectable;
  logic                            store_owner_uncorrectable;
  logic         [REGION_COUNT-1:0] route_regions;
  logic         [  WORD_COUNT-1:0] store_word_corrected;
  logic         [  WORD_COUNT-1:0] store_word_uncorrectable;
  logic                            engine_read_req;
  logic         [   NODE_ID_W-1:0] engine_read_addr;
  logic                            engine_write_req;
  logic         [   NODE_ID_W-1:0] engine_write_addr;
  node_t                           engine_write_node;
  logic                            free_read_req;
  logic         [   NODE_ID_W-1:0] free_read_addr;
  logic                            free_write_req;
  logic         [   NODE_ID_W-1:0] free_write_addr;
  node_t                           free_write_node;
  logic                            ecc_read_req;
  logic         [   NODE_ID_W-1:0] ecc_read_addr;
  logic                            ecc_write_req;
  logic         [   NODE_ID_W-1:0] ecc_write_addr;
  logic         [ NODE_DATA_W-1:0] ecc_write_data;

  // Free list
  logic                            init_done;
  logic                            free_head_valid;
  logic         [   NODE_ID_W-1:0] free_head;
  logic         [     COUNT_W-1:0] free_count;
  logic                            pop;
  logic                            pop_second;
  logic                            pop_next_valid;
  logic         [   NODE_ID_W-1:0] pop_next;
  logic                            push;
  logic         [   NODE_ID_W-1:0] push_node;
  logic                            drop_list;
  logic                            flush_start;
  logic         [    REGION_W-1:0] flush_region;
  logic                            flush_busy;
  logic                            flush_done;
  logic                            flush_uncorrectable;
  logic         [REGION_COUNT-1:0] sweep_degrade;
  logic                            sweep_fault_region_valid;
  logic         [    REGION_W-1:0] sweep_fault_region;

  // ECC walk
  logic                            walk_grant;
  logic                            walk_busy;
  logic                            walk_turn_q;

  // Faults
  logic                            engine_fault;
  logic                            engine_fault_region_valid;
  logic         [    REGION_W-1:0] engine_fault_region;
  logic         [   NODE_ID_W-1:0] engine_fault_node;
  logic                            sweep_fault;
  logic         [   NODE_ID_W-1:0] sweep_fault_node;
  logic                            walk_fault;
  logic         [   NODE_ID_W-1:0] walk_fault_node;
  logic                            fault_any;
  logic                            fault_region_valid;
  logic         [    REGION_W-1:0] fault_region;
  logic         [   NODE_ID_W-1:0] fault_node;
  logic                            fault_valid_q;
  atc_fault_t                      fault_rec_q;
  logic                            fault_drop_q;
  logic         [REGION_COUNT-1:0] degrade_q;
  logic                            stage_valid_q;
  logic                            stage_region_valid_q;
  logic         [    REGION_W-1:0] stage_region_q;
  logic         [   NODE_ID_W-1:0] stage_node_q;

  // ECC events
  logic         [  WORD_COUNT-1:0] word_corrected_q;
  logic         [  WORD_COUNT-1:0] word_uncorrectable_q;
  logic         [ INCREMENT_W-1:0] corrected_increment;
  logic         [ INCREMENT_W-1:0] uncorrectable_increment;
  logic         [     TALLY_W-1:0] corrected_tally_q;
  logic         [     TALLY_W-1:0] uncorrectable_tally_q;
  logic                            corrected_strobe;
  logic                            uncorrectable_strobe;
  logic                            tally_high;

  // Give the node store to the ECC walk between requests; a walk that has
  // waited a cycle goes ahead of the next request, so the two take turns
  assign port_request = plan_port.req_valid || shuf_port.req_valid;
  assign engine_ready = init_done && !flush_busy && !walk_busy && !tally_high;
  assign walk_grant = rst_n && walk.req_valid && engine_idle && engine_ready &&
      (!port_request || walk_turn_q);
  assign start_ready = engine_ready && !walk_grant;

  // Select a port, plan first; the execute stage never drives both
  assign plan_port.req_ready = rst_n && engine_idle && start_ready;
  assign shuf_port.req_ready = rst_n && engine_idle && start_ready && !plan_port.req_valid;
  assign accept_plan = plan_port.req_valid && plan_port.req_ready;
  assign accept_shuf = shuf_port.req_valid && shuf_port.req_ready;
  assign accept = accept_plan || accept_shuf;
  assign accept_op = plan_port.req_valid ? plan_port.req_op : shuf_port.req_op;
  assign accept_region = plan_port.req_valid ? plan_port.req_region : shuf_port.req_region;
  assign accept_prefix = plan_port.req_valid ? plan_port.req_prefix : shuf_port.req_prefix;
  assign accept_len = plan_port.req_valid ? plan_port.req_len : shuf_port.req_len;
  assign accept_slot = plan_port.req_valid ? plan_port.req_slot : shuf_port.req_slot;
  assign accept_node = plan_port.req_valid ? plan_port.req_node : shuf_port.req_node;
  assign accept_count = plan_port.req_valid ? plan_port.req_count : shuf_port.req_count;

  // Remember which port owns the request in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= OWNER_PLAN;
      walk_turn_q <= 1'b0;
    end else begin
      if (accept) begin
        owner_q <= accept_plan ? OWNER_PLAN : OWNER_SHUF;
      end
      walk_turn_q <= walk.req_valid && !walk_grant;
    end
  end

  // Walk and update engine
  atc_trie_engine #(
      .SLOT_COUNT(SLOT_COUNT),
      .KEY_WIDTH (KEY_WIDTH),
      .NODE_COUNT(NODE_COUNT),
      .node_t    (node_t)
  ) u_engine (
      .clk                (clk),
      .rst_n              (rst_n),
      .idle               (engine_idle),
      .start              (accept),
      .start_op           (accept_op),
      .start_region       (accept_region),
      .start_prefix       (accept_prefix),
      .start_len          (accept_len),
      .start_slot         (accept_slot),
      .start_node         (accept_node[NODE_ID_W-1:0]),
      .start_count        (accept_count),
      .done               (done),
      .chain_valid        (chain_valid),
      .chain_slot         (chain_slot),
      .chain_node         (chain_node),
      .rsp_duplicate      (rsp_duplicate),
      .rsp_lo_valid       (rsp_lo_valid),
      .rsp_lo             (rsp_lo),
      .rsp_hi_valid       (rsp_hi_valid),
      .rsp_hi             (rsp_hi),
      .rsp_node           (rsp_node),
      .rsp_full           (rsp_full),
      .rsp_uncorrectable  (rsp_uncorrectable),
      .rsp_capped         (rsp_capped),
      .read_req           (engine_read_req),
      .read_addr          (engine_read_addr),
      .write_req          (engine_write_req),
      .write_addr         (engine_write_addr),
      .write_node         (engine_write_node),
      .read_node          (store_read_node),
      .read_uncorrectable (store_read_uncorrectable),
      .free_head_valid    (free_head_valid),
      .free_head          (free_head),
      .free_count         (free_count),
      .pop                (pop),
      .pop_second         (pop_second),
      .pop_next_valid     (pop_next_valid),
      .pop_next           (pop_next),
      .push               (push),
      .push_node          (push_node),
      .drop_list          (drop_list),
      .flush_start        (flush_start),
      .flush_region       (flush_region),
      .flush_done         (flush_done),
      .flush_uncorrectable(flush_uncorrectable),
      .fault_valid        (engine_fault),
      .fault_region_valid (engine_fault_region_valid),
      .fault_region       (engine_fault_region),
      .fault_node         (engine_fault_node)
  );

  // Tell whether the word that holds a node's owner fields can be read
  assign store_owner_uncorrectable = |store_word_uncorrectable[OWNER_LAST_WORD:OWNER_FIRST_WORD];

  // Route regions that may own a node
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      route_regions[r] = region.cfg[r].enable && !region.cfg[r].acl;
    end
  end

  // Free list, start-up sweep and flush sweep
  atc_trie_free #(
      .NODE_COUNT(NODE_COUNT),
      .node_t    (node_t)
  ) u_free (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .pop                (pop),
      .pop_second         (pop_second),
      .pop_next_valid     (pop_next_valid),
      .pop_next           (pop_next),
      .push               (push),
      .push_node          (push_node),
      .drop_list          (drop_list),
      .head_valid         (free_head_valid),
      .head               (free_head),
      .count              (free_count),
      .flush_start        (flush_start),
      .flush_region       (flush_region),
      .flush_busy         (flush_busy),
      .flush_done         (flush_done),
      .flush_uncorrectable(flush_uncorrectable),
      .read_req           (free_read_req),
      .read_addr          (free_read_addr),
      .write_req          (free_write_req),
      .write_addr         (free_write_addr),
      .write_node         (free_write_node),
      .read_node          (store_read_node),
      .read_corrected     (store_read_corrected),
      .read_uncorrectable (store_read_uncorrectable),
      .read_owner_bad     (store_owner_uncorrectable),
      .route_regions      (route_regions),
      .degrade            (sweep_degrade),
      .fault_valid        (sweep_fault),
      .fault_region_valid (sweep_fault_region_valid),
      .fault_region       (sweep_fault_region),
      .fault_node         (sweep_fault_node)
  );

  // Locked read, correct and write-back for the ECC walk
  atc_trie_ecc #(
      .NODE_COUNT(NODE_COUNT),
      .DATA_W    (NODE_DATA_W)
  ) u_ecc (
      .clk               (clk),
      .rst_n             (rst_n),
      .grant             (walk_grant),
      .req_ram           (walk.req_ram),
      .req_row           (walk.req_row),
      .busy              (walk_busy),
      .read_req          (ecc_read_req),
      .read_addr         (ecc_read_addr),
      .write_req         (ecc_write_req),
      .write_addr        (ecc_write_addr),
      .write_data        (ecc_write_data),
      .read_data         (store_read_data),
      .read_corrected    (store_read_corrected),
      .read_uncorrectable(store_read_uncorrectable),
      .rsp_valid         (walk.rsp_valid),
      .rsp_corrected     (walk.rsp_corrected),
      .rsp_uncorrectable (walk.rsp_uncorrectable),
      .rsp_dropped       (walk.rsp_dropped),
      .fault_valid       (walk_fault),
      .fault_node        (walk_fault_node)
  );

  assign walk.req_ready = walk_grant;

  // Hand the node store to the sweep, the ECC walk or the engine
  always_comb begin
    store_read_req   = engine_read_req;
    store_read_addr  = engine_read_addr;
    store_write_req  = engine_write_req;
    store_write_addr = engine_write_addr;
    store_write_node = engine_write_node;
    if (!init_done || flush_busy) begin
      store_read_req   = free_read_req;
      store_read_addr  = free_read_addr;
      store_write_req  = free_write_req;
      store_write_addr = free_write_addr;
      store_write_node = free_write_node;
    end else if (walk_grant || walk_busy) begin
      store_read_req   = ecc_read_req;
      store_read_addr  = ecc_read_addr;
      store_write_req  = ecc_write_req;
      store_write_addr = ecc_write_addr;
      store_write_node = node_t'(ecc_write_data);
    end
  end

  // Node store with SECDED
  atc_trie_nodes #(
      .NODE_COUNT(NODE_COUNT),
      .DATA_W    (NODE_DATA_W)
  ) u_nodes (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_req          (store_read_req),
      .read_addr         (store_read_addr),
      .write_req         (store_write_req),
      .write_addr        (store_write_addr),
      .write_data        (store_write_node),
      .read_valid        (store_read_valid),
      .read_data         (store_read_data),
      .read_corrected    (store_read_corrected),
      .read_uncorrectable(store_read_uncorrectable),
      .word_corrected    (store_word_corrected),
      .word_uncorrectable(store_word_uncorrectable)
  );

  assign store_read_node = node_t'(store_read_data);
  assign usage.free_nodes = free_count;
  assign init.trie_done = init_done;

  // Merge the fault sources, which never fire together
  assign fault_any = engine_fault || sweep_fault || walk_fault;
  assign fault_region_valid = engine_fault ? engine_fault_region_valid :
      sweep_fault && sweep_fault_region_valid;
  assign fault_region = engine_fault ? engine_fault_region : sweep_fault_region;
  assign fault_node = engine_fault ? engine_fault_node :
      sweep_fault ? sweep_fault_node : walk_fault_node;

  // Stage the fault a cycle, because it is judged straight from the node RAM's
  // decoded output and the record and degrade logic would not fit behind it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_region_valid_q <= 1'b0;
      stage_region_q <= '0;
      stage_node_q <= '0;
    end else begin
      stage_valid_q <= fault_any;
      stage_region_valid_q <= fault_region_valid;
      stage_region_q <= fault_region;
      stage_node_q <= fault_node;
    end
  end

  // Queue the fault record of an unreadable node word. A word reached from a region's root, or
  // met by a flush sweep with its owner fields readable, degrades its region.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
      fault_rec_q <= '0;
      fault_drop_q <= 1'b0;
      degrade_q <= '0;
    end else begin
      fault_drop_q <= 1'b0;
      degrade_q <= sweep_degrade;
      if (fault_valid_q && fault.rec_ready) begin
        fault_valid_q <= 1'b0;
      end
      if (stage_valid_q) begin
        if (stage_region_valid_q) begin
          degrade_q[stage_region_q] <= 1'b1;
        end
        if (fault_valid_q && !fault.rec_ready) begin
          fault_drop_q <= 1'b1;
        end else begin
          fault_valid_q <= 1'b1;
          fault_rec_q <= '0;
          fault_rec_q.code <= FLT_ECC_TRIE;
          fault_rec_q.region <= stage_region_valid_q ? stage_region_q : '0;
          fault_rec_q.region_valid <= stage_region_valid_q;
          fault_rec_q.detail <= FAULT_DETAIL_W'(stage_node_q);
        end
      end
    end
  end

  assign fault.rec_valid = fault_valid_q;
  assign fault.rec = fault_rec_q;
  assign fault.rec_drop = fault_drop_q;

  // Count every corrected and uncorrectable codeword read, a cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_corrected_q <= '0;
      word_uncorrectable_q <= '0;
    end else begin
      word_corrected_q <= store_read_valid ? store_word_corrected : '0;
      word_uncorrectable_q <= store_read_valid ? store_word_uncorrectable : '0;
    end
  end

  always_comb begin
    corrected_increment = '0;
    uncorrectable_increment = '0;
    for (int word = 0; word < WORD_COUNT; word++) begin
      corrected_increment += INCREMENT_W'(word_corrected_q[word]);
      uncorrectable_increment += INCREMENT_W'(word_uncorrectable_q[word]);
    end
  end

  // Drain each tally one strobe per cycle
  assign corrected_strobe = corrected_tally_q != '0;
  assign uncorrectable_strobe = uncorrectable_tally_q != '0;
  assign tally_high = (corrected_tally_q >= TALLY_W'(TALLY_HOLD)) ||
      (uncorrectable_tally_q >= TALLY_W'(TALLY_HOLD));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_tally_q <= '0;
      uncorrectable_tally_q <= '0;
    end else begin
      corrected_tally_q <= corrected_tally_q + TALLY_W'(corrected_increment) -
          TALLY_W'(corrected_strobe);
      uncorrectable_tally_q <= uncorrectable_tally_q + TALLY_W'(uncorrectable_increment) -
          TALLY_W'(uncorrectable_strobe);
    end
  end

  always_comb begin
    fault.event_strobe = '0;
    fault.event_strobe[EV_ECC_CORRECTED] = corrected_strobe;
    fault.event_strobe[EV_ECC_UNCORRECTABLE] = uncorrectable_strobe;
  end

  assign fault.degrade = degrade_q;
  assign fault.fail_close = '0;
  assign fault.recover = '0;

  // Answer on the port that made the request, quiet while in reset
  assign plan_port.chain_valid = rst_n && chain_valid && (owner_q == OWNER_PLAN);
  assign shuf_port.chain_valid = rst_n && chain_valid && (owner_q == OWNER_SHUF);
  assign plan_port.rsp_valid = rst_n && done && (owner_q == OWNER_PLAN);
  assign shuf_port.rsp_valid = rst_n && done && (owner_q == OWNER_SHUF);
  assign plan_port.chain_slot = chain_slot;
  assign shuf_port.chain_slot = chain_slot;
  assign plan_port.chain_node = NODE_W'(chain_node);
  assign shuf_port.chain_node = NODE_W'(chain_node);
  assign plan_port.rsp_duplicate = rsp_duplicate;
  assign shuf_port.rsp_duplicate = rsp_duplicate;
  assign plan_port.rsp_lo_valid = rsp_lo_valid;
  assign shuf_port.rsp_lo_valid = rsp_lo_valid;
  assign plan_port.rsp_lo = rsp_lo;
  assign shuf_port.rsp_lo = rsp_lo;
  assign plan_port.rsp_hi_valid = rsp_hi_valid;
  assign shuf_port.rsp_hi_valid = rsp_hi_valid;
  assign plan_port.rsp_hi = rsp_hi;
  assign shuf_port.rsp_hi = rsp_hi;
  assign plan_port.rsp_node = NODE_W'(rsp_node);
  assign shuf_port.rsp_node = NODE_W'(rsp_node);
  assign plan_port.rsp_full = rsp_full;
  assign shuf_port.rsp_full = rsp_full;
  assign plan_port.rsp_uncorrectable = rsp_uncorrectable;
  assign shuf_port.rsp_uncorrectable = rsp_uncorrectable;
  assign plan_port.rsp_capped = rsp_capped;
  assign shuf_port.rsp_capped = rsp_capped;

endmodule
