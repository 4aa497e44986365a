// =============================================================================
// tb.sv
// Engine unit testbench top
// =============================================================================

module tb;

  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import eng_tb_pkg::*;

  logic clk_i;

  initial clk_i = 1'b0;
  always #5 clk_i = !clk_i;

  // ===========================================================================
  // Engine as wired in mrn_top
  // ===========================================================================
  eng_tb_if tb_if (.clk_i(clk_i));
  mrn_tbl_if tbl ();
  mrn_llr_if llr ();
  mrn_eng_if eng ();
  mrn_ctl_if ctl ();
  mrn_wr_if wr ();
  mrn_rpt_if rpt ();
  mrn_dec_op_if op ();
  mrn_dec_llr_if lane ();
  mrn_dec_bit_if bits ();

  mrn_sc #(
      .ENGINE(0)
  ) u_sc (
      .clk_i (clk_i),
      .rst_ni(tb_if.rst_ni),
      .tbl   (tbl),
      .llr   (llr),
      .eng   (eng),
      .ctl   (ctl),
      .op    (op),
      .lane  (lane),
      .bits  (bits)
  );

  mrn_list u_list (
      .clk_i (clk_i),
      .rst_ni(tb_if.rst_ni),
      .op    (op),
      .lane  (lane)
  );

  mrn_sel u_sel (
      .clk_i (clk_i),
      .rst_ni(tb_if.rst_ni),
      .op    (op),
      .bits  (bits),
      .wr    (wr),
      .rpt   (rpt)
  );

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    eng_test test;
    int      random_count;
    if (!$value$plusargs("jobs=%d", random_count)) random_count = 40;
    test = new(tb_if, tbl, llr, eng, ctl, wr, rpt);
    test.run(random_count);
  end

  initial begin
    #50ms;
    $error("time-out");
    $finish;
  end

endmodule
