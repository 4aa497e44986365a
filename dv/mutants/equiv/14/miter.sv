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
    input logic [NUM_ENGINES-1:0] eng_tbl_ready,

    // outputs of the sub-units, the same in both copies
    input code_t                  free_code,
    input logic [KLEN_W-1:0]      free_sel_total,
    input logic [KLEN_W-1:0]      free_pf_limit,
    input logic                   free_rel_done,
    input logic [MAX_N-1:0]       free_sel,
    input logic [MAX_N-1:0]       free_pc,
    input logic                   free_ilv_done,
    input logic [7:0]             free_ilv_data,
    input logic [7:0]             free_ilv_head  [2],
    input logic [NLOG_W-1:0]      free_level,
    input logic [TBL_DATA_W-1:0]  free_word_data,
    input logic [TBL_DATA_W-1:0]  free_root_word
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

  // ===========================================================================
  // Sub-units
  // ===========================================================================
  // The sub-units are unchanged, so with equal inputs in every cycle and equal
  // registers from reset they give equal outputs. Here they are replaced by
  // free outputs that both copies share, and the inputs that each copy gives
  // them are asserted equal. The unit has no combinational loop through a
  // sub-unit, which keeps this argument sound.
  always_comb begin
    assert (u_gold.u_param.capture_i == u_mut.u_param.capture_i);
    assert (u_gold.u_param.op_i == u_mut.u_param.op_i);
    assert (u_gold.u_param.a_len_i == u_mut.u_param.a_len_i);
    assert (u_gold.u_param.e_len_i == u_mut.u_param.e_len_i);
    assert (u_gold.u_rel.start_i == u_mut.u_rel.start_i);
    assert (u_gold.u_rel.n_log_i == u_mut.u_rel.n_log_i);
    assert (u_gold.u_rel.e_len_i == u_mut.u_rel.e_len_i);
    assert (u_gold.u_rel.rm_mode_i == u_mut.u_rel.rm_mode_i);
    assert (u_gold.u_rel.k_len_i == u_mut.u_rel.k_len_i);
    assert (u_gold.u_rel.sel_total_i == u_mut.u_rel.sel_total_i);
    assert (u_gold.u_rel.n_pc_wm_i == u_mut.u_rel.n_pc_wm_i);
    assert (u_gold.u_rel.pf_limit_i == u_mut.u_rel.pf_limit_i);
    assert (u_gold.u_ilv.start_i == u_mut.u_ilv.start_i);
    assert (u_gold.u_ilv.k_len_i == u_mut.u_ilv.k_len_i);
    assert (u_gold.u_ilv.read_index_i == u_mut.u_ilv.read_index_i);
    assert (u_gold.u_node.load_i == u_mut.u_node.load_i);
    assert (u_gold.u_node.reduce_i == u_mut.u_node.reduce_i);
    assert (u_gold.u_node.capture_i == u_mut.u_node.capture_i);
    assert (u_gold.u_node.frozen_i == u_mut.u_node.frozen_i);
    assert (u_gold.u_node.info_i == u_mut.u_node.info_i);
    assert (u_gold.u_node.list_gt1_i == u_mut.u_node.list_gt1_i);
    assert (u_gold.u_node.n_log_i == u_mut.u_node.n_log_i);
    assert (u_gold.u_node.word_i == u_mut.u_node.word_i);
  end

  // ===========================================================================
  // Register correspondence
  // ===========================================================================
  // Every register is equal in both copies, except that the mutant's
  // ilv_done_q may be set from reset up to the start phase, which clears it
  // before the pattern wait reads it. The phases up to PH_START come first in
  // the phase enumeration.
  localparam logic [4:0] PHASE_START = 5'd5;

  always_comb begin
    if (!init_q) begin
      assert (u_gold.phase_q == u_mut.phase_q);
      assert (u_gold.job_q == u_mut.job_q);
      assert (u_gold.code_q == u_mut.code_q);
      assert (u_gold.sel_total_q == u_mut.sel_total_q);
      assert (u_gold.pf_limit_q == u_mut.pf_limit_q);
      assert (u_gold.fwd_valid_q == u_mut.fwd_valid_q);
      assert (u_gold.rel_done_q == u_mut.rel_done_q);
      assert (u_gold.enc_buf_q == u_mut.enc_buf_q);
      assert (u_gold.count_q == u_mut.count_q);
      assert (u_gold.out_valid_q == u_mut.out_valid_q);
      assert (u_gold.out_enc_q == u_mut.out_enc_q);
      assert (u_gold.out_good_q == u_mut.out_good_q);
      assert (u_gold.out_kind_q == u_mut.out_kind_q);
      assert (u_gold.out_addr_q == u_mut.out_addr_q);
      assert (u_gold.out_data_q == u_mut.out_data_q);
      assert (u_gold.ilv_value_q == u_mut.ilv_value_q);
      assert (u_gold.ilv_next_q == u_mut.ilv_next_q);
      assert ((u_gold.ilv_done_q == u_mut.ilv_done_q) ||
              (!u_gold.ilv_done_q && u_mut.ilv_done_q && (u_gold.phase_q <= PHASE_START)));
    end
  end

endmodule
