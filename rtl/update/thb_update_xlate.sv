// Translation of one old position per cycle
//
// Six stages translate a position of the old descriptor as a lookup would:
// masked popcounts and last-one searches over the old maps in flops, the ppa
// entry read, and the PUA add in a stage of its own. Items leave in the order
// they came in, with their sideband. The ppa is still being decoded while the
// walk runs, so an item whose entry is not yet in the RAM holds the first
// three stages (and the issue side, through hold_o) until it is. A group that
// fails on a line of its ppa leaves its walk held, so a new walk flushes the
// stages first.
module thb_update_xlate
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          flush_i,
    input logic          in_valid_i,
    input thb_upd_item_t in_item_i,

    // Only bp0 and BP1 are read from the header
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_desc_hdr_t              hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [  PuaW-1:0] bp1_i,
    input logic          [CountW-1:0] num_ppa_i,
    input logic          [  MapW-1:0] am_i,
    input logic          [  MapW-1:0] cm0_i,
    input logic          [  MapW-1:0] sm_i,
    input logic          [  MapW-1:0] cm1_i,

    input  logic             [ CountW-1:0] ppa_avail_i,
    output logic                           ppa_re_o,
    output logic             [PpaRowW-1:0] ppa_raddr_o,
    input  thb_upd_ppa_row_t               ppa_rdata_i,

    output logic          hold_o,
    output logic          out_valid_o,
    output thb_upd_item_t out_item_o
);

  `include "thb_assert.svh"

  localparam int unsigned Groups = MapW / 64;
  localparam int unsigned GroupW = $clog2(Groups);

  // Last one at or below each group's top bit, and its popcount
  typedef struct packed {
    logic       found;
    logic [5:0] idx;
  } last_t;

  // Highest one of sixteen group results
  function automatic logic [PosW:0] combine_last(last_t [Groups-1:0] parts, logic found,
                                                 logic [GroupW-1:0] group);
    return {found, group, parts[group].idx};
  endfunction

  // -------------------------------------------------------------------------
  // Stage 1: masks, group popcounts and group last ones
  // -------------------------------------------------------------------------

  logic v1_q;
  thb_upd_item_t item1_q;
  logic [Groups-1:0][6:0] pc_sm1_q, pc_cm0_1_q;
  last_t [Groups-1:0] last_sm1_q, last_cm0_1_q, last_cm1_1_q;
  logic am1_q, sm1_q;

  // Stage 0 takes the item, so the issue side's position select has a cycle
  logic v0_q;
  thb_upd_item_t item0_q;
  logic hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v0_q    <= 1'b0;
      item0_q <= '0;
    end else if (flush_i) begin
      v0_q <= 1'b0;
    end else if (!hold) begin
      v0_q <= in_valid_i;
      if (in_valid_i) begin
        item0_q <= in_item_i;
      end
    end
  end

  logic [MapW-1:0] le_mask;
  logic [PosW-1:0] in_pos;
  assign in_pos  = item0_q.lu.pos;
  assign le_mask = ~({MapW{1'b1}} << (11'(in_pos) + 11'd1));

  last_t [Groups-1:0] last_sm1, last_cm0_1, last_cm1_1;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    thb_update_prio #(
        .Width (64),
        .Lowest(1'b0)
    ) u_last_sm (
        .bits_i (sm_i[64*g+:64] & le_mask[64*g+:64]),
        .found_o(last_sm1[g].found),
        .index_o(last_sm1[g].idx)
    );
    thb_update_prio #(
        .Width (64),
        .Lowest(1'b0)
    ) u_last_cm0 (
        .bits_i (cm0_i[64*g+:64] & le_mask[64*g+:64]),
        .found_o(last_cm0_1[g].found),
        .index_o(last_cm0_1[g].idx)
    );
    thb_update_prio #(
        .Width (64),
        .Lowest(1'b0)
    ) u_last_cm1 (
        .bits_i (cm1_i[64*g+:64] & le_mask[64*g+:64]),
        .found_o(last_cm1_1[g].found),
        .index_o(last_cm1_1[g].idx)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q         <= 1'b0;
      item1_q      <= '0;
      pc_sm1_q     <= '0;
      pc_cm0_1_q   <= '0;
      last_sm1_q   <= '0;
      last_cm0_1_q <= '0;
      last_cm1_1_q <= '0;
      am1_q        <= 1'b0;
      sm1_q        <= 1'b0;
    end else if (flush_i) begin
      v1_q <= 1'b0;
    end else if (!hold) begin
      v1_q <= v0_q;
      if (v0_q) begin
        item1_q <= item0_q;
        am1_q   <= am_i[in_pos];
        sm1_q   <= sm_i[in_pos];
        for (int g = 0; g < Groups; g++) begin
          pc_sm1_q[g]     <= 7'($countones(sm_i[64*g+:64] & le_mask[64*g+:64]));
          pc_cm0_1_q[g]   <= 7'($countones(cm0_i[64*g+:64] & le_mask[64*g+:64]));
          last_sm1_q[g]   <= last_sm1[g];
          last_cm0_1_q[g] <= last_cm0_1[g];
          last_cm1_1_q[g] <= last_cm1_1[g];
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2: ranks and positions of the last ones
  // -------------------------------------------------------------------------

  logic [Groups-1:0] any_sm1, any_cm0_1, any_cm1_1;
  logic found_sm1, found_cm0_1, found_cm1_1;
  logic [GroupW-1:0] group_sm1, group_cm0_1, group_cm1_1;

  for (genvar g = 0; g < Groups; g++) begin : g_any
    assign any_sm1[g]   = last_sm1_q[g].found;
    assign any_cm0_1[g] = last_cm0_1_q[g].found;
    assign any_cm1_1[g] = last_cm1_1_q[g].found;
  end

  thb_update_prio #(
      .Width (Groups),
      .Lowest(1'b0)
  ) u_group_sm (
      .bits_i (any_sm1),
      .found_o(found_sm1),
      .index_o(group_sm1)
  );

  thb_update_prio #(
      .Width (Groups),
      .Lowest(1'b0)
  ) u_group_cm0 (
      .bits_i (any_cm0_1),
      .found_o(found_cm0_1),
      .index_o(group_cm0_1)
  );

  thb_update_prio #(
      .Width (Groups),
      .Lowest(1'b0)
  ) u_group_cm1 (
      .bits_i (any_cm1_1),
      .found_o(found_cm1_1),
      .index_o(group_cm1_1)
  );

  logic v2_q;
  thb_upd_item_t item2_q;
  logic am2_q, sm2_q;
  logic [CountW-1:0] rank_sm2_q, rank_cm0_2_q;
  logic [PosW:0] pbase2_q, last_cm0_2_q, last_cm1_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q         <= 1'b0;
      item2_q      <= '0;
      am2_q        <= 1'b0;
      sm2_q        <= 1'b0;
      rank_sm2_q   <= '0;
      rank_cm0_2_q <= '0;
      pbase2_q     <= '0;
      last_cm0_2_q <= '0;
      last_cm1_2_q <= '0;
    end else if (flush_i) begin
      v2_q <= 1'b0;
    end else if (!hold) begin
      v2_q <= v1_q;
      if (v1_q) begin
        item2_q      <= item1_q;
        am2_q        <= am1_q;
        sm2_q        <= sm1_q;
        rank_sm2_q   <= sum_groups(pc_sm1_q);
        rank_cm0_2_q <= sum_groups(pc_cm0_1_q);
        pbase2_q     <= combine_last(last_sm1_q, found_sm1, group_sm1);
        last_cm0_2_q <= combine_last(last_cm0_1_q, found_cm0_1, group_cm0_1);
        last_cm1_2_q <= combine_last(last_cm1_1_q, found_cm1_1, group_cm1_1);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3: ppa read, cm1 ones inside the run, block offsets
  // -------------------------------------------------------------------------

  logic v3_q;
  thb_upd_item_t item3_q;
  logic am3_q, sm3_q;
  logic [CountW-1:0] rank_sm3_q;
  logic [Groups-1:0][6:0] pc_cm1_3_q;
  logic no_sm3_q;
  logic d_zero3_q;
  logic [PosW:0] run_off3_q;
  logic [PosW:0] cm1_off3_q;
  logic [PosW:0] blk_slot3_q;
  logic no_cm0_3_q;
  logic [PosW:0] blk_sum3_q;
  logic [CountW-1:0] po3_q;
  logic [PpaSelW-1:0] sel3_q;

  logic [MapW-1:0] gt_base;
  logic [PosW-1:0] pos2;
  assign pos2    = item2_q.lu.pos;
  assign gt_base = {MapW{1'b1}} << (11'(pbase2_q[PosW-1:0]) + 11'd1);

  logic [PpaIdxW-1:0] entry_idx2;
  assign entry_idx2  = PpaIdxW'(rank_sm2_q - 1'b1);
  assign hold        = v2_q && (rank_sm2_q > ppa_avail_i);
  assign hold_o      = hold;
  assign ppa_re_o    = v2_q && !hold && (rank_sm2_q != '0);
  assign ppa_raddr_o = entry_idx2[PpaIdxW-1:PpaSelW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q        <= 1'b0;
      item3_q     <= '0;
      am3_q       <= 1'b0;
      sm3_q       <= 1'b0;
      rank_sm3_q  <= '0;
      pc_cm1_3_q  <= '0;
      no_sm3_q    <= 1'b0;
      d_zero3_q   <= 1'b0;
      run_off3_q  <= '0;
      cm1_off3_q  <= '0;
      blk_slot3_q <= '0;
      no_cm0_3_q  <= 1'b0;
      blk_sum3_q  <= '0;
      po3_q       <= '0;
      sel3_q      <= '0;
    end else if (flush_i) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q && !hold;
      if (v2_q && !hold) begin
        logic [MapW-1:0] le2;
        le2 = ~({MapW{1'b1}} << (11'(pos2) + 11'd1));
        item3_q    <= item2_q;
        am3_q      <= am2_q;
        sm3_q      <= sm2_q;
        rank_sm3_q <= rank_sm2_q;
        for (int g = 0; g < Groups; g++) begin
          pc_cm1_3_q[g] <= 7'($countones(cm1_i[64*g+:64] & le2[64*g+:64] & gt_base[64*g+:64]));
        end
        no_sm3_q    <= !pbase2_q[PosW];
        d_zero3_q   <= !last_cm1_2_q[PosW] || (last_cm1_2_q[PosW-1:0] <= pbase2_q[PosW-1:0]);
        run_off3_q  <= 11'(pos2) - 11'(pbase2_q[PosW-1:0]);
        cm1_off3_q  <= 11'(pos2) - 11'(last_cm1_2_q[PosW-1:0]);
        blk_slot3_q <= 11'(pos2) - 11'(last_cm0_2_q[PosW-1:0]);
        no_cm0_3_q  <= !last_cm0_2_q[PosW];
        po3_q       <= rank_cm0_2_q - 1'b1;
        sel3_q      <= entry_idx2[PpaSelW-1:0];
        blk_sum3_q  <= 11'(hdr_i.bp0[PosW-1:0]) + 11'(rank_cm0_2_q - 1'b1);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: run offset in PUs and the ppa entry
  // -------------------------------------------------------------------------

  logic v4_q;
  thb_upd_item_t item4_q;
  logic am4_q, sm4_q;
  logic [CountW-1:0] rank_sm4_q;
  logic [CountW-1:0] d4_q;
  thb_upd_loc_t entry4_q;
  logic no_sm4_q, d_zero4_q, no_cm0_4_q;
  logic [PosW:0] run_off4_q, cm1_off4_q, blk_slot4_q, blk_sum4_q;
  logic [CountW-1:0] po4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q        <= 1'b0;
      item4_q     <= '0;
      am4_q       <= 1'b0;
      sm4_q       <= 1'b0;
      rank_sm4_q  <= '0;
      d4_q        <= '0;
      entry4_q    <= '0;
      no_sm4_q    <= 1'b0;
      d_zero4_q   <= 1'b0;
      no_cm0_4_q  <= 1'b0;
      run_off4_q  <= '0;
      cm1_off4_q  <= '0;
      blk_slot4_q <= '0;
      blk_sum4_q  <= '0;
      po4_q       <= '0;
    end else if (flush_i) begin
      v4_q <= 1'b0;
    end else begin
      v4_q <= v3_q;
      if (v3_q) begin
        item4_q <= item3_q;
        am4_q <= am3_q;
        sm4_q <= sm3_q;
        rank_sm4_q <= rank_sm3_q;
        d4_q <= sum_groups(pc_cm1_3_q);
        entry4_q <= (rank_sm3_q != '0) ? ppa_rdata_i[sel3_q] : thb_upd_loc_t'({SlotW'(0), PuaNull});
        no_sm4_q <= no_sm3_q;
        d_zero4_q <= d_zero3_q;
        no_cm0_4_q <= no_cm0_3_q;
        run_off4_q <= run_off3_q;
        cm1_off4_q <= cm1_off3_q;
        blk_slot4_q <= blk_slot3_q;
        blk_sum4_q <= blk_sum3_q;
        po4_q <= po3_q;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Stage 5: PUA adds, slots and checks
  // -------------------------------------------------------------------------

  logic v5_q;
  thb_upd_item_t item5_q;

  thb_upd_xlt_t xlt;
  logic [PosW:0] page_slot;
  logic entry_null;
  logic use_bp1;
  logic [PuaW-1:0] blk_base;
  logic [PosW:0] blk_off;

  always_comb begin
    xlt           = '0;
    entry_null    = (entry4_q.pua == PuaNull);
    page_slot     = d_zero4_q ? (11'(entry4_q.slot) + run_off4_q) : cm1_off4_q;
    use_bp1       = blk_sum4_q >= 11'(LusPerLb);
    blk_base      = use_bp1 ? bp1_i : hdr_i.bp0;
    blk_off       = use_bp1 ? (blk_sum4_q - 11'(LusPerLb)) : 11'(po4_q);
    xlt.am        = am4_q;
    xlt.run_start = sm4_q;
    xlt.rank_sm   = rank_sm4_q;
    xlt.loc       = '{slot: '0, pua: PuaNull};
    xlt.block_loc = '{slot: SlotW'(blk_slot4_q), pua: hdr_i.bp0 + PuaW'(po4_q)};
    if (use_bp1) begin
      xlt.block_loc.pua = blk_base + PuaW'(blk_off);
    end
    if (am4_q) begin
      xlt.kind = XltBlock;
      xlt.corrupt = no_cm0_4_q || (use_bp1 && !hdr_i.flag_bp1) || (blk_base == PuaNull) ||
          (blk_slot4_q > 11'd7);
    end else if (no_sm4_q || (rank_sm4_q > num_ppa_i)) begin
      xlt.kind    = XltUnmapped;
      xlt.corrupt = 1'b1;
    end else if (entry_null) begin
      xlt.kind = XltUnmapped;
    end else begin
      xlt.kind     = XltPage;
      xlt.loc.pua  = entry4_q.pua + PuaW'(d4_q);
      xlt.loc.slot = SlotW'(page_slot);
      xlt.corrupt  = page_slot > 11'd7;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v5_q    <= 1'b0;
      item5_q <= '0;
    end else if (flush_i) begin
      v5_q <= 1'b0;
    end else begin
      v5_q <= v4_q;
      if (v4_q) begin
        item5_q     <= item4_q;
        item5_q.xlt <= xlt;
      end
    end
  end

  assign out_valid_o = v5_q && !flush_i;
  assign out_item_o  = item5_q;

  `THB_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `THB_ASSERT(hold_no_issue, hold |-> !in_valid_i)

endmodule
