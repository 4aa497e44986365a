// =============================================================================
// mrn_fifo.sv
// Synchronous valid-ready FIFO in flip-flops
// =============================================================================

module mrn_fifo #(
  parameter int unsigned  WIDTH   = 8,
  parameter int unsigned  DEPTH   = 2,
  parameter int unsigned  RESET_W = 0,
  localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             flush_i,

  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,

  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o,

  output logic [CNT_W-1:0] count_o
);

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic             push;
  logic             pop;

  assign in_ready_o  = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop)  rd_ptr_q <= next_ptr(rd_ptr_q);
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  // The low RESET_W bits of each entry are cleared by reset. They hold fields
  // that steer control outputs, so that a netlist started from unknown values
  // never carries X from an entry not yet written into control logic.
  localparam int unsigned LOW_W      = (RESET_W < WIDTH) ? RESET_W : WIDTH;
  localparam int unsigned HIGH_W     = WIDTH - LOW_W;
  localparam bit          FULL_DEPTH = (DEPTH == (1 << PTR_W));

  // The head is selected by comparison where the depth is not a power of
  // two, so a pointer past the end reads zero rather than an undefined word.
  if (LOW_W > 0) begin : g_low
    logic [LOW_W-1:0] low_q [DEPTH];
    logic [LOW_W-1:0] low_head;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        for (int unsigned i = 0; i < DEPTH; i++) low_q[i] <= '0;
      end else if (push) begin
        low_q[wr_ptr_q] <= in_data_i[LOW_W-1:0];
      end
    end

    always_comb begin
      low_head = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (rd_ptr_q == PTR_W'(i)) low_head = low_q[i];
      end
    end

    assign out_data_o[LOW_W-1:0] = low_head;
  end

  if (HIGH_W > 0) begin : g_high
    logic [HIGH_W-1:0] high_q [DEPTH];
    logic [HIGH_W-1:0] high_head;

    always_ff @(posedge clk_i) begin
      if (push) high_q[wr_ptr_q] <= in_data_i[WIDTH-1:LOW_W];
    end

    if (FULL_DEPTH) begin : g_index
      assign high_head = high_q[rd_ptr_q];
    end else begin : g_decoded
      always_comb begin
        high_head = '0;
        for (int unsigned i = 0; i < DEPTH; i++) begin
          if (rd_ptr_q == PTR_W'(i)) high_head = high_q[i];
        end
      end
    end

    assign out_data_o[WIDTH-1:LOW_W] = high_head;
  end

endmodule
