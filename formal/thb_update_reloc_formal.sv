// Proof harness: the update engine's walk on a small old copy and a short group,
// with the whole old ppa decoded (the hold on a missing entry is left to the
// simulation benches)
`include "thb_assert.svh"

module thb_update_reloc_formal
  import thb_pkg::*;
  import thb_update_pkg::*;
#(
    parameter int unsigned Lus      = 3,
    parameter int unsigned Rows     = 1,
    // Map bits above this are 0, and LU positions stay below it
    parameter int unsigned FreeBits = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Free inputs, held after reset: the group and the old copy
    input logic                            conditional_i,
    input logic             [LuCountW-1:0] lu_count_i,
    input thb_upd_entry_t   [     Lus-1:0] lus_i,
    input thb_desc_hdr_t                   hdr_i,
    input logic             [    PuaW-1:0] bp1_i,
    input logic             [  CountW-1:0] num_ppa_i,
    input logic             [FreeBits-1:0] am_i,
    input logic             [FreeBits-1:0] cm0_i,
    input logic             [FreeBits-1:0] sm_i,
    input logic             [FreeBits-1:0] cm1_i,
    input thb_upd_ppa_row_t [    Rows-1:0] rows_i,
    input thb_upd_ppa_row_t                other_row_i
);

  logic start;
  logic [MaxGroupLus-1:0][PosW-1:0] positions;
  logic [MapW-1:0] am, cm0, sm, cm1;

  assign am  = MapW'(am_i);
  assign cm0 = MapW'(cm0_i);
  assign sm  = MapW'(sm_i);
  assign cm1 = MapW'(cm1_i);

  always_comb begin
    positions = '0;
    for (int lu = 0; lu < Lus; lu++) positions[lu] = lus_i[lu].pos;
  end

  // Group buffer and old ppa RAM, one cycle from read to data as in thb_ram_1r1w
  logic                           group_re;
  logic             [ LuIdxW-1:0] group_raddr;
  thb_upd_entry_t                 group_rdata_q;
  logic                           ppa_re;
  logic             [PpaRowW-1:0] ppa_raddr;
  thb_upd_ppa_row_t               ppa_rdata_q;

  always_ff @(posedge clk_i) begin
    if (group_re) group_rdata_q <= (32'(group_raddr) < Lus) ? lus_i[group_raddr] : '0;
    if (ppa_re) ppa_rdata_q <= (32'(ppa_raddr) < Rows) ? rows_i[ppa_raddr] : other_row_i;
  end

  logic [MapW-1:0] am_new, sm_new, cm1_new;
  logic [CountW-1:0] num_ppa_new;
  logic [OpsAddrW:0] ops_count;
  logic ops_we;
  logic [OpsAddrW-1:0] ops_waddr;
  thb_upd_op_t ops_wdata;
  logic outcome_we;
  logic [LuIdxW-1:0] outcome_waddr;
  thb_upd_outcome_t outcome_wdata;
  logic done;
  logic corrupt;

  thb_update_walk u_walk (
      .clk_i,
      .rst_ni,
      .start_i        (start),
      .abort_i        (1'b0),
      .conditional_i,
      .lu_count_i,
      .pos_i          (positions),
      .group_re_o     (group_re),
      .group_raddr_o  (group_raddr),
      .group_rdata_i  (group_rdata_q),
      .hdr_i,
      .bp1_i,
      .num_ppa_i,
      .am_i           (am),
      .cm0_i          (cm0),
      .sm_i           (sm),
      .cm1_i          (cm1),
      .ppa_avail_i    ('1),
      .ppa_re_o       (ppa_re),
      .ppa_raddr_o    (ppa_raddr),
      .ppa_rdata_i    (ppa_rdata_q),
      .am_o           (am_new),
      .sm_o           (sm_new),
      .cm1_o          (cm1_new),
      .num_ppa_o      (num_ppa_new),
      .ops_count_o    (ops_count),
      .ops_we_o       (ops_we),
      .ops_waddr_o    (ops_waddr),
      .ops_wdata_o    (ops_wdata),
      .outcome_we_o   (outcome_we),
      .outcome_waddr_o(outcome_waddr),
      .outcome_wdata_o(outcome_wdata),
      .done_o         (done),
      .corrupt_o      (corrupt)
  );

  thb_update_reloc_props #(
      .Lus (Lus),
      .Rows(Rows)
  ) u_props (
      .clk_i,
      .rst_ni,
      .start_i        (start),
      .conditional_i,
      .group_re_o     (group_re),
      .group_raddr_o  (group_raddr),
      .group_rdata_i  (group_rdata_q),
      .hdr_i,
      .bp1_i,
      .num_ppa_i,
      .am_i           (am),
      .cm0_i          (cm0),
      .sm_i           (sm),
      .cm1_i          (cm1),
      .ppa_re_o       (ppa_re),
      .ppa_raddr_o    (ppa_raddr),
      .ppa_rdata_i    (ppa_rdata_q),
      .outcome_we_o   (outcome_we),
      .outcome_waddr_o(outcome_waddr),
      .outcome_wdata_o(outcome_wdata),
      .done_o         (done),
      .corrupt_o      (corrupt)
  );

`ifdef FORMAL
  // Reset in the first cycle and the walk's start in the second. The counter
  // starts from its declared value, which only the proof uses.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] step_q = 2'd0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    if (step_q != 2'd2) step_q <= step_q + 2'd1;
  end

  assign start = (step_q == 2'd1);

  // The group and the old copy hold while the walk runs, as the decode's
  // outputs do in the engine
  logic                              conditional_q;
  logic             [  LuCountW-1:0] lu_count_q;
  thb_upd_entry_t   [       Lus-1:0] lus_q;
  thb_desc_hdr_t                     hdr_q;
  logic             [      PuaW-1:0] bp1_q;
  logic             [    CountW-1:0] num_ppa_q;
  logic             [4*FreeBits-1:0] maps_q;
  thb_upd_ppa_row_t [      Rows-1:0] rows_q;
  thb_upd_ppa_row_t                  other_row_q;

  always_ff @(posedge clk_i) begin
    conditional_q <= conditional_i;
    lu_count_q    <= lu_count_i;
    lus_q         <= lus_i;
    hdr_q         <= hdr_i;
    bp1_q         <= bp1_i;
    num_ppa_q     <= num_ppa_i;
    maps_q        <= {am_i, cm0_i, sm_i, cm1_i};
    rows_q        <= rows_i;
    other_row_q   <= other_row_i;
  end

  logic held;
  logic group_ok;

  assign held = (conditional_i == conditional_q) && (lu_count_i == lu_count_q) &&
      (lus_i == lus_q) && (hdr_i == hdr_q) && (bp1_i == bp1_q) && (num_ppa_i == num_ppa_q) &&
      ({am_i, cm0_i, sm_i, cm1_i} == maps_q) && (rows_i == rows_q) && (other_row_i == other_row_q);

  // One to Lus LUs at rising positions inside the free bits, the last one
  // below the top free bit so that its next position is free as well
  always_comb begin
    group_ok = (lu_count_i != '0) && (32'(lu_count_i) <= Lus);
    for (int lu = 0; lu < Lus; lu++) begin
      if (32'(lu_count_i) > lu) begin
        if (32'(lus_i[lu].pos) >= FreeBits - 1) group_ok = 1'b0;
        if ((lu > 0) && (lus_i[lu].pos <= lus_i[lu-1].pos)) group_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (step_q == 2'd0) reset_first : assume (!rst_ni);
    if (step_q != 2'd0) reset_off : assume (rst_ni);
    if (step_q != 2'd0) inputs_held : assume (held);
    group_shape : assume (group_ok);
    if (rst_ni) full_group_done_c : cover (done && (32'(lu_count_i) == Lus));
  end
`else
  assign start = 1'b0;
`endif

endmodule
