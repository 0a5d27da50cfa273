// Valid, dirty, pending and pseudo-LRU bits of every line
//
// S2 reads one set combinationally and writes back one way per cycle. S4 can
// invalidate one line in the same cycle, and that wins over the S2 write
// because S2 decided from the bits before the invalidation.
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

    // S4 invalidation
    input logic        inval_i,
    input thb_dc_set_t inval_set_i,
    input thb_dc_way_t inval_way_i,

    input logic inval_all_i
);

  `include "thb_assert.svh"

  logic [NumSets-1:0][NumWays-1:0] valid_q;
  logic [NumSets-1:0][NumWays-1:0] dirty_q;
  logic [NumSets-1:0][NumWays-1:0] pending_q;
  logic [NumSets-1:0][  PlruW-1:0] plru_q;

  assign valid_o   = valid_q[read_set_i];
  assign dirty_o   = dirty_q[read_set_i];
  assign pending_o = pending_q[read_set_i];
  assign plru_o    = plru_q[read_set_i];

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
      if (update_i) begin
        valid_q[update_set_i][update_way_i]   <= update_valid_i;
        dirty_q[update_set_i][update_way_i]   <= update_dirty_i;
        pending_q[update_set_i][update_way_i] <= update_pending_i;
        if (update_touch_i) begin
          plru_q[update_set_i] <= dc_plru_touch(plru_q[update_set_i], update_way_i);
        end
      end

      if (inval_i) begin
        valid_q[inval_set_i][inval_way_i] <= 1'b0;
        dirty_q[inval_set_i][inval_way_i] <= 1'b0;
      end
    end
  end

  // Assertions
  `THB_ASSERT(dirty_only_when_valid, !update_i || update_valid_i || !update_dirty_i)
  `THB_ASSERT(no_update_during_inval_all, inval_all_i |-> !update_i && !inval_i)
  `THB_ASSERT(dirty_lines_valid, (dirty_q & ~valid_q) == '0)

endmodule
