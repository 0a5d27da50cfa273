// Descriptor cache
//
// 256 KiB, 8-way, 64-byte lines, write-back and write-allocate, SECDED per
// line. Requests from six clients, replays of parked misses, fill installs and
// flush steps share one six-stage pipeline, with every decision taken in S2.
// Misses park their request on an MSHR and replay once the line is in, which
// keeps requests to one line in arrival order. Everything but the wake flop
// and a copy of the enable runs on the cache's own clock gate.
module thb_dcache
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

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
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  localparam int unsigned InflightW = 3;

  logic                                     clk_gated;
  logic                                     clk_en;
  logic                                     clk_en_q;
  logic                                     wake_q;
  logic                                     ready_q;

  // Arbiter and S0
  logic               [NumCacheClients-1:0] grant_q;
  logic               [NumCacheClients-1:0] grant_d;
  logic               [        ClientW-1:0] grant_idx;
  logic               [NumCacheClients-1:0] arb_request;
  logic               [NumCacheClients-1:0] arb_grant;
  logic                                     grant_hold;
  logic               [NumCacheClients-1:0] barrier_op;
  logic               [NumCacheClients-1:0] accepted;
  logic                                     client_ok;
  logic                                     barrier_ok;
  thb_cache_req_t                           granted;
  logic                                     resources_ok;
  logic                                     quiescent;
  logic                                     higher_valid;
  logic                                     accept_client;
  logic                                     accept_barrier;

  logic                                     fill_queue_valid;
  logic                                     fill_queue_ready;
  logic                                     fill_queue_push_ready;
  thb_fill_rsp_t                            fill_queue_head;

  logic                                     select_fill;
  logic                                     select_flush;
  logic                                     select_retry;
  logic                                     select_replay;
  logic                                     select_client;
  logic                                     s1_in_valid;
  logic                                     s1_in_ready;
  thb_dc_op_t                               s1_in;
  logic                                     s1_valid;
  logic                                     s1_ready;
  thb_dc_op_t                               s1_op;
  logic                                     s0_wb_user;

  logic               [      InflightW-1:0] inflight_client_q;
  logic               [      InflightW-1:0] inflight_wb_q;
  logic               [      InflightW-1:0] client_entering;
  logic               [      InflightW-1:0] wb_user_entering;

  // Tags
  logic                                     tag_read;
  logic               [        TagRowW-1:0] tag_row;
  logic                                     tag_write;
  thb_dc_set_t                              tag_write_set;
  logic               [        TagRowW-1:0] tag_write_row;

  // State
  thb_dc_set_t                              state_set;
  thb_dc_ways_t                             state_valid;
  thb_dc_ways_t                             state_dirty;
  thb_dc_ways_t                             state_pending;
  logic               [          PlruW-1:0] state_plru;
  logic                                     state_update;
  thb_dc_way_t                              state_way;
  logic                                     state_new_valid;
  logic                                     state_new_dirty;
  logic                                     state_new_pending;
  logic                                     state_touch;
  logic                                     inval_all;

  // MSHRs
  logic               [      LineAddrW-1:0] mshr_lookup_line;
  logic                                     mshr_hit;
  logic               [        MshrIdW-1:0] mshr_hit_idx;
  logic                                     mshr_hit_replay;
  logic               [        MshrIdW-1:0] mshr_read_idx;
  thb_dc_mshr_state_e                       mshr_state;
  thb_dc_way_t                              mshr_way;
  logic                                     mshr_err;
  logic                                     mshr_last;
  logic               [        MshrIdW-1:0] mshr_issue_idx;
  logic               [      LineAddrW-1:0] mshr_issue_line;
  logic               [        MshrIdW-1:0] mshr_alloc_idx;
  logic               [     MshrCountW-1:0] mshr_free;
  logic                                     mshr_active;
  logic                                     mshr_alloc;
  thb_dc_mshr_state_e                       mshr_alloc_state;
  logic                                     mshr_change;
  thb_dc_mshr_state_e                       mshr_change_state;
  logic                                     mshr_change_err;
  thb_dc_way_t                              mshr_new_way;
  logic                                     mshr_park;
  logic                                     mshr_replay;
  logic                                     mshr_freed;
  logic                                     retry_valid;
  logic                                     fill_pending;
  logic               [        MshrIdW-1:0] retry_idx;

  // Park buffer
  logic                                     park;
  logic               [        MshrIdW-1:0] park_mshr;
  logic                                     park_ready;
  thb_dc_park_t                             park_payload;
  logic                                     wake;
  logic               [        MshrIdW-1:0] wake_mshr;
  logic                                     cand_valid;
  logic               [        MshrIdW-1:0] cand_mshr;
  thb_dc_park_t                             cand;
  logic               [     ParkCountW-1:0] park_free;
  logic                                     park_empty;
  logic                                     park_ready_any;

  // Write-back buffer
  logic                                     wb_hit;
  logic               [          WbIdW-1:0] wb_hit_idx;
  logic                                     wb_hit_ready;
  logic               [          LineW-1:0] wb_hit_data;
  thb_dc_ways_t                             wb_held;
  logic               [          WbIdW-1:0] wb_alloc_idx;
  logic               [       WbCountW-1:0] wb_free;
  logic                                     wb_all_free;
  logic                                     wb_alloc;
  logic               [      LineAddrW-1:0] wb_alloc_line;
  logic                                     wb_reinstall;
  logic               [          WbIdW-1:0] wb_reinstall_idx;
  logic                                     wb_fill;
  logic               [          WbIdW-1:0] wb_fill_idx;
  logic               [          LineW-1:0] wb_fill_data;
  logic                                     wb_drop;
  logic               [          WbIdW-1:0] wb_drop_idx;
  logic                                     wb_release;
  logic                                     wb_error;
  logic                                     wb_loss;
  logic                                     wb_pending;

  // S2 to S5
  logic                                     s2_valid;
  thb_dc_kind_e                             s2_kind;
  logic                                     s2_advance;
  logic                                     flush_step;
  logic                                     flush_again;
  logic                                     flush_wait;
  logic                                     count_hit;
  logic                                     count_miss;
  logic                                     issue;
  thb_dc_exec_t                             issue_op;
  logic                                     s3_valid;
  thb_dc_loc_t                              s3_loc;
  logic                                     s4_valid;
  thb_dc_loc_t                              s4_loc;
  logic                                     s5_valid;
  logic                                     inval;
  thb_dc_set_t                              inval_set;
  thb_dc_way_t                              inval_way;

  // Barrier engine
  logic                                     barrier_idle;
  logic                                     barrier_rsp;
  logic               [        ClientW-1:0] barrier_client;
  logic               [    CacheReqIdW-1:0] barrier_id;
  thb_cache_status_e                        barrier_status;
  logic                                     flush_issue;
  thb_dc_set_t                              flush_set;
  logic                                     flush_loss;

  // Events
  logic                                     ecc_corrected;
  logic                                     ecc_uncorrected;
  logic                                     dirty_loss;
  logic                                     mem_err;
  logic                                     hit_q;
  logic                                     miss_q;
  logic               [                1:0] wb_loss_count_q;
  logic                                     wb_loss_pulse;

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

  // The grant only has to move when a client other than the one granted asks
  assign clk_en = !ready_q || accept_client || accept_barrier ||
      (!grant_hold && ((req_valid_i & ~grant_q) != '0)) ||
      s1_valid || s2_valid || s3_valid || s4_valid || s5_valid ||
      (rsp_valid_o != '0) || hit_q || miss_q || (wb_loss_count_q != '0) ||
      ecc_corrected || ecc_uncorrected || dirty_loss || mem_err ||
      fill_queue_valid || wake_q || fill_rsp_valid_i || wb_rsp_valid_i ||
      park_ready_any || cand_valid || retry_valid ||
      !barrier_idle || fill_pending || wb_pending;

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
      .test_en_i(1'b0),
      .clk_o    (clk_gated)
  );

  // No request is taken until the first gated clock after reset
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Client arbiter and S0
  // ---------------------------------------------------------------------------
  // The grant is registered so that req_ready_o does not wait on req_valid_i.
  // It stays with a client that keeps asking and moves round-robin to the
  // others after each acceptance, so one busy client still gets every cycle.
  assign accepted    = req_valid_i & req_ready_o;
  assign grant_hold  = (grant_q & req_valid_i & ~accepted) != '0;
  assign arb_request = req_valid_i & ~accepted;

  thb_rr_arb #(
      .N(NumCacheClients)
  ) u_arbiter (
      .clk_i      (clk_gated),
      .rst_ni,
      .req_i      (arb_request),
      .grant_o    (arb_grant),
      // verilator lint_off PINCONNECTEMPTY
      // The grant is kept one-hot, so its index is not needed
      .grant_idx_o(),
      // verilator lint_on PINCONNECTEMPTY
      .advance_i  (!grant_hold && (arb_request != '0))
  );

  always_comb begin
    grant_d = grant_q;
    if (!grant_hold) begin
      if (arb_request != '0) begin
        grant_d = arb_grant;
      end else if (accepted != '0) begin
        grant_d = accepted;
      end
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_d;
    end
  end

  // One-hot select, so an index past the last client reads nothing
  always_comb begin
    granted   = '0;
    grant_idx = '0;
    for (int client = 0; client < NumCacheClients; client++) begin
      barrier_op[client] = (req_i[client].op == CacheFlushAll) ||
          (req_i[client].op == CacheInvalAll);
      if (grant_q[client]) begin
        granted   = granted | req_i[client];
        grant_idx = grant_idx | ClientW'(client);
      end
    end
  end

  // Room for everything already between S0 and S2 plus this request
  assign resources_ok = (mshr_free > MshrCountW'(inflight_client_q)) &&
      (park_free > ParkCountW'(inflight_client_q)) &&
      (wb_free > WbCountW'(inflight_wb_q));

  assign quiescent = !s1_valid && !s2_valid && !s3_valid && !s4_valid && !s5_valid &&
      !mshr_active && park_empty && !fill_queue_valid;

  assign select_fill = fill_queue_valid;
  assign select_flush = !select_fill && flush_issue;
  assign select_retry  = !select_fill && !select_flush && retry_valid &&
      (wb_free > WbCountW'(inflight_wb_q));
  assign select_replay = !select_fill && !select_flush && !select_retry && cand_valid;
  assign higher_valid = select_fill || select_flush || select_retry || select_replay;

  assign client_ok = ready_q && resources_ok && barrier_idle && !higher_valid && s1_in_ready;
  assign barrier_ok = ready_q && quiescent && barrier_idle;

  assign req_ready_o = grant_q & ((barrier_op & {NumCacheClients{barrier_ok}}) |
                                  (~barrier_op & {NumCacheClients{client_ok}}));

  assign accept_client = (accepted & ~barrier_op) != '0;
  assign accept_barrier = (accepted & barrier_op) != '0;
  assign select_client = accept_client;

  assign mshr_issue_idx = select_fill ? fill_queue_head.mshr : retry_idx;

  always_comb begin
    s1_in          = '0;
    s1_in.req.line = mshr_issue_line;
    if (select_fill) begin
      s1_in.kind     = KindFill;
      s1_in.mshr     = fill_queue_head.mshr;
      s1_in.fill_err = fill_queue_head.err;
      s1_in.req.data = fill_queue_head.data;
    end else if (select_flush) begin
      s1_in.kind     = KindFlush;
      s1_in.req.line = LineAddrW'(flush_set);
    end else if (select_retry) begin
      s1_in.kind = KindRetry;
      s1_in.mshr = retry_idx;
    end else if (select_replay) begin
      s1_in.kind   = KindReplay;
      s1_in.mshr   = cand_mshr;
      s1_in.client = cand.client;
      s1_in.req    = cand.req;
    end else begin
      s1_in.kind   = KindClient;
      s1_in.client = grant_idx;
      s1_in.req    = granted;
    end
  end

  assign s1_in_valid      = higher_valid || select_client;
  assign fill_queue_ready = select_fill && s1_in_ready;

  assign s0_wb_user       = (select_flush || select_retry || select_client) && s1_in_ready;

  // Fills arrive at most every other cycle and wait behind at most two
  // operations that can each stall S2 for three cycles, so five entries are
  // used at most. Seven keep the queue within the flop limit.
  thb_fifo #(
      .T    (thb_fill_rsp_t),
      .Depth(FillQueueDepth)
  ) u_fill_queue (
      .clk_i       (clk_gated),
      .rst_ni,
      .push_valid_i(fill_rsp_valid_i),
      .push_ready_o(fill_queue_push_ready),
      .push_i      (fill_rsp_i),
      .pop_valid_o (fill_queue_valid),
      .pop_ready_i (fill_queue_ready),
      .pop_o       (fill_queue_head),
      // verilator lint_off PINCONNECTEMPTY
      // Fills are taken by priority, so the level is not needed
      .level_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // S1 and the tag array
  // ---------------------------------------------------------------------------
  thb_skid #(
      .T(thb_dc_op_t)
  ) u_s1 (
      .clk_i      (clk_gated),
      .rst_ni,
      .in_valid_i (s1_in_valid),
      .in_ready_o (s1_in_ready),
      .in_i       (s1_in),
      .out_valid_o(s1_valid),
      .out_ready_i(s1_ready),
      .out_o      (s1_op)
  );

  assign tag_read = s1_valid && (s1_op.kind != KindFill);

  thb_ram_1r1w #(
      .Depth(NumSets),
      .Width(TagRowW)
  ) u_tags (
      .clk_i  (clk_gated),
      .re_i   (tag_read),
      .raddr_i(s1_op.req.line[SetW-1:0]),
      .rdata_o(tag_row),
      .we_i   (tag_write),
      .waddr_i(tag_write_set),
      .wdata_i(tag_write_row)
  );

  // Requests between S0 and the end of S2 that may need a resource
  assign client_entering  = inflight_client_q + InflightW'(select_client && s1_in_ready);
  assign wb_user_entering = inflight_wb_q + InflightW'(s0_wb_user);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_client_q <= '0;
      inflight_wb_q     <= '0;
    end else begin
      // The late S2 advance only selects between two precomputed counts
      inflight_client_q <= (s2_advance && (s2_kind == KindClient)) ?
          client_entering - InflightW'(1) : client_entering;
      inflight_wb_q <= (s2_advance && (s2_kind inside {KindClient, KindRetry, KindFlush})) ?
          wb_user_entering - InflightW'(1) : wb_user_entering;
    end
  end

  // ---------------------------------------------------------------------------
  // S2
  // ---------------------------------------------------------------------------
  thb_dcache_decide u_decide (
      .clk_i              (clk_gated),
      .rst_ni,
      .op_valid_i         (s1_valid),
      .op_ready_o         (s1_ready),
      .op_i               (s1_op),
      .tag_row_i          (tag_row),
      .tag_write_o        (tag_write),
      .tag_write_set_o    (tag_write_set),
      .tag_write_row_o    (tag_write_row),
      .state_set_o        (state_set),
      .valid_i            (state_valid),
      .dirty_i            (state_dirty),
      .pending_i          (state_pending),
      .plru_i             (state_plru),
      .state_update_o     (state_update),
      .state_way_o        (state_way),
      .state_valid_o      (state_new_valid),
      .state_dirty_o      (state_new_dirty),
      .state_pending_o    (state_new_pending),
      .state_touch_o      (state_touch),
      .mshr_lookup_line_o (mshr_lookup_line),
      .mshr_hit_i         (mshr_hit),
      .mshr_hit_idx_i     (mshr_hit_idx),
      .mshr_hit_replay_i  (mshr_hit_replay),
      .mshr_read_idx_o    (mshr_read_idx),
      .mshr_state_i       (mshr_state),
      .mshr_way_i         (mshr_way),
      .mshr_err_i         (mshr_err),
      .mshr_last_i        (mshr_last),
      .mshr_alloc_idx_i   (mshr_alloc_idx),
      .mshr_alloc_o       (mshr_alloc),
      .mshr_alloc_state_o (mshr_alloc_state),
      .mshr_change_o      (mshr_change),
      .mshr_change_state_o(mshr_change_state),
      .mshr_change_err_o  (mshr_change_err),
      .mshr_way_o         (mshr_new_way),
      .mshr_park_o        (mshr_park),
      .mshr_replay_o      (mshr_replay),
      .park_o             (park),
      .park_mshr_o        (park_mshr),
      .park_ready_o       (park_ready),
      .park_payload_o     (park_payload),
      .wake_o             (wake),
      .wake_mshr_o        (wake_mshr),
      .wb_hit_i           (wb_hit),
      .wb_hit_idx_i       (wb_hit_idx),
      .wb_hit_ready_i     (wb_hit_ready),
      .wb_hit_data_i      (wb_hit_data),
      .wb_held_i          (wb_held),
      .wb_alloc_idx_i     (wb_alloc_idx),
      .wb_alloc_o         (wb_alloc),
      .wb_alloc_line_o    (wb_alloc_line),
      .wb_reinstall_o     (wb_reinstall),
      .wb_reinstall_idx_o (wb_reinstall_idx),
      .s3_valid_i         (s3_valid),
      .s3_loc_i           (s3_loc),
      .s4_valid_i         (s4_valid),
      .s4_loc_i           (s4_loc),
      .inval_i            (inval),
      .inval_set_i        (inval_set),
      .inval_way_i        (inval_way),
      .issue_o            (issue),
      .issue_op_o         (issue_op),
      .valid_o            (s2_valid),
      .kind_o             (s2_kind),
      .advance_o          (s2_advance),
      .mshr_freed_o       (mshr_freed),
      .flush_step_o       (flush_step),
      .flush_again_o      (flush_again),
      .flush_wait_o       (flush_wait),
      .hit_o              (count_hit),
      .miss_o             (count_miss)
  );

  thb_dcache_state u_state (
      .clk_i           (clk_gated),
      .rst_ni,
      .read_set_i      (state_set),
      .valid_o         (state_valid),
      .dirty_o         (state_dirty),
      .pending_o       (state_pending),
      .plru_o          (state_plru),
      .update_i        (state_update && s2_advance),
      .update_set_i    (state_set),
      .update_way_i    (state_way),
      .update_valid_i  (state_new_valid),
      .update_dirty_i  (state_new_dirty),
      .update_pending_i(state_new_pending),
      .update_touch_i  (state_touch),
      .inval_i         (inval),
      .inval_set_i     (inval_set),
      .inval_way_i     (inval_way),
      .inval_all_i     (inval_all)
  );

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
      .issue_idx_i    (mshr_issue_idx),
      .issue_line_o   (mshr_issue_line),
      .alloc_idx_o    (mshr_alloc_idx),
      .free_count_o   (mshr_free),
      .active_o       (mshr_active),
      .alloc_i        (mshr_alloc && s2_advance),
      .alloc_line_i   (mshr_lookup_line),
      .alloc_state_i  (mshr_alloc_state),
      .alloc_way_i    (mshr_new_way),
      .change_i       (mshr_change && s2_advance),
      .change_idx_i   (mshr_read_idx),
      .change_state_i (mshr_change_state),
      .change_way_i   (mshr_new_way),
      .change_err_i   (mshr_change_err),
      .park_i         (mshr_park && s2_advance),
      .park_idx_i     (mshr_hit_idx),
      .replay_i       (mshr_replay && s2_advance),
      .replay_idx_i   (mshr_read_idx),
      .retry_kick_i   (mshr_freed || wb_release),
      .retry_take_i   (select_retry && s1_in_ready),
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
      .park_mshr_i   (park_mshr),
      .park_ready_i  (park_ready),
      .park_payload_i(park_payload),
      .wake_i        (wake && s2_advance),
      .wake_mshr_i   (wake_mshr),
      .cand_valid_o  (cand_valid),
      .cand_mshr_o   (cand_mshr),
      .cand_o        (cand),
      .cand_take_i   (select_replay && s1_in_ready),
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
      .all_free_o     (wb_all_free),
      .alloc_i        (wb_alloc && s2_advance),
      .alloc_line_i   (wb_alloc_line),
      .reinstall_i    (wb_reinstall && s2_advance),
      .reinstall_idx_i(wb_reinstall_idx),
      .reinstall_way_i(state_way),
      .fill_i         (wb_fill),
      .fill_idx_i     (wb_fill_idx),
      .fill_data_i    (wb_fill_data),
      .drop_i         (wb_drop),
      .drop_idx_i     (wb_drop_idx),
      .inval_all_i    (inval_all),
      .wb_req_valid_o,
      .wb_req_ready_i,
      .wb_req_o,
      .wb_rsp_valid_i,
      .wb_rsp_i,
      .release_o      (wb_release),
      .error_o        (wb_error),
      .loss_o         (wb_loss),
      .pending_o      (wb_pending)
  );

  // ---------------------------------------------------------------------------
  // S3 to S5
  // ---------------------------------------------------------------------------
  thb_dcache_data u_data (
      .clk_i            (clk_gated),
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
  thb_dcache_barrier u_barrier (
      .clk_i        (clk_gated),
      .rst_ni,
      .accept_i     (accept_barrier),
      .inval_i      (granted.op == CacheInvalAll),
      .client_i     (grant_idx),
      .id_i         (granted.id),
      .room_i       (wb_free > WbCountW'(inflight_wb_q)),
      .step_valid_o (flush_issue),
      .step_set_o   (flush_set),
      .step_taken_i (select_flush && s1_in_ready),
      .step_done_i  (flush_step),
      .step_again_i (flush_again),
      .step_wait_i  (flush_wait),
      .wb_release_i (wb_release),
      .wb_error_i   (wb_error),
      .wb_all_free_i(wb_all_free),
      .flush_loss_i (flush_loss),
      .pipe_busy_i  (s3_valid || s4_valid || s5_valid),
      .idle_o       (barrier_idle),
      .inval_all_o  (inval_all),
      .rsp_o        (barrier_rsp),
      .rsp_client_o (barrier_client),
      .rsp_id_o     (barrier_id),
      .rsp_status_o (barrier_status)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // A lost write-back waits for a cycle without a lost line from S4
  assign wb_loss_pulse = (wb_loss_count_q != '0) && !dirty_loss;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q           <= 1'b0;
      miss_q          <= 1'b0;
      wb_loss_count_q <= '0;
    end else begin
      hit_q           <= count_hit;
      miss_q          <= count_miss;
      wb_loss_count_q <= wb_loss_count_q + 2'(wb_loss) - 2'(wb_loss_pulse);
    end
  end

  always_comb begin
    events_o                 = '0;
    events_o.cache_hit       = hit_q;
    events_o.cache_miss      = miss_q;
    events_o.ecc_corrected   = ecc_corrected;
    events_o.ecc_uncorrected = ecc_uncorrected;
    events_o.dirty_loss      = dirty_loss || wb_loss_pulse;
    events_o.mem_err         = mem_err;
  end

  // Assertions
  `THB_ASSERT(fill_queue_never_full, fill_rsp_valid_i |-> fill_queue_push_ready)
  `THB_ASSERT(fill_announced, fill_rsp_valid_i |-> wake_q)
  `THB_ASSERT(ready_onehot, $onehot0(req_ready_o))
  `THB_ASSERT(no_ready_in_first_cycle, !ready_q |-> req_ready_o == '0)
  `THB_ASSERT(rsp_onehot, $onehot0(rsp_valid_o))
  `THB_ASSERT(wb_loss_count_bounded, !(wb_loss && (wb_loss_count_q == 2'd3)))
  `THB_ASSERT(inflight_bounded, inflight_wb_q <= InflightW'(3))
  `THB_ASSERT(gated_clock_on_for_response, (rsp_valid_o != '0) |-> clk_en)
  `THB_ASSERT(barrier_starts_empty, accept_barrier |-> quiescent)
  `THB_ASSERT(grant_onehot, $onehot0(grant_q))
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
