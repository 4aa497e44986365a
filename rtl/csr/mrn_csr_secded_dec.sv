// =============================================================================
// mrn_csr_secded_dec.sv
// SECDED decoder and corrector for context words
// =============================================================================

module mrn_csr_secded_dec
  import mrn_pkg::*;
(
  input  logic [CTX_WORD_W-1:0] word_i,
  output logic [     CTX_W-1:0] data_o,
  output logic                  single_o,
  output logic                  double_o
);

  localparam int unsigned HAM_W = CTX_ECC_W - 1;

  // Hamming position of data bit j, as in the encoder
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

  logic [CTX_W-1:0] data;
  logic [HAM_W-1:0] stored;
  logic [HAM_W-1:0] syndrome;
  logic             parity_error;
  logic             syndrome_hit;
  logic [CTX_W-1:0] flip;

  assign data   = word_i[CTX_W-1:0];
  assign stored = word_i[CTX_W+:HAM_W];

  // syndrome
  always_comb begin
    syndrome = stored;
    for (int unsigned i = 0; i < HAM_W; i++) begin
      for (int unsigned j = 0; j < CTX_W; j++) begin
        if (((data_pos(j) >> i) & 1) != 0) syndrome[i] = syndrome[i] ^ data[j];
      end
    end
  end

  assign parity_error = ^word_i;

  // correction mask
  always_comb begin
    flip = '0;
    for (int unsigned j = 0; j < CTX_W; j++) begin
      flip[j] = parity_error && (syndrome == HAM_W'(data_pos(j)));
    end
  end

  // A syndrome that names neither a data bit nor a check bit comes from three
  // or more flipped bits, so it is reported as uncorrectable.
  always_comb begin
    syndrome_hit = (syndrome == '0) || ((syndrome & (syndrome - 1'b1)) == '0) || (|flip);
  end

  assign data_o   = data ^ flip;
  assign single_o = parity_error && syndrome_hit;
  assign double_o = (!parity_error && (syndrome != '0)) || (parity_error && !syndrome_hit);

endmodule
