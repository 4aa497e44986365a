// =============================================================================
// miter.sv
// mrn_cons against its mutated copy
// =============================================================================

module miter
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   job_valid,
    input job_t                   job,
    input logic                   enc_job_ready,
    input logic                   enc_tbl_ready,
    input logic                   rrec_job_ready,
    input logic [NUM_ENGINES-1:0] eng_tbl_ready
);

  mrn_job_if  job_gold ();
  mrn_job_if  job_mut ();
  mrn_code_if enc_job_gold ();
  mrn_code_if enc_job_mut ();
  mrn_tbl_if  enc_tbl_gold ();
  mrn_tbl_if  enc_tbl_mut ();
  mrn_code_if rrec_job_gold ();
  mrn_code_if rrec_job_mut ();
  mrn_tbl_if  eng_tbl_gold [NUM_ENGINES] ();
  mrn_tbl_if  eng_tbl_mut  [NUM_ENGINES] ();

  // same stimulus to both copies
  assign job_gold.valid       = job_valid;
  assign job_gold.job         = job;
  assign enc_job_gold.ready   = enc_job_ready;
  assign enc_tbl_gold.ready   = enc_tbl_ready;
  assign rrec_job_gold.ready  = rrec_job_ready;
  assign job_mut.valid        = job_valid;
  assign job_mut.job          = job;
  assign enc_job_mut.ready    = enc_job_ready;
  assign enc_tbl_mut.ready    = enc_tbl_ready;
  assign rrec_job_mut.ready   = rrec_job_ready;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_eng
    assign eng_tbl_gold[e].ready = eng_tbl_ready[e];
    assign eng_tbl_mut[e].ready  = eng_tbl_ready[e];
  end

  mrn_cons u_gold (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .job     (job_gold),
      .enc_job (enc_job_gold),
      .enc_tbl (enc_tbl_gold),
      .rrec_job(rrec_job_gold),
      .eng_tbl (eng_tbl_gold)
  );

  mrn_cons_mut u_mut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .job     (job_mut),
      .enc_job (enc_job_mut),
      .enc_tbl (enc_tbl_mut),
      .rrec_job(rrec_job_mut),
      .eng_tbl (eng_tbl_mut)
  );

  // start from reset
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // every output equal
  always_comb begin
    if (!init_q) begin
      assert (job_gold.ready == job_mut.ready);
      assert (enc_job_gold.valid == enc_job_mut.valid);
      assert (enc_job_gold.job == enc_job_mut.job);
      assert (enc_job_gold.code == enc_job_mut.code);
      assert (enc_tbl_gold.valid == enc_tbl_mut.valid);
      assert (enc_tbl_gold.buf_sel == enc_tbl_mut.buf_sel);
      assert (enc_tbl_gold.kind == enc_tbl_mut.kind);
      assert (enc_tbl_gold.addr == enc_tbl_mut.addr);
      assert (enc_tbl_gold.data == enc_tbl_mut.data);
      assert (enc_tbl_gold.job == enc_tbl_mut.job);
      assert (enc_tbl_gold.code == enc_tbl_mut.code);
      assert (rrec_job_gold.valid == rrec_job_mut.valid);
      assert (rrec_job_gold.job == rrec_job_mut.job);
      assert (rrec_job_gold.code == rrec_job_mut.code);
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_check
    always_comb begin
      if (!init_q) begin
        assert (eng_tbl_gold[e].valid == eng_tbl_mut[e].valid);
        assert (eng_tbl_gold[e].buf_sel == eng_tbl_mut[e].buf_sel);
        assert (eng_tbl_gold[e].kind == eng_tbl_mut[e].kind);
        assert (eng_tbl_gold[e].addr == eng_tbl_mut[e].addr);
        assert (eng_tbl_gold[e].data == eng_tbl_mut[e].data);
        assert (eng_tbl_gold[e].job == eng_tbl_mut[e].job);
        assert (eng_tbl_gold[e].code == eng_tbl_mut[e].code);
      end
    end
  end

  // Induction invariant: every register agrees except ilv_done_q, which may
  // differ only in the first three phases (idle, parameters, start) because
  // the start phase clears it.
  always_comb begin
    if (!init_q) begin
      assert (u_gold.code_q == u_mut.code_q);
      assert (u_gold.count_q == u_mut.count_q);
      assert (u_gold.enc_buf_q == u_mut.enc_buf_q);
      assert (u_gold.fwd_valid_q == u_mut.fwd_valid_q);
      assert (u_gold.job_q == u_mut.job_q);
      assert (u_gold.out_addr_q == u_mut.out_addr_q);
      assert (u_gold.out_data_q == u_mut.out_data_q);
      assert (u_gold.out_enc_q == u_mut.out_enc_q);
      assert (u_gold.out_good_q == u_mut.out_good_q);
      assert (u_gold.out_kind_q == u_mut.out_kind_q);
      assert (u_gold.out_valid_q == u_mut.out_valid_q);
      assert (u_gold.pf_limit_q == u_mut.pf_limit_q);
      assert (u_gold.phase_q == u_mut.phase_q);
      assert (u_gold.rel_done_q == u_mut.rel_done_q);
      assert (u_gold.sel_total_q == u_mut.sel_total_q);
      assert (u_gold.u_ilv.count_q == u_mut.u_ilv.count_q);
      assert (u_gold.u_ilv.pattern_q == u_mut.u_ilv.pattern_q);
      assert (u_gold.u_ilv.state_q == u_mut.u_ilv.state_q);
      assert (u_gold.u_ilv.step_q == u_mut.u_ilv.step_q);
      assert (u_gold.u_node.level_q == u_mut.u_node.level_q);
      assert (u_gold.u_node.rate0_q == u_mut.u_node.rate0_q);
      assert (u_gold.u_node.rate1_q == u_mut.u_node.rate1_q);
      assert (u_gold.u_node.rep_q == u_mut.u_node.rep_q);
      assert (u_gold.u_node.root_q == u_mut.u_node.root_q);
      assert (u_gold.u_node.spc_q == u_mut.u_node.spc_q);
      assert (u_gold.u_rel.base_q == u_mut.u_rel.base_q);
      assert (u_gold.u_rel.best_pop_q == u_mut.u_rel.best_pop_q);
      assert (u_gold.u_rel.best_u_q == u_mut.u_rel.best_u_q);
      assert (u_gold.u_rel.cand3_q == u_mut.u_rel.cand3_q);
      assert (u_gold.u_rel.elig2_q == u_mut.u_rel.elig2_q);
      assert (u_gold.u_rel.pc3_q == u_mut.u_rel.pc3_q);
      assert (u_gold.u_rel.pc_q == u_mut.u_rel.pc_q);
      assert (u_gold.u_rel.pop3_q == u_mut.u_rel.pop3_q);
      assert (u_gold.u_rel.sel_q == u_mut.u_rel.sel_q);
      assert (u_gold.u_rel.state_q == u_mut.u_rel.state_q);
      assert (u_gold.u_rel.step_q == u_mut.u_rel.step_q);
      assert (u_gold.u_rel.take3_q == u_mut.u_rel.take3_q);
      assert (u_gold.u_rel.u1_q == u_mut.u_rel.u1_q);
      assert (u_gold.u_rel.u2_q == u_mut.u_rel.u2_q);
      assert (u_gold.u_rel.u3_q == u_mut.u_rel.u3_q);
      assert (u_gold.u_rel.v1_q == u_mut.u_rel.v1_q);
      assert (u_gold.u_rel.v2_q == u_mut.u_rel.v2_q);
      assert (u_gold.u_rel.v3_q == u_mut.u_rel.v3_q);
      assert ((u_gold.ilv_done_q == u_mut.ilv_done_q) || (32'(u_gold.phase_q) < 3));
    end
  end

endmodule
