// Round-robin arbiter
//
// The grant goes to the first requester at or after the pointer, wrapping
// around. The pointer is kept as a mask of the requesters above the last one
// served, and advance_i moves it past the current grant, so every requester
// that holds its request is served within N grants.
module thb_rr_arb #(
    parameter int unsigned N = 4,

    localparam int unsigned IdxW = $clog2(N)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] grant_o,
    output logic [IdxW-1:0] grant_idx_o,
    input  logic            advance_i
);

  `include "thb_assert.svh"

  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req_i & mask_q;

  // Lowest set bit of each request vector
  always_comb begin
    masked_grant = '0;
    plain_grant  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        masked_grant = '0;
        masked_grant[i] = 1'b1;
      end
      if (req_i[i]) begin
        plain_grant = '0;
        plain_grant[i] = 1'b1;
      end
    end
  end

  assign grant_o = (masked_req != '0) ? masked_grant : plain_grant;

  always_comb begin
    grant_idx_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_idx_o = grant_idx_o | IdxW'(i);
      end
    end
  end

  // Requesters above the one served
  always_comb begin
    logic below;
    below = 1'b0;
    for (int i = 0; i < N; i++) begin
      mask_d[i] = below;
      below     = below | grant_o[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i) begin
      mask_q <= mask_d;
    end
  end

  // Assertions
  `THB_ASSERT_INIT(two_or_more, N >= 2)
  `THB_ASSERT_KNOWN(req_known, req_i)
  `THB_ASSERT_KNOWN(advance_known, advance_i)
  `THB_ASSERT(grant_onehot, $onehot0(grant_o))
  `THB_ASSERT(grant_requested, (grant_o & ~req_i) == '0)
  `THB_ASSERT(grant_when_requested, (req_i != '0) |-> (grant_o != '0))
  `THB_ASSERT(advance_needs_grant, advance_i |-> (grant_o != '0))
  `THB_ASSERT(index_matches, (grant_o == '0) || (grant_o[grant_idx_o] == 1'b1))

endmodule
