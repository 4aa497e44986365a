// =============================================================================
// mrn_dma_realign.sv
// Packs read beats into a client byte stream
// =============================================================================

module mrn_dma_realign
  import mrn_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // request at the head of the client's queue
  input  logic                  info_valid_i,
  input  logic [3:0]            info_offset_i,
  input  logic [15:0]           info_len_i,
  input  logic                  info_fits_i,
  input  logic                  info_final_i,
  output logic                  info_pop_o,

  // AXI words from the client's buffer
  input  logic                  in_valid_i,
  input  logic [AXI_DATA_W-1:0] in_data_i,
  input  logic                  in_err_i,
  output logic                  in_pop_o,

  // client data channel
  output logic                  dat_valid_o,
  input  logic                  dat_ready_i,
  output logic [AXI_DATA_W-1:0] dat_data_o,
  output logic [4:0]            dat_bytes_o,
  output logic                  dat_last_o,
  output logic                  dat_err_o
);

  localparam int unsigned PAIR_W = 2 * AXI_DATA_W;

  logic                  busy_q;
  logic [15:0]           rem_q;
  logic [3:0]            offset_q;
  logic                  fits_q;
  logic                  final_q;
  logic                  held_q;
  logic [AXI_DATA_W-1:0] hold_q;
  logic                  hold_err_q;

  logic                  out_valid_q;
  logic [AXI_DATA_W-1:0] out_data_q;
  logic [4:0]            out_bytes_q;
  logic                  out_last_q;
  logic                  out_err_q;

  logic                  active;
  logic [15:0]           rem;
  logic [3:0]            offset;
  logic                  fits;
  logic                  final_beat;
  logic                  next_fits;
  logic                  next_final;
  logic                  out_free;
  logic                  emit;
  logic                  take_in;
  logic                  hold_in;
  logic [PAIR_W-1:0]     pair;
  logic [AXI_DATA_W-1:0] shifted;
  logic                  emit_err;

  assign dat_valid_o = out_valid_q;
  assign dat_data_o  = out_data_q;
  assign dat_bytes_o = out_bytes_q;
  assign dat_last_o  = out_last_q;
  assign dat_err_o   = out_err_q;

  // Take the request straight from the queue head when idle, so the first
  // word of a request is packed in the cycle after it is buffered.
  assign active = busy_q || info_valid_i;
  assign rem    = busy_q ? rem_q : info_len_i;
  assign offset = busy_q ? offset_q : info_offset_i;

  // The two length compares come from registers, those of a new request
  // from its queue entry, to keep the adder off the path from the step
  // decision to the queue pointers. The ones for the next word are formed
  // beside the step.
  assign fits       = busy_q ? fits_q : info_fits_i;
  assign final_beat = busy_q ? final_q : info_final_i;
  assign next_fits  = ({1'b0, rem} + {13'd0, offset}) <= 17'd32;
  assign next_final = (rem <= 16'd32);
  assign out_free   = !out_valid_q || dat_ready_i;

  // step decision
  always_comb begin
    emit     = 1'b0;
    take_in  = 1'b0;
    hold_in  = 1'b0;
    pair     = {{AXI_DATA_W{1'b0}}, in_data_i};
    emit_err = in_err_i;
    if (active) begin
      if (!held_q) begin
        if (in_valid_i) begin
          if (offset == 4'd0 || fits) begin
            emit    = out_free;
            take_in = out_free;
          end else begin
            take_in = 1'b1;
            hold_in = 1'b1;
          end
        end
      end else if (fits) begin
        emit     = out_free;
        pair     = {{AXI_DATA_W{1'b0}}, hold_q};
        emit_err = hold_err_q;
      end else if (in_valid_i) begin
        emit     = out_free;
        take_in  = out_free;
        hold_in  = out_free && !final_beat;
        pair     = {in_data_i, hold_q};
        emit_err = in_err_i || hold_err_q;
      end
    end
  end

  assign shifted  = AXI_DATA_W'(pair >> {offset, 3'b000});
  assign in_pop_o = take_in;

  // The request leaves the queue head on its first action.
  assign info_pop_o = !busy_q && info_valid_i && (take_in || emit);

  // request progress
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      rem_q      <= '0;
      offset_q   <= '0;
      fits_q     <= 1'b0;
      final_q    <= 1'b0;
      held_q     <= 1'b0;
      hold_err_q <= 1'b0;
    end else begin
      if (emit) begin
        rem_q    <= rem - 16'd16;
        offset_q <= offset;
        fits_q   <= next_fits;
        final_q  <= next_final;
        busy_q   <= !final_beat;
      end else if (hold_in) begin
        rem_q    <= rem;
        offset_q <= offset;
        fits_q   <= fits;
        final_q  <= final_beat;
        busy_q   <= 1'b1;
      end

      if (hold_in) begin
        held_q     <= 1'b1;
        hold_err_q <= in_err_i;
      end else if (emit && held_q) begin
        held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_in) hold_q <= in_data_i;
  end

  // output register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_bytes_q <= '0;
      out_last_q  <= 1'b0;
      out_err_q   <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= emit;
      if (emit) begin
        out_bytes_q <= final_beat ? rem[4:0] : 5'd16;
        out_last_q  <= final_beat;
        out_err_q   <= emit_err;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) out_data_q <= shifted;
  end

endmodule
