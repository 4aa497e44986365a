// =============================================================================
// tb_tmr_ram_pair.sv
// Voted and lone flip-flop array against one reference
// =============================================================================

module tb_tmr_ram_pair #(
  parameter int unsigned  WIDTH  = 4,
  parameter int unsigned  DEPTH  = 3,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              we_i,
  input logic [ADDR_W-1:0] waddr_i,
  input logic [WIDTH-1:0]  wdata_i,
  input logic [WIDTH-1:0]  wmask_i,
  input logic              re_i,
  input logic [ADDR_W-1:0] raddr_i
);

  // ===========================================================================
  // Both builds
  // ===========================================================================
  logic [WIDTH-1:0] rdata_triple;
  logic [WIDTH-1:0] rdata_single;
  logic             upset_triple;
  logic             upset_single;

  mrn_tmr_ram #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .TRIPLE(1'b1)
  ) u_triple (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .wdata_i(wdata_i),
    .wmask_i(wmask_i),
    .re_i   (re_i),
    .raddr_i(raddr_i),
    .rdata_o(rdata_triple),
    .upset_o(upset_triple)
  );

  mrn_tmr_ram #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .TRIPLE(1'b0)
  ) u_single (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .wdata_i(wdata_i),
    .wmask_i(wmask_i),
    .re_i   (re_i),
    .raddr_i(raddr_i),
    .rdata_o(rdata_single),
    .upset_o(upset_single)
  );

  // ===========================================================================
  // Reference array
  // ===========================================================================
  // A bit is known once written, in reset or after it. A reset cycle without
  // a write to its word leaves it undefined. An address past the end writes
  // nothing and reads zero.
  logic [WIDTH-1:0] model_word  [DEPTH];
  logic [WIDTH-1:0] model_known [DEPTH] = '{default: '0};
  logic [DEPTH-1:0] from_reset = '0;
  logic [WIDTH-1:0] model_rdata;
  logic [WIDTH-1:0] rdata_known = '0;
  logic             rdata_from_reset = 1'b0;
  logic             started_q = 1'b0;
  logic [WIDTH-1:0] read_word;
  logic [WIDTH-1:0] read_known;
  logic             read_from_reset;

  int unsigned      errors;
  int unsigned      compares;
  int unsigned      reset_reads;

  always_comb begin
    read_word       = '0;
    read_known      = '1;
    read_from_reset = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (32'(raddr_i) == i) begin
        read_word       = model_word[i];
        read_known      = model_known[i];
        read_from_reset = from_reset[i];
      end
    end
  end

  always @(posedge clk_i) begin
    if (started_q) begin
      if (((rdata_triple ^ model_rdata) & rdata_known) !== '0) begin
        $error("%m: voted read data %0h, expected %0h in bits %0h", rdata_triple, model_rdata,
               rdata_known);
        errors++;
      end
      if (((rdata_single ^ model_rdata) & rdata_known) !== '0) begin
        $error("%m: lone read data %0h, expected %0h in bits %0h", rdata_single, model_rdata,
               rdata_known);
        errors++;
      end
      if (rdata_known == '1) compares++;
      if (rdata_from_reset && rdata_known == '1) reset_reads++;
      if (upset_triple !== 1'b0 || upset_single !== 1'b0) begin
        $error("%m: upset flag set without an upset");
        errors++;
      end
    end

    // A word counts as written in reset while its last full write was in a
    // reset cycle.
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (we_i && (32'(waddr_i) == i)) begin
        model_word[i]  <= (model_word[i] & ~wmask_i) | (wdata_i & wmask_i);
        model_known[i] <= model_known[i] | wmask_i;
        from_reset[i]  <= !rst_ni && (wmask_i == '1);
      end else if (!rst_ni) begin
        model_known[i] <= '0;
        from_reset[i]  <= 1'b0;
      end
    end

    if (re_i) begin
      model_rdata      <= read_word;
      rdata_known      <= read_known;
      rdata_from_reset <= read_from_reset;
    end else if (!rst_ni) begin
      rdata_known      <= '0;
      rdata_from_reset <= 1'b0;
    end

    started_q <= started_q || !rst_ni;
  end

endmodule
