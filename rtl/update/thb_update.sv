// Update engine
//
// The engine takes one LB group at a time from the packer, locks the LB through
// the front end's exclusive port, reads the directory entry and the old
// descriptor, and builds the new descriptor in canonical form. It then
// allocates a heap block, writes the copy, swaps it into the directory by CAS,
// frees the old copy, reports the block-table counts and commits each host LU.
module thb_update
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      test_en_i,
    // dir_base, heap_base and heap_size only
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_cfg_t                  cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [TimestampW-1:0] timestamp_i,

    input  logic        upd_lu_valid_i,
    output logic        upd_lu_ready_o,
    input  thb_upd_lu_t upd_lu_i,

    output logic                   excl_req_valid_o,
    input  logic                   excl_req_ready_i,
    output logic        [LbnW-1:0] excl_req_lbn_o,
    input  logic                   excl_gnt_i,
    output logic                   excl_rel_valid_o,
    output logic        [LbnW-1:0] excl_rel_lbn_o,
    output logic                   commit_valid_o,
    input  logic                   commit_ready_i,
    output thb_commit_t            commit_o,

    output logic                                 alloc_req_valid_o,
    input  logic                                 alloc_req_ready_i,
    output logic                [SizeClassW-1:0] alloc_class_o,
    input  logic                                 alloc_rsp_valid_i,
    input  thb_heap_alloc_rsp_t                  alloc_rsp_i,
    output logic                                 free_valid_o,
    input  logic                                 free_ready_i,
    output thb_heap_free_t                       free_o,

    output logic        blk_op_valid_o,
    input  logic        blk_op_ready_i,
    output thb_blk_op_t blk_op_o,

    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    input  thb_cache_rsp_t cache_rsp_i,

    output logic       idle_o,
    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  // -------------------------------------------------------------------------
  // Clock gate
  // -------------------------------------------------------------------------

  // Responses and grants come without warning, so their valids and pulses go
  // into the enable directly, as do the readies of requests that are waiting.
  logic clk_gated;
  logic clk_en;
  logic work;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  assign clk_en = work || upd_lu_valid_i && upd_lu_ready_o || excl_gnt_i || cache_rsp_valid_i ||
      alloc_rsp_valid_i || excl_req_valid_o && excl_req_ready_i ||
      cache_req_valid_o && cache_req_ready_i || alloc_req_valid_o && alloc_req_ready_i ||
      free_valid_o && free_ready_i || blk_op_valid_o && blk_op_ready_i ||
      commit_valid_o && commit_ready_i;
  assign clk_en_o = clk_en;

  // -------------------------------------------------------------------------
  // Group state
  // -------------------------------------------------------------------------

  thb_upd_state_e state_q, state_d;
  logic out_of_reset_q;

  logic [LbnW-1:0] lbn_q;
  thb_stream_e stream_q;
  logic [DirEntryW-1:0] scrub_dir_q;
  logic [TimestampW-1:0] stamp_q;
  logic [LuCountW-1:0] lu_count;
  logic [MaxGroupLus-1:0][PosW-1:0] positions;
  logic excl_pending_q;
  logic granted_q;
  thb_upd_result_e result_q;
  logic aborted_q;
  logic [DirEntryW-1:0] old_entry_q;
  logic [SizeClassW-1:0] old_class_q;
  logic [DirEntryW-1:0] new_entry_q;
  logic [SizeClassW-1:0] new_class_q;
  logic new_alloc_q;
  logic committed_q;
  logic [7:0] outstanding_q;
  logic fetch_err_q;
  logic write_err_q;
  logic [DescLineW:0] fetch_ptr_q;
  logic [LineAddrW-1:0] old_line0_q;
  logic [LineAddrW-1:0] dir_line_q;
  logic [LineWordW-1:0] dir_word_q;

  logic conditional;
  assign conditional = (stream_q != StreamHost);

  // A scrub group checks its recorded entry only when scrub_dir is nonzero. With
  // scrub_dir 0 it commits per LU, like a GC group.
  logic scrub_checked;
  assign scrub_checked = (stream_q == StreamScrub) && (scrub_dir_q != '0);

  // Addresses
  // Byte and granule bits of the addresses are not needed past the line
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AddrW-1:0] dir_addr;
  logic [AddrW-1:0] new_addr;
  logic [AddrW-1:0] dir_entry_word;
  logic [AddrW-1:0] old_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AddrW-1:0] heap_end;
  logic old_beyond_q;
  logic old_zero_q;
  logic scrub_stale_q;
  logic [1:0] old_granule_q;
  logic alloc_ok_q;
  assign dir_addr = cfg_i.dir_base + AddrW'({upd_lu_i.lpn[LpnW-1:PosW], 2'b00});
  assign dir_entry_word = AddrW'(cache_rsp_i.data[32*dir_word_q+:32]);
  assign old_addr = cfg_i.heap_base + AddrW'({old_entry_q, 4'b0000});
  assign heap_end = AddrW'({old_entry_q, 4'b0000}) + AddrW'(16);

  // -------------------------------------------------------------------------
  // Intake and group buffer
  // -------------------------------------------------------------------------

  logic take;
  logic take_first;
  logic take_last;
  logic group_re_walk;
  logic [LuIdxW-1:0] group_raddr_walk;
  logic group_re_fin;
  logic [LuIdxW-1:0] group_raddr_fin;
  thb_upd_entry_t group_rdata;

  assign upd_lu_ready_o = out_of_reset_q && ((state_q == StIdle) || (state_q == StTake));

  thb_update_intake u_intake (
      .clk_i        (clk_gated),
      .rst_ni,
      .upd_lu_valid_i,
      .ready_i      (upd_lu_ready_o),
      .first_i      (state_q == StIdle),
      .upd_lu_i,
      .take_o       (take),
      .take_first_o (take_first),
      .take_last_o  (take_last),
      .lu_count_o   (lu_count),
      .pos_o        (positions),
      .group_re_i   (group_re_walk || group_re_fin),
      .group_raddr_i(group_re_fin ? group_raddr_fin : group_raddr_walk),
      .group_rdata_o(group_rdata)
  );

  // -------------------------------------------------------------------------
  // Old descriptor: fetch and decode
  // -------------------------------------------------------------------------

  logic dec_start;
  logic dec_empty;
  logic dec_abort;
  logic dec_line_we;
  logic [DescLineW:0] dec_lines_need;
  logic dec_done;
  logic dec_corrupt;
  thb_desc_hdr_t old_hdr;
  logic [PuaW-1:0] old_bp1;
  logic [MapW-1:0] am_old;
  logic [MapW-1:0] cm0_old;
  logic [MapW-1:0] sm_old;
  logic [MapW-1:0] cm1_old;
  logic ppa_old_we;
  logic [PpaRowW-1:0] ppa_old_waddr;
  thb_upd_ppa_row_t ppa_old_wdata;
  logic [CountW-1:0] old_num_ppa;
  logic dec_busy;

  assign dec_line_we = cache_rsp_valid_i && cache_rsp_i.id[IdFetchBit] &&
      (cache_rsp_i.status == CacheOk) && (state_q == StFetch);

  thb_update_decode u_decode (
      .clk_i       (clk_gated),
      .rst_ni,
      .start_i     (dec_start),
      .empty_i     (dec_empty),
      .abort_i     (dec_abort),
      .granule_i   (old_granule_q),
      .lbn_i       (lbn_q),
      .line_we_i   (dec_line_we),
      .line_idx_i  (cache_rsp_i.id[DescLineW-1:0]),
      .line_data_i (cache_rsp_i.data),
      .lines_need_o(dec_lines_need),
      .done_o      (dec_done),
      .corrupt_o   (dec_corrupt),
      .hdr_o       (old_hdr),
      .bp1_o       (old_bp1),
      .am_o        (am_old),
      .cm0_o       (cm0_old),
      .sm_o        (sm_old),
      .cm1_o       (cm1_old),
      .ppa_we_o    (ppa_old_we),
      .ppa_waddr_o (ppa_old_waddr),
      .ppa_wdata_o (ppa_old_wdata),
      .num_ppa_o   (old_num_ppa),
      .busy_o      (dec_busy)
  );

  // Old page pointers, read by the walk's translations, the block-form check
  // and the writer in turn
  logic ppa_old_re;
  logic [PpaRowW-1:0] ppa_old_raddr;
  thb_upd_ppa_row_t ppa_old_rdata;
  logic xlt_ppa_re;
  logic [PpaRowW-1:0] xlt_ppa_raddr;
  logic fin_ppa_re;
  logic [PpaRowW-1:0] fin_ppa_raddr;
  logic emit_ppa_re;
  logic [PpaRowW-1:0] emit_ppa_raddr;

  always_comb begin
    ppa_old_re    = xlt_ppa_re;
    ppa_old_raddr = xlt_ppa_raddr;
    if (state_q == StFinal) begin
      ppa_old_re    = fin_ppa_re;
      ppa_old_raddr = fin_ppa_raddr;
    end else if (state_q == StEmit) begin
      ppa_old_re    = emit_ppa_re;
      ppa_old_raddr = emit_ppa_raddr;
    end
  end

  thb_ram_1r1w #(
      .Depth(PpaRows),
      .Width($bits(thb_upd_ppa_row_t))
  ) u_ppa_old (
      .clk_i  (clk_gated),
      .re_i   (ppa_old_re),
      .raddr_i(ppa_old_raddr),
      .rdata_o(ppa_old_rdata),
      .we_i   (ppa_old_we),
      .waddr_i(ppa_old_waddr),
      .wdata_i(ppa_old_wdata)
  );

  // -------------------------------------------------------------------------
  // Walk: translations of the old descriptor and the new maps
  // -------------------------------------------------------------------------

  logic walk_start;
  logic walk_done;
  logic walk_corrupt;
  logic [MapW-1:0] am_new;
  logic [MapW-1:0] sm_new;
  logic [MapW-1:0] cm1_new;
  logic [CountW-1:0] new_num_ppa;
  logic [OpsAddrW:0] ops_count;
  logic ops_we;
  logic [OpsAddrW-1:0] ops_waddr;
  thb_upd_op_t ops_wdata;
  logic outcome_we;
  logic [LuIdxW-1:0] outcome_waddr;
  thb_upd_outcome_t outcome_wdata;

  thb_update_walk u_walk (
      .clk_i          (clk_gated),
      .rst_ni,
      .start_i        (walk_start),
      .conditional_i  (conditional),
      .lu_count_i     (lu_count),
      .pos_i          (positions),
      .group_re_o     (group_re_walk),
      .group_raddr_o  (group_raddr_walk),
      .group_rdata_i  (group_rdata),
      .hdr_i          (old_hdr),
      .bp1_i          (old_bp1),
      .num_ppa_i      (old_num_ppa),
      .am_i           (am_old),
      .cm0_i          (cm0_old),
      .sm_i           (sm_old),
      .cm1_i          (cm1_old),
      .ppa_re_o       (xlt_ppa_re),
      .ppa_raddr_o    (xlt_ppa_raddr),
      .ppa_rdata_i    (ppa_old_rdata),
      .am_o           (am_new),
      .sm_o           (sm_new),
      .cm1_o          (cm1_new),
      .num_ppa_o      (new_num_ppa),
      .ops_count_o    (ops_count),
      .ops_we_o       (ops_we),
      .ops_waddr_o    (ops_waddr),
      .ops_wdata_o    (ops_wdata),
      .outcome_we_o   (outcome_we),
      .outcome_waddr_o(outcome_waddr),
      .outcome_wdata_o(outcome_wdata),
      .done_o         (walk_done),
      .corrupt_o      (walk_corrupt)
  );

  logic ops_re;
  logic [OpsAddrW-1:0] ops_raddr;
  thb_upd_op_t ops_rdata;
  logic fin_ops_re;
  logic [OpsAddrW-1:0] fin_ops_raddr;
  logic emit_ops_re;
  logic [OpsAddrW-1:0] emit_ops_raddr;

  assign ops_re    = (state_q == StEmit) ? emit_ops_re : fin_ops_re;
  assign ops_raddr = (state_q == StEmit) ? emit_ops_raddr : fin_ops_raddr;

  thb_ram_1r1w #(
      .Depth(OpsDepth),
      .Width($bits(thb_upd_op_t))
  ) u_ops (
      .clk_i  (clk_gated),
      .re_i   (ops_re),
      .raddr_i(ops_raddr),
      .rdata_o(ops_rdata),
      .we_i   (ops_we),
      .waddr_i(ops_waddr),
      .wdata_i(ops_wdata)
  );

  logic outcome_re;
  logic [LuIdxW-1:0] outcome_raddr;
  thb_upd_outcome_t outcome_rdata;

  thb_ram_1r1w #(
      .Depth(MaxGroupLus),
      .Width($bits(thb_upd_outcome_t))
  ) u_outcome (
      .clk_i  (clk_gated),
      .re_i   (outcome_re),
      .raddr_i(outcome_raddr),
      .rdata_o(outcome_rdata),
      .we_i   (outcome_we),
      .waddr_i(outcome_waddr),
      .wdata_i(outcome_wdata)
  );

  // -------------------------------------------------------------------------
  // Canonical form, map sizes and the header
  // -------------------------------------------------------------------------

  logic fin_start;
  logic fin_done;
  thb_desc_hdr_t new_hdr;
  logic [PuaW-1:0] new_bp1;
  logic [MapW-1:0] cm0_new;

  thb_update_final u_final (
      .clk_i      (clk_gated),
      .rst_ni,
      .start_i    (fin_start),
      .lbn_i      (lbn_q),
      .stamp_i    (stamp_q),
      .old_hdr_i  (old_hdr),
      .old_bp1_i  (old_bp1),
      .am_i       (am_new),
      .cm0_i      (cm0_old),
      .sm_i       (sm_new),
      .cm1_i      (cm1_new),
      .num_ppa_i  (new_num_ppa),
      .ops_re_o   (fin_ops_re),
      .ops_raddr_o(fin_ops_raddr),
      .ops_rdata_i(ops_rdata),
      .ppa_re_o   (fin_ppa_re),
      .ppa_raddr_o(fin_ppa_raddr),
      .ppa_rdata_i(ppa_old_rdata),
      .hdr_o      (new_hdr),
      .bp1_o      (new_bp1),
      .cm0_o      (cm0_new),
      .done_o     (fin_done)
  );

  // Map forms, the map-header word and the class of the new copy
  logic size_start;
  logic size_done;
  logic [NumMaps-1:0] map_stored;
  thb_map_hdr_word_t map_hdr_word;
  logic [SizeClassW-1:0] desc_class;

  thb_update_layout u_layout (
      .clk_i       (clk_gated),
      .rst_ni,
      .start_i     (size_start),
      .hdr_i       (new_hdr),
      .am_i        (am_new),
      .cm0_i       (cm0_new),
      .sm_i        (sm_new),
      .cm1_i       (cm1_new),
      .map_stored_o(map_stored),
      .map_hdr_o   (map_hdr_word),
      .class_o     (desc_class),
      .done_o      (size_done)
  );

  // Header of the new copy with its class
  thb_desc_hdr_t emit_hdr;
  always_comb begin
    emit_hdr            = new_hdr;
    emit_hdr.size_class = new_class_q;
  end

  // -------------------------------------------------------------------------
  // Writer
  // -------------------------------------------------------------------------

  logic emit_start;
  logic emit_line_valid;
  logic emit_line_ready;
  logic [DescLineW-1:0] emit_line_idx;
  logic [LineW-1:0] emit_line_data;
  logic emit_done;
  logic [LineAddrW-1:0] new_line0_q;
  logic [1:0] new_granule_q;

  assign new_addr = cfg_i.heap_base + AddrW'({new_entry_q, 4'b0000});

  thb_update_emit u_emit (
      .clk_i       (clk_gated),
      .rst_ni,
      .start_i     (emit_start),
      .granule_i   (new_granule_q),
      .hdr_i       (emit_hdr),
      .bp1_i       (new_bp1),
      .map_hdr_i   (map_hdr_word),
      .map_stored_i(map_stored),
      .ops_count_i (ops_count),
      .am_i        (am_new),
      .cm0_i       (cm0_new),
      .sm_i        (sm_new),
      .cm1_i       (cm1_new),
      .ops_re_o    (emit_ops_re),
      .ops_raddr_o (emit_ops_raddr),
      .ops_rdata_i (ops_rdata),
      .ppa_re_o    (emit_ppa_re),
      .ppa_raddr_o (emit_ppa_raddr),
      .ppa_rdata_i (ppa_old_rdata),
      .line_valid_o(emit_line_valid),
      .line_ready_i(emit_line_ready),
      .line_idx_o  (emit_line_idx),
      .line_data_o (emit_line_data),
      .done_o      (emit_done)
  );

  // -------------------------------------------------------------------------
  // Cache requests
  // -------------------------------------------------------------------------

  logic fetch_issue;
  logic creq_take;
  logic creq_sent;

  assign fetch_issue = (state_q == StFetch) && !fetch_err_q &&
      (fetch_ptr_q < dec_lines_need) && !dec_corrupt;

  thb_update_creq u_creq (
      .clk_i            (clk_gated),
      .rst_ni,
      .state_i          (state_q),
      .fetch_i          (fetch_issue),
      .fetch_ptr_i      (fetch_ptr_q),
      .old_line0_i      (old_line0_q),
      .dir_line_i       (dir_line_q),
      .dir_word_i       (dir_word_q),
      .cas_expect_i     (scrub_checked ? scrub_dir_q : old_entry_q),
      .cas_new_i        (new_entry_q),
      .new_class_i      (new_class_q),
      .new_granule_i    (new_granule_q),
      .new_line0_i      (new_line0_q),
      .emit_line_valid_i(emit_line_valid),
      .emit_line_idx_i  (emit_line_idx),
      .emit_line_data_i (emit_line_data),
      .emit_line_ready_o(emit_line_ready),
      .cache_req_valid_o,
      .cache_req_ready_i,
      .cache_req_o,
      .take_o           (creq_take),
      .sent_o           (creq_sent)
  );

  // Responses
  logic rsp_dir;
  logic rsp_fetch;
  logic rsp_write;
  logic rsp_cas;
  logic rsp_err;
  assign rsp_dir   = cache_rsp_valid_i && (cache_rsp_i.id == IdDir);
  assign rsp_fetch = cache_rsp_valid_i && cache_rsp_i.id[IdFetchBit];
  assign rsp_write = cache_rsp_valid_i && (cache_rsp_i.id == IdWrite);
  assign rsp_cas   = cache_rsp_valid_i && (cache_rsp_i.id == IdCas);
  assign rsp_err   = cache_rsp_i.status != CacheOk;

  // -------------------------------------------------------------------------
  // Finish: block-table counts and commits
  // -------------------------------------------------------------------------

  logic fin_pass_start;
  logic fin_pass_done;
  logic fin_pass_busy;
  logic group_ok;
  logic write_done;

  assign group_ok = (result_q == GroupOk) && !aborted_q;

  thb_update_finish u_finish (
      .clk_i          (clk_gated),
      .rst_ni,
      .start_i        (fin_pass_start),
      .lu_count_i     (lu_count),
      .host_i         (!conditional),
      .ok_i           (group_ok),
      .result_i       (result_q),
      .group_re_o     (group_re_fin),
      .group_raddr_o  (group_raddr_fin),
      .group_rdata_i  (group_rdata),
      .outcome_re_o   (outcome_re),
      .outcome_raddr_o(outcome_raddr),
      .outcome_rdata_i(outcome_rdata),
      .blk_op_valid_o,
      .blk_op_ready_i,
      .blk_op_o,
      .commit_valid_o,
      .commit_ready_i,
      .commit_o,
      .write_done_o   (write_done),
      .done_o         (fin_pass_done),
      .busy_o         (fin_pass_busy)
  );

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------

  logic fail_set;
  thb_upd_result_e fail_result;

  thb_update_seq u_seq (
      .clk_i           (clk_gated),
      .rst_ni,
      .state_i         (state_q),
      .take_first_i    (take_first),
      .take_last_i     (take_last),
      .granted_i       (granted_q || excl_gnt_i),
      .creq_take_i     (creq_take),
      .creq_busy_i     (cache_req_valid_o),
      .quiet_i         (outstanding_q == '0),
      .rsp_dir_i       (rsp_dir),
      .rsp_cas_i       (rsp_cas),
      .rsp_err_i       (rsp_err),
      .scrub_stale_i   (scrub_stale_q),
      .old_zero_i      (old_zero_q),
      .old_beyond_i    (old_beyond_q),
      .fetch_err_i     (fetch_err_q),
      .dec_corrupt_i   (dec_corrupt),
      .dec_done_i      (dec_done),
      .walk_done_i     (walk_done),
      .walk_corrupt_i  (walk_corrupt),
      .fin_done_i      (fin_done),
      .size_done_i     (size_done),
      .alloc_req_ready_i,
      .alloc_rsp_valid_i,
      .alloc_ok_i      (alloc_ok_q),
      .emit_done_i     (emit_done),
      .write_err_i     (write_err_q),
      .free_done_i     (!free_valid_o || free_ready_i),
      .fin_pass_done_i (fin_pass_done),
      .state_o         (state_d),
      .dec_start_o     (dec_start),
      .dec_empty_o     (dec_empty),
      .dec_abort_o     (dec_abort),
      .walk_start_o    (walk_start),
      .fin_start_o     (fin_start),
      .size_start_o    (size_start),
      .emit_start_o    (emit_start),
      .fin_pass_start_o(fin_pass_start),
      .fail_set_o      (fail_set),
      .fail_result_o   (fail_result)
  );

  // Free: the old copy after a commit, the new one after a failure
  assign free_valid_o = (state_q == StFree) && new_alloc_q &&
      (committed_q ? (old_entry_q != '0) : 1'b1);
  assign free_o.size_class = committed_q ? old_class_q : new_class_q;
  assign free_o.offset = committed_q ? old_entry_q : new_entry_q;

  assign alloc_req_valid_o = (state_q == StAllocReq);
  assign alloc_class_o = new_class_q;

  assign excl_req_valid_o = excl_pending_q;
  assign excl_req_lbn_o = lbn_q;
  assign excl_rel_valid_o = (state_q == StRelease) && granted_q;
  assign excl_rel_lbn_o = lbn_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      out_of_reset_q <= 1'b0;
      lbn_q          <= '0;
      stream_q       <= StreamHost;
      scrub_dir_q    <= '0;
      stamp_q        <= '0;
      excl_pending_q <= 1'b0;
      granted_q      <= 1'b0;
      result_q       <= GroupOk;
      aborted_q      <= 1'b0;
      old_entry_q    <= '0;
      old_class_q    <= '0;
      new_entry_q    <= '0;
      new_class_q    <= '0;
      new_alloc_q    <= 1'b0;
      committed_q    <= 1'b0;
      outstanding_q  <= '0;
      fetch_err_q    <= 1'b0;
      write_err_q    <= 1'b0;
      fetch_ptr_q    <= '0;
      old_line0_q    <= '0;
      dir_line_q     <= '0;
      dir_word_q     <= '0;
      new_line0_q    <= '0;
      new_granule_q  <= '0;
      old_granule_q  <= '0;
      old_zero_q     <= 1'b0;
      old_beyond_q   <= 1'b0;
      scrub_stale_q  <= 1'b0;
      alloc_ok_q     <= 1'b0;
    end else begin
      state_q        <= state_d;
      out_of_reset_q <= 1'b1;

      // Intake
      if (take_first) begin
        lbn_q          <= upd_lu_i.lpn[LpnW-1:PosW];
        stream_q       <= upd_lu_i.stream;
        scrub_dir_q    <= upd_lu_i.scrub_dir;
        stamp_q        <= timestamp_i;
        excl_pending_q <= 1'b1;
        result_q       <= GroupOk;
        aborted_q      <= 1'b0;
        new_alloc_q    <= 1'b0;
        committed_q    <= 1'b0;
        fetch_err_q    <= 1'b0;
        write_err_q    <= 1'b0;
      end

      // Lock
      if (excl_pending_q && excl_req_ready_i) begin
        excl_pending_q <= 1'b0;
      end
      if (excl_gnt_i) begin
        granted_q <= 1'b1;
      end
      if (excl_rel_valid_o) begin
        granted_q <= 1'b0;
      end

      // Outstanding cache requests
      if (creq_sent && !cache_rsp_valid_i) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!creq_sent && cache_rsp_valid_i) begin
        outstanding_q <= outstanding_q - 1'b1;
      end

      // Directory entry and the old copy's place
      if (take_first) begin
        dir_line_q <= dir_addr[AddrW-1:LineOffW];
        dir_word_q <= dir_addr[LineOffW-1:2];
      end
      if ((state_q == StDirWait) && rsp_dir) begin
        old_entry_q <= dir_entry_word[DirEntryW-1:0];
      end
      if (state_q == StDirCheck) begin
        old_line0_q   <= old_addr[AddrW-1:LineOffW];
        old_granule_q <= old_addr[LineOffW-1:4];
        old_zero_q    <= (old_entry_q == '0);
        old_beyond_q  <= heap_end > cfg_i.heap_size;
        scrub_stale_q <= scrub_checked && (old_entry_q != scrub_dir_q);
        fetch_ptr_q   <= '0;
        if (scrub_checked && (old_entry_q != scrub_dir_q)) begin
          aborted_q <= 1'b1;
        end
      end
      if (fetch_issue && creq_take) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      if (rsp_fetch && rsp_err) begin
        fetch_err_q <= 1'b1;
      end
      if (dec_done && (state_q == StFetch)) begin
        old_class_q <= old_hdr.size_class;
      end

      // Allocation
      if (state_q == StSize) begin
        new_class_q <= desc_class;
      end
      if ((state_q == StAllocWait) && alloc_rsp_valid_i) begin
        new_entry_q <= alloc_rsp_i.offset;
        alloc_ok_q  <= alloc_rsp_i.ok;
      end
      if ((state_q == StAllocGot) && alloc_ok_q) begin
        new_alloc_q   <= 1'b1;
        new_line0_q   <= new_addr[AddrW-1:LineOffW];
        new_granule_q <= new_addr[LineOffW-1:4];
      end
      if (rsp_write && rsp_err) begin
        write_err_q <= 1'b1;
      end
      if ((state_q == StCasWait) && rsp_cas && !rsp_err) begin
        if (cache_rsp_i.cas_ok) begin
          committed_q <= 1'b1;
        end else begin
          aborted_q <= 1'b1;
        end
      end

      if (fail_set) begin
        result_q <= fail_result;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Events and status
  // -------------------------------------------------------------------------

  // Error events leave from a register, one cycle after the decision. A
  // refused allocation is raised by the heap alone.
  logic err_desc_q;
  logic err_mem_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      err_desc_q <= 1'b0;
      err_mem_q  <= 1'b0;
    end else begin
      err_desc_q <= fail_set && (fail_result == GroupErrDesc);
      err_mem_q  <= fail_set && (fail_result == GroupErrMem);
    end
  end

  always_comb begin
    events_o            = '0;
    events_o.write_done = write_done;
    events_o.desc_err   = err_desc_q;
    events_o.mem_err    = err_mem_q;
  end

  assign idle_o = (state_q == StIdle);

  // Waiting for a grant, a response, a ready or a line holds with the clock off
  always_comb begin
    unique case (state_q)
      StIdle: work = !out_of_reset_q;
      StTake, StDirWait, StAllocReq, StAllocWait, StCasWait: work = 1'b0;
      StLock: work = granted_q;
      StFetch: work = fetch_issue && !cache_req_valid_o || dec_busy || (outstanding_q == '0);
      StEmit: work = !(emit_line_valid && cache_req_valid_o);
      StWriteWait: work = (outstanding_q == '0) && !cache_req_valid_o;
      StFree: work = !free_valid_o;
      StFinish: work = fin_pass_busy;
      default: work = 1'b1;
    endcase
    if (err_desc_q || err_mem_q) begin
      work = 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  `THB_ASSERT_HANDSHAKE(excl_req_stable, excl_req_valid_o, excl_req_ready_i, excl_req_lbn_o)
  `THB_ASSERT_HANDSHAKE(cache_req_stable, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT_HANDSHAKE(alloc_req_stable, alloc_req_valid_o, alloc_req_ready_i, alloc_class_o)
  `THB_ASSERT_HANDSHAKE(free_stable, free_valid_o, free_ready_i, free_o)
  `THB_ASSERT_KNOWN(clk_en_known, clk_en_o)
  `THB_ASSERT(group_one_lb, take && !take_first |-> upd_lu_i.lpn[LpnW-1:PosW] == lbn_q)
  `THB_ASSERT(group_one_stream, take && !take_first |-> upd_lu_i.stream == stream_q)
  `THB_ASSERT(grant_expected, excl_gnt_i |-> !granted_q && state_q inside {StTake, StLock})
  `THB_ASSERT(alloc_rsp_expected, alloc_rsp_valid_i |-> state_q == StAllocWait)
  `THB_ASSERT(
      alloc_aligned,
      state_q == StAllocGot && alloc_ok_q |-> (new_entry_q & ((DirEntryW'(1) << new_class_q) - 1'b1)) == '0)
  `THB_ASSERT(rsp_expected, cache_rsp_valid_i |-> outstanding_q != '0 || creq_sent)
  `THB_ASSERT(host_cas_holds,
              rsp_cas && !rsp_err && !scrub_checked |-> cache_rsp_i.cas_ok)
  `THB_ASSERT(heap_granule_aligned, state_q != StIdle |-> cfg_i.heap_base[3:0] == '0)

endmodule
