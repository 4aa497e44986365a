// =============================================================================
// mrn_qctl_if.sv
// Queue rings, contexts and commands between mrn_csr and mrn_sched
// =============================================================================

// cap_* is the capture port. mrn_sched raises cap_valid in the cycle the last
// beat of a descriptor is accepted (the capture cycle), and mrn_csr returns
// cap_ctx, cap_gen and cap_ecc_dbl from registers two cycles later. A commit
// is captured when its cmd_commit pulse falls in the capture cycle or
// earlier. q_prio and q_is_decode are plain copies of the active context
// fields used for arbitration only, updated at the end of the cycle of
// cmd_commit.
// ring_clear pulses in the cycle after a RING_SIZE write is accepted, and the
// queue's SQ_CONS must be 0 in the next cycle. Every output of the csr
// modport comes from a register.
interface mrn_qctl_if;
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;

  // rings
  logic [AXI_ADDR_W-1:0] sq_base     [NUM_QUEUES];
  logic [2:0]            ring_log2   [NUM_QUEUES];
  logic [RIDX_W-1:0]     sq_prod     [NUM_QUEUES];
  logic [RIDX_W-1:0]     sq_cons     [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] ring_clear;

  // arbitration view of the active contexts
  logic [1:0]            q_prio      [NUM_QUEUES];
  logic                  q_is_decode [NUM_QUEUES];
  logic [15:0]           age_limit;

  // capture
  logic                  cap_valid;
  logic [QID_W-1:0]      cap_queue;
  ctx_t                  cap_ctx;
  logic [GEN_W-1:0]      cap_gen;
  logic                  cap_ecc_dbl;

  // commands, one-cycle pulses per queue or levels per engine
  logic [NUM_QUEUES-1:0]  cmd_pause;
  logic [NUM_QUEUES-1:0]  cmd_resume;
  logic [NUM_QUEUES-1:0]  cmd_abort;
  logic [NUM_QUEUES-1:0]  cmd_commit;
  logic [NUM_ENGINES-1:0] eng_offline;

  // status
  logic [NUM_QUEUES-1:0]  q_paused;
  logic [NUM_QUEUES-1:0]  q_idle;
  logic [NUM_QUEUES-1:0]  q_aborting;
  logic [NUM_QUEUES-1:0]  q_cpl_stopped;
  logic [NUM_ENGINES-1:0] eng_idle;
  logic [NUM_ENGINES-1:0] eng_busy;
  logic                   upset;

  modport csr (
    output sq_base, ring_log2, sq_prod, ring_clear, q_prio, q_is_decode, age_limit,
    output cap_ctx, cap_gen, cap_ecc_dbl,
    output cmd_pause, cmd_resume, cmd_abort, cmd_commit, eng_offline,
    input  sq_cons, cap_valid, cap_queue,
    input  q_paused, q_idle, q_aborting, q_cpl_stopped, eng_idle, eng_busy, upset
  );

  modport sched (
    input  sq_base, ring_log2, sq_prod, ring_clear, q_prio, q_is_decode, age_limit,
    input  cap_ctx, cap_gen, cap_ecc_dbl,
    input  cmd_pause, cmd_resume, cmd_abort, cmd_commit, eng_offline,
    output sq_cons, cap_valid, cap_queue,
    output q_paused, q_idle, q_aborting, q_cpl_stopped, eng_idle, eng_busy, upset
  );

  modport mon (
    input sq_base, ring_log2, sq_prod, sq_cons, ring_clear, q_prio, q_is_decode, age_limit,
    input cap_valid, cap_queue, cap_ctx, cap_gen, cap_ecc_dbl,
    input cmd_pause, cmd_resume, cmd_abort, cmd_commit, eng_offline,
    input q_paused, q_idle, q_aborting, q_cpl_stopped, eng_idle, eng_busy, upset
  );
endinterface
