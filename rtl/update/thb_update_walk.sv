// Group walk
//
// The issue side sends every position the group touches through the
// translation pipeline in position order: the LU's own position, and the
// positions just before and after each stretch of consecutive LUs. The walk
// side takes one translated position per cycle, decides whether a relocation
// applies, patches am, sm and cm1 at that position, and writes the new ppa as a
// list of operations on the old one (copy up to an old index, skip, append).
module thb_update_walk
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             start_i,
    input logic                             abort_i,
    input logic                             conditional_i,
    input logic [   LuCountW-1:0]           lu_count_i,
    input logic [MaxGroupLus-1:0][PosW-1:0] pos_i,

    output logic                        group_re_o,
    output logic           [LuIdxW-1:0] group_raddr_o,
    input  thb_upd_entry_t              group_rdata_i,

    input thb_desc_hdr_t              hdr_i,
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

    output logic [  MapW-1:0] am_o,
    output logic [  MapW-1:0] sm_o,
    output logic [  MapW-1:0] cm1_o,
    output logic [CountW-1:0] num_ppa_o,
    output logic [OpsAddrW:0] ops_count_o,

    output logic                            ops_we_o,
    output logic             [OpsAddrW-1:0] ops_waddr_o,
    output thb_upd_op_t                     ops_wdata_o,
    output logic                            outcome_we_o,
    output logic             [  LuIdxW-1:0] outcome_waddr_o,
    output thb_upd_outcome_t                outcome_wdata_o,

    output logic done_o,
    output logic corrupt_o
);

  `include "thb_assert.svh"

  typedef enum logic [1:0] {
    SubPrev = 2'd0,
    SubCur  = 2'd1,
    SubNext = 2'd2,
    SubDone = 2'd3
  } sub_e;

  // -------------------------------------------------------------------------
  // Issue
  // -------------------------------------------------------------------------

  logic issuing_q;
  sub_e sub_q;
  logic [LuIdxW-1:0] lu_q;
  logic rd_valid_q;

  logic [PosW-1:0] pos_cur;
  logic [PosW-1:0] pos_before;
  logic [PosW-1:0] pos_after;
  logic is_first;
  logic is_last;
  logic need_prev;
  logic need_next;

  assign pos_cur    = pos_i[lu_q];
  assign pos_before = pos_i[lu_q-1'b1];
  assign pos_after  = pos_i[lu_q+1'b1];
  assign is_first   = (lu_q == '0);
  assign is_last    = (LuCountW'(lu_q) + 1'b1 == lu_count_i);
  assign need_prev  = (pos_cur != '0) && (is_first || (pos_cur - pos_before >= PosW'(3)));
  assign need_next  = (pos_cur != '1) && (is_last || (pos_after != pos_cur + 1'b1));

  logic do_prev;
  logic do_cur;
  logic do_next;
  logic hold;
  logic issue;
  thb_upd_item_t issue_item;

  // The translation holds its first stages while an entry it needs is not
  // decoded yet, and no position is issued meanwhile
  assign issue   = issuing_q && !hold;
  assign do_prev = issue && (sub_q == SubPrev) && need_prev;
  assign do_cur  = issue && !do_prev && (sub_q inside {SubPrev, SubCur}) && rd_valid_q;
  assign do_next = issue && (sub_q == SubNext);

  always_comb begin
    issue_item    = '0;
    issue_item.lu = group_rdata_i;
    if (do_prev) begin
      issue_item.role   = XltForPrev;
      issue_item.lu.pos = pos_cur - 1'b1;
    end else if (do_cur) begin
      issue_item.role   = XltForCur;
      issue_item.lu.pos = pos_cur;
      issue_item.last   = is_last && !need_next;
    end else begin
      issue_item.role   = XltForNext;
      issue_item.lu.pos = pos_cur + 1'b1;
      issue_item.last   = is_last;
    end
  end

  assign group_re_o    = start_i || (do_cur && !is_last);
  assign group_raddr_o = start_i ? '0 : lu_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q  <= 1'b0;
      sub_q      <= SubPrev;
      lu_q       <= '0;
      rd_valid_q <= 1'b0;
    end else if (start_i) begin
      issuing_q  <= 1'b1;
      sub_q      <= SubPrev;
      lu_q       <= '0;
      rd_valid_q <= 1'b1;
    end else if (abort_i) begin
      issuing_q <= 1'b0;
    end else begin
      if (do_prev) begin
        sub_q <= SubCur;
      end
      if (do_cur) begin
        rd_valid_q <= !is_last;
        if (need_next) begin
          sub_q <= SubNext;
        end else begin
          sub_q <= SubPrev;
          lu_q  <= lu_q + 1'b1;
          if (is_last) begin
            issuing_q <= 1'b0;
          end
        end
      end
      if (do_next) begin
        sub_q <= SubPrev;
        lu_q  <= lu_q + 1'b1;
        if (is_last) begin
          issuing_q <= 1'b0;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Translations
  // -------------------------------------------------------------------------

  logic xlt_valid;
  thb_upd_item_t item;

  thb_update_xlate u_xlate (
      .clk_i,
      .rst_ni,
      .flush_i    (start_i || abort_i),
      .in_valid_i (do_prev || do_cur || do_next),
      .in_item_i  (issue_item),
      .hdr_i,
      .bp1_i,
      .num_ppa_i,
      .am_i,
      .cm0_i,
      .sm_i,
      .cm1_i,
      .ppa_avail_i,
      .ppa_re_o,
      .ppa_raddr_o,
      .ppa_rdata_i,
      .hold_o     (hold),
      .out_valid_o(xlt_valid),
      .out_item_o (item)
  );

  // -------------------------------------------------------------------------
  // Walk
  // -------------------------------------------------------------------------

  // State of the position just walked: block-mapped, or its location, and
  // whether an applied LU changed it
  logic prev_exists_q;
  logic prev_block_q;
  thb_upd_loc_t prev_loc_q;
  logic prev_changed_q;

  logic [CountW-1:0] old_next_q;
  logic [CountW-1:0] new_count_q;
  logic [OpsAddrW-1:0] ops_count_q;
  logic [LuIdxW-1:0] out_lu_q;
  logic tail_q;
  logic done_q;
  logic corrupt_q;
  logic [MapW-1:0] am_q, sm_q, cm1_q;

  function automatic logic follows(thb_upd_loc_t lead, thb_upd_loc_t trail);
    logic lead_null;
    logic trail_null;
    lead_null  = (lead.pua == PuaNull);
    trail_null = (trail.pua == PuaNull);
    if (lead_null || trail_null) begin
      return lead_null && trail_null;
    end
    if (lead.pua == trail.pua) begin
      return (lead.slot != '1) && (trail.slot == lead.slot + 1'b1);
    end
    return (trail.slot == '0) && (lead.pua[PosW-1:0] != '1) &&
        (trail.pua[PuaW-1:PosW] == lead.pua[PuaW-1:PosW]) &&
        (trail.pua[PosW-1:0] == lead.pua[PosW-1:0] + 1'b1);
  endfunction

  thb_upd_xlt_t xlt;
  thb_upd_loc_t old_loc;
  thb_upd_loc_t new_loc;
  logic applied;
  logic rewrite;
  thb_upd_loc_t here_loc;
  logic run_start;
  logic same_pu;
  logic [CountW-1:0] copy_to;
  thb_upd_op_t op;
  logic op_needed;

  assign xlt = item.xlt;
  assign new_loc = '{slot: item.lu.slot, pua: item.lu.pua};

  always_comb begin
    old_loc = xlt.loc;
    if (xlt.kind == XltBlock) begin
      old_loc = xlt.block_loc;
    end
    applied = (item.role == XltForCur) &&
        (!conditional_i || ((xlt.kind != XltUnmapped) &&
                            (old_loc.pua == item.lu.src_pua) && (old_loc.slot == item.lu.src_slot)));

    // A written position, or an old page-mapped one after a written one
    rewrite = applied || ((item.role != XltForPrev) && prev_changed_q && !xlt.am);
    here_loc = applied ? new_loc : xlt.loc;

    run_start = !prev_exists_q || prev_block_q || !follows(prev_loc_q, here_loc);
    same_pu = !prev_block_q && (prev_loc_q.pua == here_loc.pua) && (here_loc.pua != PuaNull);

    copy_to = xlt.rank_sm - CountW'(xlt.run_start);
    op.has_entry = run_start;
    op.copy_to = copy_to;
    op.skip_to = xlt.rank_sm;
    op.entry = here_loc;
    if (here_loc.pua == PuaNull) begin
      op.entry.slot = '0;
    end
    op_needed = rewrite && (run_start || (copy_to != old_next_q) || xlt.run_start);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_exists_q  <= 1'b0;
      prev_block_q   <= 1'b0;
      prev_loc_q     <= '0;
      prev_changed_q <= 1'b0;
      old_next_q     <= '0;
      new_count_q    <= '0;
      ops_count_q    <= '0;
      out_lu_q       <= '0;
      tail_q         <= 1'b0;
      done_q         <= 1'b0;
      corrupt_q      <= 1'b0;
      am_q           <= '0;
      sm_q           <= '0;
      cm1_q          <= '0;
    end else if (start_i) begin
      prev_exists_q  <= 1'b0;
      prev_block_q   <= 1'b0;
      prev_loc_q     <= '0;
      prev_changed_q <= 1'b0;
      old_next_q     <= '0;
      new_count_q    <= '0;
      ops_count_q    <= '0;
      out_lu_q       <= '0;
      tail_q         <= 1'b0;
      done_q         <= 1'b0;
      corrupt_q      <= 1'b0;
      am_q           <= am_i;
      sm_q           <= sm_i;
      cm1_q          <= cm1_i;
    end else begin
      if (xlt_valid) begin
        prev_exists_q  <= 1'b1;
        prev_block_q   <= !applied && xlt.am;
        prev_loc_q     <= here_loc;
        prev_changed_q <= applied;
        if (xlt.corrupt) begin
          corrupt_q <= 1'b1;
        end
        if (rewrite) begin
          am_q[item.lu.pos]  <= 1'b0;
          sm_q[item.lu.pos]  <= run_start;
          cm1_q[item.lu.pos] <= run_start || !same_pu;
          old_next_q         <= xlt.rank_sm;
          new_count_q        <= new_count_q + (copy_to - old_next_q) + CountW'(run_start);
        end
        if (op_needed) begin
          ops_count_q <= ops_count_q + 1'b1;
        end
        if (item.role == XltForCur) begin
          out_lu_q <= out_lu_q + 1'b1;
        end
        if (item.last) begin
          tail_q <= 1'b1;
        end
      end
      if (tail_q) begin
        tail_q      <= 1'b0;
        done_q      <= 1'b1;
        new_count_q <= new_count_q + (num_ppa_i - old_next_q);
        ops_count_q <= ops_count_q + 1'b1;
      end
    end
  end

  // Operations and per-LU outcomes
  always_comb begin
    ops_we_o    = xlt_valid && op_needed;
    ops_waddr_o = ops_count_q;
    ops_wdata_o = op;
    if (tail_q) begin
      ops_we_o    = 1'b1;
      ops_wdata_o = '{has_entry: 1'b0, copy_to: num_ppa_i, skip_to: num_ppa_i, entry: '0};
    end
  end

  assign outcome_we_o    = xlt_valid && (item.role == XltForCur);
  assign outcome_waddr_o = out_lu_q;
  always_comb begin
    outcome_wdata_o           = '0;
    outcome_wdata_o.applied   = applied;
    outcome_wdata_o.old_valid = applied && (xlt.kind != XltUnmapped);
    outcome_wdata_o.old_pbn   = old_loc.pua[PuaW-1:PosW];
  end

  assign am_o        = am_q;
  assign sm_o        = sm_q;
  assign cm1_o       = cm1_q;
  assign num_ppa_o   = new_count_q;
  assign ops_count_o = (OpsAddrW + 1)'(ops_count_q);
  assign done_o      = done_q;
  assign corrupt_o   = corrupt_q;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  `THB_ASSERT(cur_has_predecessor,
              xlt_valid && item.role != XltForPrev && item.lu.pos != '0 |-> prev_exists_q)
  `THB_ASSERT(ops_in_range, ops_we_o |-> 32'(ops_waddr_o) < OpsDepth)
  `THB_ASSERT(old_order, xlt_valid && rewrite |-> copy_to >= old_next_q)

endmodule
