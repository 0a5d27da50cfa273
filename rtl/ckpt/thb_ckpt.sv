// Checkpoint
//
// A checkpoint raises hold, waits for the write path's quiet point, spills the
// heap and flushes the cache. It then erases the checkpoint area that does not
// hold the newest record and copies the directory, heap, heap metadata and
// block table into it from DRAM, with up to 64 programs in flight, passing
// over the area PBs on its skip list. Two copies of the commit record go last,
// one after the other, and every checkpoint ends with end_o whether it
// committed or failed. The same unit also runs the lone flush of CMD.FLUSH.
module thb_ckpt
  import thb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      test_en_i,
    // Region bases and sizes, PB count and area size are read
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t                  cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [TimestampW-1:0] timestamp_i,

    // Requests
    input logic cmd_ckpt_i,
    input logic cmd_flush_i,
    input logic timer_i,
    input logic gc_req_i,
    input logic format_done_i,
    input logic recover_done_i,

    // Newest record as loaded by recovery
    input logic                                           recover_load_i,
    input logic                                           recover_area_i,
    input logic [  CkptGenW-1:0]                          recover_gen_i,
    input logic [NumStreams-1:0][    SerialW-1:0]         recover_floor_i,
    input logic [           1:0][CkptSkipMax-1:0][PbnW:0] recover_skip_i,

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

    input thb_wr_snapshot_t                               snapshot_i,
    input logic             [NumStreams-1:0][SerialW-1:0] serial_next_i,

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
  localparam int unsigned SkipIdxW = $clog2(CkptSkipMax);
  localparam int unsigned SkipCountW = $clog2(CkptSkipMax + 1);
  // Offsets of the commands in flight lie less than 128 apart, so seven low
  // bits per tag are enough to find the PB of a failed command
  localparam int unsigned TagOffsetW = 7;
  localparam int unsigned ExponentW = 5;
  localparam logic [ExponentW-1:0] RetryFirst = ExponentW'(10);
  localparam logic [ExponentW-1:0] RetryLast = ExponentW'(24);

  typedef enum logic [3:0] {
    StIdle,
    StFlushOnly,
    StQuiet,
    StSpill,
    StFlush,
    StSize,
    StRound,
    StSum,
    StTotal,
    StFit,
    StErase,
    StImage,
    StCopy0,
    StCopy1
  } state_e;

  typedef logic [CkptSkipMax-1:0][PbnW:0] skip_list_t;

  logic                                             clk_gated;
  logic                                             clk_en;
  logic                                             clk_en_q;
  logic                                             started_q;

  state_e                                           state_q;
  state_e                                           state_d;

  // Requests
  logic                                             ckpt_on;
  logic                                             ckpt_off_q;
  logic                                             ckpt_request;
  logic                                             pending_q;
  logic                                             areas_known_q;
  logic                                             flush_pending_q;
  logic                                             start_flush;
  logic                                             start_ckpt;
  logic                                             absorb;

  // Retry delay
  logic                                             retry_wait_q;
  logic                                             retry_armed_q;
  logic             [   ExponentW-1:0]              retry_exponent_q;
  logic             [  TimestampW-1:0]              fail_time_q;
  logic             [  TimestampW-1:0]              elapsed;
  logic                                             delay_over;

  // Committed state
  logic                                             newest_valid_q;
  logic                                             newest_area_q;
  logic             [    CkptGenW-1:0]              generation_q;
  logic             [    CkptGenW-1:0]              attempt_q;
  logic             [  NumStreams-1:0][SerialW-1:0] floor_q;
  logic             [  NumStreams-1:0][SerialW-1:0] new_floor;

  // Skip lists
  skip_list_t       [             1:0]              skip_q;
  skip_list_t                                       target_skip_q;
  logic             [  SkipCountW-1:0]              skip_count;
  logic             [    SkipIdxW-1:0]              skip_free;
  logic                                             skip_full;
  logic                                             erase_listed;
  logic                                             program_listed;
  logic                                             fail_listed;
  logic             [        PbnW-1:0]              fail_offset;
  logic                                             cpl_failed;
  logic                                             skip_add;

  // Snapshot at the quiet point
  logic                                             target_area_q;
  logic             [    CkptGenW-1:0]              new_generation_q;
  logic             [  TimestampW-1:0]              timestamp_q;
  thb_wr_snapshot_t                                 snapshot_q;
  logic             [  NumStreams-1:0][SerialW-1:0] serial_next_q;
  logic                                             quiet;

  // Image plan
  logic             [  NumRegions-1:0][  UnitW-1:0] region_units_q;
  logic             [  NumRegions-1:0]              round_up_q;
  logic             [  NumRegions-1:0][  AddrW-1:0] region_base;
  logic             [       UnitW-1:0]              sum_low_q;
  logic             [       UnitW-1:0]              sum_high_q;
  logic             [       UnitW-1:0]              image_units_q;
  logic             [        PbnW-1:0]              area_first_q;
  logic             [    MetaLinesW:0]              meta_lines;
  logic             [        PbnW-1:0]              record_pb;
  logic             [        PbnW-1:0]              record_pb_q;
  logic                                             image_fits;
  logic                                             area_usable;

  // Cache flush
  logic                                             cache_valid_q;
  logic                                             cache_sent_q;
  logic                                             cache_accept;
  logic                                             cache_done;
  logic                                             cache_failed;

  // Flash commands
  logic             [NumLocalTags-1:0]              tag_busy_q;
  logic             [NumLocalTags-1:0]              tag_busy_d;
  logic             [  TagOffsetW-1:0]              tag_offset_q     [NumLocalTags];
  logic             [   LocalTagW-1:0]              next_tag_q;
  logic                                             tag_free;
  logic                                             cmd_valid_q;
  logic                                             cmd_accept;
  logic                                             cmd_load;
  logic                                             cmd_more;
  logic                                             walk_blocked;
  thb_flash_op_e                                    cmd_op_q;
  logic                                             cmd_record_q;
  logic                                             cmd_copy_q;
  logic             [        PuaW-1:0]              cmd_pua_q;
  logic             [       AddrW-1:0]              cmd_addr_q;
  logic             [   LocalTagW-1:0]              cmd_tag_q;
  logic             [        PbnW-1:0]              issue_offset_q;
  logic                                             cpl_take;
  logic             [   LocalTagW-1:0]              cpl_tag;
  logic                                             stop_q;
  logic                                             phase_idle;
  logic                                             phase_end;

  // Erase and program walk
  logic             [        PbnW-1:0]              erase_offset_q;
  logic             [        PbnW-1:0]              erase_pbn_q;
  logic                                             erase_step;
  logic             [        PbnW-1:0]              program_offset_q;
  logic             [        PbnW-1:0]              program_pbn_q;
  logic             [        PosW-1:0]              unit_pos_q;
  logic                                             program_step;
  logic                                             pb_next;
  logic             [     RegionW-1:0]              region_q;
  logic             [       UnitW-1:0]              region_left_q;
  logic             [       AddrW-1:0]              unit_addr_q;
  logic                                             region_next;
  logic                                             record_sent_q;
  logic                                             pad;

  // Outcome
  logic                                             commit;
  logic                                             fail;
  logic                                             done_q;
  logic                                             fail_q;
  logic                                             spill_q;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // A request that arrives before the quiet point is covered by the checkpoint
  // that is about to take it, so only later ones stay pending.
  // After reset we do not know which area holds the newest record until format
  // or recovery has run, so a checkpoint before that could erase it. Requests
  // are dropped until then.
  assign ckpt_on = cfg_i.ckpt_area_pbs != '0;
  assign ckpt_request = ckpt_on &&
      (format_done_i || recover_done_i || (areas_known_q && (cmd_ckpt_i || timer_i || gc_req_i)));
  assign start_flush = state_q == StIdle && flush_pending_q && !other_busy_i;
  assign start_ckpt = state_q == StIdle && pending_q && !flush_pending_q && !other_busy_i &&
      ckpt_on && !fail_q && (!retry_wait_q || delay_over);
  assign absorb = start_ckpt || state_q == StQuiet;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      areas_known_q <= 1'b0;
    end else if (format_done_i || recover_load_i) begin
      areas_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= 1'b0;
      flush_pending_q <= 1'b0;
    end else begin
      pending_q       <= (pending_q || ckpt_request) && !absorb && ckpt_on;
      flush_pending_q <= (flush_pending_q || cmd_flush_i) && !start_flush;
    end
  end

  // ---------------------------------------------------------------------------
  // Retry delay
  // ---------------------------------------------------------------------------
  // The delay is measured against the timers' timestamp, so the clock can stay
  // off while it runs. The start condition itself wakes the unit. A request
  // that waits out the delay is not shown on pending_o, so software's commands
  // are not refused for seconds, and CMD.CHECKPOINT ends the delay so that its
  // checkpoint shows busy at once.
  assign elapsed = timestamp_i - fail_time_q;
  assign delay_over = (elapsed >> retry_exponent_q) != '0;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_wait_q     <= 1'b0;
      retry_armed_q    <= 1'b0;
      retry_exponent_q <= RetryFirst;
      fail_time_q      <= '0;
    end else if (format_done_i || recover_load_i) begin
      retry_wait_q  <= 1'b0;
      retry_armed_q <= 1'b0;
    end else if (fail_q) begin
      retry_wait_q  <= 1'b1;
      retry_armed_q <= 1'b1;
      fail_time_q   <= timestamp_i;
      if (!retry_armed_q) begin
        retry_exponent_q <= RetryFirst;
      end else if (retry_exponent_q != RetryLast) begin
        retry_exponent_q <= retry_exponent_q + 1'b1;
      end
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
  // Clock gate
  // ---------------------------------------------------------------------------
  // Erases and programs take far longer than the issue, so the gate stays shut
  // while every command is in flight. The gated clock runs in reset and at
  // the first edge after it, so the checks on it are sampled through reset.
  assign clk_en = !started_q || ckpt_request || cmd_flush_i || format_done_i || recover_load_i ||
      done_q || fail_q || spill_q || (pending_q && !ckpt_on) || start_flush || start_ckpt ||
      cache_accept || (cache_sent_q && cache_rsp_valid_i) ||
      (state_q == StQuiet && quiet) || (state_q == StSpill && spill_done_i) ||
      state_q inside {StSize, StRound, StSum, StTotal, StFit} ||
      cmd_load || cmd_accept || cpl_take || region_next || erase_step || pb_next || phase_end;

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

  // The floors go to GC, so whether checkpoints are off is registered on the
  // free clock to keep the configuration off a path straight to an output.
  // It resets to on, which bars every erase for the first cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_off_q <= 1'b0;
    end else begin
      ckpt_off_q <= !ckpt_on;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  assign quiet = packer_quiet_i && gc_quiet_i && update_idle_i && blocks_idle_i;
  assign cache_done = cache_sent_q && cache_rsp_valid_i;
  assign cache_failed = cache_done && cache_rsp_i.status != CacheOk;
  assign phase_idle = state_q inside {StErase, StImage, StCopy0, StCopy1} && !cmd_valid_q &&
      tag_busy_q == '0;
  assign phase_end = phase_idle && (!cmd_more || stop_q);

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
          state_d = StSpill;
        end
      end
      StSpill: begin
        if (spill_done_i) begin
          state_d = StFlush;
        end
      end
      StFlush: begin
        if (cache_failed) begin
          state_d = StIdle;
          fail    = 1'b1;
        end else if (cache_done) begin
          state_d = StSize;
        end
      end
      StSize: begin
        state_d = StRound;
      end
      StRound: begin
        state_d = StSum;
      end
      StSum: begin
        state_d = StTotal;
      end
      StTotal: begin
        state_d = StFit;
      end
      StFit: begin
        if (image_fits) begin
          state_d = StErase;
        end else begin
          state_d = StIdle;
          fail    = 1'b1;
        end
      end
      StErase: begin
        if (phase_end) begin
          state_d = stop_q || !area_usable ? StIdle : StImage;
          fail    = stop_q || !area_usable;
        end
      end
      StImage: begin
        if (phase_end) begin
          state_d = stop_q ? StIdle : StCopy0;
          fail    = stop_q;
        end
      end
      StCopy0: begin
        if (phase_end) begin
          state_d = stop_q ? StIdle : StCopy1;
          fail    = stop_q;
        end
      end
      StCopy1: begin
        if (phase_end) begin
          state_d = StIdle;
          fail    = stop_q;
          commit  = !stop_q;
        end
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      done_q  <= 1'b0;
      fail_q  <= 1'b0;
      spill_q <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= commit;
      fail_q  <= fail;
      spill_q <= state_q == StQuiet && quiet;
    end
  end

  assign busy_o = !(state_q inside {StIdle, StFlushOnly});
  assign pending_o = pending_q && !retry_wait_q;
  assign flush_busy_o = state_q == StFlushOnly;
  assign hold_o = busy_o;
  assign spill_req_o = spill_q;
  assign end_o = done_q || fail_q;

  // ---------------------------------------------------------------------------
  // Committed state and generations
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      new_floor[s] = snapshot_q.start[s].valid ? snapshot_q.start[s].serial : serial_next_q[s];
    end
  end

  // Format leaves no record, and recovery hands over the one it loaded
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_valid_q <= 1'b0;
      newest_area_q  <= 1'b0;
      generation_q   <= '0;
      floor_q        <= '0;
    end else if (format_done_i) begin
      newest_valid_q <= 1'b0;
      newest_area_q  <= 1'b0;
      generation_q   <= '0;
      floor_q        <= '0;
    end else if (recover_load_i) begin
      newest_valid_q <= 1'b1;
      newest_area_q  <= recover_area_i;
      generation_q   <= recover_gen_i;
      floor_q        <= recover_floor_i;
    end else if (commit) begin
      newest_valid_q <= 1'b1;
      newest_area_q  <= target_area_q;
      generation_q   <= new_generation_q;
      floor_q        <= new_floor;
    end
  end

  // Every attempt takes a generation of its own, so units and copies left by a
  // failed attempt never match its retry
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_q <= '0;
    end else if (format_done_i) begin
      attempt_q <= '0;
    end else if (recover_load_i) begin
      attempt_q <= recover_gen_i;
    end else if (start_ckpt) begin
      attempt_q <= attempt_q + 1'b1;
    end
  end

  assign erase_floor_o = ckpt_off_q ? '1 : floor_q;
  assign generation_o = generation_q;

  // ---------------------------------------------------------------------------
  // Skip lists
  // ---------------------------------------------------------------------------
  // The PB of a failed command is found from the offset of the last command
  // issued and the low offset bits kept per tag. The target's list is copied
  // at the start, so the walk's compares do not pass through the area select.
  assign cpl_failed = cpl_take && flash_cpl_i.status != FlashOk &&
      state_q inside {StErase, StImage, StCopy0, StCopy1};
  assign fail_offset = issue_offset_q -
      PbnW'(TagOffsetW'(issue_offset_q[TagOffsetW-1:0] - tag_offset_q[cpl_tag]));

  always_comb begin
    erase_listed   = 1'b0;
    program_listed = 1'b0;
    fail_listed    = 1'b0;
    skip_count     = '0;
    skip_free      = '0;
    skip_full      = 1'b1;
    for (int i = CkptSkipMax - 1; i >= 0; i--) begin
      if (target_skip_q[i][PbnW]) begin
        erase_listed |= target_skip_q[i][PbnW-1:0] == erase_offset_q;
        program_listed |= target_skip_q[i][PbnW-1:0] == program_offset_q;
        fail_listed |= target_skip_q[i][PbnW-1:0] == fail_offset;
        skip_count += 1'b1;
      end else begin
        skip_free = SkipIdxW'(i);
        skip_full = 1'b0;
      end
    end
  end

  assign skip_add = cpl_failed && !fail_listed && !skip_full;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (format_done_i) begin
      skip_q <= '0;
    end else if (recover_load_i) begin
      skip_q <= recover_skip_i;
    end else if (skip_add) begin
      skip_q[target_area_q][skip_free] <= {1'b1, fail_offset};
    end
  end

  always_ff @(posedge clk_gated) begin
    if (start_ckpt) begin
      target_skip_q <= skip_q[newest_valid_q&&!newest_area_q];
    end else if (skip_add) begin
      target_skip_q[skip_free] <= {1'b1, fail_offset};
    end
  end

  // A failed program stops the issue, and so does a failed erase that finds
  // the list full
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= 1'b0;
    end else if (start_ckpt) begin
      stop_q <= 1'b0;
    end else if (cpl_failed && (state_q != StErase || (!fail_listed && skip_full))) begin
      stop_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  // Nothing in the write path moves while hold is high, so the snapshot taken
  // after the flush is still the quiet point's.
  always_ff @(posedge clk_gated) begin
    if (start_ckpt) begin
      target_area_q    <= newest_valid_q && !newest_area_q;
      new_generation_q <= attempt_q + 1'b1;
    end
    if (state_q == StQuiet && quiet) begin
      timestamp_q <= timestamp_i;
    end
    if (state_q == StFlush && cache_done) begin
      snapshot_q    <= snapshot_i;
      serial_next_q <= serial_next_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Image plan
  // ---------------------------------------------------------------------------
  // Each region is rounded up to whole 4 KiB units with shifts and an
  // increment, then the four sizes are added over two cycles. The increment
  // gets a cycle of its own because the configuration arrives late. The copies
  // move to the next PB when the image ends at unit 1,022 of a PB, and the
  // area needs a spare PB beyond the one holding them.
  assign meta_lines = cfg_i.heap_size[AddrW-1:13] >= (AddrW - 13)'(1 << MetaLinesW) ?
      (MetaLinesW + 1)'(1 << MetaLinesW) : (MetaLinesW + 1)'(cfg_i.heap_size[13+:MetaLinesW]);
  assign region_base = {cfg_i.block_base, cfg_i.heap_meta_base, cfg_i.heap_base, cfg_i.dir_base};
  assign record_pb = PbnW'(image_units_q >> PosW) + PbnW'(image_units_q[PosW-1:0] == '1);
  assign image_fits = {1'b0, record_pb} + 1'b1 < {1'b0, cfg_i.ckpt_area_pbs};
  assign area_usable = {1'b0, record_pb_q} + (PbnW + 1)'(skip_count) < {1'b0, cfg_i.ckpt_area_pbs};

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
      area_first_q <= cfg_i.pb_count + (target_area_q ? cfg_i.ckpt_area_pbs : '0);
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
    if (state_q == StFit) begin
      record_pb_q <= record_pb;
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
  // Erase and program walk
  // ---------------------------------------------------------------------------
  // Local tags are handed out round-robin, so a command waits only for the one
  // issued 64 commands before it. Every phase starts with all tags free. A PB
  // on the list costs the walk one cycle and no command.
  assign tag_free = !tag_busy_q[next_tag_q];
  assign cmd_accept = cmd_valid_q && flash_cmd_ready_i;
  assign region_next = state_q == StImage && region_left_q == '0 &&
      region_q != RegionW'(NumRegions - 1);
  assign walk_blocked = state_q == StErase ? erase_listed : program_listed;
  assign erase_step = state_q == StErase && cmd_more && erase_listed && !stop_q;
  assign pb_next = state_q inside {StImage, StCopy0, StCopy1} && program_listed && !stop_q;
  assign program_step = cmd_load && state_q inside {StImage, StCopy0};
  assign pad = state_q == StImage && phase_end && !stop_q && unit_pos_q == '1;

  always_comb begin
    unique case (state_q)
      StErase:          cmd_more = erase_offset_q != cfg_i.ckpt_area_pbs;
      StImage:          cmd_more = region_left_q != '0 || region_q != RegionW'(NumRegions - 1);
      StCopy0, StCopy1: cmd_more = !record_sent_q;
      default:          cmd_more = 1'b0;
    endcase
  end

  // A failed command stops the issue, and the phase ends once the rest drain
  assign cmd_load = state_q inside {StErase, StImage, StCopy0, StCopy1} && cmd_more &&
      !region_next && !walk_blocked && !stop_q && tag_free && (!cmd_valid_q || cmd_accept);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q   <= 1'b0;
      next_tag_q    <= '0;
      region_q      <= '0;
      region_left_q <= '0;
      record_sent_q <= 1'b0;
    end else begin
      if (cmd_load) begin
        cmd_valid_q <= 1'b1;
      end else if (cmd_accept) begin
        cmd_valid_q <= 1'b0;
      end

      if (state_q == StFit) begin
        next_tag_q <= '0;
      end else if (cmd_load) begin
        next_tag_q <= next_tag_q + 1'b1;
      end

      if (state_q == StFit) begin
        region_q      <= '0;
        region_left_q <= region_units_q[0];
      end else if (region_next) begin
        region_q      <= region_q + 1'b1;
        region_left_q <= region_units_q[region_q+1'b1];
      end else if (cmd_load && state_q == StImage) begin
        region_left_q <= region_left_q - 1'b1;
      end

      if (state_q == StFit || (state_q == StCopy0 && phase_end)) begin
        record_sent_q <= 1'b0;
      end else if (cmd_load && state_q inside {StCopy0, StCopy1}) begin
        record_sent_q <= 1'b1;
      end
    end
  end

  // The program walk moves to the next PB after unit 1,023 and then on past
  // every PB on the list
  always_ff @(posedge clk_gated) begin
    if (state_q == StFit) begin
      erase_offset_q   <= '0;
      erase_pbn_q      <= area_first_q;
      program_offset_q <= '0;
      program_pbn_q    <= area_first_q;
      unit_pos_q       <= '0;
      unit_addr_q      <= region_base[0];
    end else begin
      if (erase_step || (cmd_load && state_q == StErase)) begin
        erase_offset_q <= erase_offset_q + 1'b1;
        erase_pbn_q    <= erase_pbn_q + 1'b1;
      end
      if (pb_next || ((program_step || pad) && unit_pos_q == '1)) begin
        program_offset_q <= program_offset_q + 1'b1;
        program_pbn_q    <= program_pbn_q + 1'b1;
      end
      if (program_step || pad) begin
        unit_pos_q <= unit_pos_q + 1'b1;
      end
      if (region_next) begin
        unit_addr_q <= region_base[region_q+1'b1];
      end else if (cmd_load && state_q == StImage) begin
        unit_addr_q <= unit_addr_q + AddrW'(PuBytes);
      end
    end

    if (cmd_load) begin
      cmd_tag_q    <= next_tag_q;
      cmd_record_q <= state_q inside {StCopy0, StCopy1};
      cmd_copy_q   <= state_q == StCopy1;
      unique case (state_q)
        StErase: begin
          cmd_op_q       <= FlashErase;
          cmd_pua_q      <= {erase_pbn_q, {PosW{1'b0}}};
          cmd_addr_q     <= '0;
          issue_offset_q <= erase_offset_q;
        end
        StImage: begin
          cmd_op_q       <= FlashProgramDram;
          cmd_pua_q      <= {program_pbn_q, unit_pos_q};
          cmd_addr_q     <= unit_addr_q;
          issue_offset_q <= program_offset_q;
        end
        default: begin
          cmd_op_q       <= FlashProgramDram;
          cmd_pua_q      <= {program_pbn_q, unit_pos_q};
          cmd_addr_q     <= cfg_i.ckpt_base;
          issue_offset_q <= program_offset_q;
        end
      endcase
      tag_offset_q[next_tag_q] <= state_q == StErase ? erase_offset_q[TagOffsetW-1:0] :
          program_offset_q[TagOffsetW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Flash command and commit record
  // ---------------------------------------------------------------------------
  // The OOB is built from registers that hold still for the whole checkpoint,
  // so it needs no flops of its own. The list changes only on a failure, and
  // no copy is sent after one.
  thb_ckpt_record_t record;

  always_comb begin
    record             = '0;
    record.stream      = StreamCkpt;
    record.timestamp   = timestamp_q;
    record.generation  = SeqW'(new_generation_q);
    record.seq_next    = snapshot_q.seq_next;
    record.start       = snapshot_q.start;
    record.serial_next = serial_next_q;
    record.units       = 32'(image_units_q);
    record.magic       = CkptMagic;
    record.copy        = cmd_copy_q;
    record.skip        = target_skip_q;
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
        flash_cmd_o.oob.stream = StreamCkpt;
        flash_cmd_o.oob.seq    = SeqW'(new_generation_q);
      end
    end
  end

  assign flash_cmd_valid_o = cmd_valid_q;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------
  // Completions are taken at once while a checkpoint runs. Outside one the
  // client port belongs to format or recovery.
  assign flash_cpl_ready_o = busy_o;
  assign cpl_take = flash_cpl_valid_i && busy_o;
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
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    events_o           = '0;
    events_o.ckpt_done = done_q;
    events_o.ckpt_fail = fail_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(request_known, {cmd_ckpt_i, cmd_flush_i, timer_i, gc_req_i, format_done_i,
                                    recover_done_i, recover_load_i})
  `THB_ASSERT_KNOWN(ready_known, {flash_cmd_ready_i, cache_req_ready_i})
  `THB_ASSERT_KNOWN(valid_known, {flash_cpl_valid_i, cache_rsp_valid_i, spill_done_i})
  `THB_ASSERT_KNOWN(quiet_known, {packer_quiet_i, gc_quiet_i, update_idle_i, blocks_idle_i,
                                  other_busy_i})
  `THB_ASSERT_KNOWN(clk_en_known, clk_en)
  `THB_ASSERT_HANDSHAKE(cache_req_stable, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT_HANDSHAKE(flash_cmd_stable, flash_cmd_valid_o, flash_cmd_ready_i, flash_cmd_o)
  `THB_ASSERT(cpl_tag_busy, cpl_take |-> tag_busy_q[cpl_tag])
  `THB_ASSERT(
      owned_only_when_busy,
      !busy_o && !flush_busy_o |-> !cache_req_valid_o && !flash_cmd_valid_o && !flash_cpl_ready_o)
  `THB_ASSERT(one_owner, busy_o || flush_busy_o |-> !other_busy_i)
  `THB_ASSERT(idle_tags_free, !busy_o |-> tag_busy_q == '0 && !cmd_valid_q)
  `THB_ASSERT(flush_only_alone, flush_busy_o |-> !busy_o && !hold_o)
  `THB_ASSERT(
      no_ckpt_when_off,
      !ckpt_on && state_q == StIdle |=> !hold_o && !events_o.ckpt_done && !events_o.ckpt_fail)
  `THB_ASSERT(load_when_idle, format_done_i || recover_load_i |-> !busy_o)
  `THB_ASSERT(copy_alone,
              cmd_load && state_q inside {StCopy0, StCopy1} |-> tag_busy_q == '0 && !stop_q)
  `THB_ASSERT(end_once, end_o |=> !end_o)
  `THB_ASSERT(no_program_listed, cmd_load |-> !walk_blocked)
  `THB_ASSERT(spill_in_hold, spill_req_o |-> hold_o)
  `THB_ASSERT(cache_rsp_single, cache_done |-> !cache_valid_q)
  `THB_COVER(tags_exhausted, cmd_more && !tag_free && state_q == StImage)
  `THB_COVER(program_failed, cpl_failed && state_q == StImage)
  `THB_COVER(erase_skipped, skip_add && state_q == StErase)
  `THB_COVER(list_overflow, cpl_failed && !fail_listed && skip_full)
  `THB_COVER(walk_past_listed, pb_next)
  `THB_COVER(copies_padded, pad)
  `THB_COVER(retry_waits, state_q == StIdle && pending_q && retry_wait_q && !delay_over)
  `THB_COVER(request_pending, pending_q && busy_o)
  `THB_COVER(image_too_big, state_q == StFit && !image_fits)
  `THB_COVER(empty_region, region_next && region_units_q[region_q+1'b1] == '0)

endmodule
