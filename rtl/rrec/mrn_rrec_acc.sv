// =============================================================================
// mrn_rrec_acc.sv
// Repetition accumulator in subblock order
// =============================================================================

module mrn_rrec_acc
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
#(
  parameter  int unsigned ACC_W  = 14,
  localparam int unsigned LANES  = LLR_PER_WORD,
  localparam int unsigned WORDS  = MAX_N / LANES,
  localparam int unsigned ADDR_W = $clog2(WORDS)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // accumulate, first pass overwrites
  input  logic                      in_valid_i,
  input  logic                      in_first_i,
  input  logic [ADDR_W-1:0]         in_addr_i,
  input  logic [LANES*LLR_CH_W-1:0] in_data_i,

  // readout, only while nothing accumulates
  input  logic                      rd_en_i,
  input  logic [ADDR_W-1:0]         rd_addr_i,
  output logic [LANES*ACC_W-1:0]    rd_data_o,

  output logic                      busy_o
);

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------
  logic                     ram_we;
  logic [ADDR_W-1:0]        ram_waddr;
  logic [LANES*ACC_W-1:0]   ram_wdata;
  logic                     ram_re;
  logic [ADDR_W-1:0]        ram_raddr;
  logic [LANES*ACC_W-1:0]   ram_rdata;

  assign ram_re    = (in_valid_i && !in_first_i) || rd_en_i;
  assign ram_raddr = in_valid_i ? in_addr_i : rd_addr_i;

  mrn_ram_1r1w #(
    .WIDTH (LANES * ACC_W),
    .DEPTH (WORDS)
  ) u_ram (
    .clk_i   (clk_i),
    .we_i    (ram_we),
    .waddr_i (ram_waddr),
    .wdata_i (ram_wdata),
    .wmask_i ('1),
    .re_i    (ram_re),
    .raddr_i (ram_raddr),
    .rdata_o (ram_rdata)
  );

  assign rd_data_o = ram_rdata;

  // ---------------------------------------------------------------------------
  // Pipeline: read, base, add, write
  // ---------------------------------------------------------------------------
  // The read word is registered before the add, because the macro's access
  // time leaves too little of the cycle for the adders. The three writes in
  // flight when the read was issued are forwarded into that register, the
  // youngest straight from the adders, so no wide select sits ahead of them.
  logic                      base_valid_q;
  logic                      base_first_q;
  logic [ADDR_W-1:0]         base_addr_q;
  logic [LANES*LLR_CH_W-1:0] base_data_q;

  logic                      add_valid_q;
  logic [ADDR_W-1:0]         add_addr_q;
  logic [LANES*LLR_CH_W-1:0] add_data_q;
  logic [LANES*ACC_W-1:0]    add_base_q;

  logic                      wr_valid_q;
  logic [ADDR_W-1:0]         wr_addr_q;
  logic [LANES*ACC_W-1:0]    wr_sum_q;

  logic                      old_valid_q;
  logic [ADDR_W-1:0]         old_addr_q;
  logic [LANES*ACC_W-1:0]    old_sum_q;

  logic [LANES*ACC_W-1:0]    base_read;
  logic [LANES*ACC_W-1:0]    sum;

  always_comb begin
    if (base_first_q) begin
      base_read = '0;
    end else if (add_valid_q && (add_addr_q == base_addr_q)) begin
      base_read = sum;
    end else if (wr_valid_q && (wr_addr_q == base_addr_q)) begin
      base_read = wr_sum_q;
    end else if (old_valid_q && (old_addr_q == base_addr_q)) begin
      base_read = old_sum_q;
    end else begin
      base_read = ram_rdata;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      sum[ACC_W*i+:ACC_W] = add_base_q[ACC_W*i+:ACC_W]
                            + {{(ACC_W - LLR_CH_W){add_data_q[LLR_CH_W*i+LLR_CH_W-1]}},
                               add_data_q[LLR_CH_W*i+:LLR_CH_W]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_valid_q <= 1'b0;
      add_valid_q  <= 1'b0;
      wr_valid_q   <= 1'b0;
      old_valid_q  <= 1'b0;
    end else begin
      base_valid_q <= in_valid_i;
      add_valid_q  <= base_valid_q;
      wr_valid_q   <= add_valid_q;
      old_valid_q  <= wr_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    base_first_q <= in_first_i;
    base_addr_q  <= in_addr_i;
    base_data_q  <= in_data_i;
    add_addr_q   <= base_addr_q;
    add_data_q   <= base_data_q;
    add_base_q   <= base_read;
    wr_addr_q    <= add_addr_q;
    wr_sum_q     <= sum;
    old_addr_q   <= wr_addr_q;
    old_sum_q    <= wr_sum_q;
  end

  assign ram_we    = wr_valid_q;
  assign ram_waddr = wr_addr_q;
  assign ram_wdata = wr_sum_q;

  assign busy_o = base_valid_q || add_valid_q || wr_valid_q;

endmodule
