// ACL priority band table

module atc_free_band
  import atc_pkg::*;
#(
    parameter  int SLOT_COUNT = atc_pkg::SLOT_COUNT,
    localparam int SLOT_W     = $clog2(SLOT_COUNT)
) (
    input logic clk,
    input logic rst_n,

    input  logic                          start,
    input  atc_free_op_e                  start_op,
    input  logic         [  REGION_W-1:0] start_region,
    input  logic         [PRIORITY_W-1:0] start_priority,
    input  logic         [    SLOT_W-1:0] start_slot,
    input  logic                          start_first,
    input  logic                          start_pair,
    output logic                          busy,
    output logic                          sweep_done,

    output logic              find_valid,
    output logic [SLOT_W-1:0] find_lo,
    output logic [SLOT_W-1:0] find_hi,
    output logic              find_first,
    output logic              find_pair,
    input  logic              find_rsp_valid,
    input  logic              find_rsp_found,
    input  logic [SLOT_W-1:0] find_rsp_slot,

    input  logic                  pipe_empty,
    output logic                  done,
    output logic                  done_lo_valid,
    output logic [    SLOT_W-1:0] done_lo,
    output logic                  done_hi_valid,
    output logic [    SLOT_W-1:0] done_hi,
    output logic                  done_uncorrectable,
    output logic                  done_found,
    output logic [PRIORITY_W-1:0] done_priority,

    atc_walk_if.owner   walk,
    atc_fault_if.source fault
);

  localparam int BAND_COUNT = REGION_COUNT * PRIORITY_COUNT;
  localparam int BAND_ADDR_W = $clog2(BAND_COUNT);

  typedef struct packed {
    logic [SLOT_W:0]   count;
    logic [SLOT_W-1:0] first;
    logic [SLOT_W-1:0] last;
  } band_t;

  localparam int BAND_DATA_W = $bits(band_t);
  localparam int BAND_CODE_W = BAND_DATA_W + atc_secded_check_w(BAND_DATA_W) + 1;

  typedef enum logic [4:0] {
    B_SWEEP,
    B_IDLE,
    B_NEIGHBORS,
    B_READ_LO,
    B_LO_DATA,
    B_HI_DATA,
    B_READ,
    B_DATA,
    B_MODIFY,
    B_FIND,
    B_FIND_WAIT,
    B_WRITE,
    B_NEXT_READ,
    B_NEXT_DATA,
    B_FLUSH,
    B_WALK_READ,
    B_WALK_DATA,
    B_WALK_WRITE,
    B_WALK_DONE,
    B_DONE
  } band_state_e;

  band_state_e                                           state;
  atc_free_op_e                                          op_q;
  logic         [      REGION_W-1:0]                     region_q;
  logic         [    PRIORITY_W-1:0]                     priority_q;
  logic         [        SLOT_W-1:0]                     slot_q;
  logic                                                  first_q;
  logic                                                  pair_q;
  logic         [   BAND_ADDR_W-1:0]                     sweep_addr;
  logic                                                  sweep_done_q;

  // Non-empty bands per region
  logic         [  REGION_COUNT-1:0][PRIORITY_COUNT-1:0] nonempty;

  // Neighbor search
  logic         [PRIORITY_COUNT-1:0]                     start_row;
  logic         [PRIORITY_COUNT-1:0]                     start_below;
  logic         [PRIORITY_COUNT-1:0]                     below_bits;
  logic         [PRIORITY_COUNT-1:0]                     above_bits;
  logic                                                  below_found;
  logic         [    PRIORITY_W-1:0]                     below_index;
  logic                                                  above_found;
  logic         [    PRIORITY_W-1:0]                     above_index;
  logic         [PRIORITY_COUNT-1:0]                     unused_below_onehot;
  logic         [PRIORITY_COUNT-1:0]                     unused_above_onehot;
  logic                                                  below_valid_q;
  logic         [    PRIORITY_W-1:0]                     below_q;
  logic                                                  above_valid_q;
  logic         [    PRIORITY_W-1:0]                     above_q;
  logic         [        SLOT_W-1:0]                     bound_lo_q;
  logic         [        SLOT_W-1:0]                     bound_hi_q;

  // Entry update
  band_t                                                 entry_q;
  band_t                                                 new_q;
  logic                                                  uncorrectable_q;
  logic                                                  find_sets_first_q;
  logic         [        SLOT_W-1:0]                     find_lo_q;
  logic         [        SLOT_W-1:0]                     find_hi_q;
  logic                                                  find_lowest_q;

  // Next band and flush
  logic                                                  next_found_q;
  logic         [    PRIORITY_W-1:0]                     next_priority_q;
  logic         [    PRIORITY_W-1:0]                     flush_priority_q;

  // ECC walk
  logic                                                  walk_take;
  logic                                                  walk_corrected_q;
  logic                                                  walk_report;

  // RAM port
  logic                                                  ram_req;
  logic                                                  ram_write;
  logic         [   BAND_ADDR_W-1:0]                     ram_addr;
  logic         [   BAND_CODE_W-1:0]                     ram_wdata;
  logic         [   BAND_CODE_W-1:0]                     ram_rdata;
  logic         [   BAND_CODE_W-1:0]                     new_code;
  band_t                                                 read_entry;
  logic                                                  read_corrected;
  logic                                                  read_uncorrectable;
  logic                                                  read_valid_q;

  // Fault reporting
  logic                                                  report;
  logic                                                  rec_valid_q;
  atc_fault_t                                            rec_q;
  logic                                                  rec_drop_q;
  logic         [  REGION_COUNT-1:0]                     degrade_q;

  assign busy = (state != B_IDLE) && (state != B_SWEEP);
  assign sweep_done = sweep_done_q;

  // Split the region's non-empty bands at the priority when the request is
  // taken, since the region select, the shift and the 256-bit search do not
  // fit in one cycle together. No band changes between the two cycles.
  assign start_row = nonempty[start_region];
  assign start_below = ~({PRIORITY_COUNT{1'b1}} << start_priority);

  atc_free_find_first #(
      .WIDTH(PRIORITY_COUNT)
  ) u_below (
      .bits  (below_bits),
      .lowest(1'b0),
      .found (below_found),
      .index (below_index),
      .onehot(unused_below_onehot)
  );

  atc_free_find_first #(
      .WIDTH(PRIORITY_COUNT)
  ) u_above (
      .bits  (above_bits),
      .lowest(1'b1),
      .found (above_found),
      .index (above_index),
      .onehot(unused_above_onehot)
  );

  // Band word storage
  atc_ram_1p #(
      .DEPTH(BAND_COUNT),
      .WIDTH(BAND_CODE_W)
  ) u_ram (
      .clk  (clk),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  atc_secded_dec #(
      .DATA_W(BAND_DATA_W)
  ) u_dec (
      .code         (ram_rdata),
      .data         (read_entry),
      .corrected    (read_corrected),
      .uncorrectable(read_uncorrectable)
  );

  atc_secded_enc #(
      .DATA_W(BAND_DATA_W)
  ) u_enc (
      .data(new_q),
      .code(new_code)
  );

  // Drive the RAM port
  always_comb begin
    ram_req   = 1'b0;
    ram_write = 1'b0;
    ram_addr  = {region_q, priority_q};
    ram_wdata = new_code;
    case (state)
      B_SWEEP: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
        ram_addr  = sweep_addr;
        ram_wdata = '0;
      end
      B_READ_LO: begin
        ram_req  = below_valid_q;
        ram_addr = {region_q, below_q};
      end
      B_LO_DATA: begin
        ram_req  = above_valid_q;
        ram_addr = {region_q, above_q};
      end
      B_READ: begin
        ram_req = 1'b1;
      end
      B_WRITE, B_WALK_WRITE: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
      end
      B_NEXT_READ: begin
        ram_req  = next_found_q;
        ram_addr = {region_q, next_priority_q};
      end
      B_FLUSH: begin
        ram_req   = 1'b1;
        ram_write = 1'b1;
        ram_addr  = {region_q, flush_priority_q};
        ram_wdata = '0;
      end
      B_WALK_READ: begin
        ram_req = 1'b1;
      end
      default: begin
        ram_req = 1'b0;
      end
    endcase
  end

  // Internal search of used slots inside the band
  assign find_valid = (state == B_FIND);
  assign find_lo = find_lo_q;
  assign find_hi = find_hi_q;
  assign find_first = find_lowest_q;
  assign find_pair = pair_q;

  // Response
  assign done = (state == B_DONE) && pipe_empty;
  assign done_lo_valid = ((op_q == FREE_BAND_WINDOW) && below_valid_q && !uncorrectable_q) ||
      done_found;
  assign done_lo = bound_lo_q;
  assign done_hi_valid = ((op_q == FREE_BAND_WINDOW) && above_valid_q && !uncorrectable_q) ||
      done_found;
  assign done_hi = bound_hi_q;
  assign done_uncorrectable = uncorrectable_q;
  assign done_found = (op_q == FREE_BAND_NEXT) && next_found_q && !uncorrectable_q;
  assign done_priority = next_priority_q;
  assign report = (done && uncorrectable_q) || walk_report;

  // Take a walk request only when no port wants the engine
  assign walk.req_ready = (state == B_IDLE) && !start && rst_n;
  assign walk_take = walk.req_valid && walk.req_ready;
  assign walk_report = (state == B_WALK_DATA) && read_uncorrectable;
  assign walk.rsp_valid = (state == B_WALK_DONE);
  assign walk.rsp_corrected = walk_corrected_q;
  assign walk.rsp_uncorrectable = uncorrectable_q;
  assign walk.rsp_dropped = 1'b0;

  // Every row of this RAM is a band row, so the RAM select and the top row bits carry nothing
  logic unused_walk;
  assign unused_walk = ^{walk.req_ram, walk.req_row};

  // Sequence one band operation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= B_SWEEP;
      op_q <= FREE_FIND;
      region_q <= '0;
      priority_q <= '0;
      below_bits <= '0;
      above_bits <= '0;
      slot_q <= '0;
      first_q <= 1'b0;
      pair_q <= 1'b0;
      sweep_addr <= '0;
      sweep_done_q <= 1'b0;
      nonempty <= '0;
      below_valid_q <= 1'b0;
      below_q <= '0;
      above_valid_q <= 1'b0;
      above_q <= '0;
      bound_lo_q <= '0;
      bound_hi_q <= '0;
      entry_q <= '0;
      new_q <= '0;
      uncorrectable_q <= 1'b0;
      find_sets_first_q <= 1'b0;
      find_lo_q <= '0;
      find_hi_q <= '0;
      find_lowest_q <= 1'b0;
      next_found_q <= 1'b0;
      next_priority_q <= '0;
      flush_priority_q <= '0;
      walk_corrected_q <= 1'b0;
    end else begin
      case (state)
        B_SWEEP: begin
          sweep_addr <= sweep_addr + 1'b1;
          if (sweep_addr == BAND_ADDR_W'(BAND_COUNT - 1)) begin
            sweep_done_q <= 1'b1;
            state <= B_IDLE;
          end
        end

        // Split the bands on every idle cycle, so the wide split registers do not wait for the
        // request's handshake
        B_IDLE: begin
          below_bits <= start_row & start_below;
          above_bits <= start_row & ~start_below & ~(PRIORITY_COUNT'(1) << start_priority);
          if (start) begin
            op_q <= start_op;
            region_q <= start_region;
            priority_q <= start_priority;
            slot_q <= start_slot;
            first_q <= start_first;
            pair_q <= start_pair;
            below_valid_q <= 1'b0;
            above_valid_q <= 1'b0;
            uncorrectable_q <= 1'b0;
            next_found_q <= 1'b0;
            flush_priority_q <= '0;
            case (start_op)
              FREE_BAND_WINDOW, FREE_BAND_NEXT: state <= B_NEIGHBORS;
              FREE_FLUSH_BANDS: state <= B_FLUSH;
              default: state <= B_READ;
            endcase
          end else if (walk_take) begin
            op_q <= FREE_FIND;
            {region_q, priority_q} <= BAND_ADDR_W'(walk.req_row);
            slot_q <= '0;
            pair_q <= 1'b0;
            uncorrectable_q <= 1'b0;
            walk_corrected_q <= 1'b0;
            state <= B_WALK_READ;
          end
        end

        B_NEIGHBORS: begin
          below_valid_q <= below_found;
          below_q <= below_index;
          above_valid_q <= above_found;
          above_q <= above_index;
          next_found_q <= first_q ? above_found : below_found;
          next_priority_q <= first_q ? above_index : below_index;
          state <= (op_q == FREE_BAND_NEXT) ? B_NEXT_READ : B_READ_LO;
        end

        B_NEXT_READ: begin
          state <= B_NEXT_DATA;
        end

        // Return the neighbor's bounds as they are stored
        B_NEXT_DATA: begin
          if (next_found_q) begin
            bound_lo_q <= read_entry.first;
            bound_hi_q <= read_entry.last;
            uncorrectable_q <= read_uncorrectable;
          end
          state <= B_DONE;
        end

        // Write one zero row per cycle and forget the region's bands
        B_FLUSH: begin
          nonempty[region_q] <= '0;
          flush_priority_q   <= flush_priority_q + 1'b1;
          if (flush_priority_q == PRIORITY_W'(PRIORITY_COUNT - 1)) begin
            state <= B_DONE;
          end
        end

        B_WALK_READ: begin
          state <= B_WALK_DATA;
        end

        // Write the corrected row back before any other access, leaving an uncorrectable one alone
        B_WALK_DATA: begin
          new_q <= read_entry;
          uncorrectable_q <= read_uncorrectable;
          walk_corrected_q <= read_corrected && !read_uncorrectable;
          state <= (read_corrected && !read_uncorrectable) ? B_WALK_WRITE : B_WALK_DONE;
        end

        B_WALK_WRITE: begin
          state <= B_WALK_DONE;
        end

        B_WALK_DONE: begin
          state <= B_IDLE;
        end

        B_READ_LO: begin
          state <= B_LO_DATA;
        end

        // Take the lower band's last slot while the upper band is read
        B_LO_DATA: begin
          if (below_valid_q) begin
            bound_lo_q <= read_entry.last;
            uncorrectable_q <= read_uncorrectable;
          end
          state <= B_HI_DATA;
        end

        B_HI_DATA: begin
          if (above_valid_q) begin
            bound_hi_q <= read_entry.first;
            uncorrectable_q <= uncorrectable_q | read_uncorrectable;
          end
          state <= B_DONE;
        end

        B_READ: begin
          state <= B_DATA;
        end

        B_DATA: begin
          entry_q <= read_entry;
          uncorrectable_q <= read_uncorrectable;
          state <= B_MODIFY;
        end

        B_MODIFY: begin
          new_q <= entry_q;
          if (uncorrectable_q) begin
            state <= B_DONE;
          end else if (op_q == FREE_BAND_ADD) begin
            new_q.count <= entry_q.count + 1'b1;
            if ((entry_q.count == '0) || (slot_q < entry_q.first)) begin
              new_q.first <= slot_q;
            end
            if ((entry_q.count == '0) || (slot_q > entry_q.last)) begin
              new_q.last <= slot_q;
            end
            state <= B_WRITE;
          end else if (entry_q.count <= (SLOT_W + 1)'(1)) begin
            new_q <= '0;
            state <= B_WRITE;
          end else begin
            new_q.count <= entry_q.count - 1'b1;
            state <= B_WRITE;
            // Search the rest of the band for its new first or last used slot, or in a wide
            // region for the head of its new first or last used pair
            if ((slot_q == entry_q.first) && (slot_q != entry_q.last)) begin
              find_lo_q <= slot_q + 1'b1;
              find_hi_q <= entry_q.last;
              find_lowest_q <= 1'b1;
              find_sets_first_q <= 1'b1;
              state <= B_FIND;
            end else if ((slot_q == entry_q.last) && (slot_q != entry_q.first)) begin
              find_lo_q <= entry_q.first;
              find_hi_q <= slot_q - 1'b1;
              find_lowest_q <= 1'b0;
              find_sets_first_q <= 1'b0;
              state <= B_FIND;
            end
          end
        end

        B_FIND: begin
          state <= B_FIND_WAIT;
        end

        B_FIND_WAIT: begin
          if (find_rsp_valid) begin
            if (find_rsp_found && find_sets_first_q) begin
              new_q.first <= find_rsp_slot;
            end
            if (find_rsp_found && !find_sets_first_q) begin
              new_q.last <= find_rsp_slot;
            end
            state <= B_WRITE;
          end
        end

        B_WRITE: begin
          if (op_q == FREE_BAND_ADD) begin
            nonempty[region_q][priority_q] <= 1'b1;
          end else if (new_q.count == '0) begin
            nonempty[region_q][priority_q] <= 1'b0;
          end
          state <= B_DONE;
        end

        B_DONE: begin
          if (pipe_empty) begin
            state <= B_IDLE;
          end
        end

        default: begin
          state <= B_IDLE;
        end
      endcase
    end
  end

  // Queue one fault record per uncorrectable band word, and drop it while one is pending
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      rec_q <= '0;
      rec_drop_q <= 1'b0;
      degrade_q <= '0;
    end else begin
      rec_drop_q <= 1'b0;
      degrade_q  <= '0;
      if (rec_valid_q && fault.rec_ready) begin
        rec_valid_q <= 1'b0;
      end
      if (report) begin
        degrade_q[region_q] <= 1'b1;
        if (rec_valid_q && !fault.rec_ready) begin
          rec_drop_q <= 1'b1;
        end else begin
          rec_valid_q <= 1'b1;
          rec_q.code <= FLT_ECC_BAND;
          rec_q.region <= region_q;
          rec_q.region_valid <= 1'b1;
          rec_q.slot <= 12'(slot_q);
          rec_q.detail <= FAULT_DETAIL_W'({op_q, priority_q});
        end
      end
    end
  end

  assign fault.rec_valid = rec_valid_q;
  assign fault.rec = rec_q;
  assign fault.rec_drop = rec_drop_q;

  // Count every band word read that was corrected or could not be read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= ram_req && !ram_write;
    end
  end

  always_comb begin
    fault.event_strobe = '0;
    fault.event_strobe[EV_ECC_CORRECTED] = read_valid_q && read_corrected && !read_uncorrectable;
    fault.event_strobe[EV_ECC_UNCORRECTABLE] = read_valid_q && read_uncorrectable;
  end

  assign fault.degrade = degrade_q;
  assign fault.fail_close = '0;
  assign fault.recover = '0;

endmodule
