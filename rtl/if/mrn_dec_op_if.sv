// =============================================================================
// mrn_dec_op_if.sv
// Lockstep operation stream inside one decode engine
// =============================================================================

// The controller in mrn_sc drives one operation at a time; it is taken when
// valid, ready_list and ready_sel are high. F, G and NODE operations are
// issued as chunk 0 up to the chunk flagged last. The first chunk of every
// operation is issued only when idle_list and idle_sel are high as well, so
// an operation never overtakes the results of the one before it. store marks
// a NODE whose result, or a COMBINE whose parent, is a left child, so that
// mrn_sel keeps it for the G operation of its parent.
//
// fork_step marks a NODE that is a list fork step. fork_valid pulses once per
// fork step, after the selection, with the parent slot and bit value of every
// surviving slot, and live is the set of slots that hold a path. spec_beta
// holds every slot's decisions of the Rate-1 or single-parity-check node just
// decided. abort_q is the abort broadcast of the scheduler, passed on to mrn_sel
// for a job whose payload write has not started.
interface mrn_dec_op_if;
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;

  // controller
  logic                                                   valid;
  dop_e                                                   kind;
  logic     [   STAGE_W-1:0]                              stage;
  logic     [   CHUNK_W-1:0]                              chunk;
  logic                                                   last;
  nk_e                                                    node_kind;
  logic                                                   store;
  logic     [     SYN_W-1:0]                              crc_col;
  logic     [    UIDX_W-1:0]                              bit_addr;
  logic     [     MAX_L-1:0]                              active;
  logic                                                   fork_step;
  eng_job_t                                               job;
  logic     [NUM_QUEUES-1:0]                              abort_q;

  // units that follow the stream
  logic                                                   ready_list;
  logic                                                   ready_sel;
  logic                                                   idle_list;
  logic                                                   idle_sel;

  // mrn_list state shared with mrn_sel
  logic     [     MAX_L-1:0][ NUM_STAGES-1:0][SLOT_W-1:0] ps_ptr;
  logic     [     MAX_L-1:0][   METRIC_W-1:0]             metric;
  logic     [     MAX_L-1:0]                              live;
  logic                                                   fork_valid;
  logic     [     MAX_L-1:0][     SLOT_W-1:0]             fork_parent;
  logic     [     MAX_L-1:0]                              fork_bit;
  logic     [     MAX_L-1:0][PE_PER_PATH-1:0]             spec_beta;

  modport ctl(
      output valid, kind, stage, chunk, last, node_kind, store, crc_col, bit_addr, active, fork_step, job,
      output abort_q,
      input ready_list, ready_sel, idle_list, idle_sel
  );

  modport list(
      input valid, kind, stage, chunk, last, node_kind, store, crc_col, bit_addr, active, fork_step, job,
      input ready_sel,
      output ready_list, idle_list, ps_ptr, metric, live, fork_valid, fork_parent, fork_bit,
      output spec_beta
  );

  modport sel(
      input valid, kind, stage, chunk, last, node_kind, store, crc_col, bit_addr, active, fork_step, job,
      input abort_q,
      input ready_list, ps_ptr, metric, live, fork_valid, fork_parent, fork_bit, spec_beta,
      output ready_sel, idle_sel
  );

  modport mon(
      input valid, kind, stage, chunk, last, node_kind, store, crc_col, bit_addr, active, fork_step, job,
      input abort_q,
      input ready_list, ready_sel, idle_list, idle_sel, ps_ptr, metric, live, fork_valid,
      input fork_parent, fork_bit, spec_beta
  );
endinterface
