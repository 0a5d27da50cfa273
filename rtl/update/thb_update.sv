// Update engine
//
// The engine takes one LB group at a time from the packer, locks the LB through
// the front end's exclusive port, reads the directory entry and the old
// descriptor, and builds the new descriptor in canonical form. It then
// allocates a heap block, writes the copy, swaps it into the directory by CAS,
// frees the old copy, reports the block-table counts and commits each host LU.
// The clock-gate enable is built from flops only: responses and the grant are
// registered first, and outgoing requests wait in registers on the free clock.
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

  // Ports reach the enable only through flops. A response or grant wakes the
  // engine the cycle after it arrives, and an LU on the port is taken only in a
  // cycle that a registered valid has already enabled.
  logic clk_gated;
  logic clk_en;
  logic work;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // The activity counter takes the enable a cycle late. The enable comes from
  // deep decode logic and leaves too little of the output budget otherwise.
  logic clk_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  // -------------------------------------------------------------------------
  // Group state
  // -------------------------------------------------------------------------

  thb_upd_state_e state_q, state_d;
  logic out_of_reset_q;

  logic err_pending;
  logic [LuCountW-1:0] lu_count;
  logic [MaxGroupLus-1:0][PosW-1:0] positions;
  logic [LbnW-1:0] lbn;
  thb_stream_e stream;
  logic [DirEntryW-1:0] scrub_dir;
  logic [TimestampW-1:0] stamp;
  logic excl_pending;
  logic granted;
  thb_upd_result_e result;
  logic aborted;
  logic [DirEntryW-1:0] old_entry;
  logic [SizeClassW-1:0] old_class;
  logic [DirEntryW-1:0] new_entry;
  logic [SizeClassW-1:0] new_class;
  logic new_alloc;
  logic committed;
  logic [7:0] outstanding;
  logic fetch_err;
  logic write_err;
  logic [DescLineW:0] fetch_ptr;
  logic [LineAddrW-1:0] old_line0;
  logic [LineAddrW-1:0] dir_line;
  logic [LineWordW-1:0] dir_word;
  logic [LineAddrW-1:0] new_line0;
  logic [1:0] new_granule;
  logic [1:0] old_granule;
  logic old_zero;
  logic old_beyond;
  logic scrub_stale;
  logic conditional;
  logic scrub_checked;
  logic alloc_pending_q;
  logic free_pending_q;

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

  // An LU that waits on the port is there in the next cycle too, and after an
  // LU that is not its group's last we expect the next one at once
  logic lu_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lu_on_q <= 1'b0;
    end else begin
      lu_on_q <= upd_lu_valid_i && !(upd_lu_ready_o && upd_lu_i.last);
    end
  end

  assign upd_lu_ready_o = out_of_reset_q && lu_on_q && ((state_q == StIdle) || (state_q == StTake));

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
  // Input registers
  // -------------------------------------------------------------------------

  thb_cfg_t cfg;
  logic rsp_valid;
  thb_cache_rsp_t rsp;
  logic rsp_wake;
  logic alloc_rsp_valid;
  thb_heap_alloc_rsp_t alloc_rsp;
  logic excl_gnt;

  thb_update_inputs u_inputs (
      .clk_free_i       (clk_i),
      .rst_ni,
      .cfg_i,
      .cfg_o            (cfg),
      .cache_rsp_valid_i,
      .cache_rsp_i,
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .rsp_wake_o       (rsp_wake),
      .alloc_rsp_valid_i,
      .alloc_rsp_i,
      .alloc_rsp_valid_o(alloc_rsp_valid),
      .alloc_rsp_o      (alloc_rsp),
      .excl_gnt_i,
      .excl_gnt_o       (excl_gnt)
  );

  // -------------------------------------------------------------------------
  // Old descriptor: fetch and decode
  // -------------------------------------------------------------------------

  logic dec_start;
  logic dec_empty;
  logic dec_abort;
  logic dec_line_we;
  logic [DescLineW:0] dec_lines_need;
  logic dec_maps_done;
  logic dec_corrupt;
  thb_desc_hdr_t old_hdr;
  logic [PuaW-1:0] old_bp1;
  logic [MapW-1:0] am_old;
  logic [MapW-1:0] cm0_old;
  logic [MapW-1:0] sm_old;
  logic [MapW-1:0] cm1_old;
  logic [1:0] ppa_old_we;
  logic [PpaPairW-1:0] ppa_old_waddr;
  thb_upd_ppa_pair_t ppa_old_wdata;
  logic [CountW-1:0] old_num_ppa;
  logic [CountW-1:0] ppa_avail;
  logic dec_busy;

  // Lines of the old copy are fetched and decoded from the fetch step up to
  // the writer, which shares the cache port with the fetch
  logic fetch_phase;
  assign fetch_phase = state_q inside {StFetch, StWalk, StFinal, StSize, StAllocWait, StEmit};

  assign dec_line_we = rsp_valid && rsp.id[IdFetchBit] && (rsp.status == CacheOk);

  thb_update_decode u_decode (
      .clk_i       (clk_gated),
      .rst_ni,
      .start_i     (dec_start),
      .empty_i     (dec_empty),
      .abort_i     (dec_abort),
      .granule_i   (old_granule),
      .lbn_i       (lbn),
      .line_we_i   (dec_line_we),
      .line_idx_i  (rsp.id[DescLineW-1:0]),
      .line_data_i (rsp.data),
      .lines_need_o(dec_lines_need),
      .maps_done_o (dec_maps_done),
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
      .ppa_avail_o (ppa_avail),
      .busy_o      (dec_busy)
  );

  // Old page pointers, read by the walk's translations, the block-form check
  // and the writer in turn
  logic ppa_old_re;
  logic [PpaRowW-1:0] ppa_old_raddr;
  thb_upd_ppa_row_t ppa_old_rdata;
  thb_upd_ppa_row_t ppa_old_rdata_next;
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

  thb_update_ppa u_ppa_old (
      .clk_i       (clk_gated),
      .rst_ni,
      .re_i        (ppa_old_re),
      .raddr_i     (ppa_old_raddr),
      .rdata_o     (ppa_old_rdata),
      .rdata_next_o(ppa_old_rdata_next),
      .we_i        (ppa_old_we),
      .waddr_i     (ppa_old_waddr),
      .wdata_i     (ppa_old_wdata)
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
      .abort_i        (state_q == StDrain),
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
      .ppa_avail_i    (ppa_avail),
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
  logic cm0_changed;
  thb_desc_hdr_t new_hdr;
  logic [PuaW-1:0] new_bp1;
  logic [MapW-1:0] cm0_new;

  thb_update_final u_final (
      .clk_i        (clk_gated),
      .rst_ni,
      .start_i      (fin_start),
      .lbn_i        (lbn),
      .stamp_i      (stamp),
      .old_hdr_i    (old_hdr),
      .old_bp1_i    (old_bp1),
      .am_i         (am_new),
      .cm0_i        (cm0_old),
      .sm_i         (sm_new),
      .cm1_i        (cm1_new),
      .num_ppa_i    (new_num_ppa),
      .ops_re_o     (fin_ops_re),
      .ops_raddr_o  (fin_ops_raddr),
      .ops_rdata_i  (ops_rdata),
      .ppa_avail_i  (ppa_avail),
      .ppa_re_o     (fin_ppa_re),
      .ppa_raddr_o  (fin_ppa_raddr),
      .ppa_rdata_i  (ppa_old_rdata),
      .hdr_o        (new_hdr),
      .bp1_o        (new_bp1),
      .cm0_o        (cm0_new),
      .cm0_changed_o(cm0_changed),
      .done_o       (fin_done)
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
      .cm0_start_i (fin_done && cm0_changed && (state_q == StFinal)),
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
    emit_hdr.size_class = new_class;
  end

  // -------------------------------------------------------------------------
  // Writer
  // -------------------------------------------------------------------------

  // The writer starts in the cycle the allocation response is taken, before the
  // group registers the new block's place, so its granule is taken here
  logic [1:0] emit_granule;
  assign emit_granule = cfg.heap_base[5:4] + alloc_rsp.offset[1:0];

  logic emit_start;
  logic emit_line_valid;
  logic emit_line_ready;
  logic [DescLineW-1:0] emit_line_idx;
  logic [LineW-1:0] emit_line_data;
  logic emit_done;
  logic emit_moves;

  thb_update_emit u_emit (
      .clk_i       (clk_gated),
      .rst_ni,
      .start_i     (emit_start),
      .granule_i   (emit_granule),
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
      .ppa_avail_i (ppa_avail),
      .ppa_re_o    (emit_ppa_re),
      .ppa_raddr_o (emit_ppa_raddr),
      .ppa_rdata_i (ppa_old_rdata),
      .ppa_next_i  (ppa_old_rdata_next),
      .line_valid_o(emit_line_valid),
      .line_ready_i(emit_line_ready),
      .line_idx_o  (emit_line_idx),
      .line_data_o (emit_line_data),
      .done_o      (emit_done),
      .moves_o     (emit_moves)
  );

  // -------------------------------------------------------------------------
  // Cache requests
  // -------------------------------------------------------------------------

  logic fetch_issue;
  logic dir_read;
  logic [LineAddrW-1:0] dir_read_line;
  logic cas_send;
  logic creq_take;
  logic creq_sent;
  logic creq_full;

  assign fetch_issue = fetch_phase && !fetch_err && (fetch_ptr < dec_lines_need) && !dec_corrupt;

  // The first line is read in the cycle the group decides to fetch
  logic line0_issue;
  logic fetch_req;
  assign line0_issue = (state_q == StDirGo) && !scrub_stale && !old_zero && !old_beyond;
  assign fetch_req   = fetch_issue || line0_issue;

  thb_update_creq u_creq (
      .clk_i            (clk_gated),
      .clk_free_i       (clk_i),
      .clk_en_i         (clk_en),
      .rst_ni,
      .state_i          (state_q),
      .fetch_i          (fetch_req),
      .fetch_ptr_i      (fetch_ptr),
      .old_line0_i      (old_line0),
      .dir_read_i       (dir_read),
      .dir_read_line_i  (dir_read_line),
      .cas_send_i       (cas_send),
      .dir_line_i       (dir_line),
      .dir_word_i       (dir_word),
      .cas_expect_i     (scrub_checked ? scrub_dir : old_entry),
      .cas_new_i        (new_entry),
      .new_class_i      (new_class),
      .new_granule_i    (new_granule),
      .new_line0_i      (new_line0),
      .emit_line_valid_i(emit_line_valid),
      .emit_line_idx_i  (emit_line_idx),
      .emit_line_data_i (emit_line_data),
      .emit_line_ready_o(emit_line_ready),
      .cache_req_valid_o,
      .cache_req_ready_i,
      .cache_req_o,
      .take_o           (creq_take),
      .sent_o           (creq_sent),
      .full_o           (creq_full)
  );

  // Responses, one cycle after the port. Write answers only count down the
  // outstanding requests and record an error, both on the free clock, so they
  // are taken from the port.
  logic rsp_dir;
  logic rsp_fetch;
  logic rsp_cas;
  logic rsp_err;
  logic write_err_in;
  logic quiet;
  assign rsp_dir = rsp_valid && (rsp.id == IdDir);
  assign rsp_fetch = rsp_valid && rsp.id[IdFetchBit];
  assign rsp_cas = rsp_valid && (rsp.id == IdCas);
  assign rsp_err = rsp.status != CacheOk;
  assign write_err_in = cache_rsp_valid_i && (cache_rsp_i.id == IdWrite) &&
      (cache_rsp_i.status != CacheOk);
  assign quiet = (outstanding == '0) && !rsp_wake;

  // -------------------------------------------------------------------------
  // Finish: block-table counts and commits
  // -------------------------------------------------------------------------

  logic fin_pass_start;
  logic fin_pass_done;
  logic fin_pass_busy;
  logic group_ok;
  logic write_done;

  assign group_ok = (result == GroupOk) && !aborted;

  thb_update_finish u_finish (
      .clk_i          (clk_gated),
      .clk_free_i     (clk_i),
      .clk_en_i       (clk_en),
      .rst_ni,
      .start_i        (fin_pass_start),
      .lu_count_i     (lu_count),
      .host_i         (!conditional),
      .ok_i           (group_ok),
      .result_i       (result),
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
  logic alloc_raise;
  logic lock_release;

  thb_update_seq u_seq (
      .clk_i            (clk_gated),
      .rst_ni,
      .state_i          (state_q),
      .take_first_i     (take_first),
      .take_last_i      (take_last),
      .granted_i        (granted || excl_gnt),
      .creq_take_i      (creq_take),
      .creq_empty_i     (!cache_req_valid_o),
      .quiet_i          (quiet),
      .rsp_dir_i        (rsp_dir),
      .rsp_cas_i        (rsp_cas),
      .rsp_err_i        (rsp_err),
      .scrub_stale_i    (scrub_stale),
      .old_zero_i       (old_zero),
      .old_beyond_i     (old_beyond),
      .fetch_err_i      (fetch_err),
      .dec_corrupt_i    (dec_corrupt),
      .dec_maps_done_i  (dec_maps_done),
      .walk_done_i      (walk_done),
      .walk_corrupt_i   (walk_corrupt),
      .fin_done_i       (fin_done),
      .size_done_i      (size_done),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_ok_i       (alloc_rsp.ok),
      .emit_done_i      (emit_done),
      .write_err_i      (write_err),
      .free_done_i      (!free_pending_q),
      .fin_pass_done_i  (fin_pass_done),
      .state_o          (state_d),
      .dir_read_o       (dir_read),
      .cas_send_o       (cas_send),
      .alloc_raise_o    (alloc_raise),
      .release_o        (lock_release),
      .dec_start_o      (dec_start),
      .dec_empty_o      (dec_empty),
      .dec_abort_o      (dec_abort),
      .walk_start_o     (walk_start),
      .fin_start_o      (fin_start),
      .size_start_o     (size_start),
      .emit_start_o     (emit_start),
      .fin_pass_start_o (fin_pass_start),
      .fail_set_o       (fail_set),
      .fail_result_o    (fail_result)
  );

  // Heap requests
  // Both valids run on the free clock, so the heap can take a request while the
  // engine's clock is off. The allocation is raised as the sizes are done, and
  // the engine waits for its response in StAllocWait. The free is raised as
  // the CAS answer is taken, or in StFree after a failure, once any free of the
  // last group has gone.
  logic free_push;
  thb_heap_free_t free_q;

  logic free_step;
  logic free_committed;
  assign free_step = (state_q == StFree) || (state_q == StCasWait) && rsp_cas;
  assign free_committed = (state_q == StCasWait) ? !rsp_err && rsp.cas_ok : committed;
  assign free_push = clk_en && free_step && !free_pending_q && new_alloc &&
      (free_committed ? (old_entry != '0) : 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_pending_q <= 1'b0;
      free_pending_q  <= 1'b0;
    end else begin
      if (clk_en && alloc_raise) begin
        alloc_pending_q <= 1'b1;
      end else if (alloc_pending_q && alloc_req_ready_i) begin
        alloc_pending_q <= 1'b0;
      end
      if (free_push) begin
        free_pending_q <= 1'b1;
      end else if (free_pending_q && free_ready_i) begin
        free_pending_q <= 1'b0;
      end
    end
  end

  // Free: the old copy after a commit, the new one after a failure
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else if (free_push) begin
      free_q.size_class <= free_committed ? old_class : new_class;
      free_q.offset     <= free_committed ? old_entry : new_entry;
    end
  end

  assign free_valid_o = free_pending_q;
  assign free_o = free_q;

  assign alloc_req_valid_o = alloc_pending_q;
  assign alloc_class_o = new_class;

  assign excl_req_valid_o = excl_pending;
  assign excl_req_lbn_o = lbn;
  assign excl_rel_valid_o = lock_release && granted;
  assign excl_rel_lbn_o = lbn;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      out_of_reset_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      out_of_reset_q <= 1'b1;
    end
  end

  thb_update_group u_group (
      .clk_i            (clk_gated),
      .clk_free_i       (clk_i),
      .rst_ni,
      .cfg_i            (cfg),
      .timestamp_i,
      .state_i          (state_q),
      .take_first_i     (take_first),
      .upd_lu_i,
      .excl_req_ready_i,
      .excl_gnt_i       (excl_gnt),
      .excl_rel_i       (excl_rel_valid_o),
      .creq_sent_i      (creq_sent),
      .fetch_take_i     (fetch_req && creq_take),
      .rsp_valid_i      (cache_rsp_valid_i),
      .rsp_i            (rsp),
      .rsp_dir_i        (rsp_dir),
      .rsp_fetch_i      (rsp_fetch),
      .write_err_i      (write_err_in),
      .rsp_cas_i        (rsp_cas),
      .rsp_err_i        (rsp_err),
      .dec_maps_done_i  (dec_maps_done),
      .old_class_i      (old_hdr.size_class),
      .desc_class_i     (desc_class),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .fail_set_i       (fail_set),
      .fail_result_i    (fail_result),
      .write_done_i     (write_done),
      .events_o,
      .err_pending_o    (err_pending),
      .lbn_o            (lbn),
      .stream_o         (stream),
      .scrub_dir_o      (scrub_dir),
      .stamp_o          (stamp),
      .excl_pending_o   (excl_pending),
      .granted_o        (granted),
      .result_o         (result),
      .aborted_o        (aborted),
      .old_entry_o      (old_entry),
      .old_class_o      (old_class),
      .new_entry_o      (new_entry),
      .new_class_o      (new_class),
      .new_alloc_o      (new_alloc),
      .committed_o      (committed),
      .outstanding_o    (outstanding),
      .fetch_err_o      (fetch_err),
      .write_err_o      (write_err),
      .fetch_ptr_o      (fetch_ptr),
      .old_line0_o      (old_line0),
      .dir_read_line_o  (dir_read_line),
      .dir_line_o       (dir_line),
      .dir_word_o       (dir_word),
      .new_line0_o      (new_line0),
      .new_granule_o    (new_granule),
      .old_granule_o    (old_granule),
      .old_zero_o       (old_zero),
      .old_beyond_o     (old_beyond),
      .scrub_stale_o    (scrub_stale),
      .conditional_o    (conditional),
      .scrub_checked_o  (scrub_checked)
  );

  // -------------------------------------------------------------------------
  // Status and clock enable
  // -------------------------------------------------------------------------

  assign idle_o = (state_q == StIdle) && !free_pending_q;

  // Waiting for a grant, a response, a line, the heap or room for a request
  // holds with the clock off
  logic fetch_work;
  logic fetch_abort;
  assign fetch_work  = fetch_issue && !creq_full || dec_busy;
  assign fetch_abort = (fetch_err || dec_corrupt) && quiet;

  always_comb begin
    unique case (state_q)
      StIdle: work = !out_of_reset_q;
      StTake, StDirWait, StCasWait: work = 1'b0;
      StLock: work = granted;
      StFetch: work = fetch_work || dec_maps_done || fetch_abort;
      StAllocWait: work = fetch_work;
      StEmit: work = !(emit_line_valid && creq_full) || emit_moves || fetch_work;
      StWriteWait, StDrain: work = quiet && !cache_req_valid_o;
      StFree: work = !free_pending_q;
      StFinish: work = fin_pass_busy;
      default: work = 1'b1;
    endcase
    if (err_pending) begin
      work = 1'b1;
    end
  end

  assign clk_en = work || upd_lu_ready_o || rsp_wake || alloc_rsp_valid || excl_gnt;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  `THB_ASSERT_HANDSHAKE(excl_req_stable, excl_req_valid_o, excl_req_ready_i, excl_req_lbn_o)
  `THB_ASSERT_HANDSHAKE(cache_req_stable, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT_HANDSHAKE(alloc_req_stable, alloc_req_valid_o, alloc_req_ready_i, alloc_class_o)
  `THB_ASSERT_HANDSHAKE(free_stable, free_valid_o, free_ready_i, free_o)
  `THB_ASSERT_HANDSHAKE(blk_op_stable, blk_op_valid_o, blk_op_ready_i, blk_op_o)
  `THB_ASSERT_HANDSHAKE(commit_stable, commit_valid_o, commit_ready_i, commit_o)
  `THB_ASSERT_KNOWN(clk_en_known, clk_en_o)
  `THB_ASSERT(group_one_lb, take && !take_first |-> upd_lu_i.lpn[LpnW-1:PosW] == lbn)
  `THB_ASSERT(group_one_stream, take && !take_first |-> upd_lu_i.stream == stream)
  `THB_ASSERT(grant_expected, excl_gnt |-> !granted && state_q inside {StTake, StLock})
  `THB_ASSERT(alloc_rsp_expected, alloc_rsp_valid |-> state_q == StAllocWait)
  `THB_ASSERT(alloc_single, alloc_raise |-> !alloc_pending_q)
  `THB_ASSERT(
      alloc_aligned,
      alloc_rsp_valid && alloc_rsp.ok |-> (alloc_rsp.offset & ((DirEntryW'(1) << new_class) - 1'b1)) == '0)
  `THB_ASSERT(host_cas_holds, rsp_cas && !rsp_err && !scrub_checked |-> rsp.cas_ok)
  `THB_ASSERT(heap_granule_aligned, state_q != StIdle |-> cfg.heap_base[3:0] == '0)

endmodule
