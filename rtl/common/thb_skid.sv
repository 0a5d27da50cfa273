// Two-entry skid buffer
//
// The output register feeds out_o. When the output stalls while an input is
// taken, that input parks in the skid register and in_ready_o drops on the next
// cycle. Both in_ready_o and out_valid_o come straight from flops.
module thb_skid #(
    parameter type T = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_i,

    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_o
);

  `include "thb_assert.svh"

  logic out_valid_q;
  logic out_valid_d;
  logic skid_valid_q;
  logic skid_valid_d;
  T     out_q;
  T     out_d;
  T     skid_q;
  T     skid_d;

  logic take;
  logic out_free;

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  assign take        = in_valid_i && in_ready_o;
  assign out_free    = !out_valid_q || out_ready_i;

  always_comb begin
    out_valid_d  = out_valid_q;
    skid_valid_d = skid_valid_q;
    out_d        = out_q;
    skid_d       = skid_q;

    if (out_free) begin
      // Skid entry is older than any input
      if (skid_valid_q) begin
        out_valid_d  = 1'b1;
        out_d        = skid_q;
        skid_valid_d = 1'b0;
      end else begin
        out_valid_d = take;
        out_d       = in_i;
      end
    end else if (take) begin
      skid_valid_d = 1'b1;
      skid_d       = in_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_q  <= out_d;
    skid_q <= skid_d;
  end

  // Assertions
  `THB_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `THB_ASSERT_KNOWN(out_ready_known, out_ready_i)
  `THB_ASSERT_HANDSHAKE(out_stable, out_valid_o, out_ready_i, out_o)
  `THB_ASSERT(skid_behind_output, skid_valid_q |-> out_valid_q)
  `THB_COVER(skid_used, take && !out_free)

endmodule
