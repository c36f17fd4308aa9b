// Register file control, rings and interrupts

module atc_csr_ctrl
  import atc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             write_commit,
    input  logic           [AXIL_ADDR_W-1:2] write_addr,
    input  logic           [AXIL_DATA_W-1:0] write_data,
    output logic                             write_error,
    input  logic           [AXIL_ADDR_W-1:2] read_addr,
    output logic           [AXIL_DATA_W-1:0] read_data,
           atc_ring_if.csr                   ring,
    input  logic                             init_done,
    input  logic                             init_error,
    input  logic                             exec_busy,
    input  logic                             record_queued,
    output logic                             own_rec_valid,
    input  logic                             own_rec_ready,
    output atc_fault_t                       own_rec,
    output logic                             index_illegal,
    output logic                             started,
    output logic                             scrub_enable,
    output logic           [  LATENCY_W-1:0] device_latency,
    output logic           [   ACTION_W-1:0] global_fail_action,
    output logic                             irq_completion,
    output logic                             irq_fault
);

  localparam int LOG2_W = 4;
  localparam int BASE_LO_SHIFT = 6;
  localparam int ERR_W = 4;
  localparam int IRQ_W = 2;
  localparam logic [LATENCY_W-1:0] LATENCY_RESET = LATENCY_W'(DEVICE_LATENCY_MAX);
  localparam logic [LOG2_W-1:0] LOG2_RESET = LOG2_W'(RING_LOG2_MIN);

  // Control register
  logic                              cmd_enable;
  logic                              cpl_enable;
  logic                              quiesce;

  // Ring registers
  logic [AXI_ADDR_W-1:BASE_LO_SHIFT] cmd_base;
  logic [                LOG2_W-1:0] cmd_log2_size;
  logic [          RING_INDEX_W-1:0] cmd_prod;
  logic [          RING_INDEX_W-1:0] cmd_cons;
  logic [AXI_ADDR_W-1:BASE_LO_SHIFT] cpl_base;
  logic [                LOG2_W-1:0] cpl_log2_size;
  logic [          RING_INDEX_W-1:0] cpl_prod;
  logic [          RING_INDEX_W-1:0] cpl_cons;

  // Status and interrupts
  logic [                 ERR_W-1:0] err_status;
  logic [                 IRQ_W-1:0] irq_status;
  logic [                 IRQ_W-1:0] irq_enable;
  logic                              cpl_halted_q;

  // Ring arithmetic
  logic [          RING_INDEX_W-1:0] cmd_size;
  logic [          RING_INDEX_W-1:0] cmd_wrap_mask;
  logic [          RING_INDEX_W-1:0] cpl_size;
  logic [          RING_INDEX_W-1:0] cpl_wrap_mask;
  logic [          RING_INDEX_W-1:0] new_index;
  logic [          RING_INDEX_W-1:0] cmd_new_ahead;
  logic [          RING_INDEX_W-1:0] cmd_old_ahead;
  logic [          RING_INDEX_W-1:0] cpl_new_step;
  logic [          RING_INDEX_W-1:0] cpl_pending;
  logic                              cmd_prod_legal;
  logic                              cpl_cons_legal;

  // Write decode
  logic                              write_ctrl;
  logic                              write_latency;
  logic                              write_global_fail;
  logic                              write_cmd_base_lo;
  logic                              write_cmd_base_hi;
  logic                              write_cmd_log2;
  logic                              write_cmd_prod;
  logic                              write_cpl_base_lo;
  logic                              write_cpl_base_hi;
  logic                              write_cpl_log2;
  logic                              write_cpl_cons;
  logic                              write_err_status;
  logic                              write_irq_status;
  logic                              write_irq_enable;
  logic                              latency_legal;
  logic                              log2_legal;
  logic                              cmd_prod_illegal;
  logic                              cpl_cons_illegal;
  logic                              cmd_enable_rise;
  logic                              cpl_enable_rise;
  logic                              cpl_halt_rise;

  // Decode ring sizes
  assign cmd_size = RING_INDEX_W'(1) << cmd_log2_size;
  assign cmd_wrap_mask = (cmd_size << 1) - RING_INDEX_W'(1);
  assign cpl_size = RING_INDEX_W'(1) << cpl_log2_size;
  assign cpl_wrap_mask = (cpl_size << 1) - RING_INDEX_W'(1);

  // Check the host index writes
  assign new_index = write_data[RING_INDEX_W-1:0];
  assign cmd_new_ahead = (new_index - cmd_cons) & cmd_wrap_mask;
  assign cmd_old_ahead = (cmd_prod - cmd_cons) & cmd_wrap_mask;
  assign cmd_prod_legal = ((write_data & ~AXIL_DATA_W'(cmd_wrap_mask)) == '0) &&
      (cmd_new_ahead >= cmd_old_ahead) && (cmd_new_ahead <= cmd_size);
  assign cpl_new_step = (new_index - cpl_cons) & cpl_wrap_mask;
  assign cpl_pending = (cpl_prod - cpl_cons) & cpl_wrap_mask;
  assign cpl_cons_legal = ((write_data & ~AXIL_DATA_W'(cpl_wrap_mask)) == '0) &&
      (cpl_new_step <= cpl_pending);

  // Decode the write address
  always_comb begin
    write_ctrl = 1'b0;
    write_latency = 1'b0;
    write_global_fail = 1'b0;
    write_cmd_base_lo = 1'b0;
    write_cmd_base_hi = 1'b0;
    write_cmd_log2 = 1'b0;
    write_cmd_prod = 1'b0;
    write_cpl_base_lo = 1'b0;
    write_cpl_base_hi = 1'b0;
    write_cpl_log2 = 1'b0;
    write_cpl_cons = 1'b0;
    write_err_status = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    if (write_commit) begin
      unique case (write_addr)
        CSR_CTRL[AXIL_ADDR_W-1:2]: write_ctrl = 1'b1;
        CSR_DEVICE_LATENCY[AXIL_ADDR_W-1:2]: write_latency = 1'b1;
        CSR_GLOBAL_FAIL_ACTION[AXIL_ADDR_W-1:2]: write_global_fail = 1'b1;
        CSR_CMD_BASE_LO[AXIL_ADDR_W-1:2]: write_cmd_base_lo = 1'b1;
        CSR_CMD_BASE_HI[AXIL_ADDR_W-1:2]: write_cmd_base_hi = 1'b1;
        CSR_CMD_LOG2_SIZE[AXIL_ADDR_W-1:2]: write_cmd_log2 = 1'b1;
        CSR_CMD_PROD[AXIL_ADDR_W-1:2]: write_cmd_prod = 1'b1;
        CSR_CPL_BASE_LO[AXIL_ADDR_W-1:2]: write_cpl_base_lo = 1'b1;
        CSR_CPL_BASE_HI[AXIL_ADDR_W-1:2]: write_cpl_base_hi = 1'b1;
        CSR_CPL_LOG2_SIZE[AXIL_ADDR_W-1:2]: write_cpl_log2 = 1'b1;
        CSR_CPL_CONS[AXIL_ADDR_W-1:2]: write_cpl_cons = 1'b1;
        CSR_ERR_STATUS[AXIL_ADDR_W-1:2]: write_err_status = 1'b1;
        CSR_IRQ_STATUS[AXIL_ADDR_W-1:2]: write_irq_status = 1'b1;
        CSR_IRQ_ENABLE[AXIL_ADDR_W-1:2]: write_irq_enable = 1'b1;
        default: ;
      endcase
    end
  end

  // Judge each write
  assign latency_legal = !started &&
      (write_data[LATENCY_W-1:0] >= LATENCY_W'(DEVICE_LATENCY_MIN)) &&
      (write_data[LATENCY_W-1:0] <= LATENCY_W'(DEVICE_LATENCY_MAX));
  assign log2_legal = (write_data[LOG2_W-1:0] >= LOG2_W'(RING_LOG2_MIN)) &&
      (write_data[LOG2_W-1:0] <= LOG2_W'(RING_LOG2_MAX));
  assign cmd_prod_illegal = write_cmd_prod && !cmd_prod_legal;
  assign cpl_cons_illegal = write_cpl_cons && !cpl_cons_legal;
  assign write_error = (write_latency && !latency_legal) ||
      ((write_cmd_base_lo || write_cmd_base_hi) && cmd_enable) ||
      (write_cmd_log2 && (cmd_enable || !log2_legal)) ||
      ((write_cpl_base_lo || write_cpl_base_hi) && cpl_enable) ||
      (write_cpl_log2 && (cpl_enable || !log2_legal)) || cmd_prod_illegal || cpl_cons_illegal;
  assign index_illegal = cmd_prod_illegal || cpl_cons_illegal;

  assign cmd_enable_rise = write_ctrl && write_data[CTRL_CMD_ENABLE] && !cmd_enable;
  assign cpl_enable_rise = write_ctrl && write_data[CTRL_CPL_ENABLE] && !cpl_enable;
  assign cpl_halt_rise = ring.cpl_halted && !cpl_halted_q;

  // Update control and configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      cmd_enable <= 1'b0;
      cpl_enable <= 1'b0;
      quiesce <= 1'b0;
      scrub_enable <= 1'b0;
      device_latency <= LATENCY_RESET;
      global_fail_action <= '0;
      cmd_base <= '0;
      cmd_log2_size <= LOG2_RESET;
      cpl_base <= '0;
      cpl_log2_size <= LOG2_RESET;
      irq_enable <= '0;
      cpl_halted_q <= 1'b0;
    end else begin
      cpl_halted_q <= ring.cpl_halted;
      if (write_ctrl) begin
        started <= started | write_data[CTRL_START];
        cmd_enable <= write_data[CTRL_CMD_ENABLE];
        cpl_enable <= write_data[CTRL_CPL_ENABLE];
        quiesce <= write_data[CTRL_QUIESCE];
        scrub_enable <= write_data[CTRL_SCRUB_ENABLE];
      end
      if (write_latency && latency_legal) begin
        device_latency <= write_data[LATENCY_W-1:0];
      end
      if (write_global_fail) begin
        global_fail_action <= write_data;
      end
      if (write_cmd_base_lo && !cmd_enable) begin
        cmd_base[AXIL_DATA_W-1:BASE_LO_SHIFT] <= write_data[AXIL_DATA_W-1:BASE_LO_SHIFT];
      end
      if (write_cmd_base_hi && !cmd_enable) begin
        cmd_base[AXI_ADDR_W-1:AXIL_DATA_W] <= write_data;
      end
      if (write_cmd_log2 && !cmd_enable && log2_legal) begin
        cmd_log2_size <= write_data[LOG2_W-1:0];
      end
      if (write_cpl_base_lo && !cpl_enable) begin
        cpl_base[AXIL_DATA_W-1:BASE_LO_SHIFT] <= write_data[AXIL_DATA_W-1:BASE_LO_SHIFT];
      end
      if (write_cpl_base_hi && !cpl_enable) begin
        cpl_base[AXI_ADDR_W-1:AXIL_DATA_W] <= write_data;
      end
      if (write_cpl_log2 && !cpl_enable && log2_legal) begin
        cpl_log2_size <= write_data[LOG2_W-1:0];
      end
      if (write_irq_enable) begin
        irq_enable <= write_data[IRQ_W-1:0];
      end
    end
  end

  // Move the ring indices, an enable edge clearing both of its ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_prod <= '0;
      cmd_cons <= '0;
      cpl_prod <= '0;
      cpl_cons <= '0;
    end else begin
      if (cmd_enable_rise) begin
        cmd_prod <= '0;
        cmd_cons <= '0;
      end else begin
        if (write_cmd_prod && cmd_prod_legal) begin
          cmd_prod <= new_index;
        end
        if (ring.cmd_cons_advance) begin
          cmd_cons <= (cmd_cons + RING_INDEX_W'(1)) & cmd_wrap_mask;
        end
      end
      if (cpl_enable_rise) begin
        cpl_prod <= '0;
        cpl_cons <= '0;
      end else begin
        if (write_cpl_cons && cpl_cons_legal) begin
          cpl_cons <= new_index;
        end
        if (ring.cpl_prod_advance) begin
          cpl_prod <= (cpl_prod + RING_INDEX_W'(1)) & cpl_wrap_mask;
        end
      end
    end
  end

  // Latch error and interrupt causes, a new cause winning over a clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
      irq_status <= '0;
    end else begin
      err_status <= (err_status & ~(write_err_status ? write_data[ERR_W-1:0] : '0)) |
          (ERR_W'(cmd_prod_illegal) << ERR_CMD_PROD_ILLEGAL) |
          (ERR_W'(cpl_cons_illegal) << ERR_CPL_CONS_ILLEGAL) |
          (ERR_W'(cpl_halt_rise) << ERR_CPL_WRITE_ERROR) |
          (ERR_W'(ring.fetch_error) << ERR_FETCH_ERROR);
      irq_status <= (irq_status & ~(write_irq_status ? write_data[IRQ_W-1:0] : '0)) |
          (IRQ_W'(ring.cpl_prod_advance) << IRQ_COMPLETION) |
          (IRQ_W'(record_queued || index_illegal) << IRQ_FAULT);
    end
  end

  // Queue one fault record per refused index write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_rec_valid <= 1'b0;
      own_rec <= '0;
    end else begin
      if (index_illegal) begin
        own_rec_valid <= 1'b1;
        own_rec.code <= cmd_prod_illegal ? FLT_CMD_PROD_ILLEGAL : FLT_CPL_CONS_ILLEGAL;
        own_rec.region <= '0;
        own_rec.region_valid <= 1'b0;
        own_rec.slot <= '0;
        own_rec.detail <= {
          3'b000, (cmd_prod_illegal ? cmd_prod : cpl_cons), write_data[FAULT_DETAIL_W/2-1:0]
        };
      end else if (own_rec_ready) begin
        own_rec_valid <= 1'b0;
      end
    end
  end

  // Interrupt lines, low in reset
  assign irq_completion = rst_n & irq_status[IRQ_COMPLETION] & irq_enable[IRQ_COMPLETION];
  assign irq_fault = rst_n & irq_status[IRQ_FAULT] & irq_enable[IRQ_FAULT];

  // Drive the ring interface
  assign ring.cmd_enable = cmd_enable;
  assign ring.cmd_base = {cmd_base, BASE_LO_SHIFT'(0)};
  assign ring.cmd_log2_size = cmd_log2_size;
  assign ring.cmd_prod = cmd_prod;
  assign ring.cmd_cons = cmd_cons;
  assign ring.cpl_enable = cpl_enable;
  assign ring.cpl_base = {cpl_base, BASE_LO_SHIFT'(0)};
  assign ring.cpl_log2_size = cpl_log2_size;
  assign ring.cpl_cons = cpl_cons;
  assign ring.cpl_prod = cpl_prod;
  assign ring.quiesce = quiesce;

  // Read the control registers
  always_comb begin
    read_data = '0;
    unique case (read_addr)
      CSR_ID[AXIL_ADDR_W-1:2]: read_data = ATC_ID_VALUE;
      CSR_VERSION[AXIL_ADDR_W-1:2]: read_data = ATC_VERSION_VALUE;
      CSR_CTRL[AXIL_ADDR_W-1:2]: begin
        read_data[CTRL_START] = started;
        read_data[CTRL_CMD_ENABLE] = cmd_enable;
        read_data[CTRL_CPL_ENABLE] = cpl_enable;
        read_data[CTRL_QUIESCE] = quiesce;
        read_data[CTRL_SCRUB_ENABLE] = scrub_enable;
      end
      CSR_STATUS[AXIL_ADDR_W-1:2]: begin
        read_data[STATUS_INIT_DONE] = init_done;
        read_data[STATUS_STARTED] = started;
        read_data[STATUS_IDLE] = ring.idle;
        read_data[STATUS_CPL_HALTED] = ring.cpl_halted;
        read_data[STATUS_INIT_ERROR] = init_error;
        read_data[STATUS_EXEC_BUSY] = exec_busy;
      end
      CSR_DEVICE_LATENCY[AXIL_ADDR_W-1:2]: read_data[LATENCY_W-1:0] = device_latency;
      CSR_GLOBAL_FAIL_ACTION[AXIL_ADDR_W-1:2]: read_data = global_fail_action;
      CSR_CMD_BASE_LO[AXIL_ADDR_W-1:2]:
      read_data[AXIL_DATA_W-1:BASE_LO_SHIFT] = cmd_base[AXIL_DATA_W-1:BASE_LO_SHIFT];
      CSR_CMD_BASE_HI[AXIL_ADDR_W-1:2]: read_data = cmd_base[AXI_ADDR_W-1:AXIL_DATA_W];
      CSR_CMD_LOG2_SIZE[AXIL_ADDR_W-1:2]: read_data[LOG2_W-1:0] = cmd_log2_size;
      CSR_CMD_PROD[AXIL_ADDR_W-1:2]: read_data[RING_INDEX_W-1:0] = cmd_prod;
      CSR_CMD_CONS[AXIL_ADDR_W-1:2]: read_data[RING_INDEX_W-1:0] = cmd_cons;
      CSR_CPL_BASE_LO[AXIL_ADDR_W-1:2]:
      read_data[AXIL_DATA_W-1:BASE_LO_SHIFT] = cpl_base[AXIL_DATA_W-1:BASE_LO_SHIFT];
      CSR_CPL_BASE_HI[AXIL_ADDR_W-1:2]: read_data = cpl_base[AXI_ADDR_W-1:AXIL_DATA_W];
      CSR_CPL_LOG2_SIZE[AXIL_ADDR_W-1:2]: read_data[LOG2_W-1:0] = cpl_log2_size;
      CSR_CPL_PROD[AXIL_ADDR_W-1:2]: read_data[RING_INDEX_W-1:0] = cpl_prod;
      CSR_CPL_CONS[AXIL_ADDR_W-1:2]: read_data[RING_INDEX_W-1:0] = cpl_cons;
      CSR_ERR_STATUS[AXIL_ADDR_W-1:2]: read_data[ERR_W-1:0] = err_status;
      CSR_IRQ_STATUS[AXIL_ADDR_W-1:2]: read_data[IRQ_W-1:0] = irq_status;
      CSR_IRQ_ENABLE[AXIL_ADDR_W-1:2]: read_data[IRQ_W-1:0] = irq_enable;
      default: ;
    endcase
  end

endmodule
