// Proof harness: the cache's data stages with S2 and the clients left free
`include "thb_assert.svh"

module thb_dcache_cas_formal
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free inputs
    input logic                                track_i,
    input logic                                issue_i,
    input thb_dc_exec_t                        issue_op_i,
    input logic                                barrier_rsp_i,
    input logic              [    ClientW-1:0] barrier_client_i,
    input logic              [CacheReqIdW-1:0] barrier_id_i,
    input thb_cache_status_e                   barrier_status_i
);

  logic                                 s3_valid;
  thb_dc_loc_t                          s3_loc;
  logic                                 s4_valid;
  thb_dc_loc_t                          s4_loc;
  logic                                 s5_valid;
  logic                                 inval;
  thb_dc_set_t                          inval_set;
  thb_dc_way_t                          inval_way;
  logic                                 wb_fill;
  logic           [          WbIdW-1:0] wb_fill_idx;
  logic           [          LineW-1:0] wb_fill_data;
  logic                                 wb_drop;
  logic           [          WbIdW-1:0] wb_drop_idx;
  logic           [NumCacheClients-1:0] rsp_valid;
  thb_cache_rsp_t                       rsp;
  logic                                 ecc_corrected;
  logic                                 ecc_uncorrected;
  logic                                 dirty_loss;
  logic                                 mem_err;
  logic                                 flush_loss;

  thb_dcache_data u_data (
      .clk_i,
      .clk_free_i       (clk_i),
      .rst_ni,
      .issue_i,
      .issue_op_i,
      .s3_valid_o       (s3_valid),
      .s3_loc_o         (s3_loc),
      .s4_valid_o       (s4_valid),
      .s4_loc_o         (s4_loc),
      .s5_valid_o       (s5_valid),
      .inval_o          (inval),
      .inval_set_o      (inval_set),
      .inval_way_o      (inval_way),
      .wb_fill_o        (wb_fill),
      .wb_fill_idx_o    (wb_fill_idx),
      .wb_fill_data_o   (wb_fill_data),
      .wb_drop_o        (wb_drop),
      .wb_drop_idx_o    (wb_drop_idx),
      .barrier_rsp_i,
      .barrier_client_i,
      .barrier_id_i,
      .barrier_status_i,
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .ecc_corrected_o  (ecc_corrected),
      .ecc_uncorrected_o(ecc_uncorrected),
      .dirty_loss_o     (dirty_loss),
      .mem_err_o        (mem_err),
      .flush_loss_o     (flush_loss)
  );

  thb_dcache_cas_props u_props (
      .clk_i,
      .rst_ni,
      .track_i,
      .issue_i,
      .issue_op_i,
      .s3_valid_o (s3_valid),
      .s3_loc_o   (s3_loc),
      .s4_valid_o (s4_valid),
      .s4_loc_o   (s4_loc),
      .inval_o    (inval),
      .inval_set_o(inval_set),
      .inval_way_o(inval_way),
      .barrier_rsp_i,
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp)
  );

`ifdef FORMAL
  // Reset in the first two cycles, and free after them. The counter starts
  // from its declared value, which only the proof uses.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] start_q = 2'd0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 2'd1;
  end

  always_comb begin
    if (start_q != 2'd2) reset_first : assume (!rst_ni);
    if (rst_ni) begin
      client_in_range : assume (32'(issue_op_i.client) < NumCacheClients);
      // Ways 0 and 1 of sets 0, 1, 256 and 257: one line, another row of its
      // bank and other banks, which is every way two lines can meet
      small_ways : assume (issue_op_i.way[WayW-1:1] == '0);
      small_sets : assume (issue_op_i.set[SetW-2:1] == '0);
      // Every word of a line is handled alike, so word 0 stands for them all
      word_zero : assume (issue_op_i.cas_word == '0);
      barrier_client_in_range : assume (32'(barrier_client_i) < NumCacheClients);
    end
  end
`endif

endmodule
