// =============================================================================
// mrn_cpl_log.sv
// Eight-entry error log with three push ports
// =============================================================================

module mrn_cpl_log
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned DEPTH   = ERRLOG_DEPTH,
  parameter  int unsigned SOURCES = 3,
  localparam int unsigned PTR_W   = $clog2(DEPTH),
  localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  input logic       push_i [SOURCES],
  input err_entry_t entry_i[SOURCES],

  input logic pop_i,
  input logic clear_overflow_i,

  output logic                   valid_o,
  output err_entry_t             head_o,
  output logic       [CNT_W-1:0] count_o,
  output logic                   overflow_o,
  output logic                   added_o
);

  err_entry_t             mem_q      [  DEPTH];
  logic       [PTR_W-1:0] wr_ptr_q;
  logic       [PTR_W-1:0] rd_ptr_q;
  logic       [CNT_W-1:0] count_q;
  logic                   overflow_q;

  logic                   pop;
  logic       [CNT_W-1:0] room;
  logic       [CNT_W-1:0] taken;
  logic                   dropped;
  logic                   keep       [SOURCES];
  logic       [PTR_W-1:0] slot       [SOURCES];

  assign pop  = pop_i && (count_q != '0);
  assign room = CNT_W'(DEPTH) - count_q + CNT_W'(pop);

  // Sources take consecutive free slots in port order, the rest are dropped.
  always_comb begin
    taken   = '0;
    dropped = 1'b0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      keep[s] = push_i[s] && (taken < room);
      slot[s] = wr_ptr_q + PTR_W'(taken);
      if (keep[s]) taken = taken + 1'b1;
      if (push_i[s] && !keep[s]) dropped = 1'b1;
    end
  end

  // pointers and flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(taken);
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q <= count_q + taken - CNT_W'(pop);
      if (dropped) overflow_q <= 1'b1;
      else if (clear_overflow_i) overflow_q <= 1'b0;
    end
  end

  // entries, data only
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (keep[s]) mem_q[slot[s]] <= entry_i[s];
    end
  end

  assign valid_o    = (count_q != '0);
  assign head_o     = mem_q[rd_ptr_q];
  assign count_o    = count_q;
  assign overflow_o = overflow_q;

  always_comb begin
    added_o = 1'b0;
    for (int unsigned s = 0; s < SOURCES; s++) added_o = added_o || push_i[s];
  end

endmodule
