// Relocation condition at the ports of the update engine's walk
`include "thb_assert.svh"

module thb_update_reloc_props
  import thb_pkg::*;
  import thb_update_pkg::*;
#(
    // Group entries and old ppa rows the checker keeps; the proof shrinks them
    parameter int unsigned Lus  = MaxGroupLus,
    parameter int unsigned Rows = PpaRows
) (
    // The checker reads only some header fields and outcome bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic conditional_i,

    input logic                        group_re_o,
    input logic           [LuIdxW-1:0] group_raddr_o,
    input thb_upd_entry_t              group_rdata_i,

    input thb_desc_hdr_t              hdr_i,
    input logic          [  PuaW-1:0] bp1_i,
    input logic          [CountW-1:0] num_ppa_i,
    input logic          [  MapW-1:0] am_i,
    input logic          [  MapW-1:0] cm0_i,
    input logic          [  MapW-1:0] sm_i,
    input logic          [  MapW-1:0] cm1_i,

    input logic                           ppa_re_o,
    input logic             [PpaRowW-1:0] ppa_raddr_o,
    input thb_upd_ppa_row_t               ppa_rdata_i,

    input logic                          outcome_we_o,
    input logic             [LuIdxW-1:0] outcome_waddr_o,
    input thb_upd_outcome_t              outcome_wdata_o,

    input logic done_o,
    input logic corrupt_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // -------------------------------------------------------------------------
  // Group entries and old ppa rows, as the walk reads them
  // -------------------------------------------------------------------------

  thb_upd_entry_t [Lus-1:0] lu_q;
  logic [Lus-1:0] lu_known_q;
  logic lu_read_q;
  logic [LuIdxW-1:0] lu_addr_q;

  thb_upd_ppa_row_t [Rows-1:0] row_q;
  logic [Rows-1:0] row_known_q;
  logic row_read_q;
  logic [PpaRowW-1:0] row_addr_q;

  logic done_q;
  logic corrupt_seen_q;
  logic judged_corrupt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lu_q           <= '0;
      lu_known_q     <= '0;
      lu_read_q      <= 1'b0;
      lu_addr_q      <= '0;
      row_q          <= '0;
      row_known_q    <= '0;
      row_read_q     <= 1'b0;
      row_addr_q     <= '0;
      done_q         <= 1'b0;
      corrupt_seen_q <= 1'b0;
    end else begin
      lu_read_q  <= group_re_o;
      lu_addr_q  <= group_raddr_o;
      row_read_q <= ppa_re_o;
      row_addr_q <= ppa_raddr_o;
      done_q     <= done_o;

      if (start_i) begin
        lu_known_q     <= '0;
        row_known_q    <= '0;
        corrupt_seen_q <= 1'b0;
      end else begin
        if (lu_read_q && (32'(lu_addr_q) < Lus)) begin
          lu_q[lu_addr_q]       <= group_rdata_i;
          lu_known_q[lu_addr_q] <= 1'b1;
        end
        if (row_read_q && (32'(row_addr_q) < Rows)) begin
          row_q[row_addr_q]       <= ppa_rdata_i;
          row_known_q[row_addr_q] <= 1'b1;
        end
        if (judged_corrupt) begin
          corrupt_seen_q <= 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Translation of the LU's position in the old copy, as the descriptor
  // document defines it
  // -------------------------------------------------------------------------

  function automatic logic [CountW-1:0] rank_to(logic [MapW-1:0] map, logic [PosW-1:0] pos);
    logic [MapW-1:0] upto;
    upto = ~({MapW{1'b1}} << (11'(pos) + 11'd1));
    return CountW'($countones(map & upto));
  endfunction

  // Highest one at or below pos, with a found bit on top
  function automatic logic [PosW:0] last_at(logic [MapW-1:0] map, logic [PosW-1:0] pos);
    logic [PosW:0] last;
    last = '0;
    for (int bit_index = 0; bit_index < MapW; bit_index++) begin
      if (map[bit_index] && (bit_index <= 32'(pos))) last = {1'b1, PosW'(bit_index)};
    end
    return last;
  endfunction

  thb_upd_entry_t lu;
  logic lu_known;
  logic [PosW-1:0] pos;
  logic ref_mapped;
  logic ref_corrupt;
  logic ref_row_known;
  thb_upd_loc_t ref_loc;

  always_comb begin
    logic [CountW-1:0] rank_cm0;
    logic [PosW:0] last_cm0;
    logic [PosW+1:0] offset_sum;
    logic [PuaW-1:0] base;
    logic [CountW-1:0] rank_sm;
    logic [PosW:0] last_sm;
    logic [CountW-1:0] entry_index;
    thb_upd_loc_t entry;
    logic [CountW-1:0] new_pus;
    logic [PosW:0] last_cm1;
    logic [PosW+1:0] slot;

    lu            = lu_q[outcome_waddr_o];
    lu_known      = (32'(outcome_waddr_o) < Lus) && lu_known_q[outcome_waddr_o];
    pos           = lu.pos;
    ref_mapped    = 1'b0;
    ref_corrupt   = 1'b0;
    ref_row_known = 1'b1;
    ref_loc       = '{slot: '0, pua: PuaNull};
    entry         = '{slot: '0, pua: PuaNull};
    slot          = '0;

    if (am_i[pos]) begin
      // Block part
      rank_cm0 = rank_to(cm0_i, pos);
      last_cm0 = last_at(cm0_i, pos);
      offset_sum = 12'(hdr_i.bp0[PosW-1:0]) + 12'(rank_cm0) - 12'd1;
      base = hdr_i.bp0;
      ref_loc.pua = hdr_i.bp0 + PuaW'(rank_cm0 - 1'b1);
      if (offset_sum >= 12'(LusPerLb)) begin
        base = bp1_i;
        ref_loc.pua = bp1_i + PuaW'(offset_sum - 12'(LusPerLb));
        if (!hdr_i.flag_bp1) ref_corrupt = 1'b1;
      end
      slot = 12'(pos) - 12'(last_cm0[PosW-1:0]);
      ref_mapped = 1'b1;
      if (!last_cm0[PosW] || (base == PuaNull)) ref_corrupt = 1'b1;
    end else begin
      // Page-mapped run
      rank_sm = rank_to(sm_i, pos);
      last_sm = last_at(sm_i, pos);
      if (!last_sm[PosW] || (rank_sm > num_ppa_i)) begin
        ref_corrupt = 1'b1;
      end else begin
        entry_index = rank_sm - 1'b1;
        ref_row_known = (32'(entry_index[PosW-1:PpaSelW]) < Rows) &&
            row_known_q[entry_index[PosW-1:PpaSelW]];
        entry = row_q[entry_index[PosW-1:PpaSelW]][entry_index[PpaSelW-1:0]];
        new_pus = rank_to(cm1_i, pos) - rank_to(cm1_i, last_sm[PosW-1:0]);
        last_cm1 = last_at(cm1_i, pos);
        slot = (new_pus == '0) ? (12'(entry.slot) + 12'(pos) - 12'(last_sm[PosW-1:0])) :
            (12'(pos) - 12'(last_cm1[PosW-1:0]));
        ref_mapped = (entry.pua != PuaNull);
        ref_loc.pua = entry.pua + PuaW'(new_pus);
      end
    end
    if (ref_mapped && (slot > 12'd7)) ref_corrupt = 1'b1;
    ref_loc.slot = SlotW'(slot);
  end

  // -------------------------------------------------------------------------
  // Properties
  // -------------------------------------------------------------------------

  logic judged;
  logic on_source;
  logic outcome_known;
  logic reloc_applied_on_source;
  logic host_applied;
  logic old_pb_is_source;
  logic corrupt_reported;

  assign judged = outcome_we_o && lu_known && ref_row_known && !ref_corrupt;
  assign judged_corrupt = outcome_we_o && lu_known && ref_corrupt;
  assign on_source = ref_mapped && (ref_loc.pua == lu.src_pua) && (ref_loc.slot == lu.src_slot);

  assign outcome_known = !outcome_we_o || (lu_known && ref_row_known);
  assign reloc_applied_on_source = !(judged && conditional_i) ||
      (outcome_wdata_o.applied == on_source);
  assign host_applied = !(outcome_we_o && !conditional_i) || outcome_wdata_o.applied;
  assign old_pb_is_source = !(judged && outcome_wdata_o.applied) ||
      (outcome_wdata_o.old_valid == ref_mapped) &&
      (!ref_mapped || (outcome_wdata_o.old_pbn == ref_loc.pua[PuaW-1:PosW]));
  assign corrupt_reported = !(done_o && !done_q && corrupt_seen_q) || corrupt_o;

  // A relocation applied where its source sits, and one left unapplied
  logic cover_reloc_applied;
  logic cover_reloc_stale;

  assign cover_reloc_applied = judged && conditional_i && outcome_wdata_o.applied &&
      (lu.src_pua != lu.pua);
  assign cover_reloc_stale = judged && conditional_i && ref_mapped && !outcome_wdata_o.applied;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      outcome_known_a : assert (outcome_known);
      reloc_applied_on_source_a : assert (reloc_applied_on_source);
      host_applied_a : assert (host_applied);
      old_pb_is_source_a : assert (old_pb_is_source);
      corrupt_reported_a : assert (corrupt_reported);

      cover_reloc_applied_c : cover (cover_reloc_applied);
      cover_reloc_stale_c : cover (cover_reloc_stale);
    end
  end
`else
  `THB_ASSERT(outcome_known_a, outcome_known)
  `THB_ASSERT(reloc_applied_on_source_a, reloc_applied_on_source)
  `THB_ASSERT(host_applied_a, host_applied)
  `THB_ASSERT(old_pb_is_source_a, old_pb_is_source)
  `THB_ASSERT(corrupt_reported_a, corrupt_reported)

  `THB_COVER(cover_reloc_applied_c, cover_reloc_applied)
  `THB_COVER(cover_reloc_stale_c, cover_reloc_stale)
`endif

endmodule
