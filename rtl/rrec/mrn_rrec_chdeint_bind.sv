// =============================================================================
// mrn_rrec_chdeint_bind.sv
// Binds the channel de-interleaver checker
// =============================================================================

bind mrn_rrec_chdeint mrn_rrec_chdeint_chk u_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .writing   (state_q == CH_WRITE),
  .win_count (win_cnt_q),
  .seg_write (wr_fire),
  .seg_count (wr_cnt_q),
  .in_ready  (in_ready_o)
);
