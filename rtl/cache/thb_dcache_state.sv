// Valid, dirty, pending and pseudo-LRU bits of every line
//
// S2 reads one set combinationally and changes one way per cycle. The change is
// registered and written a cycle later, so the late S2 decision only reaches a
// few flops, and the read takes the registered change in place of the array.
// The invalidation from S4 arrives registered as well and is written in the
// same cycle as the change, over it, and the read clears its line too.
module thb_dcache_state
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // S2 read
    input  thb_dc_set_t              read_set_i,
    output thb_dc_ways_t             valid_o,
    output thb_dc_ways_t             dirty_o,
    output thb_dc_ways_t             pending_o,
    output logic         [PlruW-1:0] plru_o,

    // S2 update of one way
    input logic        update_i,
    input thb_dc_set_t update_set_i,
    input thb_dc_way_t update_way_i,
    input logic        update_valid_i,
    input logic        update_dirty_i,
    input logic        update_pending_i,
    input logic        update_touch_i,

    // S4 invalidation, a cycle after S4
    input logic        inval_i,
    input thb_dc_set_t inval_set_i,
    input thb_dc_way_t inval_way_i,

    input logic inval_all_i
);

  `include "thb_assert.svh"

  logic        [NumSets-1:0][NumWays-1:0] valid_q;
  logic        [NumSets-1:0][NumWays-1:0] dirty_q;
  logic        [NumSets-1:0][NumWays-1:0] pending_q;
  logic        [NumSets-1:0][  PlruW-1:0] plru_q;

  // Change decided in the previous cycle
  logic                                   change_q;
  thb_dc_set_t                            change_set_q;
  thb_dc_way_t                            change_way_q;
  logic                                   change_valid_q;
  logic                                   change_dirty_q;
  logic                                   change_pending_q;
  logic                                   change_touch_q;
  logic                                   change_here;
  logic                                   inval_here;

  assign change_here = change_q && (change_set_q == read_set_i);
  assign inval_here  = inval_i && (inval_set_i == read_set_i);

  always_comb begin
    valid_o   = valid_q[read_set_i];
    dirty_o   = dirty_q[read_set_i];
    pending_o = pending_q[read_set_i];
    plru_o    = plru_q[read_set_i];
    if (change_here) begin
      valid_o[change_way_q]   = change_valid_q;
      dirty_o[change_way_q]   = change_dirty_q;
      pending_o[change_way_q] = change_pending_q;
      if (change_touch_q) begin
        plru_o = dc_plru_touch(plru_q[read_set_i], change_way_q);
      end
    end
    if (inval_here) begin
      valid_o[inval_way_i] = 1'b0;
      dirty_o[inval_way_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= 1'b0;
    end else begin
      change_q <= update_i && !inval_all_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_i) begin
      change_set_q     <= update_set_i;
      change_way_q     <= update_way_i;
      change_valid_q   <= update_valid_i;
      change_dirty_q   <= update_dirty_i;
      change_pending_q <= update_pending_i;
      change_touch_q   <= update_touch_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      dirty_q   <= '0;
      pending_q <= '0;
      plru_q    <= '0;
    end else if (inval_all_i) begin
      valid_q   <= '0;
      dirty_q   <= '0;
      pending_q <= '0;
      plru_q    <= '0;
    end else begin
      if (change_q) begin
        valid_q[change_set_q][change_way_q]   <= change_valid_q;
        dirty_q[change_set_q][change_way_q]   <= change_dirty_q;
        pending_q[change_set_q][change_way_q] <= change_pending_q;
        if (change_touch_q) begin
          plru_q[change_set_q] <= dc_plru_touch(plru_q[change_set_q], change_way_q);
        end
      end

      // S4 found the error after S2 had decided the change, so it wins
      if (inval_i) begin
        valid_q[inval_set_i][inval_way_i] <= 1'b0;
        dirty_q[inval_set_i][inval_way_i] <= 1'b0;
      end
    end
  end

  // Assertions
  `THB_ASSERT(dirty_only_when_valid, !update_i || update_valid_i || !update_dirty_i)
  `THB_ASSERT(no_update_during_inval_all, inval_all_i |-> !update_i && !inval_i && !change_q)
  `THB_ASSERT(dirty_lines_valid, (dirty_q & ~valid_q) == '0)

endmodule
