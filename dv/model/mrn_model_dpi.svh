// =============================================================================
// mrn_model_dpi.svh
// DPI-C imports of the bit-true transaction model
// =============================================================================

// Byte buffers use the bit packing of the interface specification, section 9.
// Status values are those of the completion record.

// 1 when (op, A, E) lie inside the limits of the specification, else 0
import "DPI-C" function int mrn_model_code_check(
  input int op,
  input int a_len,
  input int e_len
);

// Codeword of E bits for an encode operation
import "DPI-C" function void mrn_model_encode(
  input  int           op,
  input  int           a_len,
  input  int           e_len,
  input  int           rnti,
  input  byte unsigned payload  [0:1023],
  output byte unsigned codeword [0:1023]
);

// Whole decode job; returns ST_OK or ST_CRC_FAIL. comb_mode 0 is no
// combining, 1 starts from zeros, 2 adds comb_in; comb_out is the combined
// mother-code LLR vector that would be written back.
import "DPI-C" function int mrn_model_decode(
  input  int           op,
  input  int           a_len,
  input  int           e_len,
  input  int           rnti,
  input  int           list_log2,
  input  int           pe_per_path,
  input  int           llr_shift,
  input  byte          llr      [0:8191],
  input  int           comb_mode,
  input  byte          comb_in  [0:1023],
  output byte          comb_out [0:1023],
  output int           metric,
  output byte unsigned payload  [0:1023]
);

// Decode without combining that also reports the survivors: slots in use,
// winning slot, final metric and CRC result of every slot, every slot's
// metric right after the last fork step, and the first u index of the node
// where that step was taken (-1 when no step was taken)
import "DPI-C" function int mrn_model_decode_list(
  input  int           op,
  input  int           a_len,
  input  int           e_len,
  input  int           rnti,
  input  int           list_log2,
  input  int           pe_per_path,
  input  int           llr_shift,
  input  byte          llr          [0:8191],
  output int           slots,
  output int           winner,
  output int           metric,
  output int           metrics      [0:7],
  output int           fork_metrics [0:7],
  output byte unsigned passes       [0:7],
  output int           last_fork,
  output byte unsigned payload      [0:1023]
);

// Construction tables of one job, for unit testbenches. frozen, pc: one byte
// per u index (0 or 1). node: node_e per heap node id. crc_col: syndrome
// columns in decoding order, index K the initial syndrome (DCI only).
// ilv: interleaver pattern (DCI and BCH only).
import "DPI-C" function void mrn_model_construct(
  input  int           op,
  input  int           a_len,
  input  int           e_len,
  input  int           list_log2,
  input  int           pe_per_path,
  output int           n_log,
  output int           k_len,
  output int           rm_mode,
  output int           n_pc,
  output int           n_pc_wm,
  output byte unsigned frozen   [0:1023],
  output byte unsigned pc       [0:1023],
  output byte unsigned node     [0:2047],
  output int           crc_col  [0:1024],
  output int           ilv      [0:163]
);

// Mother-code LLRs after rate recovery (section 11.1), without combining
import "DPI-C" function void mrn_model_rate_recover(
  input  int           op,
  input  int           a_len,
  input  int           e_len,
  input  int           llr_shift,
  input  byte          llr    [0:8191],
  output byte          mother [0:1023]
);

// Decode from mother-code LLRs; returns ST_OK or ST_CRC_FAIL
import "DPI-C" function int mrn_model_decode_mother(
  input  int           op,
  input  int           a_len,
  input  int           e_len,
  input  int           rnti,
  input  int           list_log2,
  input  int           pe_per_path,
  input  byte          mother  [0:1023],
  output int           metric,
  output byte unsigned payload [0:1023]
);

// -----------------------------------------------------------------------------
// Register block
// -----------------------------------------------------------------------------
// Writes and captures are given with the cycle in which their APB access
// completed, or in which the capture takes the word. They may arrive late,
// because each prediction replays them all from the reset.

// Starts the register block of the build with this many queues from reset.
// Returns 0 when no build has that count.
import "DPI-C" function int mrn_model_csr_reset(input int queues);

// ID of the build with this many queues, 0 when there is none
import "DPI-C" function int mrn_model_csr_id(input int queues);

import "DPI-C" function int mrn_model_csr_version();

import "DPI-C" function void mrn_model_csr_commit(
  input int q,
  input int ctx,
  input int cycle
);

import "DPI-C" function void mrn_model_csr_inject(input int mask, input int cycle);
import "DPI-C" function void mrn_model_csr_period(input int period, input int cycle);
import "DPI-C" function void mrn_model_csr_scrub_clear(input int cycle);
import "DPI-C" function void mrn_model_csr_ecc_clear(input int cycle);
import "DPI-C" function void mrn_model_csr_doorbell_refused(input int cycle);

// An upset in the given cycle, ignored on a build without triplicated state
import "DPI-C" function void mrn_model_csr_upset(input int cycle);
import "DPI-C" function void mrn_model_csr_upset_ack(input int cycle);
import "DPI-C" function void mrn_model_csr_stat_clear(input int mask, input int cycle);

// Capture of the queue's word in the given cycle (the last R beat plus two).
// Returns 0 for a clean word, 1 for a single error, 2 for a double error and
// 3 for more, with the word's data in ctx.
import "DPI-C" function int mrn_model_csr_capture(
  input  int q,
  input  int cycle,
  output int ctx
);

// Value of a read completing in the given cycle. Returns 1 when the model
// predicts the register: ID, VERSION, ECC_INJECT, ECC_COUNT, SCRUB_PERIOD,
// SCRUB_COUNT, UPSET_STATUS, STAT_UPSET, GEN, and ACTIVE_CTX unless its word
// holds an uncorrectable error.
import "DPI-C" function int mrn_model_csr_read(
  input  int addr,
  input  int cycle,
  output int value
);

// Count of scrubber reports offered to the error log by the given cycle, and
// the queue and read cycle of report index
import "DPI-C" function int mrn_model_csr_report(
  input  int cycle,
  input  int index,
  output int q,
  output int read_cycle
);

// First scrubber read of the queue in the given cycle or later, -1 when stopped
import "DPI-C" function int mrn_model_csr_next_read(input int q, input int cycle);
