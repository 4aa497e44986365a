// =============================================================================
// mrn_cpl_stat.sv
// Statistics counters and their read port
// =============================================================================

module mrn_cpl_stat
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned BURST_W  = 5,
  localparam int unsigned STATUSES = 5
) (
  input logic clk_i,
  input logic rst_ni,

  // completed records, one burst of one queue a cycle
  input logic               cpl_valid_i,
  input logic [  QID_W-1:0] cpl_queue_i,
  input logic [BURST_W-1:0] cpl_count_i[STATUSES],

  // other events
  input logic [NUM_ENGINES-1:0] eng_report_i,
  input logic [    CYCLE_W-1:0] eng_cycles_i [NUM_ENGINES],
  input logic                   axi_rd_err_i,
  input logic                   axi_wr_err_i,
  input logic                   axi_cpl_err_i,
  input logic                   upset_i,

  // register access
  input  logic [ 3:0] clear_i,
  input  logic        rd_i,
  input  logic [ 9:0] addr_i,
  output logic [31:0] rdata_o
);

  // verilog_format: off
  localparam int unsigned CNT_W       = 32;
  localparam int unsigned BUSY_W      = 48;
  localparam int unsigned BUSY_HI_W   = BUSY_W - CNT_W;
  localparam int unsigned HALF_W      = CNT_W / 2;
  localparam int unsigned AXI_CLASSES = 3;
  localparam int unsigned CLR_CPL     = 0;
  localparam int unsigned CLR_BUSY    = 1;
  localparam int unsigned CLR_AXI     = 2;
  localparam int unsigned CLR_UPSET   = 3;
  localparam logic [7:0]  W_AXI_RD    = 8'h10;
  localparam logic [7:0]  W_AXI_WR    = 8'h11;
  localparam logic [7:0]  W_AXI_CPL   = 8'h12;
  localparam logic [7:0]  W_UPSET     = 8'h13;
  // verilog_format: on

  // The upper half is selected between itself and its increment by the
  // lower half's carry, so no carry runs through all 32 bits in a cycle.
  function automatic logic [CNT_W-1:0] sat_add(logic [CNT_W-1:0] base, logic [BURST_W-1:0] step);
    logic [HALF_W:0] low;
    logic [HALF_W:0] high_inc;
    low      = {1'b0, base[HALF_W-1:0]} + (HALF_W + 1)'(step);
    high_inc = {1'b0, base[CNT_W-1:HALF_W]} + 1'b1;
    if (!low[HALF_W]) return {base[CNT_W-1:HALF_W], low[HALF_W-1:0]};
    if (high_inc[HALF_W]) return '1;
    return {high_inc[HALF_W-1:0], low[HALF_W-1:0]};
  endfunction

  // ===========================================================================
  // Completions per queue and status
  // ===========================================================================
  // one saturating adder a counter
  logic [CNT_W-1:0] cpl_bank_q[NUM_QUEUES][STATUSES];

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic hit;

    assign hit = cpl_valid_i && (cpl_queue_i == QID_W'(unsigned'(q)));

    for (genvar s = 0; s < STATUSES; s++) begin : g_status
      logic [CNT_W-1:0] count_q;
      logic [CNT_W-1:0] kept;
      logic [CNT_W-1:0] fresh;

      // The clear arrives late from the APB decode, so it only selects
      // between sums formed without it.
      assign kept  = hit ? sat_add(count_q, cpl_count_i[s]) : count_q;
      assign fresh = hit ? CNT_W'(cpl_count_i[s]) : '0;

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else begin
          count_q <= clear_i[CLR_CPL] ? fresh : kept;
        end
      end

      assign cpl_bank_q[q][s] = count_q;
    end
  end

  // ===========================================================================
  // Engine busy cycles
  // ===========================================================================
  // A job's cycles are added when its engine reports it, so the count equals
  // the sum of word 2 of the records of the jobs that the engine reported,
  // with or without a payload.
  //
  // The report is registered, and the counter is kept as two 24-bit parts
  // added in consecutive cycles with the lower part's carry registered
  // between them, because synthesis builds the adders as ripple chains. A
  // read takes the upper part with the lower part of one cycle earlier, which
  // is one consistent count that lags the reports by up to three cycles. A
  // report is internal and its record is written far later, so the lag is
  // not seen at the ports. The clear drops the registered report of its
  // cycle and passes down with the parts, so a read two cycles after it
  // shows 0 and a report in its cycle is kept.
  localparam int unsigned PART_W = BUSY_W / 2;
  localparam int unsigned STEP_HI_W = CYCLE_W - PART_W;

  logic [   BUSY_W-1:0] busy_q   [NUM_ENGINES];
  logic [BUSY_HI_W-1:0] busy_hi_q[NUM_ENGINES];

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    logic [  CYCLE_W-1:0] step_q;
    logic [   PART_W-1:0] lower_q;
    logic [   PART_W-1:0] lower_prev_q;
    logic                 carry_q;
    logic [STEP_HI_W-1:0] step_hi_q;
    logic                 clear_q;
    logic [   PART_W-1:0] upper_q;
    logic                 full_q;
    logic [     PART_W:0] lower_sum;
    logic [     PART_W:0] upper_sum;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) step_q <= '0;
      else step_q <= eng_report_i[e] ? eng_cycles_i[e] : '0;
    end

    // lower part
    assign lower_sum = {1'b0, lower_q} + (PART_W + 1)'(step_q[PART_W-1:0]);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        lower_q      <= '0;
        lower_prev_q <= '0;
        carry_q      <= 1'b0;
        step_hi_q    <= '0;
        clear_q      <= 1'b0;
      end else begin
        lower_prev_q <= lower_q;
        clear_q      <= clear_i[CLR_BUSY];
        if (clear_i[CLR_BUSY]) begin
          lower_q   <= '0;
          carry_q   <= 1'b0;
          step_hi_q <= '0;
        end else begin
          lower_q   <= lower_sum[PART_W-1:0];
          carry_q   <= lower_sum[PART_W];
          step_hi_q <= step_q[CYCLE_W-1:PART_W];
        end
      end
    end

    // upper part, stopped at the maximum
    assign upper_sum = {1'b0, upper_q} + (PART_W + 1)'(step_hi_q) + (PART_W + 1)'(carry_q);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        upper_q <= '0;
        full_q  <= 1'b0;
      end else if (clear_q) begin
        upper_q <= '0;
        full_q  <= 1'b0;
      end else if (upper_sum[PART_W]) begin
        full_q <= 1'b1;
      end else begin
        upper_q <= upper_sum[PART_W-1:0];
      end
    end

    assign busy_q[e] = full_q ? '1 : {upper_q, lower_prev_q};

    // high word snapshot on a low word read
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        busy_hi_q[e] <= '0;
      end else if (rd_i && addr_i[9:8] == 2'b11 && addr_i[7:0] == 8'(unsigned'(2 * e))) begin
        busy_hi_q[e] <= busy_q[e][BUSY_W-1:CNT_W];
      end
    end
  end

  // ===========================================================================
  // AXI error responses
  // ===========================================================================
  logic [      CNT_W-1:0] axi_q     [AXI_CLASSES];
  logic [AXI_CLASSES-1:0] axi_event;

  assign axi_event = {axi_cpl_err_i, axi_wr_err_i, axi_rd_err_i};

  for (genvar c = 0; c < AXI_CLASSES; c++) begin : g_axi
    logic [CNT_W-1:0] kept;

    assign kept = sat_add(axi_q[c], BURST_W'(axi_event[c]));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) axi_q[c] <= '0;
      else axi_q[c] <= clear_i[CLR_AXI] ? CNT_W'(axi_event[c]) : kept;
    end
  end

  // ===========================================================================
  // Upsets of triplicated registers
  // ===========================================================================
  logic [CNT_W-1:0] upset_q;
  logic [CNT_W-1:0] upset_kept;

  assign upset_kept = sat_add(upset_q, BURST_W'(upset_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) upset_q <= '0;
    else upset_q <= clear_i[CLR_UPSET] ? CNT_W'(upset_i) : upset_kept;
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  // Word address bits [9:8] select the block: 2'b10 completions (0x800),
  // 2'b11 busy and AXI counters (0xC00).
  logic [ 2:0] read_status;
  logic [ 7:0] read_word;
  logic [31:0] read_value;

  assign read_status = addr_i[2:0];
  assign read_word   = addr_i[7:0];

  always_comb begin
    read_value = '0;
    if (addr_i[9:8] == 2'b10) begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        for (int unsigned s = 0; s < STATUSES; s++) begin
          if (addr_i[7:3] == 5'(q) && read_status == 3'(s)) read_value = cpl_bank_q[q][s];
        end
      end
    end else if (addr_i[9:8] == 2'b11) begin
      for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
        if (read_word == 8'(2 * e)) read_value = busy_q[e][CNT_W-1:0];
        if (read_word == 8'(2 * e + 1)) read_value = 32'(busy_hi_q[e]);
      end
      if (read_word == W_AXI_RD) read_value = axi_q[0];
      if (read_word == W_AXI_WR) read_value = axi_q[1];
      if (read_word == W_AXI_CPL) read_value = axi_q[2];
      if (read_word == W_UPSET) read_value = upset_q;
    end
  end

  // Read data is loaded by every statistics read before the register block
  // takes it, so it has no reset, which keeps the reset port out of the
  // read multiplexer.
  always_ff @(posedge clk_i) begin
    if (rd_i) rdata_o <= read_value;
  end

endmodule
