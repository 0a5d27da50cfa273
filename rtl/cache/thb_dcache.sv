// Descriptor cache
//
// A 256 KiB, 8-way, write-back and write-allocate cache of 64-byte lines with
// SECDED per line. Client requests, replays of parked misses, fill installs and
// flush steps share one pipeline, and every decision is taken in S2.
// Misses park their request on an MSHR and replay once the line is in, which
// keeps requests to one line in arrival order. The cache runs on its own clock
// gate, apart from a few small registers that change while it is shut.
module thb_dcache
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Clients
    input  logic           [NumCacheClients-1:0] req_valid_i,
    output logic           [NumCacheClients-1:0] req_ready_o,
    input  thb_cache_req_t [NumCacheClients-1:0] req_i,
    output logic           [NumCacheClients-1:0] rsp_valid_o,
    output thb_cache_rsp_t                       rsp_o,

    // AXI4 master
    output logic          fill_req_valid_o,
    input  logic          fill_req_ready_i,
    output thb_fill_req_t fill_req_o,
    input  logic          fill_wake_i,
    input  logic          fill_rsp_valid_i,
    input  thb_fill_rsp_t fill_rsp_i,
    output logic          wb_req_valid_o,
    input  logic          wb_req_ready_i,
    output thb_wb_req_t   wb_req_o,
    input  logic          wb_rsp_valid_i,
    input  thb_wb_rsp_t   wb_rsp_i,

    output thb_event_t events_o,
    output logic       clk_en_o,
    output logic       wb_stall_o,

    // The block table waits for a write-back slot, and has given up waiting
    output logic blk_wait_o,
    input  logic blk_lossy_i
);

  `include "thb_assert.svh"

  logic                                 clk_gated;
  logic                                 clk_en;
  logic                                 clk_en_early;
  logic                                 clk_en_q;
  logic                                 wake_q;
  logic                                 wb_stall;
  logic                                 wb_stall_q;
  logic                                 blk_wait_q;
  logic                                 blk_lossy_q;
  logic                                 blk_lossy_seen_q;
  logic                                 blk_lossy_rise;
  logic                                 mshr_keep;
  logic                                 mshr_refused;
  logic                                 mshr_refused_any;
  logic                                 mshr_keep_waits;
  logic                                 mshr_only_keep_waits;
  logic                                 barrier_cut;
  logic                                 mshr_change_refuse;
  logic                                 park_keep;

  // S0 and S1
  logic                                 s0_busy;
  logic                                 s1_in_valid;
  logic                                 s1_in_ready;
  thb_dc_op_t                           s1_in;
  logic                                 s1_valid;
  thb_dc_kind_e                         next_kind;
  logic                                 s2_first;
  thb_dc_op_t                           s2_op;
  logic                                 s2_ready;
  thb_dc_set_t                          tag_read_set;
  logic                                 drained;
  logic                                 wb_room;
  logic                                 flush_take;
  logic                                 retry_take;
  logic                                 replay_take;

  // Tags
  logic                                 tag_read;
  logic               [    TagRowW-1:0] tag_row;
  logic                                 tag_write;
  thb_dc_set_t                          tag_write_set;
  logic               [    TagRowW-1:0] tag_write_row;

  // State
  thb_dc_set_t                          state_set;
  thb_dc_ways_t                         state_valid;
  thb_dc_ways_t                         state_dirty;
  thb_dc_ways_t                         state_pending;
  logic               [      PlruW-1:0] state_plru;
  logic                                 state_update;
  thb_dc_way_t                          state_way;
  logic                                 state_new_valid;
  logic                                 state_new_dirty;
  logic                                 state_new_pending;
  logic                                 state_touch;
  logic                                 inval_all;

  // MSHRs
  logic               [  LineAddrW-1:0] mshr_lookup_line;
  logic                                 mshr_hit;
  logic               [    MshrIdW-1:0] mshr_hit_idx;
  logic                                 mshr_hit_replay;
  logic               [    MshrIdW-1:0] mshr_read_idx;
  thb_dc_mshr_state_e                   mshr_state;
  thb_dc_way_t                          mshr_way;
  logic                                 mshr_err;
  logic                                 mshr_last;
  logic               [    MshrIdW-1:0] mshr_issue_idx;
  logic               [  LineAddrW-1:0] mshr_issue_line;
  logic               [    MshrIdW-1:0] mshr_alloc_idx;
  logic               [ MshrCountW-1:0] mshr_free;
  logic                                 mshr_active;
  logic                                 mshr_alloc;
  thb_dc_mshr_state_e                   mshr_alloc_state;
  logic                                 mshr_change;
  thb_dc_mshr_state_e                   mshr_change_state;
  logic                                 mshr_change_err;
  thb_dc_way_t                          mshr_new_way;
  logic                                 mshr_park;
  logic                                 mshr_replay;
  logic                                 mshr_freed;
  logic                                 retry_valid;
  logic                                 fill_pending;
  logic               [    MshrIdW-1:0] retry_idx;

  // Park buffer
  logic                                 park;
  logic                                 park_early;
  logic               [    MshrIdW-1:0] park_mshr;
  logic                                 park_ready;
  thb_dc_park_t                         park_payload;
  logic                                 wake;
  logic               [    MshrIdW-1:0] wake_mshr;
  logic                                 cand_valid;
  logic               [    MshrIdW-1:0] cand_mshr;
  thb_dc_park_t                         cand;
  logic               [ ParkCountW-1:0] park_free;
  logic                                 park_empty;
  logic                                 park_ready_any;

  // Write-back buffer
  logic                                 wb_hit;
  logic               [      WbIdW-1:0] wb_hit_idx;
  logic                                 wb_hit_ready;
  logic               [      LineW-1:0] wb_hit_data;
  thb_dc_ways_t                         wb_held;
  logic               [      WbIdW-1:0] wb_alloc_idx;
  logic               [   WbCountW-1:0] wb_free;
  logic                                 wb_idle;
  logic                                 wb_alloc;
  logic               [  LineAddrW-1:0] wb_alloc_line;
  logic                                 wb_reinstall;
  logic               [      WbIdW-1:0] wb_reinstall_idx;
  logic                                 wb_fill;
  logic               [      WbIdW-1:0] wb_fill_idx;
  logic               [      LineW-1:0] wb_fill_data;
  logic                                 wb_drop;
  logic               [      WbIdW-1:0] wb_drop_idx;
  logic                                 wb_release;
  logic                                 wb_error;
  logic                                 wb_alloc_held;
  logic                                 state_write;
  thb_dc_set_t                          state_write_set;
  thb_dc_way_t                          state_write_way;
  logic                                 state_write_valid;
  logic                                 state_write_dirty;
  logic                                 state_write_pending;
  logic                                 state_write_touch;
  logic                                 wb_redirty;
  thb_dc_set_t                          wb_redirty_set;
  thb_dc_way_t                          wb_redirty_way;
  logic                                 wb_pending;

  // S2 to S5
  logic                                 s2_valid;
  thb_dc_kind_e                         s2_kind;
  logic                                 s2_advance;
  logic                                 flush_step;
  logic                                 flush_again;
  logic                                 flush_wait;
  logic                                 count_hit;
  logic                                 count_miss;
  logic                                 issue;
  thb_dc_exec_t                         issue_op;
  logic                                 s3_valid;
  thb_dc_loc_t                          s3_loc;
  logic                                 s4_valid;
  thb_dc_loc_t                          s4_loc;
  logic                                 s5_valid;
  logic                                 inval;
  thb_dc_set_t                          inval_set;
  thb_dc_way_t                          inval_way;

  // Barrier engine
  logic                                 barrier_accept;
  logic                                 barrier_inval;
  logic               [    ClientW-1:0] barrier_req_client;
  logic               [CacheReqIdW-1:0] barrier_req_id;
  logic                                 barrier_idle;
  logic                                 flush_start;
  logic                                 barrier_busy;
  logic                                 quiescent;
  logic                                 barrier_rsp;
  logic               [    ClientW-1:0] barrier_client;
  logic               [CacheReqIdW-1:0] barrier_id;
  thb_cache_status_e                    barrier_status;
  logic                                 flush_issue;
  thb_dc_set_t                          flush_set;
  logic                                 flush_loss;

  // Events
  logic                                 ecc_corrected;
  logic                                 ecc_uncorrected;
  logic                                 dirty_loss;
  logic                                 mem_err;
  logic                                 hit_q;
  logic                                 miss_q;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  // The wake flop runs on the free clock so a fill announced one cycle ahead
  // turns the gated clock on for the cycle it arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= 1'b0;
    end else begin
      wake_q <= fill_wake_i;
    end
  end

  // Only work that moves something turns the gate on. Response and event pulses
  // fall on the free clock, and a fill always follows its wake.
  assign clk_en_early = s0_busy || s1_valid || s2_valid || s3_valid || s4_valid || s5_valid ||
      wake_q || park_ready_any || barrier_busy || fill_pending || wb_pending || blk_lossy_rise;

  // The port inputs come in last, because the gate sits near the root of the
  // clock tree and its enable is due about 500 ps before a flop's input
  assign clk_en = clk_en_early || ((req_valid_i & req_ready_o) != '0) || wb_rsp_valid_i;

  // Registered for the activity counter, to keep the ports off the enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // ---------------------------------------------------------------------------
  // Client arbiter and S0
  // ---------------------------------------------------------------------------
  assign drained = !s1_valid && !s2_valid && !s3_valid && !s4_valid && !s5_valid &&
      !mshr_active && park_empty;

  thb_dcache_s0 u_s0 (
      .clk_i           (clk_gated),
      .clk_free_i      (clk_i),
      .rst_ni,
      .req_valid_i,
      .req_ready_o,
      .req_i,
      .fill_rsp_valid_i,
      .fill_rsp_i,
      .flush_valid_i   (flush_issue),
      .flush_set_i     (flush_set),
      .flush_take_o    (flush_take),
      .retry_valid_i   (retry_valid),
      .retry_idx_i     (retry_idx),
      .retry_take_o    (retry_take),
      .replay_valid_i  (cand_valid),
      .replay_mshr_i   (cand_mshr),
      .replay_i        (cand),
      .replay_take_o   (replay_take),
      .issue_idx_o     (mshr_issue_idx),
      .issue_line_i    (mshr_issue_line),
      .mshr_free_i     (mshr_free),
      .park_free_i     (park_free),
      .wb_free_i       (wb_free),
      .wb_room_o       (wb_room),
      .wb_stall_i      (wb_stall),
      .blk_lossy_i     (blk_lossy_q),
      .mshr_refused_i  (mshr_refused_any),
      .keep_waits_i    (mshr_keep_waits),
      .barrier_idle_i  (barrier_idle),
      .drained_i       (drained),
      .quiescent_o     (quiescent),
      .s2_advance_i    (s2_advance),
      .s2_kind_i       (s2_kind),
      .barrier_accept_o(barrier_accept),
      .barrier_inval_o (barrier_inval),
      .barrier_client_o(barrier_req_client),
      .barrier_id_o    (barrier_req_id),
      .op_valid_o      (s1_in_valid),
      .op_ready_i      (s1_in_ready),
      .op_o            (s1_in),
      .busy_o          (s0_busy)
  );

  // ---------------------------------------------------------------------------
  // S1 and the tag array
  // ---------------------------------------------------------------------------
  // Every operation from S0 enters the S1 queue, whose head is S2's operation.
  // The tag row is read for the operation that S2 takes next: the one behind
  // the head, or the one arriving from S0 when the queue holds at most one.
  thb_dcache_s1 u_s1 (
      .clk_i      (clk_gated),
      .rst_ni,
      .in_valid_i (s1_in_valid),
      .in_ready_o (s1_in_ready),
      .in_i       (s1_in),
      .s2_valid_o (s2_valid),
      .s2_first_o (s2_first),
      .s2_op_o    (s2_op),
      .s2_ready_i (s2_ready),
      .s1_valid_o (s1_valid),
      .next_set_o (tag_read_set),
      .next_kind_o(next_kind)
  );

  // The row is read whether or not an operation comes, because S2 uses it only
  // in the cycle after it takes one. This keeps the request ports off the read.
  assign tag_read = next_kind != KindFill;

  thb_ram_1r1w #(
      .Depth      (NumSets),
      .Width      (TagRowW),
      .ReadAllRows(1'b1)
  ) u_tags (
      .clk_i  (clk_gated),
      .re_i   (tag_read),
      .raddr_i(tag_read_set),
      .rdata_o(tag_row),
      .we_i   (tag_write),
      .waddr_i(tag_write_set),
      .wdata_i(tag_write_row)
  );

  // ---------------------------------------------------------------------------
  // S2
  // ---------------------------------------------------------------------------
  thb_dcache_decide u_decide (
      .clk_i               (clk_gated),
      .rst_ni,
      .op_valid_i          (s2_valid),
      .op_first_i          (s2_first),
      .op_i                (s2_op),
      .op_ready_o          (s2_ready),
      .tag_row_i           (tag_row),
      .tag_write_o         (tag_write),
      .tag_write_set_o     (tag_write_set),
      .tag_write_row_o     (tag_write_row),
      .state_set_o         (state_set),
      .valid_i             (state_valid),
      .dirty_i             (state_dirty),
      .pending_i           (state_pending),
      .plru_i              (state_plru),
      .state_update_o      (state_update),
      .state_way_o         (state_way),
      .state_valid_o       (state_new_valid),
      .state_dirty_o       (state_new_dirty),
      .state_pending_o     (state_new_pending),
      .state_touch_o       (state_touch),
      .mshr_lookup_line_o  (mshr_lookup_line),
      .mshr_hit_i          (mshr_hit),
      .mshr_hit_idx_i      (mshr_hit_idx),
      .mshr_hit_replay_i   (mshr_hit_replay),
      .mshr_read_idx_o     (mshr_read_idx),
      .mshr_state_i        (mshr_state),
      .mshr_way_i          (mshr_way),
      .mshr_err_i          (mshr_err),
      .mshr_last_i         (mshr_last),
      .mshr_keep_i         (mshr_keep),
      .blk_lossy_i         (blk_lossy_q),
      .mshr_refused_i      (mshr_refused),
      .mshr_alloc_idx_i    (mshr_alloc_idx),
      .mshr_alloc_o        (mshr_alloc),
      .mshr_alloc_state_o  (mshr_alloc_state),
      .mshr_change_o       (mshr_change),
      .mshr_change_state_o (mshr_change_state),
      .mshr_change_err_o   (mshr_change_err),
      .mshr_change_refuse_o(mshr_change_refuse),
      .mshr_keep_o         (park_keep),
      .mshr_way_o          (mshr_new_way),
      .mshr_park_o         (mshr_park),
      .mshr_replay_o       (mshr_replay),
      .park_o              (park),
      .park_early_o        (park_early),
      .park_mshr_o         (park_mshr),
      .park_ready_o        (park_ready),
      .park_payload_o      (park_payload),
      .wake_o              (wake),
      .wake_mshr_o         (wake_mshr),
      .wb_hit_i            (wb_hit),
      .wb_hit_idx_i        (wb_hit_idx),
      .wb_hit_ready_i      (wb_hit_ready),
      .wb_hit_data_i       (wb_hit_data),
      .wb_held_i           (wb_held),
      .wb_alloc_idx_i      (wb_alloc_idx),
      .wb_none_i           (wb_free == '0),
      .wb_alloc_o          (wb_alloc),
      .wb_alloc_line_o     (wb_alloc_line),
      .wb_alloc_held_o     (wb_alloc_held),
      .wb_reinstall_o      (wb_reinstall),
      .wb_reinstall_idx_o  (wb_reinstall_idx),
      .s3_valid_i          (s3_valid),
      .s3_loc_i            (s3_loc),
      .s4_valid_i          (s4_valid),
      .s4_loc_i            (s4_loc),
      .issue_o             (issue),
      .issue_op_o          (issue_op),
      .kind_o              (s2_kind),
      .advance_o           (s2_advance),
      .mshr_freed_o        (mshr_freed),
      .flush_step_o        (flush_step),
      .flush_again_o       (flush_again),
      .flush_wait_o        (flush_wait),
      .hit_o               (count_hit),
      .miss_o              (count_miss)
  );

  thb_dcache_state u_state (
      .clk_i           (clk_gated),
      .rst_ni,
      .read_set_i      (state_set),
      .valid_o         (state_valid),
      .dirty_o         (state_dirty),
      .pending_o       (state_pending),
      .plru_o          (state_plru),
      .update_i        (state_write),
      .update_set_i    (state_write_set),
      .update_way_i    (state_write_way),
      .update_valid_i  (state_write_valid),
      .update_dirty_i  (state_write_dirty),
      .update_pending_i(state_write_pending),
      .update_touch_i  (state_write_touch),
      .inval_i         (inval),
      .inval_set_i     (inval_set),
      .inval_way_i     (inval_way),
      .inval_all_i     (inval_all)
  );

  // A flushed way whose write-back failed is marked dirty again through the
  // update port, only in a cycle when S2 is empty. Its flush is still running,
  // so no MSHR exists and the way is valid and not pending.
  assign state_write_set = s2_valid ? state_set : wb_redirty_set;

  always_comb begin
    state_write         = state_update && s2_advance;
    state_write_way     = state_way;
    state_write_valid   = state_new_valid;
    state_write_dirty   = state_new_dirty;
    state_write_pending = state_new_pending;
    state_write_touch   = state_touch;
    if (wb_redirty) begin
      state_write         = 1'b1;
      state_write_way     = wb_redirty_way;
      state_write_valid   = 1'b1;
      state_write_dirty   = 1'b1;
      state_write_pending = 1'b0;
      state_write_touch   = 1'b0;
    end
  end

  thb_dcache_mshr u_mshr (
      .clk_i          (clk_gated),
      .rst_ni,
      .lookup_line_i  (mshr_lookup_line),
      .lookup_hit_o   (mshr_hit),
      .lookup_idx_o   (mshr_hit_idx),
      .lookup_replay_o(mshr_hit_replay),
      .read_idx_i     (mshr_read_idx),
      .read_state_o   (mshr_state),
      .read_way_o     (mshr_way),
      .read_err_o     (mshr_err),
      .read_last_o    (mshr_last),
      .read_keep_o    (mshr_keep),
      .read_refused_o (mshr_refused),
      .refused_any_o  (mshr_refused_any),
      .keep_waits_o   (mshr_keep_waits),
      .keep_only_o    (mshr_only_keep_waits),
      .issue_idx_i    (mshr_issue_idx),
      .issue_line_o   (mshr_issue_line),
      .alloc_idx_o    (mshr_alloc_idx),
      .free_count_o   (mshr_free),
      .active_o       (mshr_active),
      .alloc_i        (mshr_alloc && s2_advance),
      .alloc_line_i   (mshr_lookup_line),
      .alloc_state_i  (mshr_alloc_state),
      .alloc_way_i    (mshr_new_way),
      .alloc_keep_i   (park_keep),
      .change_i       (mshr_change && s2_advance),
      .change_idx_i   (mshr_read_idx),
      .change_state_i (mshr_change_state),
      .change_way_i   (mshr_new_way),
      .change_err_i   (mshr_change_err),
      .change_refuse_i(mshr_change_refuse),
      .park_i         (mshr_park && s2_advance),
      .park_idx_i     (mshr_hit_idx),
      .park_keep_i    (park_keep),
      .replay_i       (mshr_replay && s2_advance),
      .replay_idx_i   (mshr_read_idx),
      .retry_kick_i   (mshr_freed || wb_release || blk_lossy_rise),
      .retry_take_i   (retry_take),
      .retry_valid_o  (retry_valid),
      .retry_idx_o    (retry_idx),
      .fill_req_valid_o,
      .fill_req_ready_i,
      .fill_req_o,
      .fill_pending_o (fill_pending)
  );

  thb_dcache_park u_park (
      .clk_i         (clk_gated),
      .rst_ni,
      .park_i        (park),
      .park_early_i  (park_early),
      .park_mshr_i   (park_mshr),
      .park_ready_i  (park_ready),
      .park_payload_i(park_payload),
      .wake_i        (wake && s2_advance),
      .wake_mshr_i   (wake_mshr),
      .cand_valid_o  (cand_valid),
      .cand_mshr_o   (cand_mshr),
      .cand_o        (cand),
      .cand_take_i   (replay_take),
      .free_count_o  (park_free),
      .empty_o       (park_empty),
      .ready_any_o   (park_ready_any)
  );

  thb_dcache_wb u_wb (
      .clk_i          (clk_gated),
      .rst_ni,
      .lookup_line_i  (mshr_lookup_line),
      .lookup_hit_o   (wb_hit),
      .lookup_idx_o   (wb_hit_idx),
      .lookup_ready_o (wb_hit_ready),
      .lookup_data_o  (wb_hit_data),
      .held_set_i     (state_set),
      .held_o         (wb_held),
      .alloc_idx_o    (wb_alloc_idx),
      .free_count_o   (wb_free),
      .idle_o         (wb_idle),
      .alloc_i        (wb_alloc && s2_advance),
      .alloc_line_i   (wb_alloc_line),
      .alloc_held_i   (wb_alloc_held),
      .reinstall_i    (wb_reinstall && s2_advance),
      .reinstall_idx_i(wb_reinstall_idx),
      .way_i          (state_way),
      .fill_i         (wb_fill),
      .fill_idx_i     (wb_fill_idx),
      .fill_data_i    (wb_fill_data),
      .drop_i         (wb_drop),
      .drop_idx_i     (wb_drop_idx),
      .inval_all_i    (inval_all),
      .resend_i       (flush_start),
      .redirty_ready_i(!s2_valid),
      .wb_req_valid_o,
      .wb_req_ready_i,
      .wb_req_o,
      .wb_rsp_valid_i,
      .wb_rsp_i,
      .release_o      (wb_release),
      .error_o        (wb_error),
      .redirty_o      (wb_redirty),
      .redirty_set_o  (wb_redirty_set),
      .redirty_way_o  (wb_redirty_way),
      .pending_o      (wb_pending),
      .stall_o        (wb_stall)
  );

  // The status copy runs on the free clock, since the gate may be shut in the
  // cycle after the last slot is refused or the first one is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_stall_q       <= 1'b0;
      blk_wait_q       <= 1'b0;
      blk_lossy_q      <= 1'b0;
      blk_lossy_seen_q <= 1'b0;
    end else begin
      wb_stall_q       <= wb_stall;
      blk_wait_q       <= wb_stall && mshr_keep_waits;
      blk_lossy_q      <= blk_lossy_i;
      blk_lossy_seen_q <= blk_lossy_q;
    end
  end

  assign wb_stall_o = wb_stall_q;
  assign blk_wait_o = blk_wait_q;

  // A block-table MSHR left waiting for a slot is retried once the block table
  // gives up, so that it answers its requests with errors
  assign blk_lossy_rise = blk_lossy_q && !blk_lossy_seen_q;

  // ---------------------------------------------------------------------------
  // S3 to S5
  // ---------------------------------------------------------------------------
  thb_dcache_data u_data (
      .clk_i            (clk_gated),
      .clk_free_i       (clk_i),
      .rst_ni,
      .issue_i          (issue),
      .issue_op_i       (issue_op),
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
      .barrier_rsp_i    (barrier_rsp),
      .barrier_client_i (barrier_client),
      .barrier_id_i     (barrier_id),
      .barrier_status_i (barrier_status),
      .rsp_valid_o,
      .rsp_o,
      .ecc_corrected_o  (ecc_corrected),
      .ecc_uncorrected_o(ecc_uncorrected),
      .dirty_loss_o     (dirty_loss),
      .mem_err_o        (mem_err),
      .flush_loss_o     (flush_loss)
  );

  // ---------------------------------------------------------------------------
  // Flush-all and invalidate-all
  // ---------------------------------------------------------------------------
  // Nothing left but block-table requests that wait for a slot in the stall
  assign barrier_cut = wb_stall && mshr_only_keep_waits && !s1_valid && !s2_valid && !s3_valid &&
      !s4_valid && !s5_valid;

  thb_dcache_barrier u_barrier (
      .clk_i        (clk_gated),
      .rst_ni,
      .accept_i     (barrier_accept),
      .inval_i      (barrier_inval),
      .client_i     (barrier_req_client),
      .id_i         (barrier_req_id),
      .empty_i      (quiescent),
      .cut_i        (barrier_cut),
      .room_i       (wb_room),
      .step_valid_o (flush_issue),
      .step_set_o   (flush_set),
      .step_taken_i (flush_take),
      .step_done_i  (flush_step),
      .step_again_i (flush_again),
      .step_wait_i  (flush_wait),
      .wb_release_i (wb_release),
      .wb_error_i   (wb_error),
      .wb_idle_i    (wb_idle),
      .flush_loss_i (flush_loss),
      .pipe_busy_i  (s3_valid || s4_valid || s5_valid),
      .wb_stall_i   (wb_stall),
      .idle_o       (barrier_idle),
      .busy_o       (barrier_busy),
      .inval_all_o  (inval_all),
      .flush_start_o(flush_start),
      .rsp_o        (barrier_rsp),
      .rsp_client_o (barrier_client),
      .rsp_id_o     (barrier_id),
      .rsp_status_o (barrier_status)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q  <= 1'b0;
      miss_q <= 1'b0;
    end else begin
      hit_q  <= count_hit;
      miss_q <= count_miss;
    end
  end

  always_comb begin
    events_o                 = '0;
    events_o.cache_hit       = hit_q;
    events_o.cache_miss      = miss_q;
    events_o.ecc_corrected   = ecc_corrected;
    events_o.ecc_uncorrected = ecc_uncorrected;
    events_o.dirty_loss      = dirty_loss;
    events_o.mem_err         = mem_err;
  end

  // Assertions
  `THB_ASSERT(fill_announced, fill_rsp_valid_i |-> wake_q)
  `THB_ASSERT(ready_onehot, $onehot0(req_ready_o))
  `THB_ASSERT(rsp_onehot, $onehot0(rsp_valid_o))
  `THB_ASSERT(redirty_during_flush, wb_redirty |-> !barrier_idle && !mshr_active)
`ifndef SYNTHESIS
  // One response per request
  for (genvar client = 0; client < NumCacheClients; client++) begin : g_client_checks
    int unsigned open_requests;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_requests <= 0;
      end else begin
        open_requests <= open_requests + 32'(req_valid_i[client] && req_ready_o[client]) -
            32'(rsp_valid_o[client]);
      end
    end

    `THB_ASSERT_HANDSHAKE(request_stable, req_valid_i[client], req_ready_o[client], req_i[client])
    `THB_ASSERT(response_has_request, rsp_valid_o[client] |-> open_requests != 0)
  end
`endif

endmodule
