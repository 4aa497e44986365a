// =============================================================================
// mrn_rrec.sv
// Rate recovery, soft combining and combining lock table
// =============================================================================

module mrn_rrec
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  mrn_code_if.dst      job,
  mrn_rd_if.client     llr_rd,
  mrn_wr_if.client     comb_wr,
  mrn_llr_if.src       llr [NUM_ENGINES],
  mrn_rpt_if.src       rpt,
  mrn_lock_if.rrec     lock,
  mrn_comb_if.rrec     comb,
  mrn_ctl_if.dst       ctl
);

  localparam int unsigned LANES     = LLR_PER_WORD;
  localparam int unsigned CNT_W     = $clog2(LANES + 1);
  localparam int unsigned LANE_W    = $clog2(LANES);
  localparam int unsigned WIDX_W    = 10;
  localparam int unsigned WORDS     = MAX_N / LANES;
  localparam int unsigned WADDR_W   = $clog2(WORDS);
  localparam int unsigned ACC_W     = LLR_CH_W + unsigned'($clog2(MAX_E / 32));
  localparam int unsigned POS_W     = MAX_N_LOG + 1;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned SUM_W     = LLR_IN_W + 1;
  localparam int unsigned SLOT_LOG  = 10;
  localparam int unsigned BUF_LOG   = 11;

  localparam logic signed [SUM_W-1:0] LLR_MAX = SUM_W'(2 ** (LLR_CH_W - 1) - 1);
  localparam logic signed [SUM_W-1:0] LLR_MIN = SUM_W'(-(2 ** (LLR_CH_W - 1)));

  // ---------------------------------------------------------------------------
  // Job FIFO
  // ---------------------------------------------------------------------------
  typedef struct packed {
    job_t  job;
    code_t code;
  } entry_t;

  entry_t fifo_in;
  entry_t fifo_out;
  logic   fifo_valid;
  logic   fifo_pop;

  // FIFO levels and ready outputs below are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] fifo_count;
  logic       tag_ready;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  logic       out_ready;
  logic       sb_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_in = '{job: job.job, code: job.code};

  mrn_fifo #(
    .WIDTH ($bits(entry_t)),
    .DEPTH (2)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (job.valid),
    .in_ready_o  (job.ready),
    .in_data_i   (fifo_in),
    .out_valid_o (fifo_valid),
    .out_ready_i (fifo_pop),
    .out_data_o  (fifo_out),
    .count_o     (fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Job state
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    F_IDLE,
    F_REQ,
    F_STREAM,
    F_FLUSH,
    F_DRAIN,
    F_HAND
  } front_state_e;

  typedef enum logic [2:0] {
    B_IDLE,
    B_READ,
    B_SKIP,
    B_WRSP,
    B_RPT,
    B_DONE
  } back_state_e;

  // the job fields that rate recovery uses
  typedef struct packed {
    logic [JOB_ID_W-1:0]   job_id;
    logic [QID_W-1:0]      queue_id;
    logic [ENG_W-1:0]      engine;
    logic                  ibuf;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [ELEN_W-1:0]     e_len;
    logic [2:0]            llr_shift;
    logic [NLOG_W-1:0]     n_log;
    rm_mode_e              rm_mode;
    logic                  ch_ilv;
    logic                  combine;
    logic                  comb_read;
    logic                  comb_write;
    logic [CBUF_W-1:0]     comb_buf;
    logic                  comb_slot;
  } task_t;

  // the fields the back stage keeps
  typedef struct packed {
    logic [JOB_ID_W-1:0]   job_id;
    logic [ENG_W-1:0]      engine;
    logic                  ibuf;
    logic [NLOG_W-1:0]     n_log;
    logic                  combine;
    logic                  comb_read;
    logic                  comb_write;
    logic [AXI_ADDR_W-1:0] comb_wr_addr;
  } back_t;

  front_state_e front_q;
  back_state_e  back_q;
  task_t        front_task_q;
  logic         front_err_q;
  status_e      front_status_q;
  back_t        back_task_q;
  logic         back_err_q;
  status_e      back_status_q;

  task_t             pop_task;
  logic              pop_skip;
  status_e           pop_status;
  logic              pop_combine;
  logic              look_slot;
  logic              look_valid;
  logic              back_idle;
  logic              acc_free;
  logic              hand;
  logic              hand_abort;
  logic              hand_err;
  logic              creq_pending_q;

  assign pop_combine  = fifo_out.job.ctx.comb_en && op_is_decode(fifo_out.job.op);

  // The combining buffer is owned by this job from dispatch to retirement, so
  // its slot and contents-valid bit are stable while the job is here.
  assign pop_task = '{
    job_id:       fifo_out.job.job_id,
    queue_id:     fifo_out.job.queue,
    engine:       fifo_out.job.engine,
    ibuf:         fifo_out.job.ibuf,
    in_addr:      fifo_out.job.in_addr,
    e_len:        fifo_out.job.e_len,
    llr_shift:    fifo_out.job.ctx.llr_shift,
    n_log:        fifo_out.code.n_log,
    rm_mode:      fifo_out.code.rm_mode,
    ch_ilv:       fifo_out.code.ch_ilv,
    combine:      pop_combine,
    comb_read:    pop_combine && !fifo_out.job.comb_first && look_valid && !pop_skip,
    comb_write:   pop_combine && !fifo_out.job.comb_last,
    comb_buf:     fifo_out.job.comb_buf,
    comb_slot:    look_slot
  };

  // A job with bad code parameters or of an aborting queue reads nothing, not
  // even its stored slot.
  assign pop_skip   = fifo_out.code.bad || ctl.abort_q[fifo_out.job.queue];
  assign pop_status = fifo_out.code.bad ? ST_BAD_DESC : ST_ABORTED;
  assign fifo_pop   = (front_q == F_IDLE) && fifo_valid && !creq_pending_q;

  assign back_idle  = (back_q == B_IDLE);
  assign acc_free   = (back_q != B_READ);
  assign hand       = (front_q == F_HAND) && back_idle;
  assign hand_abort = ctl.abort_q[front_task_q.queue_id];
  assign hand_err   = front_err_q || hand_abort;

  // ---------------------------------------------------------------------------
  // Read stream owners
  // ---------------------------------------------------------------------------
  // Requests return in order. A tag per request says whether its data is for
  // the front (LLRs) or for the back (the stored combining slot).
  logic tag_in;
  logic tag_head;
  logic tag_valid;
  logic req_take;
  logic dat_take;
  logic dat_end;

  assign req_take = llr_rd.req_valid && llr_rd.req_ready;
  assign dat_take = llr_rd.dat_valid && llr_rd.dat_ready;
  assign dat_end  = dat_take && llr_rd.dat_last;
  assign tag_in   = (front_q != F_REQ);

  mrn_fifo #(
    .WIDTH (1),
    .DEPTH (TAG_DEPTH)
  ) u_tags (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (req_take),
    .in_ready_o  (tag_ready),
    .in_data_i   (tag_in),
    .out_valid_o (tag_valid),
    .out_ready_i (dat_end),
    .out_data_o  (tag_head),
    .count_o     (tag_count)
  );

  logic front_owns;
  logic back_owns;

  assign front_owns = tag_valid && !tag_head;
  assign back_owns  = tag_valid && tag_head;

  // ---------------------------------------------------------------------------
  // Front: read, shape, channel de-interleave, accumulate
  // ---------------------------------------------------------------------------
  logic                      beat_take;
  logic                      plain_take;
  logic [LANES*LLR_CH_W-1:0] beat_data;
  logic                      front_ready;
  logic                      back_ready;
  logic                      ch_start;
  logic                      ch_in_ready;
  logic                      ch_out_valid;
  logic [CNT_W-1:0]          ch_out_cnt;
  logic [LANES*LLR_CH_W-1:0] ch_out_data;
  logic                      ch_out_last;
  logic                      ch_busy;
  logic                      pack_start;
  logic                      pack_in_valid;
  logic [CNT_W-1:0]          pack_in_cnt;
  logic [LANES*LLR_CH_W-1:0] pack_in_data;
  logic                      pack_valid_q;
  logic [CNT_W-1:0]          pack_cnt_q;
  logic [LANES*LLR_CH_W-1:0] pack_data_q;
  logic                      pack_flush_q;
  logic                      pack_out_valid;
  logic [WIDX_W-1:0]         pack_out_word;
  logic [LANES*LLR_CH_W-1:0] pack_out_data;
  logic                      acc_busy;
  logic                      stream_end;
  logic [POS_W-1:0]          pop_n;
  logic [POS_W-1:0]          pop_punct;

  assign pop_n     = POS_W'(1'b1) << fifo_out.code.n_log;
  assign pop_punct = (fifo_out.code.rm_mode == RM_PUNCT) ? pop_n - POS_W'(fifo_out.job.e_len) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      front_q        <= F_IDLE;
      front_err_q    <= 1'b0;
      front_status_q <= ST_OK;
    end else begin
      case (front_q)
        F_IDLE: begin
          if (fifo_pop) begin
            front_q        <= pop_skip ? F_HAND : F_REQ;
            front_err_q    <= pop_skip;
            front_status_q <= pop_status;
          end
        end
        F_REQ: begin
          if (llr_rd.req_ready) front_q <= F_STREAM;
        end
        F_STREAM: begin
          if (stream_end) front_q <= F_FLUSH;
          if (beat_take && llr_rd.dat_err && !front_err_q) begin
            front_err_q    <= 1'b1;
            front_status_q <= ST_AXI_ERR;
          end
        end
        F_FLUSH: front_q <= F_DRAIN;
        F_DRAIN: begin
          if (!pack_flush_q && !pack_valid_q && !pack_out_valid && !acc_busy && !ch_busy) begin
            front_q <= F_HAND;
          end
        end
        F_HAND: begin
          if (back_idle) front_q <= F_IDLE;
        end
        default: front_q <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) front_task_q <= pop_task;
  end

  // The stored slot is requested after the LLR request, while the front
  // already streams. The read splitter takes the next request of a client only
  // once every burst of the previous one is out, so holding the LLR data back
  // until the slot request is taken would deadlock. The next job is not popped
  // while this request waits, which keeps the tag order.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      creq_pending_q <= 1'b0;
    end else if (front_q == F_REQ) begin
      creq_pending_q <= front_task_q.comb_read;
    end else if (llr_rd.req_ready) begin
      creq_pending_q <= 1'b0;
    end
  end

  // Slot addresses are formed while the LLR request waits, off the path from
  // the job FIFO.
  logic [AXI_ADDR_W-1:0] front_buf_addr;
  logic [AXI_ADDR_W-1:0] front_rd_addr_q;
  logic [AXI_ADDR_W-1:0] front_wr_addr_q;

  assign front_buf_addr = comb.base + (AXI_ADDR_W'(front_task_q.comb_buf) << BUF_LOG);

  always_ff @(posedge clk_i) begin
    if (front_q == F_REQ) begin
      front_rd_addr_q <= front_buf_addr + (AXI_ADDR_W'(front_task_q.comb_slot) << SLOT_LOG);
      front_wr_addr_q <= front_buf_addr + (AXI_ADDR_W'(!front_task_q.comb_slot) << SLOT_LOG);
    end
  end

  assign ch_start   = fifo_pop && !pop_skip && fifo_out.code.ch_ilv;
  assign pack_start = fifo_pop;

  // ---------------------------------------------------------------------------
  // LLR and combining slot reads
  // ---------------------------------------------------------------------------
  always_comb begin
    llr_rd.req_valid = 1'b0;
    llr_rd.req_addr  = front_task_q.in_addr;
    llr_rd.req_len   = 16'(front_task_q.e_len);
    if (front_q == F_REQ) begin
      llr_rd.req_valid = 1'b1;
    end else if (creq_pending_q) begin
      llr_rd.req_valid = 1'b1;
      llr_rd.req_addr  = front_rd_addr_q;
      llr_rd.req_len   = 16'(1'b1) << front_task_q.n_log;
    end
  end

  // Without channel interleaving the stream waits until the accumulator is
  // free of the previous job's readout. Only a hand-over starts a readout,
  // and the front hands over only after its last accumulator write.
  always_comb begin
    if (front_q != F_STREAM || !front_owns) begin
      front_ready = 1'b0;
    end else if (front_task_q.ch_ilv) begin
      front_ready = ch_in_ready;
    end else begin
      front_ready = acc_free;
    end
  end

  assign llr_rd.dat_ready = front_ready || back_ready;
  assign beat_take        = llr_rd.dat_valid && front_ready;
  assign stream_end       = front_task_q.ch_ilv ? ch_out_last : (plain_take && llr_rd.dat_last);

  // Beats for the packer are taken without the channel de-interleaver's ready,
  // which keeps its window logic off the packer's input path.
  assign plain_take = llr_rd.dat_valid && front_owns && (front_q == F_STREAM) && !front_task_q.ch_ilv
                      && acc_free;

  mrn_rrec_shape u_shape (
    .shift_i    (front_task_q.llr_shift),
    .in_data_i  (llr_rd.dat_data),
    .out_data_o (beat_data)
  );

  // ---------------------------------------------------------------------------
  // Channel de-interleaver
  // ---------------------------------------------------------------------------
  mrn_rrec_chdeint u_chdeint (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (ch_start),
    .e_len_i     (fifo_out.job.e_len),
    .go_i        (acc_free),
    .in_valid_i  (llr_rd.dat_valid && (front_q == F_STREAM) && front_owns && front_task_q.ch_ilv),
    .in_ready_o  (ch_in_ready),
    .in_cnt_i    (llr_rd.dat_bytes),
    .in_data_i   (beat_data),
    .out_valid_o (ch_out_valid),
    .out_cnt_o   (ch_out_cnt),
    .out_data_o  (ch_out_data),
    .out_last_o  (ch_out_last),
    .busy_o      (ch_busy)
  );

  // ---------------------------------------------------------------------------
  // Packer and accumulator
  // ---------------------------------------------------------------------------
  // The chunk and the flush are registered ahead of the packer, because the
  // source select fans out to every lane and the packer's shift and emit
  // logic would not fit behind it. The drain waits for the register.
  always_comb begin
    if (front_task_q.ch_ilv) begin
      pack_in_valid = ch_out_valid;
      pack_in_cnt   = ch_out_cnt;
      pack_in_data  = ch_out_data;
    end else begin
      pack_in_valid = plain_take;
      pack_in_cnt   = llr_rd.dat_bytes;
      pack_in_data  = beat_data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pack_valid_q <= 1'b0;
      pack_flush_q <= 1'b0;
    end else begin
      pack_valid_q <= pack_in_valid;
      pack_flush_q <= (front_q == F_FLUSH);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_in_valid) begin
      pack_cnt_q  <= pack_in_cnt;
      pack_data_q <= pack_in_data;
    end
  end

  mrn_rrec_pack u_pack (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (pack_start),
    .start_lanes_i (LANE_W'(pop_punct)),
    .start_word_i  (WIDX_W'(pop_punct >> LANE_W)),
    .in_valid_i    (pack_valid_q),
    .in_cnt_i      (pack_cnt_q),
    .in_data_i     (pack_data_q),
    .flush_i       (pack_flush_q),
    .out_valid_o   (pack_out_valid),
    .out_word_o    (pack_out_word),
    .out_data_o    (pack_out_data)
  );

  logic [WIDX_W-1:0]      front_words;
  logic                   acc_first;
  logic                   sb_rd_en;
  logic [WADDR_W-1:0]     sb_rd_addr;
  logic [LANES*ACC_W-1:0] sb_rd_data;

  // Only repetition reads back, from the second pass over the N positions.
  assign front_words = WIDX_W'(1'b1) << (front_task_q.n_log - NLOG_W'(LANE_W));
  assign acc_first   = (front_task_q.rm_mode != RM_REPEAT) || (pack_out_word < front_words);

  mrn_rrec_acc #(
    .ACC_W (ACC_W)
  ) u_acc (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (pack_out_valid),
    .in_first_i (acc_first),
    .in_addr_i  (WADDR_W'(pack_out_word & (front_words - 1'b1))),
    .in_data_i  (pack_out_data),
    .rd_en_i    (sb_rd_en),
    .rd_addr_i  (sb_rd_addr),
    .rd_data_o  (sb_rd_data),
    .busy_o     (acc_busy)
  );

  // ---------------------------------------------------------------------------
  // Back: subblock de-interleave, combine, write to the engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [WADDR_W-1:0]        addr;
    logic [LANES*LLR_CH_W-1:0] data;
  } word_t;

  logic                      sb_start;
  logic                      sb_hold;
  logic                      sb_out_valid;
  logic [WADDR_W-1:0]        sb_out_addr;
  logic [LANES*LLR_CH_W-1:0] sb_out_data;
  logic [1:0]                sb_in_flight;
  logic                      out_valid;
  logic                      out_pop;
  word_t                     out_word;
  word_t                     sb_word;
  logic [OUT_CNT_W-1:0]      out_count;
  logic                      wr_req_pending_q;
  logic                      stored_ok;
  logic                      wr_ok;
  logic                      back_rd_err_q;
  logic [LANES*LLR_CH_W-1:0] combined;

  assign sb_start = hand && !hand_err;

  // The readout pipeline cannot stall, so a step is issued only while the
  // output FIFO has room for every word already in flight.
  assign sb_hold = (32'(out_count) + 32'(sb_in_flight)) >= OUT_DEPTH - 1;

  mrn_rrec_sbdeint #(
    .ACC_W (ACC_W)
  ) u_sbdeint (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (sb_start),
    .hold_i      (sb_hold),
    .n_log_i     (front_task_q.n_log),
    .rm_mode_i   (front_task_q.rm_mode),
    .e_len_i     (front_task_q.e_len),
    .rd_en_o     (sb_rd_en),
    .rd_addr_o   (sb_rd_addr),
    .rd_data_i   (sb_rd_data),
    .out_valid_o (sb_out_valid),
    .out_addr_o  (sb_out_addr),
    .out_data_o  (sb_out_data),
    .in_flight_o (sb_in_flight),
    .busy_o      (sb_busy)
  );

  assign sb_word = '{addr: sb_out_addr, data: sb_out_data};

  mrn_fifo #(
    .WIDTH ($bits(word_t)),
    .DEPTH (OUT_DEPTH)
  ) u_out (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (sb_out_valid),
    .in_ready_o  (out_ready),
    .in_data_i   (sb_word),
    .out_valid_o (out_valid),
    .out_ready_i (out_pop),
    .out_data_o  (out_word),
    .count_o     (out_count)
  );

  // A word leaves when its stored slot word is there and the write-back can
  // take it.
  assign stored_ok  = !back_task_q.comb_read || (back_owns && llr_rd.dat_valid);
  assign wr_ok      = !back_task_q.comb_write || (!wr_req_pending_q && comb_wr.dat_ready);
  assign out_pop    = (back_q == B_READ) && out_valid && stored_ok && wr_ok;
  assign back_ready = (back_q == B_READ && back_task_q.comb_read && out_pop)
                      || (back_q == B_SKIP && back_owns);

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      logic signed [SUM_W-1:0] sum;
      sum = $signed(SUM_W'($signed(out_word.data[LLR_CH_W*i+:LLR_CH_W])));
      if (back_task_q.comb_read) begin
        sum = sum + $signed(SUM_W'($signed(llr_rd.dat_data[LLR_IN_W*i+:LLR_IN_W])));
      end
      if (sum > LLR_MAX) begin
        combined[LLR_CH_W*i+:LLR_CH_W] = LLR_MAX[LLR_CH_W-1:0];
      end else if (sum < LLR_MIN) begin
        combined[LLR_CH_W*i+:LLR_CH_W] = LLR_MIN[LLR_CH_W-1:0];
      end else begin
        combined[LLR_CH_W*i+:LLR_CH_W] = sum[LLR_CH_W-1:0];
      end
    end
  end

  logic [WADDR_W-1:0] last_word;

  assign last_word = WADDR_W'((WADDR_W + 1)'(1'b1) << (back_task_q.n_log - NLOG_W'(LANE_W))) - 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      back_q           <= B_IDLE;
      back_err_q       <= 1'b0;
      back_status_q    <= ST_OK;
      wr_req_pending_q <= 1'b0;
      back_rd_err_q    <= 1'b0;
    end else begin
      case (back_q)
        B_IDLE: begin
          if (hand) begin
            back_err_q       <= hand_err;
            back_status_q    <= front_err_q ? front_status_q : hand_abort ? ST_ABORTED : ST_OK;
            wr_req_pending_q <= !hand_err && front_task_q.comb_write;
            back_rd_err_q    <= 1'b0;
            if (hand_err) begin
              back_q <= front_task_q.comb_read ? B_SKIP : B_RPT;
            end else begin
              back_q <= B_READ;
            end
          end
        end
        B_READ: begin
          if (comb_wr.req_ready) wr_req_pending_q <= 1'b0;
          if (out_pop && back_task_q.comb_read && llr_rd.dat_err) back_rd_err_q <= 1'b1;
          if (out_pop && out_word.addr == last_word) begin
            if (back_task_q.comb_write) back_q <= B_WRSP;
            else if (back_task_q.combine) back_q <= B_RPT;
            else back_q <= B_DONE;
          end
        end
        B_SKIP: begin
          if (back_owns && dat_end) back_q <= B_RPT;
        end
        B_WRSP: begin
          if (comb_wr.rsp_valid) begin
            back_q <= B_RPT;
            if (comb_wr.rsp_err) back_status_q <= ST_AXI_ERR;
          end
        end
        B_RPT: begin
          if (rpt.ready) back_q <= B_DONE;
          if (back_rd_err_q) back_status_q <= ST_AXI_ERR;
        end
        B_DONE: back_q <= B_IDLE;
        default: back_q <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (hand) begin
      back_task_q <= '{
        job_id:       front_task_q.job_id,
        engine:       front_task_q.engine,
        ibuf:         front_task_q.ibuf,
        n_log:        front_task_q.n_log,
        combine:      front_task_q.combine,
        comb_read:    front_task_q.comb_read,
        comb_write:   front_task_q.comb_write,
        comb_wr_addr: front_wr_addr_q
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Engine input buffers
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_llr
    logic selected;

    assign selected       = (32'(back_task_q.engine) == e);
    assign llr[e].valid   = selected && out_pop;
    assign llr[e].buf_sel = back_task_q.ibuf;
    assign llr[e].addr    = out_word.addr;
    assign llr[e].data    = combined;
    assign llr[e].done    = selected && (back_q == B_DONE);
    assign llr[e].err     = back_err_q || back_rd_err_q;
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  // Combining jobs and jobs that end here in error are reported, before the
  // done pulse, so the report reaches the retire point ahead of the engine's.
  assign rpt.valid  = (back_q == B_RPT);
  assign rpt.job_id = back_task_q.job_id;
  assign rpt.status = back_rd_err_q ? ST_AXI_ERR : back_status_q;
  assign rpt.metric = '0;
  assign rpt.cycles = '0;

  // ---------------------------------------------------------------------------
  // Combining write-back
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      comb_wr.dat_data[LLR_IN_W*i+:LLR_IN_W] = {
        {(LLR_IN_W - LLR_CH_W){combined[LLR_CH_W*i+LLR_CH_W-1]}}, combined[LLR_CH_W*i+:LLR_CH_W]
      };
    end
  end

  assign comb_wr.req_valid = (back_q == B_READ) && wr_req_pending_q;
  assign comb_wr.req_addr  = back_task_q.comb_wr_addr;
  assign comb_wr.req_beats = 11'(last_word) + 1'b1;
  assign comb_wr.dat_valid = (back_q == B_READ) && back_task_q.comb_write && !wr_req_pending_q
                             && out_valid && stored_ok;
  assign comb_wr.dat_strb  = '1;
  assign comb_wr.dat_last  = (out_word.addr == last_word);

  // ---------------------------------------------------------------------------
  // Lock table
  // ---------------------------------------------------------------------------
  mrn_rrec_lock u_lock (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lock         (lock),
    .comb         (comb),
    .look_buf_i   (fifo_out.job.comb_buf),
    .look_slot_o  (look_slot),
    .look_valid_o (look_valid)
  );

endmodule
