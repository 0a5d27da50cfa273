// Canonical form of the new descriptor
//
// After the walk this unit counts the page-mapped positions, drops the block
// part when am has no one left, and checks for block form. The first two new
// ppa entries are resolved from the operation list only when block form is
// possible (am all zeros and at most two runs). The maps are sized meanwhile,
// cm0 as the old copy has it, and cm0_changed_o asks for cm0 to be sized again.
module thb_update_final
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                           start_i,
    input logic          [      LbnW-1:0] lbn_i,
    input logic          [TimestampW-1:0] stamp_i,
    // Only bp0 and BP1 are kept from the old header
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_desc_hdr_t                  old_hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [      PuaW-1:0] old_bp1_i,
    input logic          [      MapW-1:0] am_i,
    input logic          [      MapW-1:0] cm0_i,
    input logic          [      MapW-1:0] sm_i,
    input logic          [      MapW-1:0] cm1_i,
    input logic          [    CountW-1:0] num_ppa_i,

    output logic                            ops_re_o,
    output logic             [OpsAddrW-1:0] ops_raddr_o,
    input  thb_upd_op_t                     ops_rdata_i,
    input  logic             [  CountW-1:0] ppa_avail_i,
    output logic                            ppa_re_o,
    output logic             [ PpaRowW-1:0] ppa_raddr_o,
    input  thb_upd_ppa_row_t                ppa_rdata_i,

    output thb_desc_hdr_t            hdr_o,
    output logic          [PuaW-1:0] bp1_o,
    output logic          [MapW-1:0] cm0_o,
    output logic                     cm0_changed_o,
    output logic                     done_o
);

  `include "thb_assert.svh"

  localparam int unsigned Groups = MapW / 64;

  typedef enum logic [3:0] {
    FinIdle   = 4'd0,
    FinCount  = 4'd1,
    FinMask   = 4'd2,
    FinOpRead = 4'd3,
    FinOp     = 4'd4,
    FinPpa    = 4'd5,
    FinDecide = 4'd6,
    FinDone   = 4'd7,
    FinSum    = 4'd8
  } fin_state_e;

  fin_state_e state_q;

  // -------------------------------------------------------------------------
  // Counts over the new maps
  // -------------------------------------------------------------------------

  logic [Groups-1:0][6:0] pm_part_q;
  logic [Groups-1:0][6:0] cm1_part_q;
  logic [CountW-1:0] pm_count_q;
  logic [CountW-1:0] cm1_rank_q;
  logic am_zero_q;
  logic am_ones_q;
  logic sm_default_q;
  logic cm0_ones_q;
  logic cm1_ones_q;
  logic [PosW-1:0] second_start;
  logic [MapW-1:0] below_second;

  // Second run start: the lowest one of sm above position 0
  // Without a second run start the block form needs no unit check
  /* verilator lint_off UNUSEDSIGNAL */
  logic second_found;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PosW-1:0] second_start_q;

  thb_update_prio #(
      .Width (MapW),
      .Lowest(1'b1)
  ) u_second (
      .bits_i ({sm_i[MapW-1:1], 1'b0}),
      .found_o(second_found),
      .index_o(second_start)
  );
  assign below_second = ~({MapW{1'b1}} << second_start_q);

  // -------------------------------------------------------------------------
  // First two new ppa entries
  // -------------------------------------------------------------------------

  logic [OpsAddrW-1:0] op_idx_q;
  logic [CountW-1:0] old_ptr_q;
  logic [1:0] have_q;
  thb_upd_loc_t [1:0] first_q;
  logic can_block;
  logic ppa_here;

  assign can_block = am_zero_q && (num_ppa_i != '0) && (num_ppa_i <= CountW'(2));

  // An old entry is read once the decoder has written it
  assign ppa_here = old_ptr_q < ppa_avail_i;

  assign ops_re_o = (state_q == FinOpRead);
  assign ops_raddr_o = op_idx_q;
  assign ppa_re_o    = (state_q == FinOp) && (old_ptr_q < ops_rdata_i.copy_to) &&
      (CountW'(have_q) < num_ppa_i) && ppa_here;
  assign ppa_raddr_o = old_ptr_q[PpaIdxW-1:PpaSelW];

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------

  thb_desc_hdr_t hdr_q;
  logic [PuaW-1:0] bp1_q;
  logic block_form_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= FinIdle;
      pm_part_q      <= '0;
      cm1_part_q     <= '0;
      pm_count_q     <= '0;
      cm1_rank_q     <= '0;
      second_start_q <= '0;
      am_zero_q      <= 1'b0;
      am_ones_q      <= 1'b0;
      sm_default_q   <= 1'b0;
      cm0_ones_q     <= 1'b0;
      cm1_ones_q     <= 1'b0;
      op_idx_q       <= '0;
      old_ptr_q      <= '0;
      have_q         <= '0;
      first_q        <= '0;
      hdr_q          <= '0;
      bp1_q          <= '0;
      block_form_q   <= 1'b0;
    end else begin
      unique case (state_q)
        FinIdle:   ;
        FinCount: begin
          for (int g = 0; g < Groups; g++) begin
            pm_part_q[g] <= 7'($countones(~am_i[64*g+:64]));
          end
          second_start_q <= second_start;
          am_zero_q      <= (am_i == '0);
          am_ones_q      <= (&am_i);
          sm_default_q   <= (sm_i == ~am_i);
          cm0_ones_q     <= (&cm0_i);
          cm1_ones_q     <= (&cm1_i);
          state_q        <= FinMask;
        end
        FinMask: begin
          for (int g = 0; g < Groups; g++) begin
            cm1_part_q[g] <= 7'($countones(cm1_i[64*g+:64] & below_second[64*g+:64]));
          end
          state_q <= FinSum;
        end
        FinSum: begin
          pm_count_q <= sum_groups(pm_part_q);
          cm1_rank_q <= sum_groups(cm1_part_q);
          op_idx_q   <= '0;
          old_ptr_q  <= '0;
          have_q     <= '0;
          state_q    <= can_block ? FinOpRead : FinDecide;
        end
        FinOpRead: state_q <= FinOp;
        FinOp: begin
          if (CountW'(have_q) == num_ppa_i) begin
            state_q <= FinDecide;
          end else if (old_ptr_q < ops_rdata_i.copy_to) begin
            if (ppa_here) begin
              state_q <= FinPpa;
            end
          end else begin
            if (ops_rdata_i.has_entry) begin
              first_q[have_q[0]] <= ops_rdata_i.entry;
              have_q             <= have_q + 1'b1;
            end
            old_ptr_q <= ops_rdata_i.skip_to;
            op_idx_q  <= op_idx_q + 1'b1;
            state_q   <= FinOpRead;
            if (ops_rdata_i.has_entry && (CountW'(have_q) + 1'b1 == num_ppa_i)) begin
              state_q <= FinDecide;
            end
          end
        end
        FinPpa: begin
          first_q[have_q[0]] <= ppa_rdata_i[old_ptr_q[PpaSelW-1:0]];
          have_q             <= have_q + 1'b1;
          old_ptr_q          <= old_ptr_q + 1'b1;
          state_q            <= (CountW'(have_q) + 1'b1 == num_ppa_i) ? FinDecide : FinOp;
        end
        FinDecide: begin
          logic block_form;
          logic two_runs;
          two_runs = (num_ppa_i == CountW'(2));
          block_form = can_block && (first_q[0].pua != PuaNull) && (first_q[0].slot == '0) &&
              (!two_runs || ((first_q[1].pua != PuaNull) && (first_q[1].slot == '0) &&
                             (first_q[1].pua[PosW-1:0] == '0) &&
                             (CountW'(first_q[0].pua[PosW-1:0]) + cm1_rank_q == CountW'(LusPerLb))));
          block_form_q    <= block_form;
          hdr_q           <= '0;
          hdr_q.timestamp <= stamp_i;
          hdr_q.lbn       <= lbn_i;
          if (block_form) begin
            hdr_q.flag_bp1 <= two_runs;
            hdr_q.flag_cm  <= !cm1_ones_q;
            hdr_q.bp0      <= first_q[0].pua;
            bp1_q          <= two_runs ? first_q[1].pua : '0;
          end else begin
            hdr_q.flag_am  <= !am_ones_q;
            hdr_q.flag_sm  <= !sm_default_q;
            hdr_q.flag_cm  <= (!am_zero_q && !cm0_ones_q) || (!am_ones_q && !cm1_ones_q);
            hdr_q.num_ppa  <= num_ppa_i;
            hdr_q.pm_count <= pm_count_q;
            if (am_zero_q) begin
              hdr_q.bp0 <= PuaNull;
              bp1_q     <= '0;
            end else begin
              hdr_q.bp0      <= old_hdr_i.bp0;
              hdr_q.flag_bp1 <= old_hdr_i.flag_bp1;
              bp1_q          <= old_bp1_i;
            end
          end
          state_q <= FinDone;
        end
        FinDone:   ;
        default:   state_q <= FinIdle;
      endcase
      if (start_i) begin
        state_q      <= FinCount;
        am_zero_q    <= 1'b0;
        block_form_q <= 1'b0;
      end
    end
  end

  assign hdr_o = hdr_q;
  assign bp1_o = bp1_q;
  assign cm0_o = block_form_q ? cm1_i : (am_zero_q ? '1 : cm0_i);
  assign cm0_changed_o = block_form_q || am_zero_q;
  assign done_o = (state_q == FinDone);

  `THB_ASSERT(two_entries_at_most, state_q != FinIdle |-> have_q <= 2'd2)

endmodule
