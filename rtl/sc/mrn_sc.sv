// =============================================================================
// mrn_sc.sv
// Decode engine input buffer, controller and LLR datapath
// =============================================================================

module mrn_sc
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
#(
    // Engine index, read only by the bound checker in its messages
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned ENGINE = 0
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk_i,
    input logic rst_ni,

    mrn_tbl_if.dst tbl,
    mrn_llr_if.dst llr,
    mrn_eng_if.eng eng,
    mrn_ctl_if.dst ctl,

    mrn_dec_op_if.ctl op,
    mrn_dec_llr_if.sc lane,
    mrn_dec_bit_if.sc bits
);

  // ===========================================================================
  // Input buffer state
  // ===========================================================================
  logic  [1:0] occupied_q;
  logic  [1:0] hdr_q;
  logic  [1:0] llr_done_q;
  logic  [1:0] llr_err_q;
  logic        older_q;
  job_t        job_q      [2];
  code_t       code_q     [2];
  logic        tbl_we;
  logic        llr_any;
  logic  [1:0] complete;
  logic        rel;
  logic        rel_buf;
  logic        recall;
  logic        cur_buf;
  logic        busy;

  // Every write is taken because a buffer is reserved before dispatch.
  assign tbl.ready = rst_ni;
  assign tbl_we    = tbl.valid && tbl.ready;
  assign llr_any   = (llr.valid || llr.done) && rst_ni;

  for (genvar b = 0; b < 2; b++) begin : g_state
    assign complete[b] = hdr_q[b] && (llr_done_q[b] || code_q[b].bad);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        occupied_q[b] <= 1'b0;
        hdr_q[b]      <= 1'b0;
        llr_done_q[b] <= 1'b0;
        llr_err_q[b]  <= 1'b0;
        job_q[b]      <= '0;
        code_q[b]     <= '0;
      end else if (rel && (rel_buf == 1'(b))) begin
        occupied_q[b] <= 1'b0;
        hdr_q[b]      <= 1'b0;
        llr_done_q[b] <= 1'b0;
        llr_err_q[b]  <= 1'b0;
      end else begin
        if ((tbl_we && (tbl.buf_sel == 1'(b))) || (llr_any && (llr.buf_sel == 1'(b)))) begin
          occupied_q[b] <= 1'b1;
        end
        if (tbl_we && (tbl.buf_sel == 1'(b)) && (tbl.kind == TBL_HDR)) begin
          hdr_q[b]  <= 1'b1;
          job_q[b]  <= tbl.job;
          code_q[b] <= tbl.code;
        end
        if (llr.done && (llr.buf_sel == 1'(b))) begin
          llr_done_q[b] <= 1'b1;
          llr_err_q[b]  <= llr.err;
        end
      end
    end
  end

  // The buffer written first holds the older job. Rate recovery writes the
  // older job, so its buffer wins when both start in one cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      older_q <= 1'b0;
    end else if (rel) begin
      older_q <= !rel_buf;
    end else if (occupied_q == 2'b00) begin
      if (llr_any) older_q <= llr.buf_sel;
      else if (tbl_we) older_q <= tbl.buf_sel;
    end
  end

  // ===========================================================================
  // Buffers
  // ===========================================================================
  logic [            1:0][CH_BANK_A_W-1:0]                           ch_addr;
  logic [            1:0][            1:0][PE_PER_PATH*LLR_CH_W-1:0] ch_data;
  logic                                                              map_re;
  logic [            5:0]                                            node_addr;
  logic [            3:0]                                            flag_addr;
  logic [            1:0][ TBL_DATA_W-1:0]                           node_data;
  logic [            1:0][ TBL_DATA_W-1:0]                           frozen;
  logic [            1:0][ TBL_DATA_W-1:0]                           pc;
  logic [CRC_TBL_A_W-1:0]                                            crc_addr;
  logic [            1:0][      SYN_W-1:0]                           crc;
  logic [            1:0][            7:0]                           ilv;
  logic                                                              dp_ch_re;

  for (genvar b = 0; b < 2; b++) begin : g_ibuf
    mrn_sc_ibuf u_ibuf (
        .clk_i      (clk_i),
        .tbl_we_i   (tbl_we && (tbl.buf_sel == 1'(b))),
        .tbl_kind_i (tbl.kind),
        .tbl_addr_i (tbl.addr),
        .tbl_data_i (tbl.data),
        .llr_we_i   (llr.valid && (llr.buf_sel == 1'(b)) && rst_ni),
        .llr_addr_i (llr.addr),
        .llr_data_i (llr.data),
        .ch_re_i    (dp_ch_re && (cur_buf == 1'(b))),
        .ch_addr_i  (ch_addr),
        .ch_data_o  (ch_data[b]),
        .map_re_i   (map_re && (cur_buf == 1'(b))),
        .node_addr_i(node_addr),
        .node_data_o(node_data[b]),
        .flag_addr_i(flag_addr),
        .frozen_o   (frozen[b]),
        .pc_o       (pc[b]),
        .crc_addr_i (crc_addr),
        .crc_o      (crc[b]),
        .ilv_o      (ilv[b])
    );
  end

  // ===========================================================================
  // Controller
  // ===========================================================================
  // While a job runs, the older buffer is the running one, so the other buffer
  // is the one the controller may drop.
  logic              fire;
  logic              dp_idle;
  logic [NLOG_W-1:0] n_log;

  mrn_sc_ctl u_ctl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_valid_i  (occupied_q[older_q] && complete[older_q]),
      .cand_buf_i    (older_q),
      .cand_job_i    (job_q[older_q]),
      .cand_code_i   (code_q[older_q]),
      .cand_llr_err_i(llr_err_q[older_q]),
      .offline_i     (eng.offline),
      .other_valid_i (occupied_q[!older_q] && complete[!older_q]),
      .other_queue_i (job_q[!older_q].queue),
      .abort_q_i     (ctl.abort_q),
      .cur_buf_o     (cur_buf),
      .rel_o         (rel),
      .rel_buf_o     (rel_buf),
      .recall_o      (recall),
      .busy_o        (busy),
      .n_log_o       (n_log),
      .map_re_o      (map_re),
      .node_addr_o   (node_addr),
      .flag_addr_o   (flag_addr),
      .node_data_i   (node_data[cur_buf]),
      .frozen_i      (frozen[cur_buf]),
      .pc_i          (pc[cur_buf]),
      .crc_addr_o    (crc_addr),
      .crc_i         (crc[cur_buf]),
      .ilv_i         (ilv[cur_buf]),
      .dp_idle_i     (dp_idle),
      .fire_o        (fire),
      .op            (op)
  );

  // ===========================================================================
  // Datapath
  // ===========================================================================
  mrn_sc_dp u_dp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fire_i     (fire),
      .kind_i     (op.kind),
      .stage_i    (op.stage),
      .chunk_i    (op.chunk),
      .last_i     (op.last),
      .node_kind_i(op.node_kind),
      .active_i   (op.active),
      .n_log_i    (n_log),
      .ch_re_o    (dp_ch_re),
      .ch_addr_o  (ch_addr),
      .ch_data_i  (ch_data[cur_buf]),
      .lane       (lane),
      .bits       (bits),
      .idle_o     (dp_idle)
  );

  // ===========================================================================
  // Engine state towards the scheduler
  // ===========================================================================
  logic rel_valid_q;
  logic rel_buf_q;
  logic rel_recall_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rel_valid_q  <= 1'b0;
      rel_buf_q    <= 1'b0;
      rel_recall_q <= 1'b0;
    end else begin
      rel_valid_q  <= rel;
      rel_buf_q    <= rel_buf;
      rel_recall_q <= recall;
    end
  end

  assign eng.rel_valid  = rel_valid_q;
  assign eng.rel_buf    = rel_buf_q;
  assign eng.rel_recall = rel_recall_q;
  assign eng.busy       = busy;

endmodule
