// SECDED decoder for a 512-bit line
//
// The syndrome is the recomputed Hamming bits against the stored ones, and the
// overall parity tells an odd from an even number of flips. Odd parity with a
// syndrome naming a data position flips that bit. A syndrome of zero or a power
// of two means a check bit flipped and the data is already right.
module thb_secded_dec
  import thb_secded_pkg::*;
(
    input  logic [ SecdedDataW-1:0] data_i,
    input  logic [SecdedHammingW:0] check_i,
    output logic [ SecdedDataW-1:0] data_o,
    output logic                    single_o,
    output logic                    double_o
);

  `include "thb_assert.svh"

  localparam logic [SecdedHammingW-1:0] LastPosition = secded_position(SecdedDataW - 1);

  logic [SecdedHammingW-1:0] syndrome;
  logic                      parity_odd;
  logic                      check_position;
  logic                      data_position;
  logic [   SecdedDataW-1:0] flip;

  for (genvar j = 0; j < SecdedHammingW; j++) begin : g_syndrome
    localparam logic [SecdedDataW-1:0] Cover = secded_cover(j);
    assign syndrome[j] = ^{data_i & Cover, check_i[j]};
  end

  assign parity_odd = ^{data_i, check_i};

  for (genvar i = 0; i < SecdedDataW; i++) begin : g_flip
    localparam logic [SecdedHammingW-1:0] Position = secded_position(i);
    assign flip[i] = parity_odd && (syndrome == Position);
  end

  // Syndrome zero or one-hot points at a check bit
  assign check_position = (syndrome & (syndrome - 1'b1)) == '0;
  assign data_position = !check_position && (syndrome <= LastPosition);

  assign data_o = data_i ^ flip;
  assign single_o = parity_odd && (check_position || data_position);
  assign double_o = (!parity_odd && (syndrome != '0)) || (parity_odd && !check_position && !data_position);

  `THB_ASSERT_INIT(positions_fit, SecdedDataW + SecdedHammingW < 2 ** SecdedHammingW)

endmodule
