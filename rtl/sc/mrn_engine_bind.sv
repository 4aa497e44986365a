// =============================================================================
// mrn_engine_bind.sv
// Binds the engine checkers into mrn_sc, its datapath and node units, mrn_list and mrn_sel
// =============================================================================

bind mrn_sc mrn_sc_chk #(
    .ENGINE(ENGINE)
) u_sc_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .op_valid     (op.valid),
    .op_ready_list(op.ready_list),
    .op_ready_sel (op.ready_sel),
    .op_kind      (op.kind),
    .op_stage     (op.stage),
    .op_chunk     (op.chunk),
    .op_last      (op.last),
    .op_store     (op.store),
    .dec_valid    (bits.dec_valid),
    .tbl_valid    (tbl.valid),
    .tbl_buf      (tbl.buf_sel),
    .llr_valid    (llr.valid),
    .llr_done     (llr.done),
    .llr_buf      (llr.buf_sel),
    .busy         (u_ctl.busy_o),
    .cur_buf      (cur_buf),
    .take         (u_ctl.take || u_ctl.idle_recall),
    .offline      (eng.offline),
    .rel_valid    (eng.rel_valid),
    .rel_buf      (eng.rel_buf),
    .rel_recall   (eng.rel_recall),
    .buf_complete (occupied_q & complete),
    .buf_aborting ({ctl.abort_q[job_q[1].queue], ctl.abort_q[job_q[0].queue]})
);

bind mrn_sc_dp mrn_sc_dp_chk #(
    .GROUPS(GROUPS)
) u_dp_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .s1_valid  (s1_valid_q),
    .s1_stage  (s1_stage_q),
    .s1_channel(pick_q[0][0].channel),
    .bank      (bank_q),
    .llr_ptr   (lane.llr_ptr)
);

bind mrn_list mrn_list_chk u_list_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .active     (active_q),
    .live       (live_q),
    .fork_wait  (fork_wait_q),
    .fork_done  (fork_done_q),
    .surv_parent(surv_parent_q),
    .surv_metric(surv_metric_q),
    .surv_live  (surv_live_q),
    .pen_valid  (lane.pen_valid),
    .metric     (metric_q),
    .llr_ptr    (llr_ptr_q),
    .ps_ptr     (ps_ptr_q)
);

bind mrn_sel mrn_sel_chk u_sel_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start(fire && (state_q == S_IDLE)
           && ((op.kind == mrn_eng_pkg::DOP_START) || (op.kind == mrn_eng_pkg::DOP_SKIP))),
    .req_valid(wr.req_valid),
    .req_ready(wr.req_ready),
    .req_addr(wr.req_addr),
    .req_beats(wr.req_beats),
    .dat_valid(wr.dat_valid),
    .dat_ready(wr.dat_ready),
    .dat_strb(wr.dat_strb),
    .dat_last(wr.dat_last),
    .rsp_valid(wr.rsp_valid),
    .rpt_valid(rpt.valid),
    .rpt_ready(rpt.ready),
    .rpt_job_id(rpt.job_id),
    .rpt_status(rpt.status),
    .rpt_metric(rpt.metric),
    .rpt_cycles(rpt.cycles),
    .bank_we(trace_we_q || bit_we)
);

bind mrn_sc_node mrn_sc_node_chk u_node_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .spec_start(spec_in),
    .spec_valid(spec_valid_o)
);
