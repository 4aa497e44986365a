// =============================================================================
// mrn_fifo_ram.sv
// Valid-ready FIFO stored in a RAM wrapper
// =============================================================================

module mrn_fifo_ram #(
  parameter int unsigned WIDTH = 128,
  parameter int unsigned DEPTH = 192,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,

  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o
);

  localparam int unsigned SKID = 2;

  // ===========================================================================
  // RAM side
  // ===========================================================================
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] stored_q;
  logic             push;
  logic             fetch;
  logic [WIDTH-1:0] ram_data;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready_o = (stored_q != CNT_W'(DEPTH));
  assign push       = in_valid_i && in_ready_o;

  // A word is fetched at the earliest one cycle after its write, so the read
  // and write ports never address the same word in one cycle.
  mrn_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (push),
    .waddr_i (wr_ptr_q),
    .wdata_i (in_data_i),
    .wmask_i ('1),
    .re_i    (fetch),
    .raddr_i (rd_ptr_q),
    .rdata_o (ram_data)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      stored_q <= '0;
    end else begin
      if (push)  wr_ptr_q <= next_ptr(wr_ptr_q);
      if (fetch) rd_ptr_q <= next_ptr(rd_ptr_q);
      stored_q <= stored_q + CNT_W'(push) - CNT_W'(fetch);
    end
  end

  // ===========================================================================
  // Output skid registers
  // ===========================================================================
  // Two registers behind the RAM's read latency keep one word a cycle
  // flowing while the reader also takes one a cycle.
  logic [WIDTH-1:0] skid_q [SKID];
  logic [1:0]       held_q;
  logic             landing_q;
  logic             pop;
  logic [1:0]       room;

  assign out_valid_o = (held_q != '0);
  assign out_data_o  = skid_q[0];
  assign pop         = out_valid_o && out_ready_i;

  // words held or on their way, after this cycle's pop
  assign room  = 2'(SKID) - held_q - 2'(landing_q) + 2'(pop);
  assign fetch = (stored_q != '0) && (room != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q    <= '0;
      landing_q <= 1'b0;
    end else begin
      held_q    <= held_q - 2'(pop) + 2'(landing_q);
      landing_q <= fetch;
    end
  end

  // The head shifts down on a pop, and the landing word fills the first free
  // register.
  always_ff @(posedge clk_i) begin
    if (pop) skid_q[0] <= skid_q[1];
    if (landing_q) begin
      if (held_q == 2'd0 || (held_q == 2'd1 && pop)) begin
        skid_q[0] <= ram_data;
      end else begin
        skid_q[1] <= ram_data;
      end
    end
  end

endmodule
