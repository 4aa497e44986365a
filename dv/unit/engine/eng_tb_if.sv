// =============================================================================
// eng_tb_if.sv
// Clock and reset seen by the engine testbench classes
// =============================================================================

interface eng_tb_if (
    input logic clk_i
);
  logic rst_ni;
endinterface
