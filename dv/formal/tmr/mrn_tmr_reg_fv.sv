// =============================================================================
// mrn_tmr_reg_fv.sv
// Proof harness of the triplicated register
// =============================================================================

module mrn_tmr_reg_fv #(
  parameter int unsigned      WIDTH       = 4,
  parameter bit               HAS_RESET   = 1'b1,
  parameter logic [WIDTH-1:0] RESET_VALUE = WIDTH'(32'h5)
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             en_i,
  input logic [WIDTH-1:0] d_i,

  input logic [2:0][WIDTH-1:0] flip_i
);

  logic [WIDTH-1:0] q;
  logic             upset;

  mrn_tmr_reg #(
    .WIDTH      (WIDTH),
    .TRIPLE     (1'b1),
    .HAS_RESET  (HAS_RESET),
    .RESET_VALUE(RESET_VALUE)
  ) u_reg (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (en_i),
    .d_i    (d_i),
    .q_o    (q),
    .upset_o(upset)
  );

  // ===========================================================================
  // Copies and upsets
  // ===========================================================================
  logic [2:0][WIDTH-1:0] copy;
  logic [2:0][WIDTH-1:0] flip_last;
  logic [2:0]            flipped;
  logic [2:0]            flipped_last;

  for (genvar c = 0; c < 3; c++) begin : g_copy
    assign copy[c]    = u_reg.g_triple.copy[c];
    assign u_reg.g_triple.g_copy[c].u_copy.flip = flip_i[c];
    assign flipped[c] = (flip_i[c] != '0);
  end

  always_ff @(posedge clk_i) begin
    flip_last    <= flip_i;
    flipped_last <= flipped;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Any number of bits of one copy may flip in a cycle, but never bits of two
  // copies, and nothing flips while reset is asserted.
  assume property (@(posedge clk_i) (flipped & (flipped - 3'd1)) == '0);
  assume property (@(posedge clk_i) rst_ni || (flipped == '0));

  // ===========================================================================
  // Reference register
  // ===========================================================================
  // A register without a functional reset takes an enabled load in reset, and
  // its value is undefined after a reset cycle without one, so it is compared
  // only from a load on.
  logic [WIDTH-1:0] model_q;
  logic             known_q;

  always_ff @(posedge clk_i) begin
    if (HAS_RESET && !rst_ni) begin
      model_q <= RESET_VALUE;
    end else if (en_i) begin
      model_q <= d_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      known_q <= HAS_RESET || en_i;
    end else if (en_i) begin
      known_q <= 1'b1;
    end
  end

  logic [WIDTH-1:0] q_last;
  logic             held_last;
  logic             reset_load_last;
  logic [WIDTH-1:0] reset_data_last;
  logic [WIDTH-1:0] reset_value_last;

  // A load in a reset cycle is kept without a functional reset and loses to
  // the reset value with one, as in the lone register.
  always_ff @(posedge clk_i) begin
    q_last           <= q;
    held_last        <= started_q && rst_ni && !en_i;
    reset_load_last  <= !rst_ni && en_i;
    reset_data_last  <= d_i;
    reset_value_last <= HAS_RESET ? RESET_VALUE : d_i;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_value : assert property (@(posedge clk_i) !started_q || !known_q || (q == model_q));

  a_hold : assert property (@(posedge clk_i) !started_q || !held_last || (q == q_last));

  a_reset_load : assert property (@(posedge clk_i)
    !started_q || !reset_load_last || (q == reset_value_last));

  for (genvar c = 0; c < 3; c++) begin : g_check
    // Only the upset copy differs, by exactly the bits flipped one edge ago.
    a_copy : assert property (@(posedge clk_i) !started_q || (copy[c] == (q ^ flip_last[c])));
  end

  a_agree : assert property (@(posedge clk_i)
    !started_q || (flipped_last != '0) || ((copy[0] == copy[1]) && (copy[1] == copy[2])));

  a_upset_differ : assert property (@(posedge clk_i)
    !started_q || (upset == ((copy[0] != copy[1]) || (copy[1] != copy[2]))));

  a_upset_flip : assert property (@(posedge clk_i) !started_q || (upset == (flipped_last != '0)));

  // ===========================================================================
  // Reachability
  // ===========================================================================
  c_upset_held : cover property (@(posedge clk_i) started_q && rst_ni && upset && !en_i);

  c_upset_write : cover property (@(posedge clk_i) started_q && rst_ni && upset && en_i);

  c_upset_reset : cover property (@(posedge clk_i) started_q && !rst_ni && upset);

  c_reset_load : cover property (@(posedge clk_i)
    started_q && rst_ni && reset_load_last && (reset_data_last != RESET_VALUE));

  c_upset_chain : cover property (@(posedge clk_i)
    started_q && (flipped_last != '0) && (flipped != '0) && (flipped != flipped_last));

  c_upset_all_bits : cover property (@(posedge clk_i) started_q && (flip_last[1] == '1));

endmodule
