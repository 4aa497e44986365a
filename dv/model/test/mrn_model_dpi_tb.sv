// =============================================================================
// mrn_model_dpi_tb.sv
// Calls every model DPI function once
// =============================================================================

program mrn_model_dpi_tb;

  `include "mrn_model_dpi.svh"

  // ---------------------------------------------------------------------------
  // Arguments and results
  // ---------------------------------------------------------------------------
  localparam int OP_ENC_DCI = 1;
  localparam int OP_ENC_UCI = 3;
  localparam int OP_DEC_UCI = 9;
  localparam int OP_DEC_DCI = 10;
  localparam int A_UCI      = 17;
  localparam int E_UCI      = 240;
  localparam int A_DCI      = 40;
  localparam int E_DCI      = 216;
  localparam int RNTI       = 32'h0000_A5C3;

  byte unsigned payload     [0:1023];
  byte unsigned codeword    [0:1023];
  byte unsigned decoded     [0:1023];
  byte          llr         [0:8191];
  byte          mother      [0:1023];
  byte          comb_in     [0:1023];
  byte          comb_out    [0:1023];
  byte unsigned frozen      [0:1023];
  byte unsigned pc          [0:1023];
  byte unsigned node        [0:2047];
  int           crc_col     [0:1024];
  int           ilv         [0:163];
  int           n_log;
  int           k_len;
  int           rm_mode;
  int           n_pc;
  int           n_pc_wm;
  int           metric;
  int           status;
  int           errors;
  int           frozen_sum;
  int           pc_sum;
  int           node_sum;
  int           crc_sum;
  int           ilv_sum;
  int           mother_sum;
  int           next_read;
  int           value;
  int           scrub_count;
  int           reports;
  int           report_q;
  int           report_cycle;
  int           capture_ctx;
  int           upset_count;

  initial begin
    errors = 0;
    foreach (payload[i]) payload[i] = 8'(unsigned'(i * 37 + 11));
    foreach (comb_in[i]) comb_in[i] = 8'(((i * 7) % 64) - 32);

    // Limits
    $display("code_check(DEC_UCI, 17, 240) = %0d", mrn_model_code_check(OP_DEC_UCI, A_UCI, E_UCI));
    $display("code_check(DEC_UCI, 17, 20) = %0d", mrn_model_code_check(OP_DEC_UCI, A_UCI, 20));
    if (mrn_model_code_check(OP_DEC_UCI, A_UCI, E_UCI) != 1) errors++;
    if (mrn_model_code_check(OP_DEC_UCI, A_UCI, 20) != 0) errors++;

    // Encode and map the bits to noiseless LLRs of magnitude 20
    mrn_model_encode(OP_ENC_UCI, A_UCI, E_UCI, 0, payload, codeword);
    $display("codeword[0:7] = %h %h %h %h %h %h %h %h", codeword[0], codeword[1], codeword[2],
             codeword[3], codeword[4], codeword[5], codeword[6], codeword[7]);
    foreach (llr[i]) llr[i] = 0;
    for (int i = 0; i < E_UCI; i++) llr[i] = codeword[i/8][i%8] ? -8'sd20 : 8'sd20;

    // Whole decode with combining from zeros
    status = mrn_model_decode(OP_DEC_UCI, A_UCI, E_UCI, 0, 2, 32, 0, llr, 1, comb_in, comb_out,
                              metric, decoded);
    $display("decode status %0d metric %0d decoded[0:2] = %h %h %h comb_out[0:3] = %0d %0d %0d %0d",
             status, metric, decoded[0], decoded[1], decoded[2], comb_out[0], comb_out[1],
             comb_out[2], comb_out[3]);
    if (status != 0 || metric != 0) errors++;
    if (decoded[0] != payload[0] || decoded[1] != payload[1] || decoded[2] != (payload[2] & 8'h01))
      errors++;

    // Rate recovery alone, then the decode from mother-code LLRs
    mrn_model_rate_recover(OP_DEC_UCI, A_UCI, E_UCI, 1, llr, mother);
    mother_sum = 0;
    foreach (mother[i]) mother_sum += int'(unsigned'(mother[i]));
    $display("rate_recover mother[0:3] = %0d %0d %0d %0d sum %0d", mother[0], mother[1], mother[2],
             mother[3], mother_sum);
    status = mrn_model_decode_mother(OP_DEC_UCI, A_UCI, E_UCI, 0, 0, 32, mother, metric, decoded);
    $display("decode_mother status %0d metric %0d decoded[0:2] = %h %h %h", status, metric,
             decoded[0], decoded[1], decoded[2]);
    if (status != 0 || decoded[0] != payload[0]) errors++;

    // DCI round trip with the RNTI mask
    mrn_model_encode(OP_ENC_DCI, A_DCI, E_DCI, RNTI, payload, codeword);
    foreach (llr[i]) llr[i] = 0;
    for (int i = 0; i < E_DCI; i++) llr[i] = codeword[i/8][i%8] ? -8'sd9 : 8'sd9;
    status = mrn_model_decode(OP_DEC_DCI, A_DCI, E_DCI, RNTI, 3, 32, 0, llr, 0, comb_in, comb_out,
                              metric, decoded);
    $display("DCI decode status %0d metric %0d decoded[0:4] = %h %h %h %h %h", status, metric,
             decoded[0], decoded[1], decoded[2], decoded[3], decoded[4]);
    if (status != 0 || decoded[4] != payload[4]) errors++;
    status = mrn_model_decode(OP_DEC_DCI, A_DCI, E_DCI, RNTI ^ 1, 3, 32, 0, llr, 0, comb_in,
                              comb_out, metric, decoded);
    $display("DCI decode with another RNTI status %0d", status);
    if (status != 1) errors++;

    // Construction tables of a DCI job
    mrn_model_construct(OP_DEC_DCI, A_DCI, E_DCI, 3, 32, n_log, k_len, rm_mode, n_pc, n_pc_wm,
                        frozen, pc, node, crc_col, ilv);
    frozen_sum = 0;
    pc_sum = 0;
    node_sum = 0;
    crc_sum = 0;
    ilv_sum = 0;
    foreach (frozen[i]) frozen_sum += int'(frozen[i]) * (i + 1);
    foreach (pc[i]) pc_sum += int'(pc[i]);
    foreach (node[i]) node_sum += int'(node[i]) * (i + 1);
    foreach (crc_col[i]) crc_sum ^= crc_col[i];
    foreach (ilv[i]) ilv_sum += ilv[i] * (i + 1);
    $display("construct n_log %0d K %0d mode %0d n_pc %0d n_pc_wm %0d", n_log, k_len, rm_mode, n_pc,
             n_pc_wm);
    $display("construct PC bits %0d", pc_sum);
    $display("construct sums frozen %0d node %0d crc %h ilv %0d init %h", frozen_sum, node_sum,
             crc_sum, ilv_sum, crc_col[k_len]);
    if (n_log != 8 || k_len != 64 || rm_mode != 1 || frozen[63] != 1 || frozen[122] != 0) errors++;

    // Register block of the large build: a single error on queue 1 written
    // back by the walk, and a double error on queue 2 reported once
    if (mrn_model_csr_reset(16) != 1 || mrn_model_csr_reset(5) != 0) errors++;
    void'(mrn_model_csr_reset(16));
    $display("csr id large %h small %h version %h", mrn_model_csr_id(16), mrn_model_csr_id(4),
             mrn_model_csr_version());
    if (mrn_model_csr_id(16) != 32'hD020_8210 || mrn_model_csr_id(4) != 32'h4810_4104) errors++;
    if (mrn_model_csr_version() != 32'h0102) errors++;
    mrn_model_csr_inject(32'h8, 10);
    mrn_model_csr_commit(1, 32'h0013, 12);
    mrn_model_csr_inject(32'h3, 14);
    mrn_model_csr_commit(2, 32'h0001, 16);
    mrn_model_csr_period(8, 20);
    next_read = mrn_model_csr_next_read(1, 21);
    $display("csr next read of queue 1 after a period write in cycle 20: %0d", next_read);
    if (next_read != 36) errors++;
    void'(mrn_model_csr_read(32'h064, next_read + 1, value));
    void'(mrn_model_csr_read(32'h064, next_read + 2, scrub_count));
    $display("csr SCRUB_COUNT %h before and %h after the write-back", value, scrub_count);
    if (value != 0 || scrub_count != 1) errors++;
    void'(mrn_model_csr_read(32'h460, 100, value));
    $display("csr ACTIVE_CTX of queue 1 %h", value);
    if (value != 32'h0013) errors++;
    mrn_model_csr_scrub_clear(2000);
    reports = mrn_model_csr_report(2001, 0, report_q, report_cycle);
    void'(mrn_model_csr_read(32'h064, 2001, scrub_count));
    $display("csr reports %0d, first q%0d read in cycle %0d, SCRUB_COUNT %h after a clear",
             reports, report_q, report_cycle, scrub_count);
    if (reports != 1 || report_q != 2 || report_cycle != 44 || scrub_count != 0) errors++;
    if (mrn_model_csr_capture(2, 2010, capture_ctx) != 2 || capture_ctx != 1) errors++;
    mrn_model_csr_ecc_clear(2005);
    mrn_model_csr_doorbell_refused(2100);
    mrn_model_csr_upset(2200);
    mrn_model_csr_upset_ack(2300);
    mrn_model_csr_stat_clear(32'h8, 2400);
    void'(mrn_model_csr_read(32'h01C, 2050, value));
    void'(mrn_model_csr_read(32'hC4C, 2250, upset_count));
    $display("csr ECC_COUNT %h after a double capture, STAT_UPSET %0d after an upset", value,
             upset_count);
    if (value != 32'h0001_0000 || upset_count != 1) errors++;

    if (errors == 0) $display("PASS mrn_model_dpi_tb");
    else $error("FAIL mrn_model_dpi_tb with %0d errors", errors);
  end

endprogram
