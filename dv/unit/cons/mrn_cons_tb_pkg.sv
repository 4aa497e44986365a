// =============================================================================
// mrn_cons_tb_pkg.sv
// Job generator and scoreboard of the construction testbench
// =============================================================================

package mrn_cons_tb_pkg;

  import mrn_pkg::*;
  import mrn_cfg_pkg::*;

  `include "mrn_model_dpi.svh"

  // ---------------------------------------------------------------------------
  // Job generator
  // ---------------------------------------------------------------------------
  class cons_gen;
    int unsigned count;

    function new();
      count = 0;
    endfunction

    function automatic job_t make(int op, int a_len, int e_len, int list_log2);
      job_t job;
      job               = '0;
      job.job_id        = JOB_ID_W'(count);
      job.queue         = QID_W'($urandom);
      job.ring_idx      = RIDX_W'(count);
      job.tag           = TAG_W'(count);
      job.op            = 4'(op);
      job.rnti          = RNTI_W'($urandom);
      job.a_len         = ALEN_W'(a_len);
      job.e_len         = ELEN_W'(e_len);
      job.in_addr       = $urandom;
      job.out_addr      = $urandom & 32'hFFFF_FFF0;
      job.ctx.is_decode = op_is_decode(4'(op));
      job.ctx.list_log2 = LLIST_W'(list_log2);
      job.gen           = GEN_W'($urandom);
      job.engine        = ENG_W'($urandom_range(0, NUM_ENGINES - 1));
      job.ibuf          = 1'($urandom);
      count++;
      return job;
    endfunction

    // Random job, mostly inside the limits, with E drawn around the
    // thresholds that change N and the rate-matching mode
    function automatic job_t random_job();
      int ops[5] = '{1, 2, 3, 9, 10};
      int op;
      int a_len;
      int k_len;
      int e_len;
      int e_min;
      int pick;
      op = ops[$urandom_range(0, 4)];
      case (op)
        1, 10: a_len = $urandom_range(12, 140);
        2: a_len = 32;
        default:
        a_len = ($urandom_range(0, 3) == 0) ? $urandom_range(12, 19) : ($urandom_range(0, 3) == 0) ?
            $urandom_range(20, 1012) : $urandom_range(20, 200);
      endcase
      if (op == 1 || op == 2 || op == 10) k_len = a_len + 24;
      else if (a_len <= 19) k_len = a_len + 6;
      else k_len = a_len + 11;
      e_min = (op == 3 || op == 9) && a_len <= 19 ? k_len + 3 : k_len;
      pick  = $urandom_range(0, 9);
      if (pick < 5) e_len = $urandom_range(e_min, 2 * e_min + 64);
      else if (pick < 8) e_len = $urandom_range(e_min, 1100);
      else e_len = $urandom_range(e_min, MAX_E);
      if (op == 2) e_len = 864;

      // Some jobs break a limit
      case ($urandom_range(
          0, 29
      ))
        0: a_len = $urandom_range(0, 11);
        1: e_len = $urandom_range(0, e_min);
        2: e_len = MAX_E + $urandom_range(1, 100);
        3: op = 4 + $urandom_range(0, 4);
        default: ;
      endcase
      if (e_len < 1) e_len = 1;
      return make(op, a_len, e_len, $urandom_range(0, $clog2(MAX_L)));
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Expected tables of one job from the bit-true model
  // ---------------------------------------------------------------------------
  class cons_expect;
    job_t         job;
    string        vec_name;
    bit           vec_valid;
    int           vec_n;
    int           vec_k;
    int           vec_mode;
    int           vec_n_pc;
    int           vec_n_pc_wm;
    bit           vec_pc      [0:1023];
    bit           vec_frozen  [0:1023];
    int           valid;
    int           n_log;
    int           k_len;
    int           rm_mode;
    int           n_pc;
    int           n_pc_wm;
    byte unsigned frozen      [0:1023];
    byte unsigned pc          [0:1023];
    byte unsigned node        [0:2047];
    int           crc_col     [0:1024];
    int           ilv         [0: 163];

    function new(job_t job_in);
      job       = job_in;
      vec_valid = 1'b0;
      valid     = mrn_model_code_check(int'(job.op), int'(job.a_len), int'(job.e_len));
      mrn_model_construct(int'(job.op), int'(job.a_len), int'(job.e_len), int'(job.ctx.list_log2),
                          PE_PER_PATH, n_log, k_len, rm_mode, n_pc, n_pc_wm, frozen, pc, node,
                          crc_col, ilv);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Directed construction vector from an implementation apart from the model
  // ---------------------------------------------------------------------------
  class cons_vector;
    string name;
    int    op;
    int    a_len;
    int    e_len;
    int    n;
    int    k_len;
    int    mode;
    int    n_pc;
    int    n_pc_wm;
    bit    pc      [0:1023];
    bit    frozen  [0:1023];
    int    fields;

    // Returns 0 when the file can't be read or a line is not understood
    function automatic int load(string path);
      int    fd;
      string line;
      string key;
      string text;
      int    value;
      int    offset;
      name   = path;
      fields = 0;
      foreach (pc[i]) pc[i] = 1'b0;
      foreach (frozen[i]) frozen[i] = 1'b0;
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      ) != 0) begin
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if ($sscanf(line, "%s", key) != 1) continue;
        offset = key.len() + 1;
        text   = (line.len() > offset) ? line.substr(offset, line.len() - 1) : "";
        case (key)
          "op": begin
            void'($sscanf(text, "%d", op));
            fields++;
          end
          "a": begin
            void'($sscanf(text, "%d", a_len));
            fields++;
          end
          "e": begin
            void'($sscanf(text, "%d", e_len));
            fields++;
          end
          "n": begin
            void'($sscanf(text, "%d", n));
            fields++;
          end
          "k": begin
            void'($sscanf(text, "%d", k_len));
            fields++;
          end
          "n_pc": begin
            void'($sscanf(text, "%d", n_pc));
            fields++;
          end
          "n_pc_wm": begin
            void'($sscanf(text, "%d", n_pc_wm));
            fields++;
          end
          "mode": begin
            if (text.substr(0, 5) == "repeat") mode = 0;
            else if (text.substr(0, 7) == "puncture") mode = 1;
            else if (text.substr(0, 6) == "shorten") mode = 2;
            else begin
              $fclose(fd);
              return 0;
            end
            fields++;
          end
          "pc": begin
            while (text.len() > 0 && text[0] != "-" && text[0] != "\n") begin
              if ($sscanf(text, "%d", value) != 1) break;
              if (value >= 0 && value < 1024) pc[value] = 1'b1;
              while (text.len() > 0 && text[0] != " ") text = text.substr(1, text.len() - 1);
              while (text.len() > 0 && text[0] == " ") text = text.substr(1, text.len() - 1);
            end
            fields++;
          end
          "frozen": begin
            for (int i = 0; i < text.len() && i < 1024; i++) begin
              if (text[i] == "1") frozen[i] = 1'b1;
            end
            fields++;
          end
          default: begin
            $fclose(fd);
            return 0;
          end
        endcase
      end
      $fclose(fd);
      return (fields == 10) ? 1 : 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  class cons_scoreboard;
    cons_expect      pending         [  $];
    longint unsigned start_cycle     [  $];
    int              errors;
    int              jobs_done;
    int              bad_done;
    int              enc_jobs;
    int              max_cycles_1024;
    int              max_cycles_all;
    bit              enc_buf;

    // Images of the current job's writes, -1 where nothing was written
    longint          frozen_img      [ 16];
    longint          pc_img          [ 16];
    longint          node_img        [128];
    longint          crc_img         [165];
    longint          ilv_img         [164];
    bit              frozen_set      [ 16];
    bit              pc_set          [ 16];
    bit              node_set        [128];
    bit              crc_set         [165];
    bit              ilv_set         [164];
    bit              fwd_seen;
    int              writes;

    function new();
      errors          = 0;
      jobs_done       = 0;
      bad_done        = 0;
      enc_jobs        = 0;
      max_cycles_1024 = 0;
      max_cycles_all  = 0;
      vector_jobs     = 0;
      enc_buf         = 1'b0;
      clear();
    endfunction

    function void clear();
      foreach (frozen_set[i]) frozen_set[i] = 1'b0;
      foreach (pc_set[i]) pc_set[i] = 1'b0;
      foreach (node_set[i]) node_set[i] = 1'b0;
      foreach (crc_set[i]) crc_set[i] = 1'b0;
      foreach (ilv_set[i]) ilv_set[i] = 1'b0;
      fwd_seen = 1'b0;
      writes   = 0;
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= 20) $error("cons scoreboard: %s", what);
    endfunction

    cons_vector vectors     [$];
    int         vector_jobs;

    function void accept(job_t job, longint unsigned cycle);
      cons_expect expect_item;
      expect_item = new(job);
      if (vectors.size() != 0 && vectors[0].op == int'(job.op) && vectors[0].a_len == int'(job.a_len) &&
          vectors[0].e_len == int'(job.e_len)) begin
        cons_vector vec;
        vec                     = vectors.pop_front();
        expect_item.vec_valid   = 1'b1;
        expect_item.vec_name    = vec.name;
        expect_item.vec_n       = vec.n;
        expect_item.vec_k       = vec.k_len;
        expect_item.vec_mode    = vec.mode;
        expect_item.vec_n_pc    = vec.n_pc;
        expect_item.vec_n_pc_wm = vec.n_pc_wm;
        expect_item.vec_pc      = vec.pc;
        expect_item.vec_frozen  = vec.frozen;
      end
      pending.push_back(expect_item);
      start_cycle.push_back(cycle);
    endfunction

    function void check_code(cons_expect exp, code_t code);
      int crc_kind;
      if (code.bad != (exp.valid == 0)) begin
        fail($sformatf(
             "tag %0d op %0d A %0d E %0d: bad %0d, model check %0d",
             exp.job.tag,
             exp.job.op,
             exp.job.a_len,
             exp.job.e_len,
             code.bad,
             exp.valid
             ));
        return;
      end
      if (code.bad) return;
      if (int'(code.n_log) != exp.n_log || int'(code.k_len) != exp.k_len ||
          int'(code.rm_mode) != exp.rm_mode || int'(code.n_pc) != exp.n_pc ||
          int'(code.n_pc_wm) != exp.n_pc_wm || code.e_len != exp.job.e_len) begin
        fail($sformatf(
             "tag %0d op %0d A %0d E %0d: n %0d/%0d K %0d/%0d rm %0d/%0d pc %0d/%0d wm %0d/%0d",
             exp.job.tag,
             exp.job.op,
             exp.job.a_len,
             exp.job.e_len,
             code.n_log,
             exp.n_log,
             code.k_len,
             exp.k_len,
             code.rm_mode,
             exp.rm_mode,
             code.n_pc,
             exp.n_pc,
             code.n_pc_wm,
             exp.n_pc_wm
             ));
      end
      if (exp.job.op inside {4'h1, 4'h2, 4'hA}) crc_kind = 2;
      else if (exp.job.a_len <= 19) crc_kind = 0;
      else crc_kind = 1;
      if (int'(code.crc_kind) != crc_kind)
        fail($sformatf("tag %0d crc kind %0d", exp.job.tag, code.crc_kind));
      if (code.ch_ilv != (exp.job.op inside {4'h3, 4'h9}))
        fail($sformatf("tag %0d ch_ilv", exp.job.tag));
      if (code.in_ilv != (exp.job.op inside {4'h1, 4'h2, 4'hA}))
        fail($sformatf("tag %0d in_ilv", exp.job.tag));
    endfunction

    function void forward(bit to_enc, job_t job, code_t code);
      cons_expect exp;
      if (pending.size() == 0) begin
        fail("forward with no job pending");
        return;
      end
      exp = pending[0];
      if (job != exp.job)
        fail($sformatf("forwarded job tag %0d, expected %0d", job.tag, exp.job.tag));
      if (to_enc == op_is_decode(exp.job.op))
        fail($sformatf("tag %0d forwarded to the wrong unit", job.tag));
      if (fwd_seen) fail($sformatf("tag %0d forwarded twice", job.tag));
      fwd_seen = 1'b1;
      check_code(exp, code);
      if (code.bad && op_is_decode(exp.job.op))
        fail($sformatf("tag %0d bad decode forwarded", job.tag));

      // A bad encode ends with its forward
      if (code.bad && to_enc) begin
        if (writes != 0) fail($sformatf("tag %0d bad encode wrote tables", job.tag));
        finish_job(exp);
        bad_done++;
      end
    endfunction

    function void finish_job(cons_expect exp);
      void'(pending.pop_front());
      void'(start_cycle.pop_front());
      jobs_done++;
      clear();
    endfunction

    function void table_write(int target, bit buf_sel, tbl_kind_e kind, int addr,
                              logic [TBL_DATA_W-1:0] data, job_t job, code_t code,
                              longint unsigned cycle);
      cons_expect exp;
      if (pending.size() == 0) begin
        fail("table write with no job pending");
        return;
      end
      exp = pending[0];
      writes++;
      if (op_is_decode(exp.job.op)) begin
        if (target != int'(exp.job.engine))
          fail($sformatf("tag %0d table to target %0d", exp.job.tag, target));
        if (buf_sel != exp.job.ibuf) fail($sformatf("tag %0d buf_sel %0d", exp.job.tag, buf_sel));
      end else begin
        if (target != -1)
          fail($sformatf("tag %0d encode table to engine %0d", exp.job.tag, target));
        if (buf_sel != enc_buf)
          fail($sformatf("tag %0d encoder buf_sel %0d", exp.job.tag, buf_sel));
      end

      case (kind)
        TBL_FROZEN:
        if (addr < 16) begin
          frozen_img[addr] = longint'(data);
          frozen_set[addr] = 1'b1;
        end else fail($sformatf("frozen addr %0d", addr));
        TBL_PC:
        if (addr < 16) begin
          pc_img[addr] = longint'(data);
          pc_set[addr] = 1'b1;
        end else fail($sformatf("pc addr %0d", addr));
        TBL_NODE:
        if (addr < 128) begin
          node_img[addr] = longint'(data);
          node_set[addr] = 1'b1;
        end else fail($sformatf("node addr %0d", addr));
        TBL_CRC:
        if (addr < 165) begin
          crc_img[addr] = longint'(data);
          crc_set[addr] = 1'b1;
        end else fail($sformatf("crc addr %0d", addr));
        TBL_ILV:
        if (addr < 164) begin
          ilv_img[addr] = longint'(data);
          ilv_set[addr] = 1'b1;
        end else fail($sformatf("ilv addr %0d", addr));
        TBL_HDR: header(exp, job, code, cycle);
        default: fail($sformatf("table kind %0d", kind));
      endcase
    endfunction

    function void header(cons_expect exp, job_t job, code_t code, longint unsigned cycle);
      int n;
      int cycles;
      bit decode;
      decode = op_is_decode(exp.job.op);
      if (job != exp.job) fail($sformatf("header job tag %0d, expected %0d", job.tag, exp.job.tag));
      check_code(exp, code);
      if (!code.bad && !fwd_seen) fail($sformatf("tag %0d header before forward", exp.job.tag));
      if (code.bad) begin
        if (!decode) fail($sformatf("tag %0d bad encode wrote a header", exp.job.tag));
        if (fwd_seen) fail($sformatf("tag %0d bad decode was forwarded", exp.job.tag));
        if (writes != 1) fail($sformatf("tag %0d bad decode wrote %0d words", exp.job.tag, writes));
        bad_done++;
        finish_job(exp);
        return;
      end
      if (exp.valid == 0) begin
        finish_job(exp);
        return;
      end

      n = 1 << exp.n_log;
      cycles = int'(cycle - start_cycle[0]);
      if (cycles > max_cycles_all) max_cycles_all = cycles;
      if (exp.n_log == 10 && cycles > max_cycles_1024) max_cycles_1024 = cycles;

      // Frozen and PC bits below N
      for (int u = 0; u < n; u++) begin
        if (!frozen_set[u/64]) begin
          fail($sformatf("tag %0d frozen word %0d missing", exp.job.tag, u / 64));
          break;
        end
        if (frozen_img[u/64][u%64] != exp.frozen[u][0] || pc_img[u/64][u%64] != exp.pc[u][0]) begin
          fail($sformatf(
               "tag %0d op %0d A %0d E %0d u %0d: frozen %0d/%0d pc %0d/%0d",
               exp.job.tag,
               exp.job.op,
               exp.job.a_len,
               exp.job.e_len,
               u,
               frozen_img[u/64][u%64],
               exp.frozen[u],
               pc_img[u/64][u%64],
               exp.pc[u]
               ));
          break;
        end
      end

      // Directed vector
      if (exp.vec_valid) begin
        vector_jobs++;
        if (exp.vec_n != n || exp.vec_k != int'(code.k_len) || exp.vec_mode != int'(code.rm_mode) ||
            exp.vec_n_pc != int'(code.n_pc) || exp.vec_n_pc_wm != int'(code.n_pc_wm)) begin
          fail($sformatf(
               "%s: N %0d/%0d K %0d/%0d mode %0d/%0d pc %0d/%0d wm %0d/%0d",
               exp.vec_name,
               n,
               exp.vec_n,
               code.k_len,
               exp.vec_k,
               code.rm_mode,
               exp.vec_mode,
               code.n_pc,
               exp.vec_n_pc,
               code.n_pc_wm,
               exp.vec_n_pc_wm
               ));
        end
        for (int u = 0; u < n; u++) begin
          if (frozen_img[u / 64][u % 64] != exp.vec_frozen[u] || pc_img[u / 64][u % 64] != exp.vec_pc[u]) begin
            fail($sformatf(
                 "%s u %0d: frozen %0d/%0d pc %0d/%0d",
                 exp.vec_name,
                 u,
                 frozen_img[u/64][u%64],
                 exp.vec_frozen[u],
                 pc_img[u/64][u%64],
                 exp.vec_pc[u]
                 ));
            break;
          end
        end
      end

      // Node map, every id below 2N
      if (decode) begin
        for (int id = 0; id < 2 * n; id++) begin
          if (!node_set[id/16]) begin
            fail($sformatf("tag %0d node word %0d missing", exp.job.tag, id / 16));
            break;
          end
          if (int'(node_img[id/16][4*(id%16)+:4]) != int'(exp.node[id])) begin
            fail($sformatf(
                 "tag %0d op %0d A %0d E %0d L %0d id %0d: node %0d/%0d",
                 exp.job.tag,
                 exp.job.op,
                 exp.job.a_len,
                 exp.job.e_len,
                 1 << exp.job.ctx.list_log2,
                 id,
                 node_img[id/16][4*(id%16)+:4],
                 exp.node[id]
                 ));
            if (errors > 10) break;
          end
        end
      end

      // CRC columns of DEC_DCI
      if (exp.job.op == 4'hA) begin
        for (int k = 0; k <= exp.k_len; k++) begin
          if (!crc_set[k] || crc_img[k][23:0] != exp.crc_col[k][23:0]) begin
            fail($sformatf(
                 "tag %0d A %0d crc column %0d: %06h/%06h",
                 exp.job.tag,
                 exp.job.a_len,
                 k,
                 crc_img[k][23:0],
                 exp.crc_col[k][23:0]
                 ));
            break;
          end
        end
      end

      // Input interleaver of ENC_DCI, ENC_BCH and DEC_DCI
      if (exp.job.op inside {4'h1, 4'h2, 4'hA}) begin
        for (int k = 0; k < exp.k_len; k++) begin
          if (!ilv_set[k] || int'(ilv_img[k][7:0]) != exp.ilv[k]) begin
            fail($sformatf("tag %0d ilv %0d: %0d/%0d", exp.job.tag, k, ilv_img[k][7:0], exp.ilv[k]
                 ));
            break;
          end
        end
      end

      if (!decode) begin
        enc_buf = !enc_buf;
        enc_jobs++;
      end
      finish_job(exp);
    endfunction
  endclass

endpackage
