// Register file

module atc_csr
  import atc_pkg::*;
#(
    parameter int SLOT_COUNT = atc_pkg::SLOT_COUNT
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  s_axil_awvalid,
    output logic                                  s_axil_awready,
    input  logic                [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                [            2:0] s_axil_awprot,
    input  logic                                  s_axil_wvalid,
    output logic                                  s_axil_wready,
    input  logic                [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic                [            3:0] s_axil_wstrb,
    output logic                                  s_axil_bvalid,
    input  logic                                  s_axil_bready,
    output logic                [            1:0] s_axil_bresp,
    input  logic                                  s_axil_arvalid,
    output logic                                  s_axil_arready,
    input  logic                [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                [            2:0] s_axil_arprot,
    output logic                                  s_axil_rvalid,
    input  logic                                  s_axil_rready,
    output logic                [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic                [            1:0] s_axil_rresp,
    output logic                                  irq_completion,
    output logic                                  irq_fault,
           atc_region_if.csr                      region,
           atc_ring_if.csr                        ring,
           atc_exec_if.csr                        exec,
           atc_init_if.sink                       init,
           atc_usage_if.sink                      usage,
           atc_override_if.unit                   override,
           atc_swap_if.csr                        swap,
           atc_fault_if.sink                      fault_arb,
           atc_fault_if.sink                      fault_lkp,
           atc_fault_if.sink                      fault_shadow,
           atc_fault_if.sink                      fault_trie,
           atc_fault_if.sink                      fault_free,
           atc_fault_if.sink                      fault_shuf,
           atc_fault_if.sink                      fault_cmdq,
           atc_fault_if.sink                      fault_scrub
);

  localparam int USED_W = RING_INDEX_W;

  // Write channel state
  logic                                      aw_held;
  logic       [ AXIL_ADDR_W-1:2]             aw_addr_q;
  logic                                      w_held;
  logic       [ AXIL_DATA_W-1:0]             w_data_q;
  logic                                      b_valid_q;
  logic       [             1:0]             b_resp_q;

  // Read channel state
  logic                                      ar_held;
  logic       [ AXIL_ADDR_W-1:2]             ar_addr_q;
  logic                                      r_valid_q;
  logic       [ AXIL_DATA_W-1:0]             r_data_q;

  // Register access strobes
  logic                                      write_commit;
  logic                                      write_hold;
  logic                                      write_error;
  logic                                      ctrl_write_error;
  logic                                      region_write_error;
  logic       [ AXIL_DATA_W-1:0]             read_data;
  logic       [ AXIL_DATA_W-1:0]             ctrl_read_data;
  logic       [ AXIL_DATA_W-1:0]             region_read_data;
  logic       [ AXIL_DATA_W-1:0]             fault_read_data;

  // Links between the parts
  logic                                      own_rec_valid;
  logic                                      own_rec_ready;
  atc_fault_t                                own_rec;
  logic                                      index_illegal;
  logic                                      record_queued;
  logic       [REGION_COUNT-1:0]             degrade_request;
  logic       [REGION_COUNT-1:0]             fail_close_request;
  logic       [REGION_COUNT-1:0]             recover_request;
  logic       [REGION_COUNT-1:0][USED_W-1:0] used_count;
  logic                                      startup_active;

  // Registers are whole words, so byte lanes and protection carry no meaning here
  logic                                      unused_axil;
  assign unused_axil = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0], s_axil_awprot, s_axil_arprot,
                         s_axil_wstrb};

  // Hold AXI4-Lite ready and valid low in reset
  assign s_axil_awready = rst_n & ~aw_held & ~b_valid_q;
  assign s_axil_wready = rst_n & ~w_held & ~b_valid_q;
  assign s_axil_bvalid = rst_n & b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign s_axil_arready = rst_n & ~ar_held & ~r_valid_q;
  assign s_axil_rvalid = rst_n & r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = AXI_RESP_OKAY;

  // Commit a write once address and data are both held
  assign write_commit = aw_held & w_held & ~b_valid_q & ~write_hold;
  assign write_error = ctrl_write_error | region_write_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      aw_addr_q <= '0;
      w_held <= 1'b0;
      w_data_q <= '0;
      b_valid_q <= 1'b0;
      b_resp_q <= AXI_RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held   <= 1'b1;
        aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held   <= 1'b1;
        w_data_q <= s_axil_wdata;
      end
      if (write_commit) begin
        aw_held <= 1'b0;
        w_held <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q <= write_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // Answer one read per address, two cycles after it is taken
  assign read_data = ctrl_read_data | region_read_data | fault_read_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held   <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held   <= 1'b1;
        ar_addr_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
      end else if (ar_held) begin
        ar_held   <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= read_data;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Region occupancy at the register width
  always_comb begin
    for (int r = 0; r < REGION_COUNT; r++) begin
      used_count[r] = USED_W'(usage.used_count[r]);
    end
  end

  // Control, rings and interrupts
  atc_csr_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_commit      (write_commit),
      .write_addr        (aw_addr_q),
      .write_data        (w_data_q),
      .write_error       (ctrl_write_error),
      .read_addr         (ar_addr_q),
      .read_data         (ctrl_read_data),
      .ring              (ring),
      .init_done         (init.all_done),
      .init_error        (init.arb_error),
      .exec_busy         (exec.busy),
      .record_queued     (record_queued),
      .own_rec_valid     (own_rec_valid),
      .own_rec_ready     (own_rec_ready),
      .own_rec           (own_rec),
      .index_illegal     (index_illegal),
      .started           (region.started),
      .scrub_enable      (region.scrub_enable),
      .device_latency    (region.device_latency),
      .global_fail_action(region.global_fail_action),
      .irq_completion    (irq_completion),
      .irq_fault         (irq_fault)
  );

  // Hold further writes until the last index fault record is taken
  assign write_hold = own_rec_valid;

  // Flag start-up from START until INIT_DONE
  assign startup_active = region.started & ~init.all_done;

  // Region registers and interlocks
  atc_csr_region #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_region (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_commit      (write_commit),
      .write_addr        (aw_addr_q),
      .write_data        (w_data_q),
      .write_error       (region_write_error),
      .read_addr         (ar_addr_q),
      .read_data         (region_read_data),
      .used_count        (used_count),
      .exec_busy         (exec.busy),
      .exec_region       (exec.region),
      .exec_swap         (exec.swap),
      .exec_repair       (exec.repair),
      .stray_lost        (usage.stray_lost),
      .startup_active    (startup_active),
      .flush             (override.flush),
      .degrade_request   (degrade_request),
      .fail_close_request(fail_close_request),
      .recover_request   (recover_request),
      .swap_commit       (swap.commit),
      .swap_table_map    (swap.table_map),
      .batch_set         (swap.batch_set),
      .batch_clear       (swap.batch_clear),
      .cfg               (region.cfg),
      .degraded          (region.degraded),
      .fail_closed       (region.fail_closed),
      .table_map         (region.table_map),
      .batch_error       (region.batch_error)
  );

  // Fault queue and event counters
  atc_csr_fault u_fault (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_commit      (write_commit),
      .write_addr        (aw_addr_q),
      .read_addr         (ar_addr_q),
      .read_data         (fault_read_data),
      .fault_arb         (fault_arb),
      .fault_lkp         (fault_lkp),
      .fault_shadow      (fault_shadow),
      .fault_trie        (fault_trie),
      .fault_free        (fault_free),
      .fault_shuf        (fault_shuf),
      .fault_cmdq        (fault_cmdq),
      .fault_scrub       (fault_scrub),
      .own_rec_valid     (own_rec_valid),
      .own_rec_ready     (own_rec_ready),
      .own_rec           (own_rec),
      .index_illegal     (index_illegal),
      .record_queued     (record_queued),
      .degrade_request   (degrade_request),
      .fail_close_request(fail_close_request),
      .recover_request   (recover_request)
  );

  // Override bits other than flush are read by the lookup path only
  logic unused_override;
  assign unused_override = ^{override.repair, override.busy_valid, override.busy_slot, usage.free_nodes};

endmodule
