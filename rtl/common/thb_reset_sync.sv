// Reset synchronizer, asynchronous assert and synchronous release
module thb_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    output logic rst_no
);

  `include "thb_assert.svh"

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Scan mode bypasses the flops, so that the tester holds and releases reset
  // from the pin in shift and capture
  thb_test_mux u_test_mux (
      .func_i(sync_q[1]),
      .test_i(rst_ni),
      .test_en_i,
      .out_o (rst_no)
  );

  `THB_ASSERT_CLK(held_in_reset, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `THB_ASSERT_CLK(test_follows_pin, test_en_i |-> rst_no == rst_ni, clk_i, 1'b1)
  `THB_ASSERT_CLK(func_follows_sync, !test_en_i |-> rst_no == sync_q[1], clk_i, 1'b1)

endmodule
