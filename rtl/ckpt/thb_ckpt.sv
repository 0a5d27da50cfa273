// Checkpoint
//
// A checkpoint raises hold, waits for the write path's quiet point, spills the
// heap and flushes the cache. It then erases the checkpoint area that does not
// hold the newest record and copies the directory, heap, heap metadata and
// block table into it from DRAM, with up to 64 programs in flight. The commit
// record goes last, once every image unit has completed cleanly, and the same
// unit also runs the lone flush of CMD.FLUSH.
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
    input logic                               recover_load_i,
    input logic                               recover_area_i,
    input logic [  CkptGenW-1:0]              recover_gen_i,
    input logic [NumStreams-1:0][SerialW-1:0] recover_floor_i,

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
    output logic                               done_o,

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
  localparam int unsigned AreaUnitsW = PbnW + PosW;
  localparam int unsigned MetaLinesW = 23;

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
    StRecord
  } state_e;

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

  // Committed state
  logic                                             newest_valid_q;
  logic                                             newest_area_q;
  logic             [    CkptGenW-1:0]              generation_q;
  logic             [  NumStreams-1:0][SerialW-1:0] floor_q;
  logic             [  NumStreams-1:0][SerialW-1:0] new_floor;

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
  logic                                             image_fits;

  // Cache flush
  logic                                             cache_valid_q;
  logic                                             cache_sent_q;
  logic                                             cache_accept;
  logic                                             cache_done;
  logic                                             cache_failed;

  // Flash commands
  logic             [NumLocalTags-1:0]              tag_busy_q;
  logic             [NumLocalTags-1:0]              tag_busy_d;
  logic             [   LocalTagW-1:0]              next_tag_q;
  logic                                             tag_free;
  logic                                             cmd_valid_q;
  logic                                             cmd_accept;
  logic                                             cmd_load;
  logic                                             cmd_more;
  thb_flash_op_e                                    cmd_op_q;
  logic                                             cmd_record_q;
  logic             [        PuaW-1:0]              cmd_pua_q;
  logic             [       AddrW-1:0]              cmd_addr_q;
  logic             [   LocalTagW-1:0]              cmd_tag_q;
  logic                                             cpl_take;
  logic             [   LocalTagW-1:0]              cpl_tag;
  logic                                             flash_failed_q;
  logic                                             phase_idle;
  logic                                             phase_end;

  // Erase and program walk
  logic             [        PbnW-1:0]              erase_left_q;
  logic             [        PbnW-1:0]              erase_pbn_q;
  logic             [     RegionW-1:0]              region_q;
  logic             [       UnitW-1:0]              region_left_q;
  logic             [       AddrW-1:0]              unit_addr_q;
  logic             [        PuaW-1:0]              unit_pua_q;
  logic                                             region_next;
  logic                                             record_sent_q;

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
      ckpt_on;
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
      cmd_load || cmd_accept || cpl_take || region_next || phase_end;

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
  assign phase_idle = state_q inside {StErase, StImage, StRecord} && !cmd_valid_q &&
      tag_busy_q == '0;
  assign phase_end = phase_idle && (!cmd_more || flash_failed_q);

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
          state_d = flash_failed_q ? StIdle : StImage;
          fail    = flash_failed_q;
        end
      end
      StImage: begin
        if (phase_end) begin
          state_d = flash_failed_q ? StIdle : StRecord;
          fail    = flash_failed_q;
        end
      end
      StRecord: begin
        if (phase_end) begin
          state_d = StIdle;
          fail    = flash_failed_q;
          commit  = !flash_failed_q;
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
  assign pending_o = pending_q;
  assign flush_busy_o = state_q == StFlushOnly;
  assign hold_o = busy_o;
  assign spill_req_o = spill_q;
  assign done_o = done_q;

  // ---------------------------------------------------------------------------
  // Committed state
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

  assign erase_floor_o = ckpt_off_q ? '1 : floor_q;
  assign generation_o  = generation_q;

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  // Nothing in the write path moves while hold is high, so the snapshot taken
  // after the flush is still the quiet point's.
  always_ff @(posedge clk_gated) begin
    if (start_ckpt) begin
      target_area_q    <= newest_valid_q && !newest_area_q;
      new_generation_q <= generation_q + 1'b1;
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
  // gets a cycle of its own because the configuration arrives late.
  assign meta_lines = cfg_i.heap_size[AddrW-1:13] >= (AddrW - 13)'(1 << MetaLinesW) ?
      (MetaLinesW + 1)'(1 << MetaLinesW) : (MetaLinesW + 1)'(cfg_i.heap_size[13+:MetaLinesW]);
  assign region_base = {cfg_i.block_base, cfg_i.heap_meta_base, cfg_i.heap_base, cfg_i.dir_base};
  assign image_fits = {{(AreaUnitsW - UnitW) {1'b0}}, image_units_q} <
      {cfg_i.ckpt_area_pbs, {PosW{1'b0}}};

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
  // issued 64 commands before it. Every phase starts with all tags free.
  assign tag_free = !tag_busy_q[next_tag_q];
  assign cmd_accept = cmd_valid_q && flash_cmd_ready_i;
  assign region_next = state_q == StImage && region_left_q == '0 &&
      region_q != RegionW'(NumRegions - 1);

  always_comb begin
    unique case (state_q)
      StErase:  cmd_more = erase_left_q != '0;
      StImage:  cmd_more = region_left_q != '0 || region_q != RegionW'(NumRegions - 1);
      StRecord: cmd_more = !record_sent_q;
      default:  cmd_more = 1'b0;
    endcase
  end

  // A failed command stops the issue, and the phase ends once the rest drain
  assign cmd_load = state_q inside {StErase, StImage, StRecord} && cmd_more && !region_next &&
      !flash_failed_q && tag_free && (!cmd_valid_q || cmd_accept);

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q   <= 1'b0;
      next_tag_q    <= '0;
      erase_left_q  <= '0;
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
        erase_left_q <= cfg_i.ckpt_area_pbs;
      end else if (cmd_load && state_q == StErase) begin
        erase_left_q <= erase_left_q - 1'b1;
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

      if (state_q == StFit) begin
        record_sent_q <= 1'b0;
      end else if (cmd_load && state_q == StRecord) begin
        record_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (state_q == StFit) begin
      erase_pbn_q <= area_first_q;
      unit_pua_q  <= {area_first_q, {PosW{1'b0}}};
      unit_addr_q <= region_base[0];
    end else begin
      if (cmd_load && state_q == StErase) begin
        erase_pbn_q <= erase_pbn_q + 1'b1;
      end
      if (region_next) begin
        unit_addr_q <= region_base[region_q+1'b1];
      end else if (cmd_load && state_q == StImage) begin
        unit_addr_q <= unit_addr_q + AddrW'(PuBytes);
      end
      if (cmd_load && state_q == StImage) begin
        unit_pua_q <= unit_pua_q + 1'b1;
      end
    end

    if (cmd_load) begin
      cmd_tag_q    <= next_tag_q;
      cmd_record_q <= state_q == StRecord;
      unique case (state_q)
        StErase: begin
          cmd_op_q   <= FlashErase;
          cmd_pua_q  <= {erase_pbn_q, {PosW{1'b0}}};
          cmd_addr_q <= '0;
        end
        StImage: begin
          cmd_op_q   <= FlashProgramDram;
          cmd_pua_q  <= unit_pua_q;
          cmd_addr_q <= unit_addr_q;
        end
        default: begin
          cmd_op_q   <= FlashProgramDram;
          cmd_pua_q  <= unit_pua_q;
          cmd_addr_q <= cfg_i.ckpt_base;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Flash command and commit record
  // ---------------------------------------------------------------------------
  // The OOB is built from registers that hold still for the whole checkpoint,
  // so it needs no flops of its own.
  always_comb begin
    flash_cmd_o = '0;
    if (cmd_valid_q) begin
      flash_cmd_o.op        = cmd_op_q;
      flash_cmd_o.pua       = cmd_pua_q;
      flash_cmd_o.dram_addr = cmd_addr_q;
      flash_cmd_o.id        = {FlashClientCkpt, cmd_tag_q};
      if (cmd_op_q != FlashErase) begin
        flash_cmd_o.oob.stream = StreamCkpt;
        flash_cmd_o.oob.seq    = new_generation_q;
      end
      if (cmd_record_q) begin
        flash_cmd_o.oob.timestamp = timestamp_q;
        for (int s = 0; s < NumStreams; s++) begin
          flash_cmd_o.oob.slots[s].lpn = LpnW'(snapshot_q.start[s].seq);
          flash_cmd_o.oob.slots[s].src_pua = PuaW'({
            snapshot_q.start[s].valid, snapshot_q.start[s].serial
          });
          flash_cmd_o.oob.slots[s].src_slot = snapshot_q.start[s].slot;
          flash_cmd_o.oob.slots[4+s].lpn = LpnW'(serial_next_q[s]);
        end
        flash_cmd_o.oob.slots[3].lpn     = LpnW'(snapshot_q.seq_next);
        flash_cmd_o.oob.slots[3].src_pua = PuaW'(image_units_q);
        flash_cmd_o.oob.slots[7].lpn     = CkptMagic;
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
      tag_busy_q     <= '0;
      flash_failed_q <= 1'b0;
    end else begin
      tag_busy_q <= tag_busy_d;
      if (start_ckpt) begin
        flash_failed_q <= 1'b0;
      end else if (cpl_take && flash_cpl_i.status != FlashOk) begin
        flash_failed_q <= 1'b1;
      end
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
  `THB_ASSERT(record_last, cmd_load && state_q == StRecord |-> tag_busy_q == '0 && !flash_failed_q)
  `THB_ASSERT(spill_in_hold, spill_req_o |-> hold_o)
  `THB_ASSERT(cache_rsp_single, cache_done |-> !cache_valid_q)
  `THB_COVER(tags_exhausted, cmd_more && !tag_free && state_q == StImage)
  `THB_COVER(program_failed, cpl_take && flash_cpl_i.status != FlashOk && state_q == StImage)
  `THB_COVER(request_pending, pending_q && busy_o)
  `THB_COVER(image_too_big, state_q == StFit && !image_fits)
  `THB_COVER(empty_region, region_next && region_units_q[region_q+1'b1] == '0)

endmodule
