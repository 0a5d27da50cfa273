// Stand-in SECDED codec for the cache proofs: data passes through and the
// error flags are free, so a proof covers every error case without solving
// the code itself (the codec has its own bench)
module thb_secded_enc
  import thb_secded_pkg::*;
(
    // The stand-in stores no check bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ SecdedDataW-1:0] data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [SecdedHammingW:0] check_o
);

  assign check_o = '0;

endmodule

module thb_secded_dec
  import thb_secded_pkg::*;
(
    input  logic [ SecdedDataW-1:0] data_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SecdedHammingW:0] check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ SecdedDataW-1:0] data_o,
    output logic                    single_o,
    output logic                    double_o
);

  logic single;
  logic double;

  thb_secded_flags u_flags (
      .single_o(single),
      .double_o(double)
  );

  assign data_o   = data_i;
  assign single_o = single && !double;
  assign double_o = double;

endmodule

// Cut by the proof script, which drives both outputs freely
module thb_secded_flags (
    output logic single_o,
    output logic double_o
);

  assign single_o = 1'b0;
  assign double_o = 1'b0;

endmodule
