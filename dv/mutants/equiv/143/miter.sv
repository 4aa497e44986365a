// =============================================================================
// miter.sv
// mrn_dma_realign against its mutated copy
// =============================================================================

module miter
  import mrn_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  info_valid_i,
  input  logic [3:0]            info_offset_i,
  input  logic [15:0]           info_len_i,
  input  logic                  info_fits_i,
  input  logic                  info_final_i,
  input  logic                  in_valid_i,
  input  logic [AXI_DATA_W-1:0] in_data_i,
  input  logic                  in_err_i,
  input  logic                  dat_ready_i
);

  // ===========================================================================
  // Both copies
  // ===========================================================================
  logic                  info_pop  [2];
  logic                  in_pop    [2];
  logic                  dat_valid [2];
  logic [AXI_DATA_W-1:0] dat_data  [2];
  logic [4:0]            dat_bytes [2];
  logic                  dat_last  [2];
  logic                  dat_err   [2];

  mrn_dma_realign u_gold (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .info_valid_i  (info_valid_i),
    .info_offset_i (info_offset_i),
    .info_len_i    (info_len_i),
    .info_fits_i   (info_fits_i),
    .info_final_i  (info_final_i),
    .info_pop_o    (info_pop[0]),
    .in_valid_i    (in_valid_i),
    .in_data_i     (in_data_i),
    .in_err_i      (in_err_i),
    .in_pop_o      (in_pop[0]),
    .dat_valid_o   (dat_valid[0]),
    .dat_ready_i   (dat_ready_i),
    .dat_data_o    (dat_data[0]),
    .dat_bytes_o   (dat_bytes[0]),
    .dat_last_o    (dat_last[0]),
    .dat_err_o     (dat_err[0])
  );

  mrn_dma_realign_mut u_mut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .info_valid_i  (info_valid_i),
    .info_offset_i (info_offset_i),
    .info_len_i    (info_len_i),
    .info_fits_i   (info_fits_i),
    .info_final_i  (info_final_i),
    .info_pop_o    (info_pop[1]),
    .in_valid_i    (in_valid_i),
    .in_data_i     (in_data_i),
    .in_err_i      (in_err_i),
    .in_pop_o      (in_pop[1]),
    .dat_valid_o   (dat_valid[1]),
    .dat_ready_i   (dat_ready_i),
    .dat_data_o    (dat_data[1]),
    .dat_bytes_o   (dat_bytes[1]),
    .dat_last_o    (dat_last[1]),
    .dat_err_o     (dat_err[1])
  );

  // ===========================================================================
  // Start from reset
  // ===========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // ===========================================================================
  // Every output equal
  // ===========================================================================
  always_comb begin
    if (!init_q) begin
      assert (info_pop[0] == info_pop[1]);
      assert (in_pop[0] == in_pop[1]);
      assert (dat_valid[0] == dat_valid[1]);
      assert (dat_data[0] == dat_data[1]);
      assert (dat_bytes[0] == dat_bytes[1]);
      assert (dat_last[0] == dat_last[1]);
      assert (dat_err[0] == dat_err[1]);
    end
  end

  // ===========================================================================
  // Register correspondence
  // ===========================================================================
  // Every register is equal in both copies, except that fits_q may differ
  // while the request register is idle, where it is not read. These
  // assertions make the outputs' equality inductive.
  always_comb begin
    if (!init_q) begin
      assert (u_gold.busy_q == u_mut.busy_q);
      assert (u_gold.rem_q == u_mut.rem_q);
      assert (u_gold.offset_q == u_mut.offset_q);
      assert (u_gold.final_q == u_mut.final_q);
      assert (u_gold.held_q == u_mut.held_q);
      assert (u_gold.hold_q == u_mut.hold_q);
      assert (u_gold.hold_err_q == u_mut.hold_err_q);
      assert (u_gold.out_valid_q == u_mut.out_valid_q);
      assert (u_gold.out_data_q == u_mut.out_data_q);
      assert (u_gold.out_bytes_q == u_mut.out_bytes_q);
      assert (u_gold.out_last_q == u_mut.out_last_q);
      assert (u_gold.out_err_q == u_mut.out_err_q);
      assert ((u_gold.fits_q == u_mut.fits_q) || !u_gold.busy_q);
    end
  end

endmodule
