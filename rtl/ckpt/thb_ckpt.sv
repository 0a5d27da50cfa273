// Checkpoint
//
// A checkpoint raises hold and waits for the write path's quiet point, where it
// skips itself if nothing was programmed since the last commit. It then takes
// its image PBs from the block table, spills the heap, flushes the cache and
// copies the directory, heap, heap metadata and block table into those PBs,
// up to 64 programs in flight, each image PB's unit 0 first. Two copies of the
// commit record are appended to the record log in the anchor PBs, and the
// image the record replaces (or the attempt's own, after a failure) is erased
// back into the pool. The same unit also runs the lone flush of CMD.FLUSH.
module thb_ckpt
  import thb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      test_en_i,
    input thb_cfg_t                  cfg_i,
    input logic     [TimestampW-1:0] timestamp_i,

    // Requests
    input logic                cmd_ckpt_i,
    input logic                cmd_flush_i,
    input logic                timer_i,
    input logic                gc_req_i,
    input logic                format_done_i,
    input logic [CkptGenW-1:0] format_gen_i,
    input logic                recover_done_i,

    // Image and newest record as loaded by recovery
    input logic                                recover_image_valid_i,
    input logic [  CkptListW-1:0]              recover_image_index_i,
    input logic [       PbnW-1:0]              recover_image_pbn_i,
    input logic                                recover_load_i,
    input logic [   CkptGenW-1:0]              recover_gen_i,
    input logic [ NumStreams-1:0][SerialW-1:0] recover_floor_i,
    input logic [CkptAnchorW-1:0]              recover_anchor_i,
    input logic [         PosW:0]              recover_write_i,
    input logic [CkptAnchors-1:0]              recover_anchor_bad_i,
    input logic [  CkptAnchorW:0]              recover_next_i,
    input logic [       PbnW-1:0]              recover_image_pbs_i,

    input  logic other_busy_i,
    output logic busy_o,
    output logic pending_o,
    output logic flush_busy_o,

    // Quiet point
    output logic hold_o,
    input  logic packer_quiet_i,
    input  logic gc_quiet_i,
    input  logic update_idle_i,
    input  logic blocks_idle_i,
    input  logic blocks_lost_i,

    input thb_wr_snapshot_t                               snapshot_i,
    input logic             [NumStreams-1:0][SerialW-1:0] serial_next_i,

    // Block table: image PB grants, the PBs kept for them, and releases
    input  logic          [PbnW-1:0] free_count_i,
    output logic                     pb_req_valid_o,
    input  logic                     pb_req_ready_i,
    input  logic                     pb_gnt_valid_i,
    // Only the PBN is read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_pb_grant_t            pb_gnt_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [PbnW-1:0] pb_need_o,
    output logic                     release_o,
    output logic                     blk_op_valid_o,
    input  logic                     blk_op_ready_i,
    output thb_blk_op_t              blk_op_o,

    // GC's set-aside victims released by a checkpoint's end, erased in its
    // release
    input  logic            released_valid_i,
    input  logic [PbnW-1:0] released_pbn_i,
    output logic            released_take_o,

    // Heap spill
    output logic spill_req_o,
    input  logic spill_done_i,

    // Committed state
    output logic [NumStreams-1:0][SerialW-1:0] erase_floor_o,
    output logic [  CkptGenW-1:0]              generation_o,
    output logic                               end_o,

    // Descriptor cache, client ClientCkpt
    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    // Only the status is read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_cache_rsp_t cache_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // Flash command unit, client FlashClientCkpt
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    // Only the status and local tag are read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_flash_cpl_t flash_cpl_i,
    // verilator lint_on UNUSEDSIGNAL

    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  localparam int unsigned NumLocalTags = 64;
  localparam int unsigned LocalTagW = $clog2(NumLocalTags);
  // The largest image is 2^28 heap units plus at most 2^24 for the other
  // regions, so 29 bits count every unit of it
  localparam int unsigned UnitW = 29;
  localparam int unsigned NumRegions = 4;
  localparam int unsigned RegionW = $clog2(NumRegions);
  localparam int unsigned MetaLinesW = 23;
  localparam int unsigned ListAddrW = CkptListW + 1;
  localparam int unsigned ExponentW = 5;
  localparam logic [ExponentW-1:0] RetryFirst = ExponentW'(10);
  localparam logic [ExponentW-1:0] RetryLast = ExponentW'(24);

  typedef enum logic [4:0] {
    StIdle,
    StFlushOnly,
    StQuiet,
    StCheck,
    StGrant,
    StSpill,
    StFlush,
    StSize,
    StRound,
    StSum,
    StTotal,
    StPlan,
    StImage,
    StLog,
    StLogWait,
    StRelease
  } state_e;


  logic                                             clk_gated;
  logic                                             clk_en;
  logic                                             clk_en_q;
  logic                                             started_q;
  logic                                             work;
  logic                                             work_q;
  logic                                             wake;
  // Only the image PBs, checkpoints on and enable are read
  // verilator lint_off UNUSEDSIGNAL
  thb_cfg_t                                         cfg_q;
  // verilator lint_on UNUSEDSIGNAL

  state_e                                           state_q;
  state_e                                           state_d;

  // Requests
  logic                                             ckpt_on;
  logic                                             ckpt_off_q;
  logic                                             ckpt_request;
  logic                                             forced_request;
  logic                                             other_request;
  logic                                             timer_request;
  logic                                             offline_drop;
  logic                                             pending_keep;
  logic                                             pending_d;
  logic                                             pending_q;
  logic                                             periodic_q;
  logic                                             forced_q;
  logic                                             attempt_forced_q;
  logic                                             log_known_q;
  logic                                             flush_pending_q;
  logic                                             start_flush;
  logic                                             start_ckpt;
  logic                                             absorb;

  // Dropped requests
  logic                                             refused;
  logic                                             pending_drop;
  logic                                             drop;
  logic                                             drop_fire;
  logic                                             drop_wait_q;
  logic                                             drop_end_q;

  // Retry delay
  logic                                             retry_wait_q;
  logic                                             retry_armed_q;
  logic             [   ExponentW-1:0]              retry_exponent_q;
  logic             [   ExponentW-1:0]              fail_exponent;
  logic                                             skip_delay_q;
  logic             [   ExponentW-1:0]              delay_exponent;
  logic             [  TimestampW-1:0]              fail_time_q;
  logic             [  TimestampW-1:0]              now_q;
  logic             [  TimestampW-1:0]              elapsed;
  logic                                             delay_over_q;

  // Committed state
  logic             [    CkptGenW-1:0]              generation_q;
  logic             [    CkptGenW-1:0]              attempt_q;
  logic             [  NumStreams-1:0][SerialW-1:0] floor_q;
  logic             [  NumStreams-1:0][SerialW-1:0] new_floor;
  logic                                             seq_known_q;
  logic             [        SeqW-1:0]              committed_seq_q;
  logic                                             skip;

  // Snapshot at the quiet point
  logic             [    CkptGenW-1:0]              new_generation_q;
  logic             [  TimestampW-1:0]              timestamp_q;
  thb_wr_snapshot_t                                 snapshot_q;
  logic             [  NumStreams-1:0][SerialW-1:0] serial_next_q;
  logic                                             quiet;

  // Image list: two banks, the held image and the attempt's
  logic                                             held_bank_q;
  logic             [        PbnW-1:0]              held_count_q;
  logic                                             list_re;
  logic             [   ListAddrW-1:0]              list_raddr;
  logic             [        PbnW-1:0]              list_rdata;
  logic                                             list_we;
  logic             [   ListAddrW-1:0]              list_waddr;
  logic             [        PbnW-1:0]              list_wdata;

  // Grants
  logic             [        PbnW-1:0]              image_pbs;
  logic             [        PbnW-1:0]              taken_q;
  logic             [        PbnW-1:0]              taken_d;
  logic             [        PbnW-1:0]              need_q;
  logic                                             req_q;
  logic             [             1:0]              settle_q;
  logic                                             grant_ready;
  logic                                             grants_done;
  logic                                             grant_step;
  logic                                             grant_wake;
  logic             [        PbnW-1:0]              image_head_q;

  // Image plan
  logic             [  NumRegions-1:0][  UnitW-1:0] region_units_q;
  logic             [  NumRegions-1:0]              round_up_q;
  logic             [  NumRegions-1:0][  AddrW-1:0] region_base;
  logic             [       UnitW-1:0]              sum_low_q;
  logic             [       UnitW-1:0]              sum_high_q;
  logic             [       UnitW-1:0]              image_units_q;
  logic             [    MetaLinesW:0]              meta_lines;

  // Cache flush
  logic                                             cache_valid_q;
  logic                                             cache_sent_q;
  logic                                             cache_accept;
  logic                                             cache_done;
  logic                                             cache_failed;

  // Flash commands
  logic             [NumLocalTags-1:0]              tag_busy_q;
  logic             [NumLocalTags-1:0]              tag_busy_d;
  logic             [        PbnW-1:0]              tag_pb_q         [NumLocalTags];
  logic             [   LocalTagW-1:0]              next_tag_q;
  logic                                             tag_free;
  logic                                             cmd_valid_q;
  logic                                             cmd_accept;
  logic                                             cmd_load;
  logic                                             cmd_free;
  thb_flash_op_e                                    cmd_op_q;
  logic                                             cmd_record_q;
  logic                                             cmd_copy_q;
  logic             [        PuaW-1:0]              cmd_pua_q;
  logic             [       AddrW-1:0]              cmd_addr_q;
  logic             [   LocalTagW-1:0]              cmd_tag_q;
  logic             [        PbnW-1:0]              cmd_index_q;
  logic             [        PbnW-1:0]              cmd_next_q;
  logic                                             cpl_take;
  logic             [   LocalTagW-1:0]              cpl_tag;
  logic                                             cpl_ok;
  logic                                             stop_q;
  logic                                             tags_idle;

  // Image walk
  logic                                             image_more;
  logic                                             image_load;
  logic                                             region_next;
  logic             [     RegionW-1:0]              region_q;
  logic             [       UnitW-1:0]              region_left_q;
  logic             [       AddrW-1:0]              unit_addr_q;
  logic             [        PosW-1:0]              unit_pos_q;
  logic             [        PbnW-1:0]              pb_index_q;
  logic             [        PbnW-1:0]              cur_pbn_q;
  logic             [        PbnW-1:0]              next_pbn_q;
  logic                                             fetch_req_q;
  logic                                             fetch_wait_q;
  logic                                             chain_ready_q;
  logic                                             unit0_wait_q;
  logic             [   LocalTagW-1:0]              unit0_tag_q;
  logic             [             1:0]              bad_pb_valid_q;
  logic             [        PbnW-1:0]              bad_pb_q         [           2];
  logic                                             bad_pb_known;

  // Record log
  logic                                             log_issue;
  logic                                             log_erase;
  logic             [ CkptAnchorW-1:0]              log_anchor;
  logic             [        PosW-1:0]              log_unit;
  logic                                             log_copy;
  logic                                             log_no_anchor;
  logic                                             log_commit;
  logic                                             copy0_done;
  logic             [ CkptAnchors-1:0]              anchor_bad_mask;
  logic                                             prep_valid;
  logic             [ CkptAnchorW-1:0]              prep_anchor;
  logic                                             anchor_bad;

  // Release
  logic                                             rel_bank_q;
  logic             [        PbnW-1:0]              rel_count_q;
  logic                                             rel_attempt_q;
  logic                                             rel_list_re;
  // Only the low bits address the list, since it holds at most 1,024 PBs
  // verilator lint_off UNUSEDSIGNAL
  logic             [        PbnW-1:0]              rel_idx;
  // verilator lint_on UNUSEDSIGNAL
  logic                                             rel_erase;
  logic                                             rel_aside;
  logic                                             rel_take;
  logic                                             victim_done_q;
  logic                                             rel_op_aside;
  logic             [NumLocalTags-1:0]              tag_aside_q;
  logic                                             rel_work;
  logic                                             rel_end;

  // Outcome
  logic                                             commit;
  logic                                             fail;
  logic                                             keep_attempt;
  logic                                             done_q;
  logic                                             fail_q;
  logic                                             short_q;
  logic                                             skip_q;
  logic                                             spill_q;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // A request that arrives before the quiet point is covered by the checkpoint
  // that is about to take it, so only later ones stay pending. Until format or
  // recovery has run we do not know which anchor holds the newest record, so
  // requests are dropped. Timer tokens count only while the block is online,
  // and a request that only the timer made is dropped when it goes offline,
  // even while it waits out a retry delay.
  assign ckpt_on = cfg_q.ckpt_on;
  assign forced_request = format_done_i || recover_done_i || (log_known_q && (cmd_ckpt_i || gc_req_i));
  assign other_request = ckpt_on && forced_request;
  assign timer_request = ckpt_on && log_known_q && timer_i && cfg_q.enable;
  assign ckpt_request = other_request || timer_request;
  assign offline_drop = periodic_q && !cfg_q.enable;
  assign pending_keep = pending_q && !offline_drop;
  assign pending_d = (pending_keep || ckpt_request) && !absorb && ckpt_on;
  assign start_flush = state_q == StIdle && flush_pending_q && !other_busy_i;
  assign start_ckpt = state_q == StIdle && pending_q && !offline_drop && !flush_pending_q &&
      !other_busy_i && ckpt_on && !fail_q && !skip_q && (!retry_wait_q || delay_over_q);
  assign absorb = start_ckpt || state_q == StQuiet;

  // A request that is not served still ends with end_o, without an event, so
  // a requester waiting for a checkpoint (GC on a barred victim) never waits
  // for good. Any end_o in the same cycle or later covers it. The drop's own
  // pulse waits while a checkpoint runs or starts, whose end covers it, and
  // fires only from idle, where no done, fail or skip can follow in the next
  // cycle, so two ends never touch. Timer tokens refused on arrival have
  // nobody waiting and end nothing.
  assign refused = (gc_req_i || cmd_ckpt_i || format_done_i || recover_done_i) && !other_request;
  assign pending_drop = pending_q && !pending_d && !absorb;
  assign drop = drop_wait_q || refused || pending_drop;
  assign drop_fire = drop && !busy_o && !end_o && !start_ckpt;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_wait_q <= 1'b0;
      drop_end_q  <= 1'b0;
    end else begin
      drop_wait_q <= drop && !end_o && !drop_fire;
      drop_end_q  <= drop_fire;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      log_known_q <= 1'b0;
    end else if (format_done_i || recover_load_i) begin
      log_known_q <= 1'b1;
    end
  end

  // A command, GC, format or recovery always takes its checkpoint; only the
  // timer alone may be skipped. GC asks only for victims it set aside, which
  // nothing but a commit releases.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q        <= 1'b0;
      periodic_q       <= 1'b0;
      forced_q         <= 1'b0;
      attempt_forced_q <= 1'b0;
      flush_pending_q  <= 1'b0;
    end else begin
      pending_q       <= pending_d;
      periodic_q      <= pending_d && !other_request && (periodic_q || !pending_keep);
      forced_q        <= (forced_q || (ckpt_on && forced_request)) && !absorb && ckpt_on;
      flush_pending_q <= (flush_pending_q || cmd_flush_i) && !start_flush;
      if (start_ckpt) begin
        attempt_forced_q <= forced_q || forced_request;
      end else if (state_q == StQuiet && forced_request) begin
        attempt_forced_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retry delay
  // ---------------------------------------------------------------------------
  // The delay is measured against the timers' timestamp, so the clock can stay
  // off while it runs. A skip starts the shortest delay, so an idle drive does
  // not reach a quiet point at every GC request, but it is no failure and
  // leaves the exponent of the failures in a row alone.
  assign elapsed = now_q - fail_time_q;
  assign delay_exponent = skip_delay_q ? RetryFirst : retry_exponent_q;

  // The timestamp and the end of the delay are registered on the free clock,
  // so the subtract and shift stay off the gate's enable. The flag is cleared
  // in the cycle that starts a delay, because the flops behind it change then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q        <= '0;
      delay_over_q <= 1'b0;
    end else begin
      now_q        <= timestamp_i;
      delay_over_q <= retry_wait_q && !fail_q && !skip_q && (elapsed >> delay_exponent) != '0;
    end
  end

  always_comb begin
    // A pool short of the image, while the block table lends a kept PB,
    // comes back with the next erase, so that failure keeps the first delay
    if (!retry_armed_q || short_q) begin
      fail_exponent = RetryFirst;
    end else if (retry_exponent_q != RetryLast) begin
      fail_exponent = retry_exponent_q + 1'b1;
    end else begin
      fail_exponent = RetryLast;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_wait_q     <= 1'b0;
      retry_armed_q    <= 1'b0;
      retry_exponent_q <= RetryFirst;
      skip_delay_q     <= 1'b0;
      fail_time_q      <= '0;
    end else if (format_done_i || recover_load_i) begin
      retry_wait_q  <= 1'b0;
      retry_armed_q <= 1'b0;
    end else if (fail_q) begin
      retry_wait_q     <= 1'b1;
      retry_armed_q    <= 1'b1;
      retry_exponent_q <= fail_exponent;
      skip_delay_q     <= 1'b0;
      fail_time_q      <= now_q;
    end else if (skip_q) begin
      retry_wait_q <= 1'b1;
      skip_delay_q <= 1'b1;
      fail_time_q  <= now_q;
    end else begin
      if (done_q) begin
        retry_armed_q <= 1'b0;
      end
      if (start_ckpt || cmd_ckpt_i) begin
        retry_wait_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  assign quiet = packer_quiet_i && gc_quiet_i && update_idle_i && blocks_idle_i;
  assign cache_done = cache_sent_q && cache_rsp_valid_i;
  assign cache_failed = cache_done && cache_rsp_i.status != CacheOk;
  assign tags_idle = !cmd_valid_q && tag_busy_q == '0;

  always_comb begin
    state_d = state_q;
    commit  = 1'b0;
    fail    = 1'b0;
    unique case (state_q)
      StIdle: begin
        if (start_flush) begin
          state_d = StFlushOnly;
        end else if (start_ckpt) begin
          state_d = StQuiet;
        end
      end
      StFlushOnly: begin
        if (cache_done) begin
          state_d = StIdle;
        end
      end
      StQuiet: begin
        if (quiet) begin
          state_d = StCheck;
        end
      end
      StCheck: begin
        state_d = skip ? StIdle : StGrant;
      end
      StGrant: begin
        if (grants_done) begin
          state_d = StSpill;
        end else if (grant_ready && free_count_i == '0) begin
          state_d = StRelease;
          fail    = 1'b1;
        end
      end
      StSpill: begin
        if (spill_done_i) begin
          state_d = StFlush;
        end
      end
      // An image of a table whose counts are lost would bring them back at
      // recovery as if they were right
      StFlush: begin
        if (cache_failed || (cache_done && blocks_lost_i)) begin
          state_d = StRelease;
          fail    = 1'b1;
        end else if (cache_done) begin
          state_d = StSize;
        end
      end
      StSize:  state_d = StRound;
      StRound: state_d = StSum;
      StSum:   state_d = StTotal;
      StTotal: state_d = StPlan;
      StPlan:  state_d = StImage;
      StImage: begin
        if (tags_idle && (stop_q || !image_more)) begin
          state_d = stop_q ? StRelease : StLog;
          fail    = stop_q;
        end
      end
      StLog: begin
        if (log_issue) begin
          state_d = StLogWait;
        end else if (log_no_anchor) begin
          // No anchor left to open
          state_d = StRelease;
          fail    = 1'b1;
        end
      end
      StLogWait: begin
        if (log_commit) begin
          state_d = StRelease;
          commit  = 1'b1;
        end else if (cpl_take) begin
          state_d = StLog;
        end
      end
      StRelease: begin
        if (rel_end) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q  <= 1'b0;
      fail_q  <= 1'b0;
      short_q <= 1'b0;
      skip_q  <= 1'b0;
      spill_q <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= commit;
      fail_q  <= fail;
      short_q <= fail && state_q == StGrant;
      skip_q  <= state_q == StCheck && skip;
      spill_q <= state_q == StGrant && grants_done;
    end
  end

  assign busy_o = !(state_q inside {StIdle, StFlushOnly});
  assign pending_o = pending_q && !retry_wait_q;
  assign flush_busy_o = state_q == StFlushOnly;
  assign hold_o = busy_o && state_q != StRelease;
  assign release_o = state_q == StRelease;
  assign released_take_o = rel_take;
  assign spill_req_o = spill_q;
  assign end_o = done_q || fail_q || skip_q || drop_end_q;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  // Erases, programs, grants and the neighbours' answers take far longer than
  // the issue, so the gate stays shut while the unit only waits for them. The
  // gated clock runs in reset and at the first edge after it, so the checks on
  // it are sampled through reset.
  assign work = !started_q || ckpt_request || cmd_flush_i || format_done_i || recover_load_i ||
      recover_image_valid_i || done_q || fail_q || skip_q || spill_q || anchor_bad ||
      (pending_q && (!ckpt_on || offline_drop)) || refused || (drop_wait_q && !busy_o) ||
      drop_end_q || start_flush || start_ckpt || cache_accept ||
      cache_done ||
      (state_q == StQuiet && quiet) || (state_q == StSpill && spill_done_i) ||
      state_q inside {StCheck, StSize, StRound, StSum, StTotal, StPlan} || grant_step ||
      cmd_load || cmd_accept || cpl_take || region_next || fetch_req_q || fetch_wait_q ||
      (state_q == StImage && tags_idle) || (state_q == StLog) || rel_work || list_re ||
      victim_done_q;

  // Work goes through a flop on the free clock, which keeps the clock on for
  // the cycle after it. A wait is ended by a request, the neighbours' answers
  // and readies, or the end of a retry delay, all a gate or two from a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= 1'b1;
    end else begin
      work_q <= work;
    end
  end

  assign wake = ckpt_request || cmd_flush_i || format_done_i || recover_load_i ||
      recover_image_valid_i || (pending_q && (!ckpt_on || offline_drop)) || refused ||
      (drop_wait_q && !busy_o) || start_flush ||
      start_ckpt || cache_accept || cache_done || (state_q == StQuiet && quiet) ||
      (state_q == StSpill && spill_done_i) || grant_wake || pb_gnt_valid_i || cmd_accept ||
      cpl_take || (blk_op_valid_o && blk_op_ready_i);

  assign clk_en = work_q || wake;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  // The fields of the configuration that reach the record's OOB and the
  // enable are taken from flops on the free clock rather than from a port of
  // another unit. The flops follow the port in reset as well.
  always_ff @(posedge clk_i) begin
    cfg_q <= cfg_i;
  end

  // The floors and the kept PBs go to other units, so whether checkpoints are
  // off is registered on the free clock as well, straight from the port. It
  // resets to on, which bars every erase for the first cycle. The block table
  // registers pb_need_o once more, so the count rises back to the image size
  // at the commit or failure, a cycle before the grants are cleared, and the
  // table never sees fewer kept PBs than the checkpoint needs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_off_q <= 1'b0;
      need_q     <= '0;
    end else begin
      ckpt_off_q <= !cfg_i.ckpt_on;
      need_q <= !cfg_i.ckpt_on ? '0 : commit || fail ? cfg_i.ckpt_pbs : cfg_i.ckpt_pbs - taken_d;
    end
  end

  assign pb_need_o = need_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Committed state and generations
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      new_floor[s] = snapshot_q.start[s].valid ? snapshot_q.start[s].serial : serial_next_q[s];
    end
  end

  // Nothing programmed since the last commit and no floor to raise
  assign skip = !attempt_forced_q && seq_known_q && snapshot_q.seq_next == committed_seq_q &&
      new_floor == floor_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q    <= '0;
      floor_q         <= '0;
      seq_known_q     <= 1'b0;
      committed_seq_q <= '0;
    end else if (format_done_i) begin
      generation_q <= '0;
      floor_q      <= '0;
      seq_known_q  <= 1'b0;
    end else if (recover_load_i) begin
      generation_q <= recover_gen_i;
      floor_q      <= recover_floor_i;
      seq_known_q  <= 1'b0;
    end else if (commit) begin
      generation_q    <= new_generation_q;
      floor_q         <= new_floor;
      seq_known_q     <= 1'b1;
      committed_seq_q <= snapshot_q.seq_next;
    end
  end

  // Every attempt takes a generation of its own, so units and copies left by a
  // failed attempt never match its retry. A skipped one takes none.
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_q <= '0;
    end else if (format_done_i) begin
      attempt_q <= format_gen_i;
    end else if (recover_load_i) begin
      attempt_q <= recover_gen_i;
    end else if (state_q == StCheck && !skip) begin
      attempt_q <= attempt_q + 1'b1;
    end
  end

  assign erase_floor_o = ckpt_off_q ? '1 : floor_q;
  assign generation_o  = generation_q;

  // Nothing in the write path moves while hold is high, so the quiet point's
  // snapshot is the one the flush leaves in DRAM
  always_ff @(posedge clk_gated) begin
    if (state_q == StQuiet && quiet) begin
      timestamp_q   <= timestamp_i;
      snapshot_q    <= snapshot_i;
      serial_next_q <= serial_next_i;
    end
    if (state_q == StCheck) begin
      new_generation_q <= attempt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Image list
  // ---------------------------------------------------------------------------
  // Bank held_bank_q holds the image the newest record names, the other bank
  // the attempt's grants or the image recovery names
  thb_ram_1r1w #(
      .Depth(2 * CkptImagePbsMax),
      .Width(PbnW)
  ) u_list (
      .clk_i  (clk_gated),
      .re_i   (list_re),
      .raddr_i(list_raddr),
      .rdata_o(list_rdata),
      .we_i   (list_we),
      .waddr_i(list_waddr),
      .wdata_i(list_wdata)
  );

  always_comb begin
    list_we    = 1'b0;
    list_waddr = {!held_bank_q, CkptListW'(taken_q)};
    list_wdata = pb_gnt_i.pbn;
    if (recover_image_valid_i) begin
      list_we    = 1'b1;
      list_waddr = {!held_bank_q, recover_image_index_i};
      list_wdata = recover_image_pbn_i;
    end else if (state_q == StGrant && pb_gnt_valid_i) begin
      list_we = 1'b1;
    end
  end

  assign list_re = fetch_req_q || rel_list_re;
  assign list_raddr = state_q == StRelease ? {rel_bank_q, CkptListW'(rel_idx)} :
      {!held_bank_q, CkptListW'(pb_index_q + 1'b1)};

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  // One request at a time, each once the previous grant's entry is written, so
  // free_count_i counts it and the flush finds every entry in the cache
  assign image_pbs = cfg_q.ckpt_pbs;
  assign grant_ready = state_q == StGrant && !req_q && settle_q == '0 && blocks_idle_i &&
      taken_q != image_pbs;
  assign grants_done = state_q == StGrant && !req_q && settle_q == '0 && blocks_idle_i &&
      taken_q == image_pbs;
  assign grant_step = (grant_ready || grants_done) || pb_gnt_valid_i || settle_q != '0;
  assign grant_wake = state_q == StGrant && !req_q && settle_q == '0 && blocks_idle_i;

  always_comb begin
    taken_d = taken_q;
    if (done_q || fail_q || skip_q) begin
      taken_d = '0;
    end else if (state_q == StGrant && pb_gnt_valid_i) begin
      taken_d = taken_q + 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q    <= 1'b0;
      settle_q <= '0;
      taken_q  <= '0;
    end else begin
      taken_q <= taken_d;
      if (grant_ready && free_count_i != '0) begin
        req_q <= 1'b1;
      end else if (pb_gnt_valid_i) begin
        req_q <= 1'b0;
      end
      if (state_q == StGrant && pb_gnt_valid_i) begin
        settle_q <= 2'd2;
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (state_q == StGrant && pb_gnt_valid_i && taken_q == '0) begin
      image_head_q <= pb_gnt_i.pbn;
    end
  end

  assign pb_req_valid_o = req_q;

  // ---------------------------------------------------------------------------
  // Image plan
  // ---------------------------------------------------------------------------
  // Each region is rounded up to whole 4 KiB units with shifts and an
  // increment, then the four sizes are added over two cycles. The increment
  // gets a cycle of its own because the configuration arrives late.
  assign meta_lines = cfg_i.heap_size[AddrW-1:13] >= (AddrW - 13)'(1 << MetaLinesW) ?
      (MetaLinesW + 1)'(1 << MetaLinesW) : (MetaLinesW + 1)'(cfg_i.heap_size[13+:MetaLinesW]);
  assign region_base = {cfg_i.block_base, cfg_i.heap_meta_base, cfg_i.heap_base, cfg_i.dir_base};

  always_ff @(posedge clk_gated) begin
    if (state_q == StSize) begin
      region_units_q[0] <= UnitW'(cfg_i.lb_count >> 10);
      region_units_q[1] <= UnitW'(cfg_i.heap_size >> 12);
      region_units_q[2] <= UnitW'(meta_lines >> 6);
      region_units_q[3] <= UnitW'(cfg_i.pb_count >> 7);
      round_up_q <= {
        cfg_i.pb_count[6:0] != '0,
        meta_lines[5:0] != '0,
        cfg_i.heap_size[11:0] != '0,
        cfg_i.lb_count[9:0] != '0
      };
    end
    if (state_q == StRound) begin
      for (int r = 0; r < NumRegions; r++) begin
        region_units_q[r] <= region_units_q[r] + UnitW'(round_up_q[r]);
      end
    end

    // Only read in StTotal, so these need no enable
    sum_low_q  <= region_units_q[0] + region_units_q[1];
    sum_high_q <= region_units_q[2] + region_units_q[3];

    if (state_q == StTotal) begin
      image_units_q <= sum_low_q + sum_high_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Cache flush
  // ---------------------------------------------------------------------------
  assign cache_accept = cache_valid_q && cache_req_ready_i;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= 1'b0;
      cache_sent_q  <= 1'b0;
    end else begin
      if (start_flush || (state_q == StSpill && spill_done_i)) begin
        cache_valid_q <= 1'b1;
      end else if (cache_accept) begin
        cache_valid_q <= 1'b0;
      end

      if (cache_accept) begin
        cache_sent_q <= 1'b1;
      end else if (cache_done) begin
        cache_sent_q <= 1'b0;
      end
    end
  end

  always_comb begin
    cache_req_o    = '0;
    cache_req_o.op = cache_valid_q ? CacheFlushAll : CacheRead;
  end

  assign cache_req_valid_o = cache_valid_q;

  // ---------------------------------------------------------------------------
  // Image walk
  // ---------------------------------------------------------------------------
  // Units go out in image order, one PB after the other. The walk reads the
  // next PB of the chain from the list a PB ahead, and holds unit 1 of each PB
  // until its unit 0 has completed, so a PB whose unit 0 reads erased after a
  // reset holds nothing.
  assign tag_free = !tag_busy_q[next_tag_q];
  assign cmd_accept = cmd_valid_q && flash_cmd_ready_i;
  assign cmd_free = (!cmd_valid_q || cmd_accept) && tag_free;
  assign image_more = region_left_q != '0 || region_q != RegionW'(NumRegions - 1);
  assign region_next = state_q == StImage && region_left_q == '0 &&
      region_q != RegionW'(NumRegions - 1);
  assign image_load = state_q == StImage && image_more && !region_next && !stop_q &&
      chain_ready_q && !unit0_wait_q && cmd_free;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q      <= '0;
      region_left_q <= '0;
      fetch_req_q   <= 1'b0;
      fetch_wait_q  <= 1'b0;
      chain_ready_q <= 1'b0;
      unit0_wait_q  <= 1'b0;
    end else begin
      if (state_q == StPlan) begin
        region_q      <= '0;
        region_left_q <= region_units_q[0];
      end else if (region_next) begin
        region_q      <= region_q + 1'b1;
        region_left_q <= region_units_q[region_q+1'b1];
      end else if (image_load) begin
        region_left_q <= region_left_q - 1'b1;
      end

      // The next PB of the chain, read a cycle after the walk moves on
      fetch_req_q  <= state_q == StPlan || (image_load && unit_pos_q == '1);
      fetch_wait_q <= fetch_req_q;
      if (state_q == StPlan || (image_load && unit_pos_q == '1)) begin
        chain_ready_q <= 1'b0;
      end else if (fetch_wait_q) begin
        chain_ready_q <= 1'b1;
      end

      if (image_load && unit_pos_q == '0) begin
        unit0_wait_q <= 1'b1;
      end else if (cpl_take && cpl_tag == unit0_tag_q) begin
        unit0_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (state_q == StPlan) begin
      unit_pos_q  <= '0;
      pb_index_q  <= '0;
      cur_pbn_q   <= image_head_q;
      unit_addr_q <= region_base[0];
    end else begin
      if (image_load) begin
        unit_pos_q <= unit_pos_q + 1'b1;
        if (unit_pos_q == '1) begin
          pb_index_q <= pb_index_q + 1'b1;
          cur_pbn_q  <= next_pbn_q;
        end
      end
      if (region_next) begin
        unit_addr_q <= region_base[region_q+1'b1];
      end else if (image_load) begin
        unit_addr_q <= unit_addr_q + AddrW'(PuBytes);
      end
    end
    if (fetch_wait_q) begin
      next_pbn_q <= pb_index_q + 1'b1 < image_pbs ? list_rdata : '1;
    end
    if (image_load && unit_pos_q == '0) begin
      unit0_tag_q <= next_tag_q;
    end
  end

  // A failed program stops the issue. The PBs it failed in are retired at the
  // release; commands in flight lie within 64 units, so in at most two PBs.
  assign cpl_ok = flash_cpl_i.status == FlashOk;
  assign bad_pb_known = (bad_pb_valid_q[0] && bad_pb_q[0] == tag_pb_q[cpl_tag]) ||
      (bad_pb_valid_q[1] && bad_pb_q[1] == tag_pb_q[cpl_tag]);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q         <= 1'b0;
      bad_pb_valid_q <= '0;
    end else if (state_q == StCheck) begin
      stop_q         <= 1'b0;
      bad_pb_valid_q <= '0;
    end else if (cpl_take && !cpl_ok && state_q == StImage) begin
      stop_q <= 1'b1;
      if (!bad_pb_known) begin
        bad_pb_valid_q <= {bad_pb_valid_q[0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (cpl_take && !cpl_ok && state_q == StImage && !bad_pb_known) begin
      bad_pb_q[1] <= bad_pb_q[0];
      bad_pb_q[0] <= tag_pb_q[cpl_tag];
    end
  end

  // ---------------------------------------------------------------------------
  // Record log
  // ---------------------------------------------------------------------------
  thb_ckpt_log u_log (
      .clk_i       (clk_gated),
      .rst_ni,
      .format_done_i,
      .recover_load_i,
      .recover_anchor_i,
      .recover_write_i,
      .recover_anchor_bad_i,
      .recover_next_i,
      .start_i     (state_q == StCheck),
      .active_i    (state_q == StLog),
      .wait_i      (state_q == StLogWait),
      .cmd_free_i  (cmd_free),
      .cpl_take_i  (cpl_take),
      .cpl_ok_i    (cpl_ok),
      .issue_o     (log_issue),
      .erase_o     (log_erase),
      .anchor_o    (log_anchor),
      .unit_o      (log_unit),
      .copy_o      (log_copy),
      .no_anchor_o (log_no_anchor),
      .commit_o    (log_commit),
      .copy0_done_o(copy0_done),
      .bad_o       (anchor_bad_mask),
      .prep_valid_o(prep_valid),
      .prep_o      (prep_anchor),
      .anchor_bad_o(anchor_bad)
  );

  // ---------------------------------------------------------------------------
  // Flash command
  // ---------------------------------------------------------------------------
  assign cmd_load = image_load || log_issue || rel_erase;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      next_tag_q  <= '0;
    end else begin
      if (cmd_load) begin
        cmd_valid_q <= 1'b1;
      end else if (cmd_accept) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_load) begin
        next_tag_q <= next_tag_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (cmd_load) begin
      cmd_tag_q    <= next_tag_q;
      cmd_record_q <= log_issue && !log_erase;
      cmd_copy_q   <= log_copy;
      cmd_index_q  <= pb_index_q;
      cmd_next_q   <= next_pbn_q;
      if (image_load) begin
        cmd_op_q             <= FlashProgramDram;
        cmd_pua_q            <= {cur_pbn_q, unit_pos_q};
        cmd_addr_q           <= unit_addr_q;
        tag_pb_q[next_tag_q] <= pb_index_q;
      end else if (log_issue) begin
        cmd_op_q   <= log_erase ? FlashErase : FlashProgramDram;
        cmd_pua_q  <= {cfg_i.pb_count + PbnW'(log_anchor), log_erase ? PosW'(0) : log_unit};
        cmd_addr_q <= cfg_i.ckpt_base;
      end else if (rel_aside) begin
        cmd_op_q             <= FlashErase;
        cmd_pua_q            <= {released_pbn_i, PosW'(0)};
        cmd_addr_q           <= '0;
        tag_pb_q[next_tag_q] <= released_pbn_i;
      end else begin
        cmd_op_q             <= FlashErase;
        cmd_pua_q            <= {list_rdata, PosW'(0)};
        cmd_addr_q           <= '0;
        tag_pb_q[next_tag_q] <= list_rdata;
      end
      tag_aside_q[next_tag_q] <= rel_aside;
    end
  end

  // The OOB is built from registers that hold still for the whole checkpoint,
  // so it needs no flops of its own
  thb_ckpt_record_t    record;
  thb_ckpt_image_oob_t image_oob;

  always_comb begin
    record               = '0;
    record.stream        = StreamCkpt;
    record.timestamp     = timestamp_q;
    record.generation    = SeqW'(new_generation_q);
    record.seq_next      = snapshot_q.seq_next;
    record.start         = snapshot_q.start;
    record.serial_next   = serial_next_q;
    record.units         = 32'(image_units_q);
    record.magic         = CkptMagic;
    record.copy          = cmd_copy_q;
    record.image_head    = image_head_q;
    record.image_pbs     = image_pbs;
    record.anchor_bad    = anchor_bad_mask;
    record.next_ready    = prep_valid;
    record.next_anchor   = prep_valid ? prep_anchor : '0;

    image_oob            = '0;
    image_oob.stream     = StreamCkpt;
    image_oob.timestamp  = timestamp_q;
    image_oob.generation = SeqW'(new_generation_q);
    image_oob.index      = cmd_index_q;
    image_oob.next       = cmd_next_q;
  end

  always_comb begin
    flash_cmd_o = '0;
    if (cmd_valid_q) begin
      flash_cmd_o.op        = cmd_op_q;
      flash_cmd_o.pua       = cmd_pua_q;
      flash_cmd_o.dram_addr = cmd_addr_q;
      flash_cmd_o.id        = {FlashClientCkpt, cmd_tag_q};
      if (cmd_record_q) begin
        flash_cmd_o.oob = thb_oob_t'(record);
      end else if (cmd_op_q != FlashErase) begin
        flash_cmd_o.oob = thb_oob_t'(image_oob);
      end
    end
  end

  assign flash_cmd_valid_o = cmd_valid_q;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  // Taken at once while a checkpoint runs, except in the release while the
  // block-table operation of the last one still waits. Outside a checkpoint the
  // client port belongs to format or recovery.
  assign flash_cpl_ready_o = busy_o && !(state_q == StRelease && blk_op_valid_o);
  assign cpl_take = flash_cpl_valid_i && flash_cpl_ready_o;
  assign cpl_tag = flash_cpl_i.id[LocalTagW-1:0];

  always_comb begin
    tag_busy_d = tag_busy_q;
    if (cpl_take) begin
      tag_busy_d[cpl_tag] = 1'b0;
    end
    if (cmd_load) begin
      tag_busy_d[next_tag_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else begin
      tag_busy_q <= tag_busy_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome and release
  // ---------------------------------------------------------------------------
  // A commit, or a failure once copy 0 has completed, makes the attempt's image
  // the held one and releases the previous image. Any other failure releases
  // the attempt's own PBs, retiring those with a failed program unerased.
  assign keep_attempt = commit || (fail && copy0_done);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      held_bank_q   <= 1'b0;
      held_count_q  <= '0;
      rel_bank_q    <= 1'b0;
      rel_count_q   <= '0;
      rel_attempt_q <= 1'b0;
    end else if (format_done_i) begin
      held_count_q <= '0;
    end else if (recover_load_i) begin
      held_bank_q  <= !held_bank_q;
      held_count_q <= recover_image_pbs_i;
    end else if (keep_attempt) begin
      held_bank_q   <= !held_bank_q;
      held_count_q  <= taken_q;
      rel_bank_q    <= held_bank_q;
      rel_count_q   <= held_count_q;
      rel_attempt_q <= 1'b0;
    end else if (fail) begin
      rel_bank_q    <= !held_bank_q;
      rel_count_q   <= taken_q;
      rel_attempt_q <= 1'b1;
    end
  end

  // The walk reads one list entry, then erases its PB or retires it directly
  thb_ckpt_release u_release (
      .clk_i         (clk_gated),
      .rst_ni,
      .active_i      (state_q == StRelease),
      .count_i       (rel_count_q),
      .attempt_i     (rel_attempt_q),
      .bad_pb_valid_i(bad_pb_valid_q),
      .bad_pb_i      (bad_pb_q),
      .list_re_o     (rel_list_re),
      .idx_o         (rel_idx),
      .list_rdata_i  (list_rdata),
      .aside_valid_i (released_valid_i),
      .aside_erase_o (rel_aside),
      .aside_take_o  (rel_take),
      .cpl_aside_i   (tag_aside_q[cpl_tag]),
      .op_aside_o    (rel_op_aside),
      .cmd_free_i    (cmd_free),
      .erase_o       (rel_erase),
      .tags_idle_i   (tags_idle),
      .cpl_valid_i   (flash_cpl_valid_i),
      .cpl_take_i    (cpl_take),
      .cpl_ok_i      (cpl_ok),
      .cpl_pbn_i     (tag_pb_q[cpl_tag]),
      .work_o        (rel_work),
      .end_o         (rel_end),
      .op_valid_o    (blk_op_valid_o),
      .op_ready_i    (blk_op_ready_i),
      .op_o          (blk_op_o)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // The victim event is registered, a cycle after the BlkErased is taken, to
  // keep blk_op_ready_i off a path straight to an output
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_done_q <= 1'b0;
    end else begin
      victim_done_q <= rel_op_aside && blk_op_ready_i && blk_op_o.op == BlkErased;
    end
  end

  always_comb begin
    events_o                = '0;
    events_o.ckpt_done      = done_q;
    events_o.gc_victim_done = victim_done_q;
    events_o.ckpt_fail      = fail_q;
    events_o.bad_block      = anchor_bad;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(request_known, {cmd_ckpt_i, cmd_flush_i, timer_i, gc_req_i, format_done_i,
                                    recover_done_i, recover_load_i, recover_image_valid_i})
  `THB_ASSERT_KNOWN(ready_known, {flash_cmd_ready_i, cache_req_ready_i, blk_op_ready_i})
  `THB_ASSERT_KNOWN(valid_known, {
                    flash_cpl_valid_i, cache_rsp_valid_i, spill_done_i, pb_gnt_valid_i})
  `THB_ASSERT_KNOWN(quiet_known, {packer_quiet_i, gc_quiet_i, update_idle_i, blocks_idle_i,
                                  other_busy_i})
  `THB_ASSERT_KNOWN(clk_en_known, clk_en)
  `THB_ASSERT(clock_for_work, work |-> clk_en)
  `THB_ASSERT_HANDSHAKE(cache_req_stable, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT_HANDSHAKE(flash_cmd_stable, flash_cmd_valid_o, flash_cmd_ready_i, flash_cmd_o)
  `THB_ASSERT_HANDSHAKE(blk_op_stable, blk_op_valid_o, blk_op_ready_i, blk_op_o)
  `THB_ASSERT_PAST(pb_req_held, pb_req_valid_o && !pb_req_ready_i |=> pb_req_valid_o)
  `THB_ASSERT(grant_with_request, pb_gnt_valid_i |-> pb_req_valid_o && pb_req_ready_i)
  `THB_ASSERT(cpl_tag_busy, cpl_take |-> tag_busy_q[cpl_tag])
  `THB_ASSERT(
      owned_only_when_busy,
      !busy_o && !flush_busy_o |-> !cache_req_valid_o && !flash_cmd_valid_o && !flash_cpl_ready_o && !blk_op_valid_o && !pb_req_valid_o)
  `THB_ASSERT(one_owner, busy_o || flush_busy_o |-> !other_busy_i)
  `THB_ASSERT(idle_tags_free, !busy_o |-> tag_busy_q == '0 && !cmd_valid_q)
  `THB_ASSERT(flush_only_alone, flush_busy_o |-> !busy_o && !hold_o)
  `THB_ASSERT_PAST(
      no_ckpt_when_off,
      !ckpt_on && state_q == StIdle |=> !hold_o && !events_o.ckpt_done && !events_o.ckpt_fail)
  `THB_ASSERT(load_when_idle, format_done_i || recover_load_i || recover_image_valid_i |-> !busy_o)
  `THB_ASSERT(log_alone, log_issue |-> tag_busy_q == '0 && !stop_q)
  `THB_ASSERT_PAST(end_once, end_o |=> !end_o)
  `THB_ASSERT(drop_alone, drop_end_q |-> !done_q && !fail_q && !skip_q)
  `THB_ASSERT(periodic_is_pending, periodic_q |-> pending_q)
  `THB_ASSERT(unit1_after_unit0, image_load && unit_pos_q != '0 |-> !unit0_wait_q)
  `THB_ASSERT(spill_in_hold, spill_req_o |-> hold_o)
  `THB_ASSERT(grants_in_range, taken_q <= image_pbs || !busy_o)
  `THB_ASSERT(cache_rsp_single, cache_done |-> !cache_valid_q)
  `THB_COVER(tags_exhausted, image_more && !tag_free && state_q == StImage)
  `THB_COVER(program_failed, cpl_take && !cpl_ok && state_q == StImage)
  `THB_COVER(unit0_held, state_q == StImage && unit0_wait_q && unit_pos_q == PosW'(1))
  `THB_COVER(skipped, skip_q)
  `THB_COVER(no_free_pb, state_q == StGrant && grant_ready && free_count_i == '0)
  `THB_COVER(retry_waits, state_q == StIdle && pending_q && retry_wait_q && !delay_over_q)
  `THB_COVER(request_pending, pending_q && busy_o)
  `THB_COVER(pending_dropped, pending_drop)
  `THB_COVER(drop_during_checkpoint, drop && busy_o)
  `THB_COVER(empty_region, region_next && region_units_q[region_q+1'b1] == '0)

endmodule
