// =============================================================================
// tb_tmr_reg_pair.sv
// Voted and lone register against one reference
// =============================================================================

module tb_tmr_reg_pair #(
  parameter int unsigned      WIDTH       = 1,
  parameter bit               HAS_RESET   = 1'b1,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             en_i,
  input logic [WIDTH-1:0] d_i
);

  // ===========================================================================
  // Both builds
  // ===========================================================================
  logic [WIDTH-1:0] q_triple;
  logic [WIDTH-1:0] q_single;
  logic             upset_triple;
  logic             upset_single;

  mrn_tmr_reg #(
    .WIDTH      (WIDTH),
    .TRIPLE     (1'b1),
    .HAS_RESET  (HAS_RESET),
    .RESET_VALUE(RESET_VALUE)
  ) u_triple (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (en_i),
    .d_i    (d_i),
    .q_o    (q_triple),
    .upset_o(upset_triple)
  );

  mrn_tmr_reg #(
    .WIDTH      (WIDTH),
    .TRIPLE     (1'b0),
    .HAS_RESET  (HAS_RESET),
    .RESET_VALUE(RESET_VALUE)
  ) u_single (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (en_i),
    .d_i    (d_i),
    .q_o    (q_single),
    .upset_o(upset_single)
  );

  // ===========================================================================
  // Reference register
  // ===========================================================================
  // Without a functional reset a load in reset is kept, and a reset cycle
  // without one leaves the value undefined until the next load.
  logic [WIDTH-1:0] model_q;
  logic             known_q   = 1'b0;
  logic             started_q = 1'b0;
  logic             rst_last_n;
  logic             en_last;
  logic [WIDTH-1:0] d_last;

  int unsigned      errors;
  int unsigned      compares;
  int unsigned      kept_loads;
  int unsigned      reset_values;

  function automatic void check(string what, logic [WIDTH-1:0] seen, logic [WIDTH-1:0] expected);
    if (seen !== expected) begin
      $error("%m: %s is %0h, expected %0h", what, seen, expected);
      errors++;
    end
  endfunction

  // Each check reads the outputs of the cycle that this edge ends.
  always @(posedge clk_i) begin
    if (started_q) begin
      if (known_q) begin
        check("voted register", q_triple, model_q);
        check("lone register", q_single, model_q);
        compares++;
      end

      // first cycle after a reset
      if (!rst_last_n && rst_ni) begin
        if (HAS_RESET) begin
          check("voted register after reset", q_triple, RESET_VALUE);
          check("lone register after reset", q_single, RESET_VALUE);
          if (!en_last) reset_values++;
        end else if (en_last) begin
          check("voted register after a load in reset", q_triple, d_last);
          check("lone register after a load in reset", q_single, d_last);
          kept_loads++;
        end
      end

      if (upset_triple !== 1'b0 || upset_single !== 1'b0) begin
        $error("%m: upset flag set without an upset");
        errors++;
      end
    end

    if (HAS_RESET && !rst_ni) begin
      model_q <= RESET_VALUE;
    end else if (en_i) begin
      model_q <= d_i;
    end

    if (!rst_ni) begin
      known_q <= HAS_RESET || en_i;
    end else if (en_i) begin
      known_q <= 1'b1;
    end

    started_q  <= started_q || !rst_ni;
    rst_last_n <= rst_ni;
    en_last    <= en_i;
    d_last     <= d_i;
  end

endmodule
