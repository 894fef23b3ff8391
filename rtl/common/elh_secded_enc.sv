// ============================================================================
// elh_secded_enc.sv : extended Hamming encoder
// ============================================================================

module elh_secded_enc #(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = elh_pkg::secded_check_bits(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  localparam int unsigned HammingWidth = CheckWidth - 1;

  typedef logic [HammingWidth-1:0][DataWidth-1:0] mask_t;

  // --------------------------------------------------------------------------
  // Parity masks
  // --------------------------------------------------------------------------
  // Data bit i takes the i-th Hamming position that is not a power of two.
  function automatic mask_t build_masks();
    mask_t masks;
    int unsigned position;
    masks = '0;
    position = 1;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned j = 0; j < HammingWidth; j++) begin
        masks[j][i] = position[j];
      end
      position++;
    end
    return masks;
  endfunction

  localparam mask_t Masks = build_masks();

  // --------------------------------------------------------------------------
  // Check bits
  // --------------------------------------------------------------------------
  logic [HammingWidth-1:0] hamming;
  logic                    overall;

  always_comb begin
    for (int unsigned j = 0; j < HammingWidth; j++) begin
      hamming[j] = ^(data_i & Masks[j]);
    end
  end

  assign overall = (^data_i) ^ (^hamming);
  assign code_o  = {overall, hamming, data_i};

endmodule
