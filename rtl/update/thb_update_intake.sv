// Group intake of the update engine
//
// LUs of a group are stored in the group buffer in arrival order, and their
// positions are kept in flops as well, because the walk's issue side reads all
// of them every cycle.
module thb_update_intake
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        upd_lu_valid_i,
    input logic        ready_i,
    input logic        first_i,
    // Position, locations and tag only
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_upd_lu_t upd_lu_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                             take_o,
    output logic                             take_first_o,
    output logic                             take_last_o,
    output logic [   LuCountW-1:0]           lu_count_o,
    output logic [MaxGroupLus-1:0][PosW-1:0] pos_o,

    input  logic                        group_re_i,
    input  logic           [LuIdxW-1:0] group_raddr_i,
    output thb_upd_entry_t              group_rdata_o
);

  `include "thb_assert.svh"

  logic take;
  logic take_first;
  logic [LuIdxW-1:0] take_idx;
  thb_upd_entry_t take_entry;
  logic [LuCountW-1:0] lu_count_q;
  logic [MaxGroupLus-1:0][PosW-1:0] pos_q;

  assign take       = upd_lu_valid_i && ready_i;
  assign take_first = take && first_i;
  assign take_idx   = first_i ? '0 : lu_count_q[LuIdxW-1:0];

  always_comb begin
    take_entry          = '0;
    take_entry.tag      = upd_lu_i.tag;
    take_entry.pos      = upd_lu_i.lpn[PosW-1:0];
    take_entry.pua      = upd_lu_i.pua;
    take_entry.slot     = upd_lu_i.slot;
    take_entry.src_pua  = upd_lu_i.src_pua;
    take_entry.src_slot = upd_lu_i.src_slot;
  end

  thb_ram_1r1w #(
      .Depth(MaxGroupLus),
      .Width($bits(thb_upd_entry_t))
  ) u_group (
      .clk_i,
      .re_i   (group_re_i),
      .raddr_i(group_raddr_i),
      .rdata_o(group_rdata_o),
      .we_i   (take),
      .waddr_i(take_idx),
      .wdata_i(take_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lu_count_q <= '0;
      pos_q      <= '0;
    end else if (take) begin
      pos_q[take_idx] <= upd_lu_i.lpn[PosW-1:0];
      lu_count_q      <= take_first ? LuCountW'(1) : lu_count_q + 1'b1;
    end
  end

  assign take_o       = take;
  assign take_first_o = take_first;
  assign take_last_o  = take && upd_lu_i.last;
  assign lu_count_o   = lu_count_q;
  assign pos_o        = pos_q;

  `THB_ASSERT(group_fits, take && !take_first |-> lu_count_q < LuCountW'(MaxGroupLus))
  `THB_ASSERT(group_sorted,
              take && !take_first |-> upd_lu_i.lpn[PosW-1:0] > pos_q[lu_count_q[LuIdxW-1:0]-1'b1])

endmodule
