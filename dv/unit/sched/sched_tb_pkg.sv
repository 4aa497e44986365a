// =============================================================================
// sched_tb_pkg.sv
// Stand-in models and reference model of the scheduler testbench
// =============================================================================

package sched_tb_pkg;
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import sched_arb_pkg::arb_ref;
  import sched_arb_pkg::arb_cycle;

  localparam int NQ = NUM_QUEUES;
  localparam int NE = NUM_ENGINES;
  localparam int JE = JOB_ENTRIES;

  // low TAG bits of a decode job that the construction stand-in rejects
  localparam logic [3:0] CONS_BAD_TAG = 4'h5;

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int status_rank(int status);
    case (status)
      ST_ABORTED:  return 5;
      ST_BAD_DESC: return 4;
      ST_AXI_ERR:  return 3;
      ST_CRC_FAIL: return 2;
      default:     return 1;
    endcase
  endfunction

  // ===========================================================================
  // One submitted descriptor and what is expected of it
  // ===========================================================================
  class job_item;
    int          queue;
    int          idx;
    desc_t       desc;
    bit          fetched;
    bit          captured;
    bit          read_err;
    bit          ecc_dbl;
    bit          bad;
    ctx_t        ctx;
    logic [15:0] gen;
    bit          dispatched;
    bit          done;
    bit          pick_dec;
    bit          main_done;
    bit          need_rrec;
    bit          rrec_done;
    bit          cons_bad;
    bit          presented;
    bit          lock_held;
    bit          lock_bad;
    bit          lock_released;
    bit          comb_valid;
    bit          recalled;
    int          recalls;
    bit          aborted;
    bit          inv_due;
    bit          rec_sent;
    bit          owed;
    bit          dropped;
    bit          eng_started;
    bit          counted;
    bit          tag_read;
    bit          inv_raised;
    bit          cap_read_err;
    int          job_id;
    int          main_status;
    int          rrec_status;
    logic [15:0] metric;
    logic [31:0] cycles;

    function int final_status();
      int status;
      if (aborted) return ST_ABORTED;
      if (read_err) return ST_AXI_ERR;
      if (bad) return ST_BAD_DESC;
      if (lock_bad) return ST_BAD_DESC;
      status = main_status;
      if (need_rrec && status_rank(rrec_status) > status_rank(status)) status = rrec_status;
      return status;
    endfunction

    // Construction forwards no job that it rejects, so rate recovery never
    // reports one.
    function bit rrec_owed();
      return need_rrec && !cons_bad && !rrec_done;
    endfunction
  endclass

  // ===========================================================================
  // Job handed to a stand-in unit
  // ===========================================================================
  class unit_job;
    job_t job;
    int   ready_at;
    int   started_at;
    bit   started;
    int   loaded_at;
    int   drop_at;
  endclass

  // ===========================================================================
  // Testbench environment: firmware, stand-ins and reference model
  // ===========================================================================
  class sched_env;
    // knobs
    int cycle;
    int err_rate;
    int bad_rate;
    int done_err_rate;
    int flip_rate;
    bit submit_on;
    bit churn_on;
    int errors;
    int completed;
    int submitted;
    int dispatched_count;
    int rings_cleared;

    // csr stand-in
    ctx_t        active_ctx [NQ];
    ctx_t        shadow_ctx [NQ];
    logic [15:0] gen        [NQ];
    bit          commit_now [NQ];
    bit          ecc_dbl    [NQ];
    logic [31:0] sq_base    [NQ];
    int          ring_log2  [NQ];
    int          sq_prod    [NQ];
    bit          ring_clear [NQ];
    bit          ring_apply [NQ];
    int          ring_next  [NQ];
    int          quiet_until [NQ];
    // A doorbell takes its own APB access after a RING_SIZE write.
    int          ring_settle [NQ];
    bit          cmd_pause  [NQ];
    bit          cmd_resume [NQ];
    bit          eng_offline [NE];
    logic [15:0] age_limit;

    // firmware view
    job_item     items       [NQ][128];
    int          fetch_next  [NQ];
    int          cap_next    [NQ];
    int          retire_next [NQ];
    int          outstanding [NQ];
    bit          fw_paused   [NQ];
    int          resume_at   [NQ];
    bit          hold_check  [NQ];
    int          hold_cons   [NQ];
    bit          hold_armed  [NQ];
    int          hold_delay  [NQ];
    int          offline_until;
    int          send_next   [NQ];
    int          rec_flight  [NQ];
    bit          cpl_failed  [NQ];
    int          cpl_fail_idx [NQ];
    int          recall_wait [NQ];
    int          recall_class [2];
    job_item     recall_list [$];
    // The scheduler takes a refused job off its waiting count one cycle
    // after the answer is driven, and a job that fails its checks one cycle
    // after its capture, so the testbench does so too.
    job_item     leave_list [$];
    int          recall_count;

    // abort phase
    int          abort_q;
    ctx_t        abort_ctx;
    int          abort_at;
    bit          abort_cmd   [NQ];
    bit          abort_seen;
    bit          abort_live;
    bit          abort_ended;
    int          abort_groups;
    int          abort_group_max;
    int          abort_records;
    int          abort_start;
    int          abort_settle;
    int          inv_expected;
    int          inv_seen;
    // review cases V1, V3, V4, V7 and V8
    bit          abort_load;
    bit          abort_on_recall;
    bit          abort_held;
    bit          live_job_valid;
    bit          live_aborting [NQ];
    job_t        live_job;
    int          held_until;
    int          held_aborts;
    bit          abort_decoding;
    int          decode_aborts;
    bit          load_committed;
    bit          abort_recall_arm;
    int          abort_recall_since;
    bit          abort_timed;
    int          abort_recall_timed;
    bit          abort_offline;
    // abort with a job buffered behind another queue's decode
    bit          abort_drop;
    bit          drop_refused;
    int          drop_aborts;
    int          drop_phases;
    bit          hold_hist [sched_arb_pkg::PICK_LATENCY + 2];
    int          hold_prev_cons [NQ];
    int          hold_checks;
    int          recall_ended;
    int          cons_bad_records;
    int          cons_bad_first;
    int          inv_outside;
    int          group_one_err;
    int          owed_cnt [NQ];
    int          early_records;
    int          early_seen;
    int          drops;
    int          drops_refused;
    int          drops_owed;
    int          drop_records;
    int          drop_retired;
    int          drop_releases;
    bit          drop_now    [NE];
    int          drop_entry  [NE];
    bit          lk_inv_pend [NUM_COMB_BUFS];
    bit          inv_pend;
    int          inv_pend_buf;
    int          inv_pend_cycle;
    bit          s_aborting  [NQ];
    int          busy_mismatch;
    int          last_cons   [NQ];
    bit          prev_dec    [NQ];
    int          pend_q      [NQ];
    int          pend_class  [2];
    bit          dut_paused  [NQ];
    // The DUT compares SQ_PROD of the cycle before with its consumer index.
    int          prod_seen   [NQ];
    bit          clear_seen  [NQ];
    arb_ref      arb;
    bit          counts_fuzzy_now;
    int          age_change_at;

    // tag buffer shares and tag reads, as the specification gives them
    localparam int TAG_SHARES = 4;
    int          share_owner  [TAG_SHARES];
    bit          share_drain  [TAG_SHARES];
    int          share_used   [TAG_SHARES];
    int          share_free_at [TAG_SHARES];
    int          share_of     [NQ];
    int          abort_write  [NQ];
    bit          tag_hold_m   [NQ];
    bit          tag_want_m   [NQ];
    int          share_grants;
    int          share_waits;
    int          share_contend;
    int          tag_reads    [NQ];

    // queues in an abort, and the abort of several queues at once
    bit          in_abort     [NQ];
    bit          abort_first  [NQ];
    bit          abort_live_q [NQ];
    bit          abort_target [NQ];
    bit          abort_failed [NQ];
    int          many_q       [$];
    ctx_t        many_ctx     [NQ];
    bit          many_on;
    bit          many_ended;
    int          many_next;
    int          many_write_at;
    int          many_settle  [NQ];
    int          many_records;
    bit          many_overlap;
    int          many_after   [$];
    int          many_grants;
    string       many_lines   [$];

    // record hand-off order
    bit          cpl_stop    [NQ];
    // A failed record write wins over a resume in the same cycle, as it does
    // over the pause, because firmware can't have seen the failure yet.
    bit          stop_now    [NQ];
    int          ready_age   [NQ];
    int          last_start;
    bit          prev_cpl_valid;
    bit          prev_cpl_hs;
    int          order_checks;

    // descriptor memory
    logic [255:0] memory [logic [31:0]];
    logic [31:0]  rd_addr [$];
    int           rd_ready_at [$];
    bit           rd_err [$];
    bit           rd_last [$];
    int           rd_epoch [$];
    int           q_epoch [NQ];
    bit           stale_ok [NQ];
    bit           stale_maybe [NQ];
    int           prev_sq_cons [NQ];
    int           rewinds;
    int           late_records;
    bit           abort_rewound;
    localparam int TAG_SHARE = 16;
    int           beat;
    bit           req_ready;
    bit           dat_valid;
    logic [127:0] dat_data;
    bit           dat_last;
    bit           dat_err;

    // consumer, engines, encoder, rate recovery
    bit           job_ready;
    unit_job      eng_fifo [NE][$];
    int           eng_busy_until [NE];
    bit           eng_rpt_valid [NE];
    job_t         eng_rpt_job [NE];
    int           eng_rpt_status [NE];
    logic [15:0]  eng_rpt_metric [NE];
    logic [31:0]  eng_rpt_cycles [NE];
    bit           eng_rel [NE];
    bit           eng_rel_buf [NE];
    bit           eng_recall [NE];
    bit           eng_busy [NE];
    bit           rel_prev [NE];
    bit           drop_prev [NE];
    bit           resv [NE][2];
    unit_job      enc_fifo [$];
    bit           enc_rpt_valid;
    job_t         enc_rpt_job;
    int           enc_rpt_status;
    logic [15:0]  enc_rpt_metric;
    logic [31:0]  enc_rpt_cycles;
    unit_job      rrec_list [$];
    bit           rrec_rpt_valid;
    job_t         rrec_rpt_job;
    int           rrec_rpt_status;

    // lock table stand-in
    bit           lk_owned  [NUM_COMB_BUFS];
    bit           lk_slot   [NUM_COMB_BUFS];
    bit           lk_cvalid [NUM_COMB_BUFS];
    int           lk_op     [NUM_COMB_BUFS];
    int           lk_a      [NUM_COMB_BUFS];
    int           lk_e      [NUM_COMB_BUFS];
    job_item      lk_owner  [NUM_COMB_BUFS];
    bit           acq_done;
    bit           acq_granted;
    bit           acq_bad;
    int           lock_grants;
    int           lock_refusals;
    int           lock_mismatches;

    // error log expectations
    err_entry_t   err_expect [$];

    // completion stand-in
    localparam int CPL_SLOTS = (JE > 16) ? JE : 16;
    bit           cpl_ready;
    int           cpl_done_at [$];
    int           cpl_done_id [$];
    int           cpl_done_q [$];
    int           cpl_done_idx [$];
    bit           cpl_done;
    int           cpl_done_job;
    bit           cpl_done_err;

    // captures on their way to the job table
    typedef struct {
      int          q;
      int          idx;
      int          due;
      bit          read_err;
      logic [31:0] addr;
      ctx_t        ctx;
      bit [15:0]   gen;
      bit          ecc_dbl;
      int          epoch;
    } cap_item;
    cap_item      cap_pipe [$];

    // sampled DUT outputs
    bit           s_req_valid;
    logic [31:0]  s_req_addr;
    int           s_req_len;
    bit           s_eng_busy [NE];
    bit           s_cap_valid;
    int           s_cap_queue;
    bit           s_job_valid;
    job_t         s_job;
    bit           s_cpl_valid;
    int           s_cpl_job_id;
    bit           s_cpl_joined;
    bit           s_pick_open;
    bit           last_joined;
    int           s_cpl_group;
    cpl_rec_t     s_cpl_rec;
    int           s_sq_cons [NQ];
    bit           s_q_paused [NQ];
    bit           s_q_idle [NQ];
    bit           s_q_cpl_stopped [NQ];
    bit           s_err_valid;
    err_entry_t   s_err_entry;
    bit           s_offline [NE];
    bit           prev_offline [NE];
    bit           sel_offline [NE];
    bit           job_taken;

    function new();
      err_rate      = 3;
      bad_rate      = 4;
      done_err_rate = 2;
      flip_rate     = 3;
      submit_on     = 1'b1;
      job_taken     = 1'b1;
      churn_on      = 1'b1;
      last_start    = -1;
      abort_q       = -1;
      many_next     = -1;
      arb           = new();
      age_limit     = next_age_limit();
      age_change_at = urand(1000, 4000);
      for (int s = 0; s < TAG_SHARES; s++) begin
        share_owner[s]   = -1;
        share_free_at[s] = -1;
      end
      for (int q = 0; q < NQ; q++) begin
        share_of[q]    = -1;
        abort_write[q] = -1;
      end
      for (int q = 0; q < NQ; q++) begin
        active_ctx[q]           = '0;
        active_ctx[q].is_decode = urand(0, 1);
        active_ctx[q].list_log2 = 2'(urand(0, 2));
        active_ctx[q].comb_en   = chance(30);
        active_ctx[q].prio      = 2'(urand(0, 3));
        active_ctx[q].irq_group = 2'(urand(0, IRQ_GROUPS - 1));
        shadow_ctx[q]           = active_ctx[q];
        gen[q]                  = 16'(urand(0, 65535));
        sq_base[q]              = 32'h1000_0000 + 32'(q) * 32'h1_0000;
        ring_log2[q]            = urand(1, 6);
        ring_clear[q]           = 1'b1;
        resume_at[q]            = 0;
      end
      for (int e = 0; e < NE; e++) eng_busy_until[e] = 0;
    endfunction

    function void fail(string msg);
      $error("[%0d] %s", cycle, msg);
      errors++;
    endfunction

    // AGE_LIMIT from 0 (no promotion) through small limits, under which most
    // waiting queues are promoted, to large ones that only a starved queue
    // reaches
    function logic [15:0] next_age_limit();
      case (urand(0, 5))
        0:       return 16'd0;
        1:       return 16'(urand(1, 4));
        2:       return 16'(urand(5, 40));
        3:       return 16'(urand(41, 400));
        4:       return 16'(urand(401, 3000));
        default: return 16'(urand(3001, 12000));
      endcase
    endfunction

    // The queues of an abort run at priority 0 under load, and only their
    // promotion brings their jobs into the units.
    function logic [15:0] abort_age_limit();
      return 16'(urand(1, 400));
    endfunction

    // =========================================================================
    // Descriptor checks, written from the specification
    // =========================================================================
    function bit desc_bad(desc_t d, ctx_t c, bit ecc);
      bit op_ok;
      bit is_dec;
      op_ok  = d.op inside {4'h1, 4'h2, 4'h3, 4'h9, 4'hA};
      is_dec = d.op[3];
      if (!op_ok) return 1;
      if (is_dec != c.is_decode) return 1;
      if (ecc) return 1;
      if (d.out_addr[3:0] != 0) return 1;
      if (is_dec && ((1 << c.list_log2) > MAX_L)) return 1;
      if (is_dec && c.comb_en && (d.comb_buf >= NUM_COMB_BUFS)) return 1;
      return 0;
    endfunction

    // =========================================================================
    // Firmware
    // =========================================================================
    function void submit(int q, bit first_outside = 1'b0);
      job_item it;
      desc_t   d;
      int      slot;
      bit      dec;
      it   = new();
      d    = '0;
      dec  = active_ctx[q].is_decode;
      if (dec) d.op = chance(50) ? 4'h9 : 4'hA;
      else d.op = 4'(urand(1, 3));
      if (chance(bad_rate)) d.op = 4'(urand(0, 15));
      if (chance(bad_rate)) d.op = dec ? 4'h1 : 4'h9;
      d.comb_first = chance(50);
      d.comb_last  = chance(50);
      d.comb_buf   = 6'(chance(60) ? urand(0, 3) : urand(0, 63));
      d.tag        = 16'($urandom);
      d.rnti       = 16'($urandom);
      d.a_len      = 11'(urand(12, 1012));
      d.e_len      = 14'(urand(32, 8192));
      d.in_addr    = $urandom;
      d.out_addr   = {$urandom, 4'h0} >> 4 << 4;
      if (chance(bad_rate)) d.out_addr[3:0] = 4'(urand(1, 15));
      // the aborting queue of a plain abort keeps off the shared buffers, so
      // that its jobs reach the engines
      if (q == abort_q && !abort_on_recall) d.comb_buf = 6'(urand(4, NUM_COMB_BUFS - 1));
      // half the jobs of a refused-drop abort are rejected in construction
      if (q == abort_q && abort_drop && drop_refused && chance(50)) d.tag[3:0] = CONS_BAD_TAG;
      // a COMB_FIRST descriptor whose COMB_BUF lies above the build's buffers
      if (first_outside && NUM_COMB_BUFS < 64) begin
        d.op         = 4'h9;
        d.comb_first = 1'b1;
        d.comb_buf   = 6'(urand(NUM_COMB_BUFS, 63));
      end
      d.word3      = $urandom;
      d.word6      = $urandom;
      d.word7      = $urandom;
      it.queue = q;
      it.idx   = sq_prod[q];
      it.desc  = d;
      slot     = sq_prod[q] % (1 << ring_log2[q]);
      memory[sq_base[q] + 32'(32 * slot)] = d;
      items[q][sq_prod[q]] = it;
      sq_prod[q] = (sq_prod[q] + 1) % 128;
      outstanding[q]++;
      submitted++;
    endfunction

    function void firmware();
      for (int q = 0; q < NQ; q++) begin
        ring_clear[q] = 1'b0;
        cmd_pause[q]  = 1'b0;
        cmd_resume[q] = 1'b0;
        commit_now[q] = 1'b0;
      end
      if (cycle >= age_change_at) begin
        age_limit     = abort_load ? abort_age_limit() : next_age_limit();
        age_change_at = cycle + urand(1500, 5000);
      end
      for (int q = 0; q < NQ; q++) begin
        // a RING_SIZE write on an idle queue: SQ_PROD and the size change in
        // the cycle after the clear pulse, as the register block does
        if (ring_apply[q]) begin
          ring_apply[q]  = 1'b0;
          ring_log2[q]   = ring_next[q];
          sq_prod[q]     = 0;
          fetch_next[q]  = 0;
          cap_next[q]    = 0;
          retire_next[q] = 0;
          send_next[q]   = 0;
          last_cons[q]   = 0;
          ring_settle[q] = cycle + 2;
          foreach (items[q][i]) items[q][i] = null;
          continue;
        end
        if (churn_on && outstanding[q] == 0 && fetch_next[q] == sq_prod[q] && !fw_paused[q] &&
            rec_flight[q] == 0 && cycle < quiet_until[q] && ($urandom % 50) == 0) begin
          ring_clear[q] = 1'b1;
          ring_apply[q] = 1'b1;
          ring_next[q]  = urand(1, 6);
          rings_cleared++;
          continue;
        end

        // doorbell inside the ring rule, with quiet spells that let a queue
        // drain for a ring change
        if (churn_on && cycle >= quiet_until[q] && ($urandom % 3000) == 0) begin
          quiet_until[q] = cycle + 600;
        end
        if (((submit_on && cycle >= quiet_until[q]) || (abort_load && !abort_target[q])) &&
            outstanding[q] < (1 << ring_log2[q]) && chance(6)) begin
          submit(q);
        end

        // commits, mostly with the same class
        if (churn_on && chance(1)) begin
          shadow_ctx[q] = active_ctx[q];
          shadow_ctx[q].list_log2 = 2'(urand(0, 3));
          shadow_ctx[q].comb_en   = chance(30);
          shadow_ctx[q].llr_shift = 3'(urand(0, 7));
          shadow_ctx[q].prio      = 2'(urand(0, 3));
          shadow_ctx[q].irq_group = 2'(urand(0, IRQ_GROUPS - 1));
          if (chance(flip_rate)) shadow_ctx[q].is_decode = !active_ctx[q].is_decode;
          commit_now[q] = 1'b1;
        end

        // double errors on the stored context
        if (churn_on && !ecc_dbl[q] && !commit_now[q] && ($urandom % 4000) == 0) ecc_dbl[q] = 1'b1;

        // pause and resume
        if (churn_on && !fw_paused[q] && chance(1) && ($urandom % 4 == 0)) begin
          cmd_pause[q]  = 1'b1;
          fw_paused[q]  = 1'b1;
          resume_at[q]  = cycle + urand(20, 600);
          hold_check[q] = 1'b1;
          hold_armed[q] = 1'b0;
          hold_delay[q] = 2;
        end else if (fw_paused[q] && cycle >= resume_at[q]) begin
          if (ecc_dbl[q]) begin
            // rewrite the context before resuming
            shadow_ctx[q] = active_ctx[q];
            commit_now[q] = 1'b1;
            ecc_dbl[q]    = 1'b0;
          end
          cmd_resume[q] = 1'b1;
          fw_paused[q]  = 1'b0;
          hold_check[q] = 1'b0;
        end
      end

      // engines offline now and then
      if (churn_on && cycle >= offline_until && chance(1)) begin
        for (int e = 0; e < NE; e++) eng_offline[e] = chance(40);
        offline_until = cycle + urand(50, 800);
      end else if (!churn_on) begin
        for (int e = 0; e < NE; e++) eng_offline[e] = abort_offline;
      end
      abort_firmware();
      many_firmware();
    endfunction

    // =========================================================================
    // Descriptor memory behind the read channel
    // =========================================================================
    function void memory_drive();
      req_ready = chance(70);
      dat_valid = 1'b0;
      dat_last  = 1'b0;
      dat_err   = 1'b0;
      dat_data  = '0;
      if (rd_addr.size() > 0 && cycle >= rd_ready_at[0] && chance(75)) begin
        logic [255:0] raw;
        raw       = memory.exists(rd_addr[0]) ? memory[rd_addr[0]] : '0;
        dat_valid = 1'b1;
        dat_last  = (beat == 1) && rd_last[0];
        dat_data  = beat == 0 ? raw[127:0] : raw[255:128];
        dat_err   = rd_err[0] && (beat == 1 || chance(50));
        if (rd_err[0]) dat_data = 128'($urandom);
      end
    endfunction

    function int addr_queue(logic [31:0] addr);
      for (int q = 0; q < NQ; q++) begin
        if (addr >= sq_base[q] && addr < sq_base[q] + 32'h800) return q;
      end
      return -1;
    endfunction

    // =========================================================================
    // Posedge: sample the DUT and check against the reference model
    // =========================================================================
    // the capture as the job table takes it
    function void capture_arrive();
      while (cap_pipe.size() > 0 && cap_pipe[0].due == cycle) begin
        cap_item ci;
        int      q;
        job_item it;
        ci = cap_pipe.pop_front();
        q  = ci.q;
        // a rewind between the capture and the table drops the descriptor
        if (ci.epoch != q_epoch[q]) continue;
        it          = items[q][ci.idx];
        it.captured = 1'b1;
        it.read_err = ci.read_err;
        it.cap_read_err = ci.read_err;
        it.ctx      = ci.ctx;
        it.gen      = ci.gen;
        it.ecc_dbl  = ci.ecc_dbl;
        // a tag read of an aborting queue is not checked
        if (s_aborting[q]) begin
          it.aborted = 1'b1;
          it.ecc_dbl = 1'b0;
          leave_list.push_back(it);
        end
        it.bad      = !it.read_err && !it.aborted && desc_bad(it.desc, it.ctx, it.ecc_dbl);
        if (!it.aborted && (it.bad || it.read_err)) leave_list.push_back(it);
        if (it.bad) begin
          err_entry_t ee;
          ee       = '0;
          ee.code  = it.ecc_dbl ? ERR_ECC_DOUBLE : ERR_BAD_DESC;
          ee.queue = 4'(q);
          ee.info  = it.desc.tag;
          ee.addr  = ci.addr;
          err_expect.push_back(ee);
        end
        if (!it.read_err && it.ecc_dbl) begin
          dut_paused[q] = 1'b1;
          fw_paused[q] = 1'b1;
          resume_at[q] = cycle + urand(50, 400);
          hold_check[q] = 1'b1;
          hold_armed[q] = 1'b0;
          hold_delay[q] = 1;
        end
      end
    endfunction

    function void sample_fetch(bit req_hs, bit beat_hs);
      // read request, ring order per queue
      if (req_hs) begin
        int q;
        int slot;
        q = addr_queue(s_req_addr);
        if (q >= 0 && s_aborting[q]) tag_reads[q]++;
        if (q < 0) begin
          fail($sformatf("read of unknown address %h", s_req_addr));
        end else begin
          // Tag reads of an aborting queue may hold up to four descriptors,
          // in consecutive slots of the ring.
          int count;
          int ready_at;
          int err_k;
          count    = s_req_len / DESC_BYTES;
          ready_at = cycle + urand(2, 40);
          slot     = fetch_next[q] % (1 << ring_log2[q]);
          // A tag read already in the request register when its queue was
          // rewound still leaves, and its descriptors are discarded. So does
          // a registered tag grant of the rewind cycle, whose step of
          // SQ_CONS the rewind overrides, and its read names a slot past
          // the rewound index.
          if (stale_maybe[q] && s_req_addr != sq_base[q] + 32'(32 * slot)) stale_ok[q] = 1'b1;
          stale_maybe[q] = 1'b0;
          if (stale_ok[q]) begin
            stale_ok[q] = 1'b0;
            for (int k = 0; k < count; k++) begin
              rd_addr.push_back(s_req_addr + 32'(32 * k));
              rd_ready_at.push_back(ready_at + k);
              rd_err.push_back(1'b0);
              rd_last.push_back(k == count - 1);
              rd_epoch.push_back(-1);
            end
            count = 0;
          end
          stale_ok[q] = 1'b0;
          if (count == 0) begin
            // stale read, already queued
          end else if (s_req_len % DESC_BYTES != 0 || count < 1 || count > 4 ||
              (count > 1 && !s_aborting[q]) || slot + count > (1 << ring_log2[q])) begin
            fail($sformatf("queue %0d read of %0d bytes at slot %0d", q, s_req_len, slot));
            count = 1;
          end
          if (count > 1) begin
            abort_groups++;
            if (count > abort_group_max) abort_group_max = count;
          end
          if (count > 0 && s_req_addr != sq_base[q] + 32'(32 * slot)) begin
            fail($sformatf("queue %0d read %h, expected slot %0d", q, s_req_addr, slot));
          end
          // a grouped read gets an error on the beats of at most one of its
          // descriptors, so that the other records keep their tags (V8)
          err_k = (count > 1 && chance(40)) ? urand(0, count - 1) : -1;
          if (err_k >= 0) group_one_err++;
          for (int k = 0; k < count; k++) begin
            if (items[q][fetch_next[q]] == null || fetch_next[q] == sq_prod[q]) begin
              fail($sformatf("queue %0d read beyond SQ_PROD", q));
            end else begin
              items[q][fetch_next[q]].fetched = 1'b1;
            end
            fetch_next[q] = (fetch_next[q] + 1) % 128;
            rd_addr.push_back(s_req_addr + 32'(32 * k));
            rd_ready_at.push_back(ready_at + k);
            rd_err.push_back(count > 1 ? (k == err_k) : chance(err_rate));
            rd_last.push_back(k == count - 1);
            rd_epoch.push_back(q_epoch[q]);
          end
        end
      end

      // last beat: the capture takes its context now, and the job reaches
      // the table two cycles later
      if (beat_hs) begin
        if (beat == 1) begin
          int      q;
          int      idx;
          cap_item ci;
          q   = addr_queue(rd_addr[0]);
          idx = cap_next[q];
          if (items[q][idx] == null || !items[q][idx].fetched || idx == fetch_next[q]) idx = -1;
          if (rd_epoch[0] == q_epoch[q]) cap_next[q] = (cap_next[q] + 1) % 128;
          if (!s_cap_valid || s_cap_queue != q) fail($sformatf("capture of queue %0d missing", q));
          if (rd_epoch[0] != q_epoch[q]) begin
            // discarded by the tag buffer of a rewound queue
          end else if (idx < 0) begin
            fail("capture with no fetched descriptor");
          end else begin
            ci.q        = q;
            ci.idx      = idx;
            ci.due      = cycle + 2;
            ci.read_err = rd_err[0];
            ci.addr     = rd_addr[0];
            ci.ctx      = commit_now[q] ? shadow_ctx[q] : active_ctx[q];
            ci.gen      = commit_now[q] ? gen[q] + 16'd1 : gen[q];
            ci.ecc_dbl  = ecc_dbl[q] && !commit_now[q];
            ci.epoch    = q_epoch[q];
            cap_pipe.push_back(ci);
          end
          rd_addr.pop_front();
          rd_ready_at.pop_front();
          rd_err.pop_front();
          rd_last.pop_front();
          rd_epoch.pop_front();
          beat = 0;
        end else begin
          beat = 1;
        end
      end else if (s_cap_valid) begin
        fail("capture without a last beat");
      end
    endfunction

    // A job leaves the waiting count at the edge that ends the cycle it is
    // presented in, and its engine was chosen one cycle before.
    function void sample_present(bit job_hs);
      if (s_job_valid && job_taken) begin
        sel_offline = prev_offline;
        if (items[s_job.queue][s_job.ring_idx] != null) begin
          items[s_job.queue][s_job.ring_idx].presented = 1'b1;
          leave_list.push_back(items[s_job.queue][s_job.ring_idx]);
        end
      end
      job_taken    = !s_job_valid || job_hs;
      prev_offline = s_offline;
    endfunction

    // =========================================================================
    // Fetch arbitration: the state of each cycle for the pick reference
    // =========================================================================
    function void snapshot_arb();
      arb_cycle st;
      int       online;
      online = 0;
      for (int e = 0; e < NE; e++) online += s_offline[e] ? 0 : 1;
      tag_model();
      st              = new();
      st.cycle        = cycle;
      st.pend_dec     = pend_class[1];
      st.pend_enc     = pend_class[0];
      st.online       = online;
      st.counts_fuzzy = counts_fuzzy_now;
      st.age_limit    = int'(age_limit);
      st.tag_depth    = TAG_SHARE;
      for (int q = 0; q < NQ; q++) begin
        st.paused[q]    = dut_paused[q];
        st.clear[q]     = clear_seen[q];
        st.prod[q]      = prod_seen[q];
        st.cons[q]      = s_sq_cons[q];
        st.pend[q]      = pend_q[q];
        st.is_dec[q]    = active_ctx[q].is_decode;
        st.prio[q]      = int'(active_ctx[q].prio);
        st.lockwait[q]  = head_waits_for_lock(q);
        st.tag_want[q]  = tag_want_m[q];
        st.tag_used[q]  = (share_of[q] >= 0) ? share_used[share_of[q]] : 0;
        st.aborting[q]  = s_aborting[q];
        st.ring_size[q] = 1 << ring_log2[q];
        prod_seen[q]  = sq_prod[q];
        clear_seen[q] = ring_clear[q];
        // A resume during an abort leaves the queue paused.
        if (cmd_pause[q]) dut_paused[q] = 1'b1;
        else if (cmd_resume[q] && !s_aborting[q]) dut_paused[q] = 1'b0;
      end
      counts_fuzzy_now = 1'b0;
      arb.push(st);
      while (arb.messages.size() > 0) fail(arb.messages.pop_front());
    endfunction

    // A queue whose oldest waiting job is a combining job without its lock is
    // not eligible.
    function bit head_waits_for_lock(int q);
      for (int k = 0; k < 128; k++) begin
        job_item it;
        it = items[q][(retire_next[q] + k) % 128];
        if (it == null || !it.captured || (retire_next[q] + k) % 128 == cap_next[q]) return 0;
        if (!it.bad && !it.read_err && !it.lock_bad && !it.presented && !it.done) begin
          return it.desc.op[3] && it.ctx.comb_en && !it.lock_held;
        end
      end
      return 0;
    endfunction

    // =========================================================================
    // Tag reads and shares of the tag buffer
    // =========================================================================
    // An aborting queue has a tag read to issue while its completion stream
    // runs, no record is in flight after a stop, descriptors are left and
    // its share has a free entry. A share is taken when a queue wants one
    // and one is free, one a cycle, by the queue whose abort was written
    // first. It is given up when empty with nothing left to read, and
    // dropped at a stop, free again once the queue's reads have returned.
    // A share given up is taken again in the next cycle at the earliest, by
    // the queues waiting then, which may include one whose tag hold just
    // ended.
    // Entries are taken at a tag pick and free again at hand-off, the cycle
    // before the record shows at the port.
    localparam int DRAIN_DELAY = 3;

    function void tag_model();
      bit want [NQ];
      bit freed [TAG_SHARES];
      int first;
      int waiting;

      // hand-off of a tag record
      if (s_cpl_valid && (!prev_cpl_valid || prev_cpl_hs) && ((s_cpl_job_id >> JOB_ID_W) & 1)) begin
        int q;
        q = int'(s_cpl_rec.queue);
        if (q < NQ && share_of[q] >= 0 && share_used[share_of[q]] > 0) share_used[share_of[q]]--;
        else if (q < NQ) drain_handoff(q);
      end

      // tag-read state of this cycle, without the share's room, which the
      // reference forms with the picks it has not yet seen
      for (int q = 0; q < NQ; q++) begin
        want[q] = s_aborting[q] && !cpl_stop[q] && !tag_hold_m[q] && (sq_prod[q] != s_sq_cons[q]);
        tag_want_m[q] = s_aborting[q] && !cpl_stop[q] && !tag_hold_m[q] && (share_of[q] >= 0);
      end

      // the next cycle's shares
      for (int q = 0; q < NQ; q++) begin
        if (cpl_stop[q]) tag_hold_m[q] = 1'b1;
        else if (rec_flight[q] == 0) tag_hold_m[q] = 1'b0;
      end
      for (int sh = 0; sh < TAG_SHARES; sh++) begin
        int q;
        q = share_owner[sh];
        freed[sh] = 1'b0;
        if (q < 0) continue;
        if (share_drain[sh]) begin
          if (reads_in_flight(q)) share_free_at[sh] = cycle + DRAIN_DELAY;
          else if (cycle >= share_free_at[sh]) share_owner[sh] = -1;
        end else if (cpl_stop[q]) begin
          share_drain[sh]   = 1'b1;
          share_free_at[sh] = cycle + DRAIN_DELAY;
          share_of[q]       = -1;
        end else if (share_used[sh] == 0 && !(s_aborting[q] && sq_prod[q] != s_sq_cons[q])) begin
          share_owner[sh] = -1;
          share_of[q]     = -1;
        end
        freed[sh] = (share_owner[sh] < 0);
      end
      first = -1;
      for (int q = 0; q < NQ; q++) begin
        if (!want[q] || share_of[q] >= 0) continue;
        if (first < 0 || abort_write[q] < abort_write[first]) first = q;
      end
      if (first >= 0) begin
        share_waits++;
        for (int sh = 0; sh < TAG_SHARES; sh++) begin
          if (share_owner[sh] < 0 && !freed[sh]) begin
            share_owner[sh] = first;
            share_drain[sh] = 1'b0;
            share_used[sh]  = 0;
            share_of[first] = sh;
            share_grants++;
            break;
          end
        end
      end

      // queues left waiting together
      waiting = 0;
      for (int q = 0; q < NQ; q++) waiting += (want[q] && share_of[q] < 0);
      if (waiting > 1) share_contend++;
    endfunction

    // A record of a dropped share may still be handed off.
    function void drain_handoff(int q);
      for (int sh = 0; sh < TAG_SHARES; sh++) begin
        if (share_owner[sh] == q && share_drain[sh] && share_used[sh] > 0) begin
          share_used[sh]--;
          return;
        end
      end
    endfunction

    function bit reads_in_flight(int q);
      foreach (rd_addr[k]) begin
        if (addr_queue(rd_addr[k]) == q) return 1;
      end
      return 0;
    endfunction

    function void sample_dispatch(bit job_hs);
      job_item it;
      unit_job uj;
      if (!job_hs) return;
      it = items[s_job.queue][s_job.ring_idx];
      dispatched_count++;
      if (it == null || !it.captured || it.bad || it.read_err || it.dispatched || it.rec_sent ||
          (it.aborted && !it.presented)) begin
        fail($sformatf("dispatch of queue %0d index %0d not expected", s_job.queue, s_job.ring_idx));
        return;
      end
      for (int k = 1; k < 64; k++) begin
        job_item older;
        older = items[s_job.queue][(s_job.ring_idx - k + 128) % 128];
        if (older == null || older.done) break;
        if (older.recalls > 0) continue;
        if (!older.captured || (!older.bad && !older.read_err && !older.lock_bad && !older.dispatched)) begin
          fail($sformatf("queue %0d index %0d dispatched ahead of %0d", s_job.queue,
                         s_job.ring_idx, older.idx));
          break;
        end
      end
      if (s_job.tag != it.desc.tag || s_job.op != it.desc.op || s_job.rnti != it.desc.rnti ||
          s_job.a_len != it.desc.a_len || s_job.e_len != it.desc.e_len ||
          s_job.in_addr != it.desc.in_addr || s_job.out_addr != it.desc.out_addr ||
          s_job.comb_first != it.desc.comb_first || s_job.comb_last != it.desc.comb_last ||
          s_job.comb_buf != it.desc.comb_buf) begin
        fail($sformatf("queue %0d index %0d descriptor fields differ", it.queue, it.idx));
      end
      if (s_job.ctx != it.ctx || s_job.gen != it.gen) begin
        fail($sformatf("queue %0d index %0d context %h gen %h, expected %h %h", it.queue, it.idx,
                       s_job.ctx, s_job.gen, it.ctx, it.gen));
      end
      it.dispatched = 1'b1;
      it.need_rrec  = it.desc.op[3] && it.ctx.comb_en;
      // construction stand-in: one decode job in sixteen, picked by its TAG,
      // breaks the limits of A and E
      it.cons_bad   = it.desc.op[3] && (it.desc.tag[3:0] == CONS_BAD_TAG);
      if (it.need_rrec && (!it.lock_held || it.lock_released || it.job_id != int'(s_job.job_id) ||
                           lk_owner[it.desc.comb_buf] != it)) begin
        fail($sformatf("queue %0d index %0d dispatched without the lock of buffer %0d", it.queue,
                       it.idx, it.desc.comb_buf));
      end
      if (!it.need_rrec && it.lock_held) begin
        fail($sformatf("queue %0d index %0d holds a lock but is not a combining job", it.queue, it.idx));
      end
      uj            = new();
      uj.job        = s_job;
      if (it.desc.op[3]) begin
        if (sel_offline[s_job.engine]) fail($sformatf("dispatch to offline engine %0d", s_job.engine));
        if (resv[s_job.engine][s_job.ibuf]) fail("dispatch to a reserved input buffer");
        resv[s_job.engine][s_job.ibuf] = 1'b1;
        eng_fifo[s_job.engine].push_back(uj);
        if (it.need_rrec && !it.cons_bad) begin
          unit_job rj;
          rj = new();
          rj.job = s_job;
          rj.ready_at = cycle + urand(5, 300);
          rrec_list.push_back(rj);
        end
      end else begin
        enc_fifo.push_back(uj);
      end
    endfunction

    function void sample_record(bit cpl_hs);
      job_item it;
      int      q;
      if (!cpl_hs) return;
      q = int'(s_cpl_rec.queue);
      if (q >= NQ) begin
        fail("record of unknown queue");
        return;
      end
      // Records of a queue follow each other in index order. After a failed
      // write the failed record comes again once the others have their
      // results, and one record already chosen may still go ahead of it.
      if (cpl_failed[q] && int'(s_cpl_rec.ring_idx) == cpl_fail_idx[q]) begin
        if (rec_flight[q] != 0) fail($sformatf("queue %0d record %0d sent again with %0d in flight",
                                               q, cpl_fail_idx[q], rec_flight[q]));
        cpl_failed[q] = 1'b0;
        send_next[q]  = cpl_fail_idx[q];
      end
      if (int'(s_cpl_rec.ring_idx) != send_next[q] ||
          (send_next[q] - retire_next[q] + 128) % 128 >= outstanding[q]) begin
        fail($sformatf("queue %0d record index %0d, expected %0d", q, s_cpl_rec.ring_idx,
                       send_next[q]));
      end
      send_next[q] = (int'(s_cpl_rec.ring_idx) + 1) % 128;
      rec_flight[q]++;
      it = items[q][s_cpl_rec.ring_idx];
      if (cpl_failed[q] && in_abort[q] && it != null && !it.captured) begin
        // a record of a read that the failure rewound, which fails as well
        late_records++;
      end else if (it == null || !it.captured) begin
        fail($sformatf("queue %0d record %0d before capture", q, s_cpl_rec.ring_idx));
      end else begin
        logic [15:0] exp_tag;
        logic [15:0] exp_metric;
        logic [31:0] exp_cycles;
        int          exp_status;
        bit          exp_comb_valid;
        if (!it.read_err && !it.bad && !it.lock_bad && !(it.aborted && !it.dispatched) &&
            (!it.main_done || it.rrec_owed()) &&
            !(it.aborted && it.desc.op[3] && (!it.need_rrec || it.rrec_done))) begin
          fail($sformatf("queue %0d record %0d before its reports", q, it.idx));
        end
        exp_status = it.final_status();
        exp_tag    = it.read_err ? 16'd0 : it.desc.tag;
        exp_metric = (it.dispatched && it.desc.op[3] &&
                      (exp_status == ST_OK || exp_status == ST_CRC_FAIL)) ? it.metric : 16'd0;
        exp_cycles = it.dispatched ? it.cycles : 32'd0;
        // An aborted decode job waiting in an engine may leave its record
        // before the engine reports it, with no cycle count. Whether it did
        // depends on the cycle of the report, so both counts are taken.
        if (it.aborted && it.dispatched && it.desc.op[3] && s_cpl_rec.cycles == 0 &&
            (!it.main_done || it.cycles != 0)) begin
          early_records++;
          exp_cycles = 32'd0;
          if (it.eng_started) begin
            fail($sformatf("queue %0d record %0d: early record of a job its engine decodes", q, it.idx));
          end
        end

        // A combining job that released nothing shows its buffer as the lock
        // table had it at the hand-off, which the testbench does not see, so
        // the value it reads is taken. An aborted COMB_FIRST job shows 0.
        exp_comb_valid = it.comb_valid;
        if (!it.read_err && it.desc.op inside {4'h9, 4'hA} && it.ctx.comb_en && !it.lock_held && !it.lock_bad) begin
          exp_comb_valid = it.inv_due ? 1'b0 : s_cpl_rec.comb_valid;
          // a COMB_BUF above the build's buffers names no buffer
          if (int'(it.desc.comb_buf) >= NUM_COMB_BUFS) exp_comb_valid = 1'b0;
        end

        // The first record of the aborted queue after the command may have
        // been handed off before it, with its own status.
        if (in_abort[q]) begin
          if (abort_first[q] && it.aborted && int'(s_cpl_rec.status) != ST_ABORTED) begin
            it.aborted = 1'b0;
            exp_status = it.final_status();
            exp_metric = (it.dispatched && it.desc.op[3] &&
                          (exp_status == ST_OK || exp_status == ST_CRC_FAIL)) ? it.metric : 16'd0;
          end
          abort_first[q] = 1'b0;
          if (q == abort_q) abort_records++;
          else many_records++;
          if (it.aborted && !it.read_err && it.desc.op inside {4'h9, 4'hA} && it.ctx.comb_en &&
              it.desc.comb_first && int'(it.desc.comb_buf) >= NUM_COMB_BUFS) begin
            inv_outside++;
          end
        end
        if (s_cpl_rec.tag != exp_tag || int'(s_cpl_rec.status) != exp_status ||
            s_cpl_rec.gen != it.gen || s_cpl_rec.metric != exp_metric ||
            s_cpl_rec.cycles != exp_cycles || s_cpl_rec.comb_valid != exp_comb_valid ||
            s_cpl_rec.word3 != '0 || s_cpl_rec.rsvd0 != 1'b0) begin
          fail($sformatf("queue %0d record %0d: got tag %h status %0d gen %h metric %h cycles %0d, expected %h %0d %h %h %0d",
                         q, it.idx, s_cpl_rec.tag, s_cpl_rec.status, s_cpl_rec.gen,
                         s_cpl_rec.metric, s_cpl_rec.cycles, exp_tag, exp_status, it.gen,
                         exp_metric, exp_cycles));
        end
        if (it.lock_held && !it.lock_released) begin
          fail($sformatf("queue %0d record %0d handed over without its lock release", q, it.idx));
        end
        if (it.dropped) begin
          drop_records++;
          if (int'(s_cpl_rec.status) != ST_ABORTED) begin
            fail($sformatf("queue %0d record %0d of a dropped job has status %0d", q, it.idx,
                           s_cpl_rec.status));
          end
        end

        // a combining job that construction rejected retires with its lock,
        // and a COMB_FIRST one leaves its buffer invalid
        if (it.cons_bad && it.need_rrec) begin
          cons_bad_records++;
          if (it.desc.comb_first && it.lock_held) begin
            cons_bad_first++;
            if (s_cpl_rec.comb_valid) begin
              fail($sformatf("queue %0d record %0d: COMB_FIRST job rejected in construction has COMB_VALID 1",
                             q, it.idx));
            end
          end
        end
        if (s_cpl_group != int'(it.ctx.irq_group) % IRQ_GROUPS && !it.read_err) begin
          fail($sformatf("queue %0d record %0d interrupt group %0d", q, it.idx, s_cpl_group));
        end
      end
      if (it != null) it.rec_sent = 1'b1;
      cpl_done_at.push_back(cycle + urand(1, 60));
      cpl_done_id.push_back(s_cpl_job_id);
      cpl_done_q.push_back(q);
      cpl_done_idx.push_back(int'(s_cpl_rec.ring_idx));
    endfunction

    // =========================================================================
    // Lock table stand-in
    // =========================================================================
    // Answers follow the lock table of rate recovery: an owned buffer is
    // refused without acq_bad, so the scheduler asks again, and a parameter
    // mismatch gives acq_bad and leaves the buffer free.
    function void sample_lock(bit acq_valid, int acq_job_id, int acq_buf, int acq_op, int acq_a,
                              int acq_e, bit acq_first, bit rel_valid, int rel_buf, bit rel_flip,
                              bit rel_last, bit rel_first, bit rel_valid_after, bit inv_valid,
                              int inv_buf);
      job_item it;
      acq_done    = 1'b0;
      acq_granted = 1'b0;
      acq_bad     = 1'b0;

      // acquire
      if (acq_valid) begin
        it = lock_candidate(acq_buf, acq_op, acq_a, acq_e, acq_first);
        acq_done = 1'b1;
        if (it == null) begin
          fail($sformatf("lock request for buffer %0d matches no waiting combining job", acq_buf));
        end else if (acq_buf >= NUM_COMB_BUFS) begin
          fail($sformatf("lock request for buffer %0d outside the build", acq_buf));
        end else if (lk_owned[acq_buf]) begin
          if (lk_owner[acq_buf] == it) fail($sformatf("lock of buffer %0d asked for again by its owner", acq_buf));
          lock_refusals++;
        end else if (!acq_first && lk_cvalid[acq_buf] &&
                     (lk_op[acq_buf] != acq_op || lk_a[acq_buf] != acq_a || lk_e[acq_buf] != acq_e)) begin
          err_entry_t ee;
          acq_bad       = 1'b1;
          it.lock_bad   = 1'b1;
          it.comb_valid = 1'b1;
          lock_mismatches++;
          leave_list.push_back(it);
          ee       = '0;
          ee.code  = ERR_BAD_DESC;
          ee.queue = 4'(it.queue);
          ee.info  = it.desc.tag;
          ee.addr  = sq_base[it.queue] + 32'(32 * (it.idx % (1 << ring_log2[it.queue])));
          err_expect.push_back(ee);
        end else begin
          acq_granted       = 1'b1;
          it.lock_held      = 1'b1;
          it.job_id         = acq_job_id;
          lk_owned[acq_buf] = 1'b1;
          lk_owner[acq_buf] = it;
          if (acq_first || !lk_cvalid[acq_buf]) begin
            lk_op[acq_buf] = acq_op;
            lk_a[acq_buf]  = acq_a;
            lk_e[acq_buf]  = acq_e;
          end
          lock_grants++;
        end
      end

      // release, in the cycle the record is handed over
      if (rel_valid) begin
        it = null;
        if (rel_buf < NUM_COMB_BUFS) it = lk_owner[rel_buf];
        if (rel_buf >= NUM_COMB_BUFS || !lk_owned[rel_buf] || it == null) begin
          fail($sformatf("release of buffer %0d, which has no owner", rel_buf));
        end else begin
          int status;
          status = it.final_status();
          if (it.idx != send_next[it.queue]) begin
            fail($sformatf("release of buffer %0d before the record of its owner is due", rel_buf));
          end
          if (rel_flip != (status == ST_OK || status == ST_CRC_FAIL) ||
              rel_last != it.desc.comb_last || rel_first != it.desc.comb_first) begin
            fail($sformatf("release of buffer %0d: flip %0d last %0d first %0d for status %0d",
                           rel_buf, rel_flip, rel_last, rel_first, status));
          end
          if (lk_inv_pend[rel_buf] && rel_valid_after) begin
            fail($sformatf("release of buffer %0d leaves it valid after an abort invalidate", rel_buf));
          end
          if (it.dropped) begin
            drop_releases++;
            if (rel_flip) fail($sformatf("release of buffer %0d flips it for a dropped job", rel_buf));
          end
          lk_owned[rel_buf]    = 1'b0;
          lk_owner[rel_buf]    = null;
          lk_cvalid[rel_buf]   = rel_valid_after;
          lk_inv_pend[rel_buf] = 1'b0;
          if (rel_flip) lk_slot[rel_buf] = !lk_slot[rel_buf];
          it.lock_released = 1'b1;
          it.comb_valid    = rel_valid_after;
        end
      end

      // Invalidate of an aborted COMB_FIRST job at its record hand-off. The
      // record shows at the port in the next cycle, where the clear is
      // matched with it.
      if (inv_valid) begin
        if (inv_buf >= NUM_COMB_BUFS) begin
          fail($sformatf("invalidate of buffer %0d, outside the build's %0d buffers", inv_buf,
                         NUM_COMB_BUFS));
        end else begin
          inv_pend       = 1'b1;
          inv_pend_buf   = inv_buf;
          inv_pend_cycle = cycle;
          if (lk_owned[inv_buf]) lk_inv_pend[inv_buf] = 1'b1;
          else lk_cvalid[inv_buf] = 1'b0;
        end
      end
    endfunction

    // The clear of an aborted COMB_FIRST job that holds no lock is raised
    // once, at the first hand-off of its record, also for a record of a
    // read that a failed record rewound, and not again when the descriptor
    // is read again.
    function void match_invalidate(bit start, int q, int idx);
      job_item it;
      bit      due;
      if (start && q < NQ) begin
        it  = items[q][idx];
        due = it != null && it.aborted && !it.cap_read_err && it.desc.op inside {4'h9, 4'hA} &&
              it.ctx.comb_en && it.desc.comb_first && !it.lock_held && !it.inv_raised &&
              int'(it.desc.comb_buf) < NUM_COMB_BUFS;
        if (inv_pend && (!due || int'(it.desc.comb_buf) != inv_pend_buf)) begin
          fail($sformatf("invalidate of buffer %0d at the hand-off of queue %0d record %0d, %s%s",
                         inv_pend_buf, q, idx,
                         (it != null && it.inv_raised) ? "which raised it at an earlier hand-off" : "which owes none",
                         abort_text()));
        end else if (inv_pend) begin
          it.inv_raised = 1'b1;
          if (it.captured) it.inv_due = 1'b1;
          inv_seen++;
        end else if (due) begin
          fail($sformatf("queue %0d record %0d: aborted COMB_FIRST job without an invalidate", q, idx));
        end
        inv_pend = 1'b0;
      end else if (inv_pend && inv_pend_cycle < cycle) begin
        fail($sformatf("invalidate of buffer %0d with no record handed off", inv_pend_buf));
        inv_pend = 1'b0;
      end
    endfunction

    function string abort_text();
      string text;
      text = "";
      for (int q = 0; q < NQ; q++) begin
        if (!in_abort[q]) continue;
        text = {text, $sformatf(" (queue %0d next record %0d, failed %0d at %0d, SQ_CONS %0d)", q,
                                send_next[q], cpl_failed[q], cpl_fail_idx[q], s_sq_cons[q])};
      end
      return text;
    endfunction

    // The job asking is the oldest waiting job of some queue, so the oldest
    // job that is neither dispatched nor finished is taken in each queue.
    function job_item lock_candidate(int acq_buf, int acq_op, int acq_a, int acq_e, bit acq_first);
      for (int q = 0; q < NQ; q++) begin
        for (int k = 0; k < 128; k++) begin
          job_item it;
          bit      match;
          it = items[q][(retire_next[q] + k) % 128];
          if (it == null || !it.captured || (retire_next[q] + k) % 128 == cap_next[q]) break;
          match = it.desc.op[3] && it.ctx.comb_en && !it.lock_held &&
                  int'(it.desc.comb_buf) == acq_buf && int'(it.desc.op) == acq_op &&
                  int'(it.desc.a_len) == acq_a && int'(it.desc.e_len) == acq_e &&
                  it.desc.comb_first == acq_first;
          // an acquire already under way completes when an older job of its
          // queue is recalled, or when an abort marks its queue
          if (it.recalled) continue;
          if (it.aborted && !match) continue;
          if (!it.bad && !it.read_err && !it.lock_bad && !it.presented && !it.dispatched && !it.done) begin
            if (match) return it;
            break;
          end
        end
      end
      return null;
    endfunction

    function void check_locks_free();
      for (int b = 0; b < NUM_COMB_BUFS; b++) begin
        if (lk_owned[b]) fail($sformatf("buffer %0d still locked after drain", b));
      end
    endfunction

    // =========================================================================
    // Record hand-off order, round robin over queues with a record ready
    // =========================================================================
    // A queue counts as ready only after READY_SETTLE samples in a row, so
    // that the check allows the retire point its pipeline latency. A start
    // that passes over such a queue in round-robin order fails.
    localparam int READY_SETTLE = 5;

    function bit record_ready(int q);
      job_item it;
      int      idx;
      if (cpl_stop[q] || (cpl_failed[q] && rec_flight[q] != 0)) return 0;
      idx = cpl_failed[q] ? cpl_fail_idx[q] : send_next[q];
      if ((idx - retire_next[q] + 128) % 128 >= outstanding[q]) return 0;
      it = items[q][idx];
      if (it == null || !it.captured) return 0;
      // a tag record waits for the rest of its read, which is not modelled
      if (it.aborted && !it.dispatched) return 0;
      if (it.read_err || it.bad || it.lock_bad) return 1;
      // an aborted decode that its engine never started may leave early, one
      // that it decodes waits for the stop and its report
      if (it.aborted && it.dispatched && it.desc.op[3] && !it.eng_started &&
          (!it.need_rrec || it.rrec_done)) return 1;
      return it.dispatched && it.main_done && !it.rrec_owed();
    endfunction

    function void check_record_order(bit cpl_hs);
      int q;
      match_invalidate(s_cpl_valid && (!prev_cpl_valid || prev_cpl_hs), int'(s_cpl_rec.queue),
                       int'(s_cpl_rec.ring_idx));
      if (s_cpl_valid && (!prev_cpl_valid || prev_cpl_hs)) begin
        q = int'(s_cpl_rec.queue);
        // the records of one tag read follow each other by design
        if (last_start >= 0 && q < NQ && !(last_joined && q == last_start)) begin
          order_checks++;
          for (int k = 1; k < NQ; k++) begin
            int r;
            r = (last_start + k) % NQ;
            if (r == q) break;
            if (ready_age[r] >= READY_SETTLE) begin
              fail($sformatf("record of queue %0d started after queue %0d, passing over ready queue %0d",
                             q, last_start, r));
              break;
            end
          end
        end
        if (q < NQ) last_start = q;
        last_joined = s_cpl_joined;
      end
      prev_cpl_valid = s_cpl_valid;
      prev_cpl_hs    = cpl_hs;
    endfunction

    function void update_record_ready();
      for (int q = 0; q < NQ; q++) begin
        if (cmd_resume[q] && !stop_now[q]) cpl_stop[q] = 1'b0;
        stop_now[q] = 1'b0;
        // A record waiting in the record register is already chosen, and the
        // next record of its queue counts only from the hand-over on.
        // A queue ages only in cycles in which the retire point can pick.
        if (s_cpl_valid && int'(s_cpl_rec.queue) == q) ready_age[q] = 0;
        else if (!record_ready(q)) ready_age[q] = 0;
        else if (s_pick_open) ready_age[q]++;
      end
    endfunction

    function void sample_units(bit [NE-1:0] eng_hs, bit enc_hs, bit rrec_hs);
      recall_seen();
      for (int e = 0; e < NE; e++) begin
        if (eng_hs[e]) begin
          job_item it;
          it = items[eng_rpt_job[e].queue][eng_rpt_job[e].ring_idx];
          if (it.owed) begin
            it.owed = 1'b0;
            owed_cnt[it.queue]--;
          end
          it.main_done   = 1'b1;
          it.main_status = eng_rpt_status[e];
          it.metric      = eng_rpt_metric[e];
          it.cycles      = eng_rpt_cycles[e];
          eng_rpt_valid[e] = 1'b0;
        end
      end
      if (enc_hs) begin
        job_item it;
        it = items[enc_rpt_job.queue][enc_rpt_job.ring_idx];
        it.main_done   = 1'b1;
        it.main_status = enc_rpt_status;
        it.metric      = enc_rpt_metric;
        it.cycles      = enc_rpt_cycles;
        enc_rpt_valid  = 1'b0;
      end
      if (rrec_hs) begin
        job_item it;
        it = items[rrec_rpt_job.queue][rrec_rpt_job.ring_idx];
        it.rrec_done   = 1'b1;
        it.rrec_status = rrec_rpt_status;
        rrec_rpt_valid = 1'b0;
      end
    endfunction

    function void sample_done();
      if (!cpl_done) return;
      begin
        int q;
        int idx;
        q   = cpl_done_q[0];
        idx = cpl_done_idx[0];
        rec_flight[q]--;
        if (cpl_done_err && cpl_failed[q]) begin
          // a record in flight behind the failed one, failed as well
        end else if (cpl_done_err) begin
          cpl_failed[q]   = 1'b1;
          cpl_fail_idx[q] = idx;
          cpl_stop[q]   = 1'b1;
          stop_now[q]   = 1'b1;
          dut_paused[q] = 1'b1;
          fw_paused[q]  = 1'b1;
          resume_at[q]  = cycle + urand(20, 300);
          hold_check[q] = !in_abort[q];
          if (in_abort[q]) abort_failed[q] = 1'b1;
          hold_armed[q] = 1'b0;
          hold_delay[q] = 1;
        end else begin
          if (idx != retire_next[q]) fail($sformatf("queue %0d record %0d written ahead of %0d", q,
                                                    idx, retire_next[q]));
          if (items[q][retire_next[q]].dropped) begin
            drop_retired++;
            if (items[q][retire_next[q]].done) begin
              fail($sformatf("queue %0d record %0d of a dropped job retired twice", q, idx));
            end
          end
          items[q][retire_next[q]].done = 1'b1;
          if (items[q][retire_next[q]].dispatched && !items[q][retire_next[q]].main_done) begin
            items[q][retire_next[q]].owed = 1'b1;
            owed_cnt[q]++;
          end
          retire_next[q] = (retire_next[q] + 1) % 128;
          outstanding[q]--;
          completed++;
        end
        cpl_done_at.pop_front();
        cpl_done_id.pop_front();
        cpl_done_q.pop_front();
        cpl_done_idx.pop_front();
      end
    endfunction

    // The recall is driven now and seen by the scheduler at the next edge,
    // where recall_seen books it.
    function void recall(int e);
      unit_job uj;
      uj = eng_fifo[e].pop_front();
      if (abort_recall_arm && !abort_seen && int'(uj.job.queue) == abort_q &&
          !items[uj.job.queue][uj.job.ring_idx].aborted) begin
        abort_cmd[abort_q] = 1'b1;
        abort_timed        = 1'b1;
        abort_recall_timed++;
      end
      eng_rel[e]     = 1'b1;
      eng_recall[e]  = 1'b1;
      eng_rel_buf[e] = uj.job.ibuf;
      resv[e][uj.job.ibuf] = 1'b0;
      recall_list.push_back(items[uj.job.queue][uj.job.ring_idx]);
    endfunction

    // A drop releases the buffer behind the decode with no report, and the
    // scheduler ends the job at the recall.
    function void drop(int e);
      unit_job uj;
      job_item it;
      uj = eng_fifo[e][1];
      eng_fifo[e].delete(1);
      it = items[uj.job.queue][uj.job.ring_idx];
      it.dropped = 1'b1;
      drops++;
      // an early record may already be written
      if (it.done) drop_retired++;
      if (it.cons_bad && it.need_rrec) drops_refused++;
      eng_rel[e]           = 1'b1;
      eng_recall[e]        = 1'b1;
      eng_rel_buf[e]       = uj.job.ibuf;
      resv[e][uj.job.ibuf] = 1'b0;
      drop_now[e]          = 1'b1;
      drop_entry[e]        = int'(uj.job.job_id);
      recall_list.push_back(it);
    endfunction

    // The recalled job waits again with its entry, generation and lock, and
    // counts as waiting. Its queue and every decode queue may change
    // eligibility, so fetch picks near the recall are not compared.
    function void recall_seen();
      while (leave_list.size() > 0) leave(leave_list.pop_front());
      while (recall_list.size() > 0) begin
        job_item it;
        it = recall_list.pop_front();
        recall_book(it);
      end
    endfunction

    function void recall_book(job_item it);
      if (it.dropped && !it.aborted) begin
        fail($sformatf("queue %0d index %0d dropped but not aborted", it.queue, it.idx));
      end
      // A job whose rate-recovery report failed, or whose queue was aborted
      // before the recall, is not run again: it retires with that status,
      // keeps its lock to the record and releases it with no flip (V3).
      if (it.aborted || (it.need_rrec && it.rrec_done && it.rrec_status != ST_OK)) begin
        if (it.owed) begin
          it.owed = 1'b0;
          owed_cnt[it.queue]--;
        end
        it.main_done   = 1'b1;
        it.main_status = ST_OK;
        it.metric      = '0;
        it.cycles      = '0;
        recall_ended++;
        return;
      end
      it.dispatched  = 1'b0;
      it.presented   = 1'b0;
      it.main_done   = 1'b0;
      it.rrec_done   = 1'b0;
      it.main_status = ST_OK;
      it.rrec_status = ST_OK;
      it.recalled    = 1'b1;
      it.recalls++;
      it.counted = 1'b1;
      pend_q[it.queue]++;
      pend_class[it.pick_dec]++;
      recall_wait[it.queue]++;
      recall_class[it.pick_dec]++;
      recall_count++;
      counts_fuzzy_now = 1'b1;
    endfunction

    // jobs fetched and not yet dispatched, per queue and per class
    // An aborted entry leaves the counts at its drop, one a cycle, which the
    // reference does not time.
    function void leave(job_item it);
      if (!it.counted) return;
      it.counted = 1'b0;
      if (it.aborted) counts_fuzzy_now = 1'b1;
      if (it.recalled) begin
        recall_wait[it.queue]--;
        recall_class[it.pick_dec]--;
        it.recalled = 1'b0;
      end
      pend_q[it.queue]--;
      pend_class[it.pick_dec]--;
    endfunction

    // A failed record write of an aborting queue sets its SQ_CONS back to the
    // first tag job whose record has not completed, and the descriptors from
    // there are read again, each with the generation of its new read. Reads
    // of the queue still in flight are discarded. A rewind is seen as SQ_CONS
    // falling behind the reads issued, and every record is still checked to
    // come once and in index order.
    // A group of tag reads picked before the rewind and still in the request
    // register leaves after it, and is discarded too.
    function void check_rewind();
      for (int q = 0; q < NQ; q++) begin
        int back;
        int picked;
        back   = (prev_sq_cons[q] - s_sq_cons[q] + 128) % 128;
        picked = (prev_sq_cons[q] - fetch_next[q] + 128) % 128;
        prev_sq_cons[q] = s_sq_cons[q];
        if (back == 0 || back > 64 || !in_abort[q] || !s_aborting[q]) continue;
        if ((s_sq_cons[q] - retire_next[q] + 128) % 128 > (fetch_next[q] - retire_next[q] + 128) % 128) begin
          fail($sformatf("queue %0d rewound to %0d behind its oldest job %0d", q, s_sq_cons[q],
                         retire_next[q]));
        end
        rewinds++;
        for (int k = 0; k < (last_cons[q] - s_sq_cons[q] + 128) % 128; k++) begin
          job_item it;
          it = items[q][(s_sq_cons[q] + k) % 128];
          if (it == null) continue;
          if (!it.captured) leave(it);
          it.fetched  = 1'b0;
          it.captured = 1'b0;
          it.read_err = 1'b0;
          it.inv_due  = 1'b0;
          it.rec_sent = 1'b0;
        end
        fetch_next[q] = s_sq_cons[q];
        cap_next[q]   = s_sq_cons[q];
        last_cons[q]  = s_sq_cons[q];
        q_epoch[q]++;
        stale_ok[q] = (picked > 0 && picked <= 4);
        stale_maybe[q] = (sched_arb_pkg::PICK_LATENCY > 1);
      end
    endfunction

    // A step of SQ_CONS shows a grant. A tag read takes no job-table entry
    // and counts in no waiting limit, and its share of the tag buffer takes
    // an entry.
    function void sample_occupancy();
      for (int q = 0; q < NQ; q++) begin
        if (s_sq_cons[q] != last_cons[q]) begin
          arb_cycle grant;
          job_item  it;
          bit       tag;
          bit       dec;
          grant = arb.at(cycle - sched_arb_pkg::PICK_LATENCY);
          void'(arb.add_pick(q, cycle, last_cons[q]));
          tag = (grant != null) ? grant.pick_tag : s_aborting[q];
          dec = (grant != null) ? grant.is_dec[q] : prev_dec[q];
          it  = items[q][last_cons[q]];
          if (tag) begin
            if (it != null) it.tag_read = 1'b1;
            if (share_of[q] >= 0) share_used[share_of[q]]++;
          end else begin
            if (it != null) begin
              it.pick_dec = dec;
              it.counted  = 1'b1;
            end
            pend_q[q]++;
            pend_class[dec]++;
          end
          last_cons[q] = s_sq_cons[q];
        end
        prev_dec[q] = active_ctx[q].is_decode;
        if (pend_q[q] - recall_wait[q] > 2) fail($sformatf("queue %0d has %0d jobs waiting", q, pend_q[q]));
      end
      if (pend_class[1] - recall_class[1] > 2 * NE) fail($sformatf("%0d decode jobs waiting", pend_class[1]));
      if (pend_class[0] - recall_class[0] > 2) fail($sformatf("%0d encode jobs waiting", pend_class[0]));
    endfunction

    function void sample_status();
      sample_occupancy();
      for (int e = 0; e < NE; e++) begin
        if (s_eng_busy[e] != eng_busy[e]) fail($sformatf("engine %0d decoding bit %0d", e, s_eng_busy[e]));
      end
      for (int q = 0; q < NQ; q++) begin
        int inflight;
        inflight = (s_sq_cons[q] - retire_next[q] + 128) % 128 + owed_cnt[q];
        if (s_q_idle[q] != (inflight == 0)) begin
          fail($sformatf("queue %0d idle %0d with %0d in flight", q, s_q_idle[q], inflight));
        end
        if (s_q_paused[q] && inflight != 0) fail($sformatf("queue %0d paused with jobs in flight", q));

        // no fetch while paused, after the reads already issued
        if (hold_check[q]) begin
          if (hold_delay[q] > 0) begin
            hold_delay[q]--;
          end else if (!hold_armed[q]) begin
            hold_cons[q]  = s_sq_cons[q];
            hold_armed[q] = 1'b1;
          end else begin
            if (s_sq_cons[q] != hold_cons[q]) begin
              fail($sformatf("queue %0d fetched while paused", q));
              hold_check[q] = 1'b0;
            end
            if (inflight == 0 && !s_q_paused[q]) fail($sformatf("queue %0d idle but not PAUSED", q));
          end
        end

        // SQ_CONS moves at pick, at most one read ahead of the read channel,
        // or one group of tag reads
        if ((s_sq_cons[q] - fetch_next[q] + 128) % 128 > ((q == abort_q || in_abort[q]) ? 4 : 1)) begin
          fail($sformatf("queue %0d SQ_CONS %0d, reads %0d", q, s_sq_cons[q], fetch_next[q]));
        end
      end
    endfunction

    // =========================================================================
    // Negedge: stand-in outputs for the next cycle
    // =========================================================================
    function void drive_units();
      job_ready = (cycle < held_until || held_arm()) ? 1'b0 : chance(70);

      // Engines take one job at a time in dispatch order. A job becomes
      // complete in its input buffer at ready_at, and a combining job not
      // before rate recovery has reported it. An offline engine recalls it,
      // or now and then releases it as failed before decoding. A job that
      // construction rejected completes with its header alone, and is
      // reported BAD_DESC without a decode, also while offline or aborting.
      // Releases are a cycle apart around a drop.
      for (int e = 0; e < NE; e++) begin
        eng_rel[e]    = 1'b0;
        eng_recall[e] = 1'b0;
        drop_now[e]   = 1'b0;
        if (!eng_rpt_valid[e] && !drop_prev[e] && eng_fifo[e].size() > 0) begin
          unit_job uj;
          job_item it;
          bit      failed_early;
          bit      skipped;
          bit      stopped;
          uj = eng_fifo[e][0];
          it = items[uj.job.queue][uj.job.ring_idx];
          failed_early = 1'b0;
          skipped      = 1'b0;
          stopped      = 1'b0;
          if (uj.ready_at == 0) uj.ready_at = cycle + urand(3, 120);
          if (!uj.started && cycle >= uj.ready_at && it.cons_bad) begin
            failed_early = 1'b1;
          end else if (!uj.started && cycle >= uj.ready_at && !it.rrec_owed()) begin
            if (!eng_offline[e] && live_aborting[uj.job.queue]) begin
              skipped = !it.need_rrec || it.rrec_done;
            end else if (!eng_offline[e]) begin
              uj.started     = 1'b1;
              uj.started_at  = cycle;
              it.eng_started = 1'b1;
              // long decodes of other queues while an abort runs, so that
              // aborted jobs wait behind them in the input buffers
              uj.ready_at = cycle + ((abort_load && !abort_on_recall) ? urand(100, 500) : urand(1, 60));
            end else if (!it.need_rrec || it.rrec_done) begin
              if (chance(85) || abort_recall_arm) recall(e);
              else failed_early = 1'b1;
            end
          end
          // An engine skips a job of an aborting queue at the take, and stops
          // a running decode of one a few cycles after the abort with the
          // cycles it ran.
          if (uj.started && live_aborting[uj.job.queue]) begin
            if (uj.ready_at > cycle + 8) uj.ready_at = cycle + urand(1, 8);
            stopped = (cycle >= uj.ready_at);
          end
          if (failed_early || skipped || (uj.started && cycle >= uj.ready_at)) begin
            uj = eng_fifo[e].pop_front();
            eng_rpt_valid[e]  = 1'b1;
            eng_rpt_job[e]    = uj.job;
            eng_rpt_status[e] = it.cons_bad ? ST_BAD_DESC :
                                failed_early ? (chance(50) ? ST_BAD_DESC : ST_AXI_ERR) :
                                chance(70) ? ST_OK : (chance(60) ? ST_CRC_FAIL :
                                (chance(50) ? ST_BAD_DESC : ST_AXI_ERR));
            eng_rpt_metric[e] = 16'($urandom);
            eng_rpt_cycles[e] = 32'(urand(1, 3000));
            if (skipped || stopped) begin
              eng_rpt_status[e] = ST_ABORTED;
              eng_rpt_cycles[e] = skipped ? 32'd0 : 32'(cycle - uj.started_at);
            end
            eng_rel[e]        = 1'b1;
            eng_rel_buf[e]    = uj.job.ibuf;
            resv[e][uj.job.ibuf] = 1'b0;
          end
        end
        eng_busy[e] = (eng_fifo[e].size() > 0) && eng_fifo[e][0].started;

        // The job behind a decode loads its input buffer meanwhile. Once the
        // buffer is complete and the job's queue aborting, the engine drops
        // it. Most drops come within a few cycles, and some much later, so
        // that the early record of the job is written before the drop.
        if (eng_fifo[e].size() > 1) begin
          unit_job bj;
          job_item bt;
          bj = eng_fifo[e][1];
          bt = items[bj.job.queue][bj.job.ring_idx];
          if (bj.loaded_at == 0) bj.loaded_at = cycle + urand(3, 120);
          if (eng_busy[e] && !eng_rel[e] && !rel_prev[e] && cycle >= bj.loaded_at &&
              !bt.rrec_owed() && live_aborting[bj.job.queue]) begin
            if (bj.drop_at == 0) bj.drop_at = cycle + (chance(75) ? urand(0, 3) : urand(20, 80));
            if (cycle >= bj.drop_at) drop(e);
          end
        end
        drop_prev[e] = drop_now[e];
        rel_prev[e]  = eng_rel[e];
      end

      // encoder
      if (!enc_rpt_valid && enc_fifo.size() > 0) begin
        if (enc_fifo[0].ready_at == 0) enc_fifo[0].ready_at = cycle + urand(2, 80);
        if (cycle >= enc_fifo[0].ready_at) begin
          unit_job uj;
          uj = enc_fifo.pop_front();
          enc_rpt_valid  = 1'b1;
          enc_rpt_job    = uj.job;
          enc_rpt_status = chance(90) ? ST_OK : (chance(50) ? ST_BAD_DESC : ST_AXI_ERR);
          enc_rpt_metric = 16'($urandom);
          enc_rpt_cycles = 32'(urand(1, 800));
        end
      end

      // rate recovery reports of combining jobs, any order
      if (!rrec_rpt_valid) begin
        foreach (rrec_list[k]) begin
          if (cycle >= rrec_list[k].ready_at) begin
            rrec_rpt_valid  = 1'b1;
            rrec_rpt_job    = rrec_list[k].job;
            rrec_rpt_status = chance(85) ? ST_OK : ST_AXI_ERR;
            rrec_list.delete(k);
            break;
          end
        end
      end

      // completion writes, with at most CPL_SLOTS records waiting for their
      // results, as the completion writer holds
      cpl_ready = chance(60) && (cpl_done_at.size() < CPL_SLOTS);
      cpl_done  = 1'b0;
      if (cpl_done_at.size() > 0 && cycle >= cpl_done_at[0]) begin
        cpl_done     = 1'b1;
        cpl_done_job = cpl_done_id[0];
        cpl_done_err = chance(done_err_rate) || cpl_failed[cpl_done_q[0]];
      end
    endfunction

    function void sample_error_log();
      if (!s_err_valid) return;
      if (err_expect.size() == 0) begin
        fail($sformatf("unexpected error log entry %p", s_err_entry));
      end else begin
        // a rule 8 entry may follow a descriptor entry of the same cycle
        int found;
        found = -1;
        foreach (err_expect[k]) begin
          if (found < 0 && s_err_entry == err_expect[k]) found = k;
        end
        if (found < 0) fail($sformatf("error log entry %p, expected %p", s_err_entry, err_expect[0]));
        else err_expect.delete(found);
      end
    endfunction

    function void apply_commits();
      for (int q = 0; q < NQ; q++) begin
        if (commit_now[q]) begin
          active_ctx[q] = shadow_ctx[q];
          gen[q]        = gen[q] + 16'd1;
          ecc_dbl[q]    = 1'b0;
        end
      end
    endfunction

    function void idle_outputs();
      for (int q = 0; q < NQ; q++) begin
        cmd_pause[q]  = 1'b0;
        cmd_resume[q] = 1'b0;
        commit_now[q] = 1'b0;
      end
      for (int q = 0; q < NQ; q++) abort_cmd[q] = 1'b0;
      req_ready      = 1'b0;
      dat_valid      = 1'b0;
      dat_last       = 1'b0;
      dat_err        = 1'b0;
      job_ready      = 1'b0;
      cpl_ready      = 1'b0;
      cpl_done       = 1'b0;
      enc_rpt_valid  = 1'b0;
      rrec_rpt_valid = 1'b0;
      acq_done       = 1'b0;
      acq_granted    = 1'b0;
      acq_bad        = 1'b0;
      for (int e = 0; e < NE; e++) begin
        eng_rpt_valid[e] = 1'b0;
        eng_rel[e]       = 1'b0;
        eng_recall[e]    = 1'b0;
        eng_busy[e]      = 1'b0;
        rel_prev[e]      = 1'b0;
        drop_prev[e]     = 1'b0;
        drop_now[e]      = 1'b0;
      end
    endfunction

    // =========================================================================
    // Abort phase
    // =========================================================================
    // One queue gets a combining decode context and a full ring, and is
    // aborted while its jobs are in every stage.
    function void start_abort();
      abort_q             = urand(0, NQ - 1);
      abort_ctx           = active_ctx[abort_q];
      abort_ctx.is_decode = 1'b1;
      abort_ctx.comb_en   = !abort_held;
      abort_ctx.list_log2 = 2'(urand(0, 1));
      // a queue at priority 0 seldom reaches an engine under this load
      abort_ctx.prio      = (abort_decoding || abort_drop) ? 2'd3 : 2'd0;
      abort_at            = -1;
      abort_load          = 1'b1;
      abort_target[abort_q] = 1'b1;
      age_limit           = abort_age_limit();
    endfunction

    // Abort of a combining decode queue while one of its jobs waits complete
    // in the input buffer behind another queue's long decode, with its
    // rate-recovery report in. The refused kind waits for a job that
    // construction rejected instead, which rate recovery never reports.
    // Queues left paused by an earlier abort are resumed to take load, and
    // every other queue decodes. A resume written while the queue was still
    // aborting restarted only its completion stream, so it is written again.
    function void start_drop(bit refused);
      for (int q = 0; q < NQ; q++) begin
        if (abort_target[q]) begin
          fw_paused[q] = 1'b1;
          resume_at[q] = cycle;
        end
        abort_target[q] = 1'b0;
      end
      foreach (hold_hist[k]) hold_hist[k] = 1'b0;
      abort_on_recall  = 1'b0;
      abort_held       = 1'b0;
      abort_decoding   = 1'b0;
      abort_drop       = 1'b1;
      drop_refused     = refused;
      abort_seen       = 1'b0;
      abort_live       = 1'b0;
      abort_ended      = 1'b0;
      abort_rewound    = 1'b0;
      abort_recall_arm = 1'b0;
      load_committed   = 1'b0;
      abort_records    = 0;
      abort_settle     = 0;
      drop_phases++;
      start_abort();
    endfunction

    function void abort_firmware();
      int q;
      q = abort_q;
      if (q < 0) return;
      abort_cmd[q] = 1'b0;
      abort_offline = abort_recall_arm && !abort_seen;
      if (abort_seen) return;
      // every other queue at a higher priority, committed once
      if (!load_committed) begin
        load_committed = 1'b1;
        for (int r = 0; r < NQ; r++) begin
          if (r == q || ring_apply[r] || ring_clear[r]) continue;
          shadow_ctx[r]      = active_ctx[r];
          shadow_ctx[r].prio = 2'(urand(1, 3));
          if (abort_drop) shadow_ctx[r].is_decode = 1'b1;
          commit_now[r]      = 1'b1;
        end
      end
      if (abort_at < 0) begin
        if (cycle < ring_settle[q]) begin
          // wait for the ring change
        end else if (ring_log2[q] != 6 || ring_apply[q]) begin
          // a 64-entry ring, set while the queue is idle
          if (!ring_apply[q] && !ring_clear[q]) begin
            ring_clear[q] = 1'b1;
            ring_apply[q] = 1'b1;
            ring_next[q]  = 6;
          end
        end else if (active_ctx[q] != abort_ctx) begin
          shadow_ctx[q] = abort_ctx;
          commit_now[q] = 1'b1;
        end else if (fw_paused[q]) begin
          cmd_resume[q] = 1'b1;
          fw_paused[q]  = 1'b0;
          hold_check[q] = 1'b0;
        end else if (outstanding[q] < (1 << ring_log2[q])) begin
          submit(q, chance(15));
        end else begin
          abort_at = cycle + urand(0, 300);
        end
      end else if (abort_drop && cycle >= abort_at) begin
        if (queue_behind_decode(q, drop_refused)) begin
          abort_cmd[q] = 1'b1;
          drop_aborts++;
        end else if (cycle >= abort_at + 30000) begin
          $display("[%0d] abort of queue %0d without a %sjob behind a decode", cycle, q,
                   drop_refused ? "refused " : "");
          abort_cmd[q] = 1'b1;
        end
      end else if (abort_held && cycle >= abort_at) begin
        // while a decode of the queue waits in the job register, which rate
        // recovery then keeps for longer than a record write takes
        if (s_job_valid && !job_ready && int'(s_job.queue) == q && s_job.op[3]) begin
          abort_cmd[q] = 1'b1;
          held_until   = cycle + urand(300, 500);
          held_aborts++;
        end else if (cycle >= abort_at + 3000) begin
          $display("[%0d] abort of queue %0d without a job in the job register", cycle, q);
          abort_cmd[q] = 1'b1;
        end
      end else if (abort_decoding && cycle >= abort_at) begin
        // while an engine decodes a job of the queue
        if (queue_decoding(q)) begin
          abort_cmd[q] = 1'b1;
          decode_aborts++;
        end else if (cycle >= abort_at + 3000) begin
          $display("[%0d] abort of queue %0d without a decode of its job", cycle, q);
          abort_cmd[q] = 1'b1;
        end
      end else if (!abort_on_recall && cycle >= abort_at) begin
        // while a job of the queue waits in an input buffer behind another
        // decode, its rate-recovery report in
        if (queue_in_engine(q, 1'b1)) begin
          abort_cmd[q] = 1'b1;
        end else if (cycle >= abort_at + 3000) begin
          $display("[%0d] abort of queue %0d without a job behind a decode", cycle, q);
          abort_cmd[q] = 1'b1;
        end
      end else if (!abort_recall_arm && cycle >= abort_at) begin
        // The engines go offline once a job of the queue waits in an input
        // buffer, and the abort command is driven in the cycle of its recall
        // (drive_units). Without such a job the abort comes after a while.
        if (queue_in_engine(q)) begin
          abort_recall_arm   = 1'b1;
          abort_recall_since = cycle;
          abort_offline      = 1'b1;
        end else if (cycle >= abort_at + 3000) begin
          $display("[%0d] abort of queue %0d without a job in an engine", cycle, q);
          abort_cmd[q] = 1'b1;
        end
      end else if (abort_recall_arm && cycle >= abort_recall_since + 3000) begin
        $display("[%0d] abort of queue %0d without a recall of its job", cycle, q);
        abort_cmd[q] = 1'b1;
      end
    endfunction

    // A decode of the aborting queue is kept in the job register for the
    // abort. The register is read at the falling edge (live_job), because a
    // job seen only at the rising edge may already have been taken there.
    function bit held_arm();
      return abort_held && abort_q >= 0 && abort_at >= 0 && !abort_seen && cycle >= abort_at &&
             live_job_valid && int'(live_job.queue) == abort_q && live_job.op[3];
    endfunction

    function bit queue_decoding(int q);
      for (int e = 0; e < NE; e++) begin
        if (eng_fifo[e].size() > 0 && eng_fifo[e][0].started &&
            int'(eng_fifo[e][0].job.queue) == q) begin
          return 1;
        end
      end
      return 0;
    endfunction

    // A complete combining job of the queue, refused or with its rate-recovery
    // report in, in the buffer behind a decode of another queue with at least
    // 20 cycles to run
    function bit queue_behind_decode(int q, bit refused);
      for (int e = 0; e < NE; e++) begin
        unit_job bj;
        job_item bt;
        if (eng_fifo[e].size() < 2 || !eng_fifo[e][0].started ||
            int'(eng_fifo[e][0].job.queue) == q || eng_fifo[e][0].ready_at < cycle + 20) begin
          continue;
        end
        bj = eng_fifo[e][1];
        bt = items[bj.job.queue][bj.job.ring_idx];
        if (int'(bj.job.queue) != q || bj.loaded_at == 0 || cycle < bj.loaded_at || bt.rrec_owed()) begin
          continue;
        end
        if (refused ? (bt.cons_bad && bt.need_rrec) : (!bt.cons_bad && bt.need_rrec && bt.rrec_done)) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function bit queue_in_engine(int q, bit reported = 1'b0);
      for (int e = 0; e < NE; e++) begin
        foreach (eng_fifo[e][k]) begin
          job_item it;
          it = items[eng_fifo[e][k].job.queue][eng_fifo[e][k].job.ring_idx];
          if (reported && (k == 0 || (it.need_rrec && !it.rrec_done))) continue;
          if (int'(eng_fifo[e][k].job.queue) == q && !eng_fifo[e][k].started) return 1;
        end
      end
      return 0;
    endfunction

    // V1: while the aborting queue has descriptors left and its completion
    // stream runs, it takes every free job-table entry, so no other queue's
    // SQ_CONS moves. The scheduler sees that state one cycle late and the
    // pick shows in SQ_CONS PICK_LATENCY cycles after, so the check looks
    // that many samples further back.
    function void check_abort_hold();
      int  q;
      bit  cond;
      bit  held;
      q = abort_q;
      // The queue holds the others only while its share of the tag buffer has
      // room. Its share holds at most the tag jobs read and not yet sent, and
      // the check is left to the rest of the abort after a failed record.
      if (q >= 0 && abort_seen && cpl_failed[q]) abort_rewound = 1'b1;
      cond = q >= 0 && abort_seen && !abort_ended && s_aborting[q] && !s_q_cpl_stopped[q] &&
             !abort_rewound && s_sq_cons[q] != sq_prod[q] &&
             (s_sq_cons[q] - send_next[q] + 128) % 128 <= TAG_SHARE - 4;
      // A share of the tag buffer is taken one cycle after the abort state,
      // so the hold starts a cycle later than it ends.
      held = 1'b1;
      foreach (hold_hist[k]) held = held && hold_hist[k];
      if (held) begin
        hold_checks++;
        for (int r = 0; r < NQ; r++) begin
          if (r != q && s_sq_cons[r] != hold_prev_cons[r] && !ring_clear[r]) begin
            fail($sformatf("queue %0d fetched while aborting queue %0d had tag reads left", r, q));
          end
        end
      end
      for (int k = $size(hold_hist) - 1; k > 0; k--) hold_hist[k] = hold_hist[k - 1];
      hold_hist[0] = cond;
      for (int r = 0; r < NQ; r++) hold_prev_cons[r] = s_sq_cons[r];
    endfunction

    // Jobs are marked after the sampled cycle of the command, because a
    // record handed off in that cycle keeps its own status.
    function void mark_abort();
      for (int q = 0; q < NQ; q++) begin
        if (!abort_cmd[q] || in_abort[q]) continue;
        in_abort[q]      = 1'b1;
        abort_first[q]   = 1'b1;
        abort_live_q[q]  = 1'b0;
        abort_failed[q]  = 1'b0;
        abort_write[q]   = cycle;
        counts_fuzzy_now = 1'b1;
        if (q == abort_q) begin
          abort_seen  = 1'b1;
          abort_start = cycle;
        end
        dut_paused[q] = 1'b1;
        fw_paused[q]  = 1'b1;
        hold_check[q] = 1'b0;
        // a stopped completion stream still needs the resume that restarts it
        resume_at[q]  = cpl_stop[q] ? cycle + urand(20, 300) : cycle + 1000000;
        for (int k = 0; k < 128; k++) begin
          job_item it;
          it = items[q][(retire_next[q] + k) % 128];
          if (it == null || (retire_next[q] + k) % 128 == sq_prod[q]) break;
          // a record already handed over keeps its status, also when its
          // write fails and it is sent again
          if (it.rec_sent) continue;
          if (it.captured && !it.bad && !it.read_err && !it.lock_bad && !it.presented) leave(it);
          it.aborted = 1'b1;
        end
      end
    endfunction

    function void check_abort_end();
      int q;
      q = abort_q;
      if (q < 0 || !abort_seen || abort_ended) return;
      if (s_aborting[q]) abort_live = 1'b1;
      if (!abort_live || s_aborting[q]) return;
      abort_ended  = 1'b1;
      abort_load   = 1'b0;
      in_abort[q]  = 1'b0;
      abort_settle = cycle - abort_start;
      if (abort_settle > 3000) fail($sformatf("abort of queue %0d settled after %0d cycles", q, abort_settle));
      if (outstanding[q] != 0) fail($sformatf("abort of queue %0d ended with %0d jobs", q, outstanding[q]));
      if (s_sq_cons[q] != sq_prod[q]) fail($sformatf("abort of queue %0d ended before SQ_PROD", q));
      if (!s_q_paused[q]) fail($sformatf("abort of queue %0d ended without PAUSED", q));
    endfunction

    // =========================================================================
    // Abort of several queues
    // =========================================================================
    // More than four queues on the large build, and all but one on the
    // small build, fill 64-entry rings of decodes at priority 0 while the
    // other queues keep their load, and are then aborted by writes two
    // cycles apart in descending queue order. The shares of the tag buffer
    // then go to the queues in that order, and the tag reads of each queue
    // come ahead of every other fetch.
    //
    // The overlapping kind writes the aborts in random queue order. The
    // first queue starts its tag reads alone, and each later write waits
    // for a chosen number of them. The large build aborts six to eight
    // queues, so at least two wait for a share together, and an abort is
    // written while others already wait.
    localparam int OVERLAP_WAIT = 300;

    function void start_many(bit overlap);
      int count;
      many_q.delete();
      many_after.delete();
      many_overlap = overlap;
      many_next    = -1;
      many_ended   = 1'b0;
      many_records = 0;
      many_grants  = share_grants;
      if (NQ > 4) count = overlap ? urand(6, 8) : urand(5, 8);
      else count = NQ - 1;
      for (int q = NQ - 1; q >= 0; q--) begin
        if (urand(0, q) < count - many_q.size()) many_q.push_back(q);
      end
      if (overlap) many_q.shuffle();

      // tag reads of the first queue before each later write
      many_after.push_back(0);
      for (int k = 1; k < many_q.size(); k++) many_after.push_back(many_after[k - 1] + urand(k == 1, 3));

      foreach (many_q[k]) begin
        int q;
        q = many_q[k];
        many_ctx[q]           = active_ctx[q];
        many_ctx[q].is_decode = 1'b1;
        many_ctx[q].comb_en   = chance(50);
        many_ctx[q].list_log2 = 2'(urand(0, 1));
        many_ctx[q].prio      = 2'd0;
        abort_target[q]       = 1'b1;
        many_settle[q]        = -1;
        tag_reads[q]          = 0;
      end
      many_on    = 1'b1;
      abort_load = 1'b1;
      age_limit  = abort_age_limit();
    endfunction

    function void many_firmware();
      bit all_full;
      if (!many_on) return;
      foreach (many_q[k]) abort_cmd[many_q[k]] = 1'b0;
      if (many_next < 0) begin
        all_full = 1'b1;
        foreach (many_q[k]) begin
          int q;
          q = many_q[k];
          if (cycle < ring_settle[q]) begin
            all_full = 1'b0;
          end else if (ring_log2[q] != 6 || ring_apply[q]) begin
            all_full = 1'b0;
            if (!ring_apply[q] && !ring_clear[q] && outstanding[q] == 0 && rec_flight[q] == 0 &&
                fetch_next[q] == sq_prod[q]) begin
              ring_clear[q] = 1'b1;
              ring_apply[q] = 1'b1;
              ring_next[q]  = 6;
            end
          end else if (active_ctx[q] != many_ctx[q]) begin
            all_full = 1'b0;
            if (!commit_now[q]) begin
              shadow_ctx[q] = many_ctx[q];
              commit_now[q] = 1'b1;
            end
          end else if (fw_paused[q]) begin
            all_full      = 1'b0;
            cmd_resume[q] = 1'b1;
            fw_paused[q]  = 1'b0;
            hold_check[q] = 1'b0;
          end else if (outstanding[q] < (1 << ring_log2[q])) begin
            all_full = 1'b0;
            submit(q, chance(15));
          end
        end
        if (all_full) begin
          many_next     = 0;
          many_write_at = cycle;
        end
      end else if (many_next < many_q.size() && cycle >= many_write_at &&
                   (!many_overlap || tag_reads[many_q[0]] >= many_after[many_next] ||
                    cycle >= many_write_at + OVERLAP_WAIT)) begin
        abort_cmd[many_q[many_next]] = 1'b1;
        many_next++;
        many_write_at = cycle + 2;
      end
    endfunction

    function void many_report();
      many_lines.push_back($sformatf("%0d queues aborted by writes in %s order, %0d records, %0d shares taken",
                                     many_q.size(), many_overlap ? "random" : "descending", many_records,
                                     share_grants - many_grants));
      foreach (many_q[k]) begin
        many_lines.push_back($sformatf("  queue %0d written %0d, %0d cycles after the first, settled after %0d cycles%s",
                                       many_q[k], k, abort_write[many_q[k]] - abort_write[many_q[0]],
                                       many_settle[many_q[k]],
                                       abort_failed[many_q[k]] ? ", with a failed record" : ""));
      end
    endfunction

    // Each abort settles within the limit when at most three were written
    // before it, unless one of its records failed and the abort waited for
    // firmware's resume.
    function void check_many_end();
      bit all_done;
      if (!many_on || many_ended) return;
      all_done = (many_next == many_q.size());
      foreach (many_q[k]) begin
        int q;
        q = many_q[k];
        if (s_aborting[q]) abort_live_q[q] = 1'b1;
        if (in_abort[q] && abort_live_q[q] && !s_aborting[q]) begin
          in_abort[q]    = 1'b0;
          many_settle[q] = cycle - abort_write[q];
          if (k < 4 && !abort_failed[q] && many_settle[q] > 3000) begin
            fail($sformatf("abort of queue %0d, written after %0d others, settled after %0d cycles",
                           q, k, many_settle[q]));
          end
          if (outstanding[q] != 0) fail($sformatf("abort of queue %0d ended with %0d jobs", q, outstanding[q]));
          if (s_sq_cons[q] != sq_prod[q]) fail($sformatf("abort of queue %0d ended before SQ_PROD", q));
          if (!s_q_paused[q]) fail($sformatf("abort of queue %0d ended without PAUSED", q));
        end
        if (in_abort[q] || !abort_live_q[q]) all_done = 1'b0;
      end
      if (all_done) begin
        many_ended = 1'b1;
        abort_load = 1'b0;
      end
    endfunction

    function void first_doorbell();
      submit(0);
    endfunction

    function void check_idle();
      for (int q = 0; q < NQ; q++) begin
        if (!s_q_idle[q]) fail($sformatf("queue %0d not idle after drain", q));
      end
      if (err_expect.size() != 0) fail("error log entries missing");
      check_locks_free();
    endfunction

    function void dump();
      $display("completed %0d submitted %0d dispatched %0d rd %0d enc %0d rrec %0d cpl %0d",
               completed, submitted, dispatched_count, rd_addr.size(), enc_fifo.size(),
               rrec_list.size(), cpl_done_at.size());
      for (int q = 0; q < NQ; q++) begin
        $display("q%0d prod %0d fetch %0d cap %0d retire %0d out %0d paused %0d ecc %0d cons %0d idle %0d stop %0d",
                 q, sq_prod[q], fetch_next[q], cap_next[q], retire_next[q], outstanding[q],
                 fw_paused[q], ecc_dbl[q], s_sq_cons[q], s_q_idle[q], s_q_cpl_stopped[q]);
      end
      for (int e = 0; e < NE; e++) $display("eng%0d fifo %0d", e, eng_fifo[e].size());
    endfunction

    function bit drained();
      if (rd_addr.size() > 0) return 0;
      for (int q = 0; q < NQ; q++) begin
        if (outstanding[q] != 0 || fetch_next[q] != sq_prod[q] || owed_cnt[q] != 0) return 0;
      end
      return 1;
    endfunction
  endclass

endpackage
