// =============================================================================
// mrn_sc_ctl.sv
// Tree walk and operation stream of the decode engine
// =============================================================================

module mrn_sc_ctl
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // next buffer in arrival order
    input logic  cand_valid_i,
    input logic  cand_buf_i,
    input job_t  cand_job_i,
    input code_t cand_code_i,
    input logic  cand_llr_err_i,
    input logic  offline_i,

    // other buffer, behind the running job
    input logic             other_valid_i,
    input logic [QID_W-1:0] other_queue_i,

    input logic [NUM_QUEUES-1:0] abort_q_i,

    output logic              cur_buf_o,
    output logic              rel_o,
    output logic              rel_buf_o,
    output logic              recall_o,
    output logic              busy_o,
    output logic [NLOG_W-1:0] n_log_o,

    // tables of the running buffer
    output logic                   map_re_o,
    output logic [            5:0] node_addr_o,
    output logic [            3:0] flag_addr_o,
    input  logic [ TBL_DATA_W-1:0] node_data_i,
    input  logic [ TBL_DATA_W-1:0] frozen_i,
    input  logic [ TBL_DATA_W-1:0] pc_i,
    output logic [CRC_TBL_A_W-1:0] crc_addr_o,
    input  logic [      SYN_W-1:0] crc_i,
    input  logic [            7:0] ilv_i,

    input  logic dp_idle_i,
    output logic fire_o,

    mrn_dec_op_if.ctl op
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_SKIP,
    S_TBL_RD,
    S_START,
    S_VISIT_RD,
    S_VISIT,
    S_F,
    S_G,
    S_NODE,
    S_CLIMB,
    S_UBIT_RD,
    S_UBIT,
    S_END,
    S_ABORT
  } state_e;

  state_e               state_q;
  logic                 cur_buf_q;

  // The header is held whole for the start operation, which uses part of it.
  // verilator lint_off UNUSEDSIGNAL
  job_t                 job_q;
  code_t                code_q;
  // verilator lint_on UNUSEDSIGNAL

  logic                 llr_err_q;
  logic                 aborted_q;
  logic                 rel_q;
  logic   [   NODE_W:0] node_q;
  logic   [STAGE_W-1:0] stage_q;
  logic   [CHUNK_W-1:0] chunk_q;
  logic   [ UIDX_W-1:0] info_q;
  nk_e                  nk_q;
  logic                 all_idle;
  logic                 first_ok;
  logic                 last_chunk;
  logic   [CHUNK_W-1:0] chunk_max;
  logic   [ UIDX_W-1:0] leaf_index;
  node_e                node_type;
  logic                 visit_stop;
  nk_e                  visit_kind;
  logic                 root_done;
  logic                 list_job;
  logic                 special;
  logic                 cand_skip;
  logic                 take;
  logic                 idle_recall;
  logic                 drop;
  logic                 decoding;
  logic                 abort_now;

  assign list_job = (job_q.ctx.list_log2 != '0);

  // ===========================================================================
  // Take, recall, drop and abort
  // ===========================================================================
  // A job that failed before decoding, or whose queue is being aborted, is
  // reported without decoding, also while offline. Any other job is recalled
  // while the engine is offline. The cycle after a release is skipped so that
  // two releases never follow each other directly.
  assign cand_skip = cand_code_i.bad || cand_llr_err_i || abort_q_i[cand_job_i.queue];
  assign take = (state_q == S_IDLE) && cand_valid_i && !rel_q && (cand_skip || !offline_i);
  assign idle_recall = (state_q == S_IDLE) && cand_valid_i && !rel_q && !cand_skip && offline_i;

  assign decoding = !((state_q == S_IDLE) || (state_q == S_SKIP) || (state_q == S_ABORT));

  // A complete job of an aborted queue in the other buffer is recalled at once
  // rather than skipped after the running decode, which would hold its queue
  // in the abort for up to a whole decode. The scheduler ends the recalled job
  // as aborted. S_END is left out because its release may be in this cycle.
  assign drop = decoding && (state_q != S_END) && other_valid_i && abort_q_i[other_queue_i]
             && !rel_q;
  assign recall_o = idle_recall || drop;

  // A running decode of an aborted queue stops between operations. DOP_END
  // is not cut, because the buffer is already released with it.
  assign abort_now = decoding && abort_q_i[job_q.queue]
                  && (!op.valid || (fire_o && (op.kind != DOP_END)));

  // ===========================================================================
  // Chunk count of the current operation
  // ===========================================================================
  always_comb begin
    chunk_max = '0;
    if ((state_q == S_F) || (state_q == S_G)) begin
      if (stage_q > STAGE_W'(LOG_P + 1))
        chunk_max = CHUNK_W'((1 << (int'(stage_q) - 1 - LOG_P)) - 1);
    end else if (state_q == S_UBIT) begin
      chunk_max = CHUNK_W'((1 << int'(stage_q)) - 1);
    end else if (stage_q > STAGE_W'(LOG_P)) begin
      chunk_max = CHUNK_W'((1 << (int'(stage_q) - LOG_P)) - 1);
    end
  end

  assign last_chunk = (chunk_q == chunk_max);
  assign all_idle   = dp_idle_i && op.idle_list && op.idle_sel;
  assign first_ok   = (chunk_q != '0) || all_idle;

  // ===========================================================================
  // Operation fields
  // ===========================================================================
  always_comb begin
    op.valid = 1'b0;
    op.kind  = DOP_START;
    case (state_q)
      S_SKIP: begin
        op.valid = all_idle;
        op.kind  = DOP_SKIP;
      end
      S_START: begin
        op.valid = all_idle;
        op.kind  = DOP_START;
      end
      S_F: begin
        op.valid = first_ok;
        op.kind  = DOP_F;
      end
      S_G: begin
        op.valid = first_ok;
        op.kind  = DOP_G;
      end
      S_NODE: begin
        op.valid = first_ok;
        op.kind  = DOP_NODE;
      end
      S_CLIMB: begin
        op.valid = all_idle && !root_done;
        op.kind  = DOP_COMBINE;
      end
      S_UBIT: begin
        op.valid = all_idle;
        op.kind  = DOP_UBIT;
      end
      // A release of the running buffer waits out the cycle after a drop.
      S_END: begin
        op.valid = all_idle && !rel_q;
        op.kind  = DOP_END;
      end
      S_ABORT: begin
        op.valid = all_idle && !rel_q;
        op.kind  = DOP_SKIP;
      end
      default: ;
    endcase
  end

  assign op.stage     = stage_q;
  assign op.chunk     = chunk_q;
  assign op.last      = last_chunk;
  assign op.node_kind = nk_q;
  assign op.store     = (state_q == S_CLIMB) ? !node_q[1] : !node_q[0];
  assign op.crc_col   = crc_i;
  assign op.bit_addr  = code_q.in_ilv ? UIDX_W'(ilv_i) : info_q;

  // Every slot of the context's list size takes part in the lockstep
  // operations, and mrn_list tracks which of them hold a path.
  always_comb begin
    op.active = '0;
    for (int unsigned l = 0; l < MAX_L; l++) begin
      op.active[l] = (l < (1 << job_q.ctx.list_log2));
    end
  end

  assign special      = (nk_q == NK_RATE1) || (nk_q == NK_SPC);
  assign op.fork_step = list_job && ((nk_q == NK_REP) || special);

  always_comb begin
    op.job          = '0;
    op.job.job_id   = job_q.job_id;
    op.job.a_len    = job_q.a_len;
    op.job.out_addr = job_q.out_addr;
    op.job.rnti     = job_q.rnti;
    op.job.crc_kind = code_q.crc_kind;
    op.job.queue_id = job_q.queue;
    op.job.is_dci   = (job_q.op == OP_DEC_DCI);
    if (code_q.bad) op.job.status = ST_BAD_DESC;
    else if (llr_err_q) op.job.status = ST_AXI_ERR;
    else if (aborted_q) op.job.status = ST_ABORTED;
    else op.job.status = ST_OK;
  end

  assign op.abort_q = abort_q_i;

  assign fire_o = op.valid && op.ready_list && op.ready_sel;

  // ===========================================================================
  // Table reads
  // ===========================================================================
  assign leaf_index = node_q[UIDX_W-1:0] & ((UIDX_W'(1) << code_q.n_log) - 1'b1);
  assign map_re_o = (state_q == S_TBL_RD) || (state_q == S_VISIT_RD);
  assign node_addr_o = node_q[9:4];
  assign flag_addr_o = leaf_index[9:6];
  assign node_type = node_e'(node_data_i[4*node_q[3:0]+:4]);
  assign crc_addr_o  = ((state_q == S_TBL_RD) || (state_q == S_START))
                     ? CRC_TBL_A_W'(code_q.k_len) : CRC_TBL_A_W'(info_q);

  // ===========================================================================
  // Node type of the visited node
  // ===========================================================================
  always_comb begin
    visit_stop = 1'b1;
    visit_kind = NK_ZERO;
    if (stage_q == '0) begin
      visit_kind = pc_i[leaf_index[5:0]] ? NK_PC : (frozen_i[leaf_index[5:0]] ? NK_ZERO : NK_REP);
    end else if (node_type == NODE_RATE0) begin
      visit_kind = NK_ZERO;
    end else if ((node_type == NODE_REP) && (stage_q <= STAGE_W'(LOG_P))) begin
      visit_kind = NK_REP;
    end else if (list_job && (node_type == NODE_RATE1) && (stage_q <= STAGE_W'(LOG_P))) begin
      visit_kind = NK_RATE1;
    end else if (list_job && (node_type == NODE_SPC) && (stage_q <= STAGE_W'(LOG_P))) begin
      visit_kind = NK_SPC;
    end else begin
      visit_stop = 1'b0;
    end
  end

  // The walk ends with the root itself or with its right child.
  assign root_done = (node_q[NODE_W:2] == '0);

  // ===========================================================================
  // Walk
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= S_IDLE;
      cur_buf_q <= 1'b0;
      node_q    <= '0;
      stage_q   <= '0;
      chunk_q   <= '0;
      info_q    <= '0;
      nk_q      <= NK_ZERO;
      job_q     <= '0;
      code_q    <= '0;
      llr_err_q <= 1'b0;
      aborted_q <= 1'b0;
    end else if (abort_now) begin
      aborted_q <= 1'b1;
      state_q   <= S_ABORT;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (take) begin
            cur_buf_q <= cand_buf_i;
            job_q     <= cand_job_i;
            code_q    <= cand_code_i;
            llr_err_q <= cand_llr_err_i;
            aborted_q <= abort_q_i[cand_job_i.queue];
            info_q    <= '0;
            node_q    <= (NODE_W + 1)'(1);
            stage_q   <= STAGE_W'(cand_code_i.n_log);
            chunk_q   <= '0;
            state_q   <= cand_skip ? S_SKIP : S_TBL_RD;
          end
        end

        S_SKIP: if (fire_o) state_q <= S_IDLE;

        S_TBL_RD: state_q <= S_START;

        // The root's map entry is read with the start column. A root that is
        // a node of its own goes through S_VISIT, which costs one cycle only
        // for such jobs.
        S_START: begin
          if (fire_o) state_q <= visit_stop ? S_VISIT : S_F;
        end

        S_VISIT_RD: state_q <= S_VISIT;

        S_VISIT: begin
          chunk_q <= '0;
          if (visit_stop) begin
            nk_q    <= visit_kind;
            state_q <= S_NODE;
          end else begin
            state_q <= S_F;
          end
        end

        S_F, S_G: begin
          if (fire_o) begin
            if (last_chunk) begin
              chunk_q <= '0;
              node_q  <= {node_q[NODE_W-1:0], (state_q == S_G)};
              stage_q <= stage_q - 1'b1;
              state_q <= S_VISIT_RD;
            end else begin
              chunk_q <= chunk_q + 1'b1;
            end
          end
        end

        // A left child is stored with its result and its sibling is reached
        // through the parent's G operation. A right child combines upwards.
        S_NODE: begin
          if (fire_o) begin
            if (last_chunk) begin
              chunk_q <= '0;
              if (nk_q == NK_REP) info_q <= info_q + 1'b1;
              if (special) begin
                state_q <= S_UBIT_RD;
              end else if (node_q[0]) begin
                state_q <= S_CLIMB;
              end else begin
                node_q  <= node_q >> 1;
                stage_q <= stage_q + 1'b1;
                state_q <= S_G;
              end
            end else begin
              chunk_q <= chunk_q + 1'b1;
            end
          end
        end

        // One u bit of a Rate-1 or single-parity-check node a step, after the
        // table read of its syndrome column and interleaver entry
        S_UBIT_RD: state_q <= S_UBIT;

        S_UBIT: begin
          if (fire_o) begin
            if ((nk_q == NK_RATE1) || (chunk_q != '0)) info_q <= info_q + 1'b1;
            if (last_chunk) begin
              chunk_q <= '0;
              if (node_q[0]) begin
                state_q <= S_CLIMB;
              end else begin
                node_q  <= node_q >> 1;
                stage_q <= stage_q + 1'b1;
                state_q <= S_G;
              end
            end else begin
              chunk_q <= chunk_q + 1'b1;
              state_q <= S_UBIT_RD;
            end
          end
        end

        S_CLIMB: begin
          if (root_done) begin
            state_q <= S_END;
          end else if (fire_o) begin
            if (node_q[1]) begin
              node_q  <= node_q >> 1;
              stage_q <= stage_q + 1'b1;
            end else begin
              node_q  <= node_q >> 2;
              stage_q <= stage_q + STAGE_W'(2);
              state_q <= S_G;
            end
          end
        end

        S_END, S_ABORT: if (fire_o) state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Release
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) rel_q <= 1'b0;
    else rel_q <= rel_o;
  end

  assign cur_buf_o = cur_buf_q;
  assign rel_o     = recall_o || (fire_o && ((op.kind == DOP_END) || (op.kind == DOP_SKIP)));
  assign rel_buf_o = idle_recall ? cand_buf_i : (drop ? !cur_buf_q : cur_buf_q);
  assign busy_o    = decoding || (state_q == S_ABORT);
  assign n_log_o   = code_q.n_log;

endmodule
