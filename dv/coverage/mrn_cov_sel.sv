// =============================================================================
// mrn_cov_sel.sv
// Tied survivors at the end of a decode
// =============================================================================

module mrn_cov_sel
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic                             op_valid,
  input dop_e                             op_kind,
  input logic [MAX_L-1:0]                 live,
  input logic [MAX_L-1:0][METRIC_W-1:0]   metric,
  input logic                             rpt_valid,
  input logic                             rpt_ready,
  input status_e                          rpt_status
);

  logic tie;
  logic tie_q;

  // two live paths share the smallest metric
  always_comb begin
    logic [METRIC_W-1:0] best;
    int                  count;
    best  = '1;
    count = 0;
    for (int l = 0; l < MAX_L; l++)
      if (live[l] && metric[l] < best) best = metric[l];
    for (int l = 0; l < MAX_L; l++)
      if (live[l] && metric[l] == best) count++;
    tie = count > 1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) tie_q <= 1'b0;
    else if (rpt_valid && rpt_ready) tie_q <= 1'b0;
    else if (op_valid && op_kind == DOP_END) tie_q <= tie;
  end

  int unsigned tie_hits;

  always_ff @(posedge clk_i)
    if (rst_ni && rpt_valid && rpt_ready && rpt_status == ST_OK && tie_q) tie_hits <= tie_hits + 1;

  final $display("COVER tie_pass %0d", tie_hits);

  mrn_cov_tie_pass_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  rpt_valid && rpt_ready && rpt_status == ST_OK && tie_q);

endmodule
