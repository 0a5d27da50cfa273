// Proof harness: the update engine with free neighbours and its datapath cut
`include "thb_assert.svh"

module thb_update_cas_formal
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Free inputs
    input thb_cfg_t                             cfg_i,
    input logic                [TimestampW-1:0] timestamp_i,
    input logic                                 upd_lu_valid_i,
    input thb_upd_lu_t                          upd_lu_i,
    input logic                                 excl_req_ready_i,
    input logic                                 excl_gnt_i,
    input logic                                 commit_ready_i,
    input logic                                 alloc_req_ready_i,
    input logic                                 alloc_rsp_valid_i,
    input thb_heap_alloc_rsp_t                  alloc_rsp_i,
    input logic                                 free_ready_i,
    input logic                                 blk_op_ready_i,
    input logic                                 cache_req_ready_i,
    input logic                                 cache_rsp_valid_i,
    input thb_cache_rsp_t                       cache_rsp_i
);

  logic                            upd_lu_ready;
  logic                            excl_req_valid;
  logic           [      LbnW-1:0] excl_req_lbn;
  logic                            excl_rel_valid;
  logic           [      LbnW-1:0] excl_rel_lbn;
  logic                            commit_valid;
  thb_commit_t                     commit;
  logic                            alloc_req_valid;
  logic           [SizeClassW-1:0] alloc_class;
  logic                            free_valid;
  thb_heap_free_t                  free;
  logic                            blk_op_valid;
  thb_blk_op_t                     blk_op;
  logic                            cache_req_valid;
  thb_cache_req_t                  cache_req;
  logic                            idle;
  thb_event_t                      events;
  logic                            clk_en;

  thb_update u_update (
      .clk_i,
      .rst_ni,
      .test_en_i        (1'b0),
      .cfg_i,
      .timestamp_i,
      .upd_lu_valid_i,
      .upd_lu_ready_o   (upd_lu_ready),
      .upd_lu_i,
      .excl_req_valid_o (excl_req_valid),
      .excl_req_ready_i,
      .excl_req_lbn_o   (excl_req_lbn),
      .excl_gnt_i,
      .excl_rel_valid_o (excl_rel_valid),
      .excl_rel_lbn_o   (excl_rel_lbn),
      .commit_valid_o   (commit_valid),
      .commit_ready_i,
      .commit_o         (commit),
      .alloc_req_valid_o(alloc_req_valid),
      .alloc_req_ready_i,
      .alloc_class_o    (alloc_class),
      .alloc_rsp_valid_i,
      .alloc_rsp_i,
      .free_valid_o     (free_valid),
      .free_ready_i,
      .free_o           (free),
      .blk_op_valid_o   (blk_op_valid),
      .blk_op_ready_i,
      .blk_op_o         (blk_op),
      .cache_req_valid_o(cache_req_valid),
      .cache_req_ready_i,
      .cache_req_o      (cache_req),
      .cache_rsp_valid_i,
      .cache_rsp_i,
      .idle_o           (idle),
      .events_o         (events),
      .clk_en_o         (clk_en)
  );

  thb_update_cas_props u_props (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .upd_lu_valid_i,
      .upd_lu_ready_o   (upd_lu_ready),
      .upd_lu_i,
      .excl_rel_valid_o (excl_rel_valid),
      .cache_req_valid_o(cache_req_valid),
      .cache_req_ready_i,
      .cache_req_o      (cache_req),
      .cache_rsp_valid_i,
      .cache_rsp_i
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

  // The configuration is written only while the engine is offline
  thb_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  always_comb begin
    if (start_q != 2'd2) reset_first : assume (!rst_ni);
    if (start_q == 2'd2) cfg_stable : assume (cfg_i == cfg_q);
  end

  // Answers only to requests taken
  // Each neighbour answers a request it took once, at the earliest in the next
  // cycle. Without these rules the solver also works through answers to
  // requests never sent, and the bounded proof does not finish in its limit.
  logic       fetch_sent;
  logic       write_sent;
  logic       fetch_answer;
  logic       write_answer;
  logic       id_known;
  logic [7:0] fetch_open_q;
  logic [7:0] write_open_q;
  logic       alloc_open_q;
  logic       excl_open_q;

  assign fetch_sent = cache_req_valid && cache_req_ready_i && cache_req.id[IdFetchBit];
  assign write_sent = cache_req_valid && cache_req_ready_i && (cache_req.id == IdWrite);
  assign fetch_answer = cache_rsp_valid_i && cache_rsp_i.id[IdFetchBit];
  assign write_answer = cache_rsp_valid_i && (cache_rsp_i.id == IdWrite);
  assign id_known = fetch_answer || write_answer || (cache_rsp_i.id == IdDir) ||
      (cache_rsp_i.id == IdCas);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_open_q <= '0;
      write_open_q <= '0;
      alloc_open_q <= 1'b0;
      excl_open_q  <= 1'b0;
    end else begin
      fetch_open_q <= fetch_open_q + 8'(fetch_sent) - 8'(fetch_answer);
      write_open_q <= write_open_q + 8'(write_sent) - 8'(write_answer);
      if (alloc_req_valid && alloc_req_ready_i) begin
        alloc_open_q <= 1'b1;
      end else if (alloc_rsp_valid_i) begin
        alloc_open_q <= 1'b0;
      end
      if (excl_req_valid && excl_req_ready_i) begin
        excl_open_q <= 1'b1;
      end else if (excl_gnt_i) begin
        excl_open_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      fetch_answered : assume (!fetch_answer || (fetch_open_q != '0));
      write_answered : assume (!write_answer || (write_open_q != '0));
      id_known_m : assume (!cache_rsp_valid_i || id_known);
      alloc_answered : assume (!alloc_rsp_valid_i || alloc_open_q);
      grant_answered : assume (!excl_gnt_i || excl_open_q);
    end
  end
`endif

endmodule
