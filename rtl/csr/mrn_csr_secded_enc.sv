// =============================================================================
// mrn_csr_secded_enc.sv
// SECDED encoder for 16-bit context words
// =============================================================================

// Check bits [4:0] are the Hamming parities of the data bits placed at the
// non-power-of-two positions 3 to 21. Check bit 5 is the parity over the
// whole word, which extends the code to double-error detection.
module mrn_csr_secded_enc
  import mrn_pkg::*;
(
  input  logic [     CTX_W-1:0] data_i,
  output logic [CTX_WORD_W-1:0] word_o
);

  localparam int unsigned HAM_W = CTX_ECC_W - 1;

  // Hamming position of data bit j
  function automatic int unsigned data_pos(int unsigned j);
    int unsigned pos;
    int unsigned count;
    pos   = 0;
    count = 0;
    for (int unsigned p = 3; p < 32; p++) begin
      if ((p & (p - 1)) != 0) begin
        if (count == j && pos == 0) pos = p;
        count++;
      end
    end
    return pos;
  endfunction

  logic [HAM_W-1:0] hamming;

  always_comb begin
    hamming = '0;
    for (int unsigned i = 0; i < HAM_W; i++) begin
      for (int unsigned j = 0; j < CTX_W; j++) begin
        if (((data_pos(j) >> i) & 1) != 0) hamming[i] = hamming[i] ^ data_i[j];
      end
    end
  end

  assign word_o = {(^data_i) ^ (^hamming), hamming, data_i};

endmodule
