// =============================================================================
// mrn_tmr_reg.sv
// Register held in one or three voted copies
// =============================================================================

module mrn_tmr_reg #(
  parameter int unsigned      WIDTH       = 1,
  parameter bit               TRIPLE      = mrn_cfg_pkg::TRIPLE_STATE,
  parameter bit               HAS_RESET   = 1'b1,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             en_i,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o,
  output logic             upset_o
);

  logic [WIDTH-1:0] next;

  // a held register reloads the voted value, which repairs an upset copy
  assign next = en_i ? d_i : q_o;

  if (TRIPLE) begin : g_triple
    logic [WIDTH-1:0] copy [3];
    logic [WIDTH-1:0] copy_next;

    // The copies of a register without a functional reset take RESET_VALUE in
    // reset all the same, so that their compare is known from reset on. An
    // enabled load still wins, as it does in the lone register.
    if (HAS_RESET) begin : g_reset
      assign copy_next = next;
    end else begin : g_no_reset
      assign copy_next = (rst_ni || en_i) ? next : RESET_VALUE;
    end

    for (genvar c = 0; c < 3; c++) begin : g_copy
      mrn_tmr_copy #(
        .WIDTH       (WIDTH),
        .HAS_RESET   (HAS_RESET),
        .RESET_VALUE (RESET_VALUE)
      ) u_copy (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (copy_next),
        .q_o   (copy[c])
      );
    end

    // majority vote
    assign q_o     = (copy[0] & copy[1]) | (copy[0] & copy[2]) | (copy[1] & copy[2]);
    assign upset_o = |((copy[0] ^ copy[1]) | (copy[0] ^ copy[2]));

  end else begin : g_single
    // A lone register is not marked keep, so synthesis may still merge it
    // with a twin as it would a plain register.
    if (HAS_RESET) begin : g_reset
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          q_o <= RESET_VALUE;
        end else begin
          q_o <= next;
        end
      end
    end else begin : g_no_reset
      logic unused_reset;

      always_ff @(posedge clk_i) begin
        q_o <= next;
      end

      assign unused_reset = rst_ni;
    end

    assign upset_o = 1'b0;
  end

endmodule
