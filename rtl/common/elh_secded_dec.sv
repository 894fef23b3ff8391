// ============================================================================
// elh_secded_dec.sv : extended Hamming decoder and corrector
// ============================================================================

module elh_secded_dec #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = elh_pkg::secded_check_bits(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 sbe_o,
    output logic                 dbe_o
);

  localparam int unsigned HammingWidth = CheckWidth - 1;

  typedef logic [HammingWidth-1:0][DataWidth-1:0] mask_t;
  typedef logic [DataWidth-1:0][HammingWidth-1:0] position_t;

  // --------------------------------------------------------------------------
  // Code tables
  // --------------------------------------------------------------------------
  // Same position assignment as elh_secded_enc.
  function automatic position_t build_positions();
    position_t   positions;
    int unsigned position;
    position = 1;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      while ((position & (position - 1)) == 0) position++;
      positions[i] = position[HammingWidth-1:0];
      position++;
    end
    return positions;
  endfunction

  function automatic mask_t build_masks(position_t positions);
    mask_t masks;
    for (int unsigned j = 0; j < HammingWidth; j++) begin
      for (int unsigned i = 0; i < DataWidth; i++) begin
        masks[j][i] = positions[i][j];
      end
    end
    return masks;
  endfunction

  localparam position_t Positions = build_positions();
  localparam mask_t Masks = build_masks(Positions);

  // --------------------------------------------------------------------------
  // Syndrome
  // --------------------------------------------------------------------------
  logic [   DataWidth-1:0] data;
  logic [HammingWidth-1:0] hamming;
  logic [HammingWidth-1:0] syndrome;
  logic                    parity_error;

  assign data    = code_i[DataWidth-1:0];
  assign hamming = code_i[CodeWidth-2:DataWidth];

  always_comb begin
    for (int unsigned j = 0; j < HammingWidth; j++) begin
      syndrome[j] = hamming[j] ^ (^(data & Masks[j]));
    end
  end

  // Overall parity covers the data, the Hamming bits and itself
  assign parity_error = ^code_i;

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------
  logic [DataWidth-1:0] flip;
  logic                 check_bit_error;
  logic                 correctable;

  for (genvar i = 0; i < DataWidth; i++) begin : g_flip
    assign flip[i] = parity_error && (syndrome == Positions[i]);
  end

  // A syndrome naming no data or check position comes from three or more
  // flipped bits, so it is reported as uncorrectable.
  assign check_bit_error = (syndrome & (syndrome - 1'b1)) == '0;
  assign correctable     = (|flip) || check_bit_error;

  assign data_o          = data ^ flip;
  assign sbe_o           = parity_error && correctable;
  assign dbe_o           = parity_error ? !correctable : (syndrome != '0);

endmodule
