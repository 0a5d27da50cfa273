// SECDED encoder for a 512-bit line
module thb_secded_enc
  import thb_secded_pkg::*;
(
    input  logic [ SecdedDataW-1:0] data_i,
    output logic [SecdedHammingW:0] check_o
);

  `include "thb_assert.svh"

  for (genvar j = 0; j < SecdedHammingW; j++) begin : g_check
    localparam logic [SecdedDataW-1:0] Cover = secded_cover(j);
    assign check_o[j] = ^(data_i & Cover);
  end

  // Overall parity over data and Hamming bits
  assign check_o[SecdedHammingW] = ^{data_i, check_o[SecdedHammingW-1:0]};

  `THB_ASSERT_INIT(positions_fit, SecdedDataW + SecdedHammingW < 2 ** SecdedHammingW)

endmodule
