// =============================================================================
// mrn_csr_ctx_prop.sv
// Context and generation properties against reference registers
// =============================================================================

// The checker follows the APB writes of shadow contexts, commits and error
// injection, and compares every capture and GEN read with its own copy. Each
// property is one clocked expression, so the proof and simulation read the
// same text.
module mrn_csr_ctx_prop
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,

  input logic                  psel_i,
  input logic                  penable_i,
  input logic                  pwrite_i,
  input logic [APB_ADDR_W-1:0] paddr_i,
  input logic [APB_DATA_W-1:0] pwdata_i,
  input logic [APB_DATA_W-1:0] prdata_o,
  input logic                  pready_o,

  input logic                  cap_valid,
  input logic [QID_W-1:0]      cap_queue,
  input ctx_t                  cap_ctx,
  input logic [GEN_W-1:0]      cap_gen,
  input logic                  cap_ecc_dbl,
  input logic [NUM_QUEUES-1:0] cmd_commit,
  input logic [NUM_QUEUES-1:0] scrub_fix,

  // stored state, for the invariants that close the proof
  input logic [CTX_W-1:0]      state_shadow [NUM_QUEUES],
  input logic [CTX_WORD_W-1:0] state_active [NUM_QUEUES],
  input logic [GEN_W-1:0]      state_gen    [NUM_QUEUES],
  input logic [CTX_WORD_W-1:0] state_inject
);

  localparam int unsigned NQ         = NUM_QUEUES;
  localparam logic [11:0] ADDR_INJ   = 12'h018;
  localparam logic [3:0]  REG_SHADOW = 4'h7;
  localparam logic [3:0]  REG_GEN    = 4'h9;
  localparam logic [3:0]  REG_CMD    = 4'hA;

  // ===========================================================================
  // Reference registers
  // ===========================================================================
  logic                  done;
  logic [CTX_WORD_W-1:0] cap_mask;
  logic                  queue_space;
  logic [3:0]            reg_queue;
  logic [3:0]            reg_word;
  logic                  queue_ok;
  logic                  write_shadow;
  logic                  write_commit;
  logic                  write_inject;
  logic                  read_gen;
  logic                  setup_seen_q;
  logic [APB_ADDR_W-1:2] setup_addr_q;
  logic [3:0]            read_queue;

  logic [CTX_W-1:0]      shadow_ref   [NQ];
  logic [CTX_W-1:0]      active_ref   [NQ];
  logic [GEN_W-1:0]      gen_ref      [NQ];
  logic [CTX_WORD_W-1:0] mask_ref     [NQ];
  logic [CTX_WORD_W-1:0] inject_ref;
  logic [CTX_W-1:0]      scrub_ref    [NQ];
  logic [1:0]            cap_mask_flips;
  logic                  pend_valid_q;
  logic [QID_W-1:0]      pend_queue_q;
  logic [CTX_W-1:0]      pend_ctx_q;
  logic [CTX_WORD_W-1:0] pend_mask_q;
  logic [1:0]            pend_flips;

  assign done         = rst_ni && psel_i && penable_i && pready_o;
  assign queue_space  = (paddr_i[11:10] == 2'b01);
  assign reg_queue    = paddr_i[9:6];
  assign reg_word     = paddr_i[5:2];
  assign queue_ok     = queue_space && (32'(reg_queue) < NQ);
  assign write_shadow = done && pwrite_i && queue_ok && (reg_word == REG_SHADOW);
  assign write_commit = done && pwrite_i && queue_ok && (reg_word == REG_CMD) && pwdata_i[0];
  assign write_inject = done && pwrite_i && (paddr_i[11:2] == ADDR_INJ[11:2]);
  assign read_queue   = setup_addr_q[9:6];
  assign read_gen     = done && !pwrite_i && setup_seen_q && (setup_addr_q[11:10] == 2'b01) &&
                        (32'(read_queue) < NQ) && (setup_addr_q[5:2] == REG_GEN);
  assign cap_mask_flips = ($countones(cap_mask) > 2) ? 2'd3 : 2'($countones(cap_mask));
  assign pend_flips     = ($countones(pend_mask_q) > 2) ? 2'd3 : 2'($countones(pend_mask_q));

  // A read takes the register addressed in its setup phase.
  always_ff @(posedge clk_i) begin
    if (psel_i && !penable_i) begin
      setup_seen_q <= 1'b1;
      setup_addr_q <= paddr_i[APB_ADDR_W-1:2];
    end else if (!rst_ni) begin
      setup_seen_q <= 1'b0;
    end
  end

  // A commit is held for one cycle (pend_*), in which it takes effect, and
  // the reference is written at the end of that cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inject_ref   <= '0;
      pend_valid_q <= 1'b0;
      pend_queue_q <= '0;
      pend_ctx_q   <= '0;
      pend_mask_q  <= '0;
      for (int q = 0; q < NQ; q++) begin
        shadow_ref[q] <= '0;
        active_ref[q] <= '0;
        gen_ref[q]    <= '0;
        mask_ref[q]   <= '0;
      end
    end else begin
      if (write_inject) inject_ref <= pwdata_i[CTX_WORD_W-1:0];
      if (write_shadow) shadow_ref[reg_queue[QID_W-1:0]] <= pwdata_i[CTX_W-1:0];
      if (write_commit) inject_ref <= '0;
      pend_valid_q <= write_commit;
      pend_queue_q <= reg_queue[QID_W-1:0];
      pend_ctx_q   <= shadow_ref[reg_queue[QID_W-1:0]];
      pend_mask_q  <= inject_ref;
      // A write-back stores the decoder's data with fresh check bits. With three
      // or more flipped bits that data can differ from the committed context.
      for (int q = 0; q < NQ; q++) begin
        if (scrub_fix[q]) begin
          active_ref[q] <= scrub_ref[q];
          mask_ref[q]   <= '0;
        end
      end
      if (pend_valid_q) begin
        active_ref[pend_queue_q] <= pend_ctx_q;
        gen_ref[pend_queue_q]    <= gen_ref[pend_queue_q] + 1'b1;
        mask_ref[pend_queue_q]   <= pend_mask_q;
      end
    end
  end

  // ===========================================================================
  // Values a capture must see
  // ===========================================================================
  // A capture sees the reference as it stands in the capture cycle, and a
  // commit that takes effect in that cycle. The result comes back two cycles
  // later.
  localparam int unsigned CAP_STAGES = 2;

  logic                  exp_valid_q [CAP_STAGES];
  logic [CTX_W-1:0]      exp_ctx_q   [CAP_STAGES];
  logic [GEN_W-1:0]      exp_gen_q   [CAP_STAGES];
  logic [1:0]            exp_flips_q [CAP_STAGES];
  logic [NQ-1:0]         commit_exp;
  logic                  cap_pend;
  logic                  exp_valid;
  logic [CTX_W-1:0]      exp_ctx;
  logic [GEN_W-1:0]      exp_gen;
  logic [1:0]            exp_flips;
  logic [GEN_W-1:0]      read_gen_ref;

  assign cap_mask = mask_ref[cap_queue];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < CAP_STAGES; k++) exp_valid_q[k] <= 1'b0;
    end else begin
      exp_valid_q[0] <= cap_valid;
      for (int k = 1; k < CAP_STAGES; k++) exp_valid_q[k] <= exp_valid_q[k-1];
    end
  end

  assign cap_pend   = pend_valid_q && (pend_queue_q == cap_queue);
  assign commit_exp = pend_valid_q ? NQ'(1) << pend_queue_q : '0;

  always_ff @(posedge clk_i) begin
    exp_ctx_q[0]   <= cap_pend ? pend_ctx_q : active_ref[cap_queue];
    exp_gen_q[0]   <= cap_pend ? gen_ref[cap_queue] + 1'b1 : gen_ref[cap_queue];
    exp_flips_q[0] <= cap_pend ? pend_flips : cap_mask_flips;
    for (int k = 1; k < CAP_STAGES; k++) begin
      exp_ctx_q[k]   <= exp_ctx_q[k-1];
      exp_gen_q[k]   <= exp_gen_q[k-1];
      exp_flips_q[k] <= exp_flips_q[k-1];
    end
  end

  assign exp_valid = exp_valid_q[CAP_STAGES-1];
  assign exp_ctx   = exp_ctx_q[CAP_STAGES-1];
  assign exp_gen   = exp_gen_q[CAP_STAGES-1];
  assign exp_flips = exp_flips_q[CAP_STAGES-1];

  assign read_gen_ref = gen_ref[read_queue[QID_W-1:0]];

  // ===========================================================================
  // Properties
  // ===========================================================================
  // SECDED fixes the outcome of one and two flipped bits only, so a word with
  // three or more (exp_flips 3) has no expected capture result.
  a_ctx_gen : assert property (@(posedge clk_i)
    !rst_ni || !exp_valid || (cap_gen == exp_gen));

  a_ctx_data : assert property (@(posedge clk_i)
    !rst_ni || !exp_valid || (exp_flips >= 2'd2) || (!cap_ecc_dbl && (cap_ctx == exp_ctx)));

  a_ctx_double : assert property (@(posedge clk_i)
    !rst_ni || !exp_valid || (exp_flips != 2'd2) || cap_ecc_dbl);

  a_ctx_gen_read : assert property (@(posedge clk_i)
    !rst_ni || !read_gen || (prdata_o[GEN_W-1:0] == read_gen_ref));

  // A commit is seen by the scheduler in the cycle after its access, when it
  // takes effect, and for no other queue.
  a_ctx_commit_pulse : assert property (@(posedge clk_i)
    !rst_ni || (cmd_commit == commit_exp));

  // ===========================================================================
  // Stored state
  // ===========================================================================
  for (genvar q = 0; q < NQ; q++) begin : g_state
    logic [CTX_WORD_W-1:0] code;
    logic [CTX_WORD_W-1:0] stored_ref;
    logic [CTX_W-1:0]      stored_data;
    logic [CTX_WORD_W-1:0] active_mask;
    logic [CTX_W-1:0]      shadow_now;
    logic [CTX_W-1:0]      shadow_held;
    logic [CTX_WORD_W-1:0] active_now;
    logic [GEN_W-1:0]      gen_now;
    logic [GEN_W-1:0]      gen_held;

    mrn_csr_secded_enc u_enc (
      .data_i(active_ref[q]),
      .word_o(code)
    );

    assign active_mask = mask_ref[q];
    assign stored_ref  = code ^ active_mask;

    // Past two flipped bits the decoder can miscorrect, and a write-back then
    // stores its data, so only there the reference follows the decoder.
    mrn_csr_secded_dec u_dec (
      .word_i  (stored_ref),
      .data_o  (stored_data),
      .single_o(),
      .double_o()
    );

    assign scrub_ref[q] = ($countones(active_mask) > 2) ? stored_data : active_ref[q];

    assign shadow_now  = state_shadow[q];
    assign shadow_held = shadow_ref[q];
    assign active_now  = state_active[q] ^ mask_ref[q];
    assign gen_now     = state_gen[q];
    assign gen_held    = gen_ref[q];

    a_ctx_shadow_state : assert property (@(posedge clk_i) !rst_ni || (shadow_now == shadow_held));

    a_ctx_active_state : assert property (@(posedge clk_i) !rst_ni || (active_now == code));

    a_ctx_gen_state : assert property (@(posedge clk_i) !rst_ni || (gen_now == gen_held));

    // The scrubber never writes back a clean word or one with two flipped
    // bits, and never in the cycle in which a commit of the queue takes effect.
    logic fix_now;
    logic commit_now;

    assign fix_now    = scrub_fix[q];
    assign commit_now = pend_valid_q && (pend_queue_q == QID_W'(q));

    a_ctx_scrub_single : assert property (@(posedge clk_i)
      !rst_ni || !fix_now || (($countones(active_mask) != 0) && ($countones(active_mask) != 2)));

    a_ctx_scrub_commit : assert property (@(posedge clk_i) !rst_ni || !fix_now || !commit_now);
  end

  a_ctx_inject_state : assert property (@(posedge clk_i) !rst_ni || (state_inject == inject_ref));

endmodule
