// Ring registers between the register file and the queue engine

interface atc_ring_if
  import atc_pkg::*;
();

  logic                    cmd_enable;
  logic [  AXI_ADDR_W-1:0] cmd_base;
  logic [             3:0] cmd_log2_size;
  logic [RING_INDEX_W-1:0] cmd_prod;
  logic [RING_INDEX_W-1:0] cmd_cons;
  logic                    cmd_cons_advance;
  logic                    cpl_enable;
  logic [  AXI_ADDR_W-1:0] cpl_base;
  logic [             3:0] cpl_log2_size;
  logic [RING_INDEX_W-1:0] cpl_cons;
  logic [RING_INDEX_W-1:0] cpl_prod;
  logic                    cpl_prod_advance;
  logic                    quiesce;
  logic                    idle;
  logic                    cpl_halted;
  logic                    fetch_error;

  // cmd_cons and cpl_prod are kept by the register file and advanced by one per pulse
  modport csr(
      output cmd_enable,
      output cmd_base,
      output cmd_log2_size,
      output cmd_prod,
      output cmd_cons,
      input cmd_cons_advance,
      output cpl_enable,
      output cpl_base,
      output cpl_log2_size,
      output cpl_cons,
      output cpl_prod,
      input cpl_prod_advance,
      output quiesce,
      input idle,
      input cpl_halted,
      input fetch_error
  );

  modport cmdq(
      input cmd_enable,
      input cmd_base,
      input cmd_log2_size,
      input cmd_prod,
      input cmd_cons,
      output cmd_cons_advance,
      input cpl_enable,
      input cpl_base,
      input cpl_log2_size,
      input cpl_cons,
      input cpl_prod,
      output cpl_prod_advance,
      input quiesce,
      output idle,
      output cpl_halted,
      output fetch_error
  );

endinterface
