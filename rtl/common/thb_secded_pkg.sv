// SECDED code layout shared by the encoder and decoder
package thb_secded_pkg;

  localparam int unsigned SecdedDataW = 512;
  localparam int unsigned SecdedHammingW = 10;

  // Codeword position of a data bit, skipping the powers of two
  function automatic logic [SecdedHammingW-1:0] secded_position(int unsigned index);
    int unsigned position;
    position = index + 1;
    for (int unsigned j = 0; j < SecdedHammingW; j++) begin
      if ((1 << j) <= position) begin
        position++;
      end
    end
    return SecdedHammingW'(position);
  endfunction

  // Data bits covered by one Hamming check bit
  function automatic logic [SecdedDataW-1:0] secded_cover(int unsigned check);
    logic [SecdedDataW-1:0] mask;
    for (int unsigned index = 0; index < SecdedDataW; index++) begin
      mask[index] = (secded_position(index) & (SecdedHammingW'(1) << check)) != '0;
    end
    return mask;
  endfunction

endpackage
