// =============================================================================
// mrn_dma_split.sv
// Splits one client request into AXI bursts
// =============================================================================

module mrn_dma_split
  import mrn_pkg::*;
#(
  parameter int unsigned BEATS_W = 11,
  parameter int unsigned MAX_LEN = MAX_BURST,
  localparam int unsigned WORD_W = AXI_ADDR_W - unsigned'($clog2(BEAT_BYTES)),
  localparam int unsigned LEN_W  = $clog2(MAX_BURST) + 1
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  input  logic               req_valid_i,
  output logic               req_ready_o,
  input  logic [WORD_W-1:0]  req_word_i,
  input  logic [BEATS_W-1:0] req_beats_i,

  output logic               burst_valid_o,
  output logic [WORD_W-1:0]  burst_word_o,
  output logic [LEN_W-1:0]   burst_len_o,
  output logic               burst_last_o,
  input  logic               burst_take_i
);

  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_W     = $clog2(PAGE_BEATS);

  logic                active_q;
  logic                fresh_q;
  logic [WORD_W-1:0]   word_q;
  logic [BEATS_W-1:0]  left_q;
  logic [LEN_W-1:0]    len_q;
  logic                last_q;
  logic [PAGE_W:0]     to_page;
  logic [LEN_W-1:0]    len_next;
  logic [PAGE_W:0]     offset_next_q;
  logic [BEATS_W-1:0]  left_next_q;
  logic [WORD_W-1:0]   page_next_q;
  logic [WORD_W-1:0]   word_next;

  assign req_ready_o   = !active_q;
  assign burst_valid_o = active_q && fresh_q;
  assign burst_word_o  = word_q;
  assign burst_len_o   = len_q;
  assign burst_last_o  = last_q;

  // next burst length, never past the 4 KB page
  assign to_page = (PAGE_W + 1)'(PAGE_BEATS) - {1'b0, word_q[PAGE_W-1:0]};

  always_comb begin
    len_next = LEN_W'(MAX_LEN);
    if (left_q < BEATS_W'(MAX_LEN)) len_next = LEN_W'(left_q);
    if (to_page < (PAGE_W + 1)'(len_next)) len_next = LEN_W'(to_page);
  end

  // A burst stays inside its page, so the next word only carries into the
  // page number when the burst ends on the page boundary. The sums are formed
  // when the length is chosen, to keep the adders off the take path.
  assign word_next = offset_next_q[PAGE_W] ? page_next_q
                                           : {word_q[WORD_W-1:PAGE_W], offset_next_q[PAGE_W-1:0]};

  // request and burst state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      fresh_q  <= 1'b0;
      word_q   <= '0;
      left_q   <= '0;
      len_q    <= '0;
      last_q   <= 1'b0;
    end else if (req_valid_i && req_ready_o) begin
      active_q <= 1'b1;
      fresh_q  <= 1'b0;
      word_q   <= req_word_i;
      left_q   <= req_beats_i;
    end else if (active_q && !fresh_q) begin
      fresh_q <= 1'b1;
      len_q   <= len_next;
      last_q  <= (left_q == BEATS_W'(len_next));
    end else if (burst_valid_o && burst_take_i) begin
      fresh_q  <= 1'b0;
      active_q <= !last_q;
      word_q   <= word_next;
      left_q   <= left_next_q;
    end
  end

  // next word and beats left, data only
  always_ff @(posedge clk_i) begin
    if (active_q && !fresh_q) begin
      offset_next_q <= {1'b0, word_q[PAGE_W-1:0]} + (PAGE_W + 1)'(len_next);
      left_next_q   <= left_q - BEATS_W'(len_next);
      page_next_q   <= {word_q[WORD_W-1:PAGE_W] + 1'b1, PAGE_W'(0)};
    end
  end

endmodule
