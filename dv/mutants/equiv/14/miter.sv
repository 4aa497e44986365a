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

endmodule
