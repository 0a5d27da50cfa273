// Insertion sorter of one stream's open batch
//
// Each LU waits one cycle in the input register, which runs on the free clock
// so that taking an LU costs no engine cycle. It is then compared against
// every held entry at once and inserted by shifting the larger entries up, so
// the batch is in LPN order the cycle its last LU lands. Equal LPNs keep their
// arrival order. The arrival index goes with the key so that the payload can
// stay in a RAM addressed by arrival.
module thb_packer_sort
  import thb_pkg::*;
  import thb_packer_pkg::*;
(
    input logic clk_i,
    input logic clk_free_i,
    input logic rst_ni,

    // LU in
    input  logic                 in_valid_i,
    output logic                 in_ready_o,
    input  logic [     LpnW-1:0] in_lpn_i,
    input  logic [CompSizeW-1:0] in_size_i,
    input  logic                 in_lb_last_i,

    // Insert, with its arrival index for the payload write
    output logic                 insert_o,
    output logic [BatchIdxW-1:0] insert_idx_o,
    output logic                 holding_o,

    // Batch handed to a bank; the sorter is empty on the next cycle
    input  logic                              close_i,
    output thb_packer_key_t                   keys_o [BatchLus],
    output logic            [BatchCountW-1:0] count_o
);

  `include "thb_assert.svh"

  localparam logic [BatchCountW-1:0] FullCount = BatchCountW'(BatchLus);
  localparam int unsigned LpnBytes = LpnW / 8;

  logic                              in_valid_q;
  thb_packer_key_t                   in_q;
  thb_packer_key_t                   new_key;
  thb_packer_key_t                   keys_q     [BatchLus];
  logic            [BatchCountW-1:0] count_q;
  logic            [   BatchLus-1:0] greater;
  logic            [   BatchLus-1:0] above;
  logic            [   BatchLus-1:0] at_insert;
  logic                              full;
  logic                              take;

  function automatic logic lpn_greater(logic [LpnW-1:0] a, logic [LpnW-1:0] b);
    logic [LpnBytes-1:0] byte_greater;
    logic [LpnBytes-1:0] byte_equal;
    logic                result;
    for (int k = 0; k < LpnBytes; k++) begin
      byte_greater[k] = a[k*8+:8] > b[k*8+:8];
      byte_equal[k]   = a[k*8+:8] == b[k*8+:8];
    end
    result = 1'b0;
    for (int k = 0; k < LpnBytes; k++) begin
      result = byte_greater[k] || (byte_equal[k] && result);
    end
    return result;
  endfunction

  // Input register
  assign full       = (count_q == FullCount);
  assign insert_o   = in_valid_q && !full && !close_i;
  assign in_ready_o = !in_valid_q || insert_o;
  assign take       = in_valid_i && in_ready_o;

  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      in_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_free_i) begin
    if (take) begin
      in_q.lpn     <= in_lpn_i;
      in_q.size    <= in_size_i;
      in_q.lb_last <= in_lb_last_i;
      in_q.idx     <= '0;
    end
  end

  assign insert_idx_o = BatchIdxW'(count_q);

  always_comb begin
    new_key     = in_q;
    new_key.idx = BatchIdxW'(count_q);
  end

  // Compare against every held entry. The compare is built from byte compares
  // combined in a tree, because a rippled 40-bit compare misses the cycle.
  for (genvar i = 0; i < BatchLus; i++) begin : g_compare
    assign greater[i] = (BatchCountW'(i) < count_q) && lpn_greater(keys_q[i].lpn, in_q.lpn);
    if (i == 0) begin : g_first
      assign above[i]     = 1'b0;
      assign at_insert[i] = greater[i] || (count_q == '0);
    end else begin : g_rest
      assign above[i]     = greater[i-1];
      assign at_insert[i] = !greater[i-1] && (greater[i] || (count_q == BatchCountW'(i)));
    end
  end

  // Shift and insert
  always_ff @(posedge clk_i) begin
    if (insert_o) begin
      for (int i = 0; i < BatchLus; i++) begin
        if (above[i]) begin
          keys_q[i] <= keys_q[i-1];
        end else if (at_insert[i]) begin
          keys_q[i] <= new_key;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (close_i) begin
      count_q <= '0;
    end else if (insert_o) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign holding_o = in_valid_q;
  assign keys_o = keys_q;
  assign count_o = count_q;

  // Assertions
  `THB_ASSERT_PAST_CLK(in_handshake, in_valid_i && !in_ready_o |=> in_valid_i && $stable
                                     ({in_lpn_i, in_size_i, in_lb_last_i}), clk_free_i, rst_ni)
  `THB_ASSERT(count_bound, count_q <= FullCount)
  `THB_ASSERT(close_not_empty, close_i |-> count_q != '0)
  `THB_ASSERT(insert_onehot, insert_o |-> $onehot(at_insert))
  `THB_ASSERT(size_range, in_valid_q |-> in_q.size != '0 && in_q.size <= CompSizeW'(PuBytes))
  for (genvar i = 1; i < BatchLus; i++) begin : g_sorted
    `THB_ASSERT(sorted, BatchCountW'(i) < count_q |-> keys_q[i-1].lpn <= keys_q[i].lpn)
  end

endmodule
