// =============================================================================
// mrn_cq_if.sv
// Completion rings, interrupts, error log and statistics between mrn_csr and mrn_cpl
// =============================================================================

// ring_clear, irq_clear, err_irq_clear and stat_clear pulse from registers in
// the cycle after their APB write completes. After ring_clear the queue's
// CQ_PROD must be 0 in the next cycle.
interface mrn_cq_if;
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;

  // completion rings
  logic [AXI_ADDR_W-1:0] cq_base   [NUM_QUEUES];
  logic [2:0]            ring_log2 [NUM_QUEUES];
  logic [RIDX_W-1:0]     cq_cons   [NUM_QUEUES];
  logic [RIDX_W-1:0]     cq_prod   [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] ring_clear;

  // interrupts
  logic [7:0]            coal_count [IRQ_GROUPS];
  logic [15:0]           coal_timer [IRQ_GROUPS];
  logic [IRQ_GROUPS-1:0] irq_enable;
  logic                  err_irq_enable;
  logic [IRQ_GROUPS-1:0] irq_clear;
  logic [IRQ_GROUPS-1:0] irq_pending;
  logic                  err_irq_clear;
  logic                  err_irq_pending;

  // error log, head entry visible until popped
  logic                  log_pop;
  logic                  log_valid;
  err_entry_t            log_head;
  logic [3:0]            log_count;
  logic                  log_overflow;
  logic                  log_clear_overflow;

  // statistics read port, stat_rd registered, data valid the cycle after it
  logic [3:0]            stat_clear;
  logic                  stat_rd;
  logic [9:0]            stat_addr;
  logic [31:0]           stat_rdata;
  logic                  upset;

  modport csr (
    output cq_base, ring_log2, cq_cons, ring_clear, coal_count, coal_timer, irq_enable, err_irq_enable,
    output irq_clear, err_irq_clear,
    output log_pop, log_clear_overflow, stat_clear, stat_rd, stat_addr, upset,
    input  cq_prod, irq_pending, err_irq_pending, log_valid, log_head, log_count, log_overflow,
    input  stat_rdata
  );

  modport cpl (
    input  cq_base, ring_log2, cq_cons, ring_clear, coal_count, coal_timer, irq_enable, err_irq_enable,
    input  irq_clear, err_irq_clear,
    input  log_pop, log_clear_overflow, stat_clear, stat_rd, stat_addr, upset,
    output cq_prod, irq_pending, err_irq_pending, log_valid, log_head, log_count, log_overflow,
    output stat_rdata
  );
endinterface
