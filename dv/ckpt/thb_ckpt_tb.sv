// Checkpoint unit against models of the write path, heap, cache and flash
module thb_ckpt_tb;
  import thb_pkg::*;

  localparam int MaxCycles = 3000000;
  localparam int UnitsPerPb = 1 << PosW;
  localparam int NumRegions = 4;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk_i = !clk_i;

  // DUT ports
  thb_cfg_t cfg = '0;
  logic [TimestampW-1:0] timestamp = '0;
  logic cmd_ckpt = 1'b0;
  logic cmd_flush = 1'b0;
  logic timer = 1'b0;
  logic gc_req = 1'b0;
  logic format_done = 1'b0;
  logic recover_done = 1'b0;
  logic recover_load = 1'b0;
  logic recover_area = 1'b0;
  logic [CkptGenW-1:0] recover_gen = '0;
  logic [NumStreams-1:0][SerialW-1:0] recover_floor = '0;
  logic [1:0][CkptSkipMax-1:0][PbnW:0] recover_skip = '0;
  logic other_busy = 1'b0;
  logic busy;
  logic pending;
  logic flush_busy;
  logic hold;
  logic packer_quiet = 1'b0;
  logic gc_quiet = 1'b0;
  logic update_idle = 1'b0;
  logic blocks_idle = 1'b0;
  thb_wr_snapshot_t snapshot = '0;
  logic [NumStreams-1:0][SerialW-1:0] serial_next = '0;
  logic spill_req;
  logic spill_done = 1'b0;
  logic [NumStreams-1:0][SerialW-1:0] erase_floor;
  logic [CkptGenW-1:0] generation;
  logic ended;
  logic cache_req_valid;
  logic cache_req_ready = 1'b0;
  thb_cache_req_t cache_req;
  logic cache_rsp_valid = 1'b0;
  thb_cache_rsp_t cache_rsp = '0;
  logic flash_cmd_valid;
  logic flash_cmd_ready = 1'b0;
  thb_flash_cmd_t flash_cmd;
  logic flash_cpl_valid = 1'b0;
  logic flash_cpl_ready;
  thb_flash_cpl_t flash_cpl = '0;
  thb_event_t events;
  logic clk_en;

  thb_ckpt u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i            (cfg),
      .timestamp_i      (timestamp),
      .cmd_ckpt_i       (cmd_ckpt),
      .cmd_flush_i      (cmd_flush),
      .timer_i          (timer),
      .gc_req_i         (gc_req),
      .format_done_i    (format_done),
      .recover_done_i   (recover_done),
      .recover_load_i   (recover_load),
      .recover_area_i   (recover_area),
      .recover_gen_i    (recover_gen),
      .recover_floor_i  (recover_floor),
      .recover_skip_i   (recover_skip),
      .other_busy_i     (other_busy),
      .busy_o           (busy),
      .pending_o        (pending),
      .flush_busy_o     (flush_busy),
      .hold_o           (hold),
      .packer_quiet_i   (packer_quiet),
      .gc_quiet_i       (gc_quiet),
      .update_idle_i    (update_idle),
      .blocks_idle_i    (blocks_idle),
      .snapshot_i       (snapshot),
      .serial_next_i    (serial_next),
      .spill_req_o      (spill_req),
      .spill_done_i     (spill_done),
      .erase_floor_o    (erase_floor),
      .generation_o     (generation),
      .end_o            (ended),
      .cache_req_valid_o(cache_req_valid),
      .cache_req_ready_i(cache_req_ready),
      .cache_req_o      (cache_req),
      .cache_rsp_valid_i(cache_rsp_valid),
      .cache_rsp_i      (cache_rsp),
      .flash_cmd_valid_o(flash_cmd_valid),
      .flash_cmd_ready_i(flash_cmd_ready),
      .flash_cmd_o      (flash_cmd),
      .flash_cpl_valid_i(flash_cpl_valid),
      .flash_cpl_ready_o(flash_cpl_ready),
      .flash_cpl_i      (flash_cpl),
      .events_o         (events),
      .clk_en_o         (clk_en)
  );

  // Knobs, in percent, and latencies in cycles
  int unsigned                                     cache_ready_percent = 70;
  int unsigned                                     cache_max_delay = 30;
  int unsigned                                     cache_err_percent = 0;
  int unsigned                                     flash_ready_percent = 70;
  int unsigned                                     cpl_percent = 70;
  int unsigned                                     program_min = 10;
  int unsigned                                     program_max = 200;
  int unsigned                                     erase_min = 50;
  int unsigned                                     erase_max = 400;
  int unsigned                                     program_fail_percent = 0;
  int unsigned                                     erase_fail_percent = 0;
  int unsigned                                     spill_max = 40;
  int unsigned                                     quiet_max = 30;
  int                                              fail_copy = -1;
  bit                                              fail_erase_offset         [int];
  bit                                              fail_program_offset       [int];
  bit                                              quiet_blocked = 1'b0;
  bit                                              stray_traffic = 1'b0;

  // Model of the committed state
  bit                                              model_newest_valid = 1'b0;
  bit                                              model_newest_area = 1'b0;
  logic              [  CkptGenW-1:0]              model_generation = '0;
  logic              [NumStreams-1:0][SerialW-1:0] model_floor = '0;
  int                                              model_skip                [2][$];
  logic              [  CkptGenW-1:0]              model_attempt = '0;
  bit                                              model_delay = 1'b0;
  logic              [TimestampW-1:0]              model_fail_time;
  int                                              model_exponent = 10;
  bit                                              model_delay_armed = 1'b0;
  int                                              last_fail_cycle = -1;
  int                                              last_start_gap = -1;

  // The checkpoint in progress, as the bench expects it
  bit                                              ck_active = 1'b0;
  bit                                              ck_quiet = 1'b0;
  bit                                              ck_area;
  int                                              ck_first_pb;
  int                                              ck_units;
  int                                              ck_record_unit;
  int                                              ck_pbs;
  int                                              ck_skip                   [$];
  int                                              ck_skip_at_start          [$];
  int                                              ck_usable                 [$];
  bit                                              ck_skip_overflow;
  bit                                              ck_copy_issued            [2];
  bit                                              ck_copy_ok                [2];
  logic              [  CkptGenW-1:0]              ck_generation;
  logic              [TimestampW-1:0]              ck_timestamp;
  thb_wr_snapshot_t                                ck_snapshot;
  logic              [NumStreams-1:0][SerialW-1:0] ck_serial_next;
  logic              [     AddrW-1:0]              ck_addr                   [$];
  bit                                              ck_expect_fail;
  int                                              ck_spills;
  int                                              ck_spill_done_cycle;
  int                                              ck_flushes;
  int                                              ck_flush_rsp_cycle;
  int                                              ck_start_cycle;
  int                                              ck_erased                 [int];
  int                                              ck_erase_ok               [int];
  int                                              ck_programmed             [int];
  int                                              ck_program_ok             [int];
  int                                              ck_last_pos               [int];
  bit                                              ck_erase_failed;

  // Results
  int                                              ck_done_count = 0;
  int                                              ck_fail_count = 0;
  int                                              ck_started = 0;
  int                                              last_duration = 0;
  int                                              last_event_cycle = -1;
  int                                              flush_only_count = 0;
  int                                              flush_only_rsp = 0;
  int                                              en_cycles = 0;
  int                                              idle_cycles = 0;
  int                                              idle_en_cycles = 0;

  // Cache and flash models
  int                                              cache_due                 [$];
  thb_cache_rsp_t                                  cache_queue               [$];
  int                                              flash_due                 [int];
  thb_flash_status_e                               flash_status              [int];
  bit                                              flash_is_erase            [int];
  int                                              flash_unit                [int];
  bit                                              flash_cpl_taken;
  bit                                              flash_cpl_stray;
  bit                                              cache_rsp_stray;
  int                                              spill_due = -1;
  bit                                              flush_only_active = 1'b0;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference computation of the image
  // ---------------------------------------------------------------------------
  function automatic longint ceil_div(longint value, longint unit);
    return (value + unit - 1) / unit;
  endfunction

  function automatic longint region_units(int region);
    longint meta_lines;
    meta_lines = longint'(cfg.heap_size) / 8192;
    if (meta_lines > (longint'(1) << 23)) begin
      meta_lines = longint'(1) << 23;
    end
    case (region)
      0: return ceil_div(4 * longint'(cfg.lb_count), longint'(PuBytes));
      1: return ceil_div(longint'(cfg.heap_size), longint'(PuBytes));
      2: return ceil_div(64 * meta_lines, longint'(PuBytes));
      default: return ceil_div(32 * longint'(cfg.pb_count), longint'(PuBytes));
    endcase
  endfunction

  function automatic logic [AddrW-1:0] region_base(int region);
    case (region)
      0: return cfg.dir_base;
      1: return cfg.heap_base;
      2: return cfg.heap_meta_base;
      default: return cfg.block_base;
    endcase
  endfunction

  function automatic longint image_units();
    longint total = 0;
    for (int r = 0; r < NumRegions; r++) begin
      total += region_units(r);
    end
    return total;
  endfunction

  // Copies at R and R + 1, both in one PB; P PBs hold image and record, and
  // the area needs one spare on top
  function automatic longint record_unit();
    longint units = image_units();
    return units % UnitsPerPb == UnitsPerPb - 1 ? units + 1 : units;
  endfunction

  function automatic longint used_pbs();
    return record_unit() / UnitsPerPb + 1;
  endfunction

  function automatic bit image_fits();
    return cfg.ckpt_area_pbs != '0 && used_pbs() + 1 <= longint'(cfg.ckpt_area_pbs);
  endfunction

  function automatic logic [NumStreams-1:0][SerialW-1:0] expected_floor();
    logic [NumStreams-1:0][SerialW-1:0] floor;
    for (int s = 0; s < NumStreams; s++) begin
      floor[s] = ck_snapshot.start[s].valid ? ck_snapshot.start[s].serial : ck_serial_next[s];
    end
    return floor;
  endfunction

  function automatic thb_oob_t expected_image_oob();
    thb_oob_t oob = '0;
    oob.stream = StreamCkpt;
    oob.seq = SeqW'(ck_generation);
    return oob;
  endfunction

  function automatic thb_oob_t expected_record(int copy);
    thb_ckpt_record_t record = '0;
    record.stream = StreamCkpt;
    record.timestamp = ck_timestamp;
    record.generation = SeqW'(ck_generation);
    record.seq_next = ck_snapshot.seq_next;
    record.start = ck_snapshot.start;
    record.serial_next = ck_serial_next;
    record.units = 32'(ck_units);
    record.magic = CkptMagic;
    record.copy = 1'(copy);
    foreach (ck_skip[i]) begin
      record.skip[i] = {1'b1, PbnW'(ck_skip[i])};
    end
    return thb_oob_t'(record);
  endfunction

  function automatic bit on_list(int offset);
    foreach (ck_skip[i]) begin
      if (ck_skip[i] == offset) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A failed erase or program puts its PB on the list unless it is full or
  // holds it already
  function automatic void skip_pb(int offset);
    if (on_list(offset)) begin
      return;
    end
    if (ck_skip.size() == CkptSkipMax) begin
      ck_skip_overflow = 1'b1;
    end else begin
      ck_skip.push_back(offset);
    end
  endfunction

  // Opens the bench's record of a checkpoint when hold rises
  function automatic void open_checkpoint();
    logic [TimestampW-1:0] elapsed;
    ck_active = 1'b1;
    ck_quiet = 1'b0;
    ck_area = model_newest_valid ? !model_newest_area : 1'b0;
    ck_first_pb = int'(cfg.pb_count) + (ck_area ? int'(cfg.ckpt_area_pbs) : 0);
    ck_units = int'(image_units());
    ck_record_unit = int'(record_unit());
    ck_pbs = int'(used_pbs());
    ck_generation = model_attempt + 1;
    model_attempt = ck_generation;
    ck_expect_fail = !image_fits();
    ck_skip = model_skip[ck_area];
    ck_skip_at_start = model_skip[ck_area];
    ck_usable.delete();
    ck_skip_overflow = 1'b0;
    ck_copy_issued = '{1'b0, 1'b0};
    ck_copy_ok = '{1'b0, 1'b0};
    ck_spills = 0;
    ck_spill_done_cycle = -1;
    ck_flushes = 0;
    ck_flush_rsp_cycle = -1;
    ck_start_cycle = cycle;
    ck_erased.delete();
    ck_erase_ok.delete();
    ck_programmed.delete();
    ck_program_ok.delete();
    ck_last_pos.delete();
    ck_erase_failed = 1'b0;
    ck_addr.delete();
    if (!ck_expect_fail) begin
      for (int r = 0; r < NumRegions; r++) begin
        for (longint k = 0; k < region_units(r); k++) begin
          ck_addr.push_back(region_base(r) + AddrW'(k * PuBytes));
        end
      end
    end

    // The decision to start was taken in the cycle before hold rose
    if (last_fail_cycle >= 0) begin
      last_start_gap = cycle - last_fail_cycle;
    end
    if (model_delay) begin
      elapsed = timestamp - 1'b1 - model_fail_time;
      if (longint'(elapsed) < (longint'(1) << model_exponent)) begin
        fail($sformatf("checkpoint started %0d steps after a failure, delay is 2^%0d", elapsed,
                       model_exponent));
      end
      model_delay = 1'b0;
    end
    ck_started++;
  endfunction

  // The usable PBs in offset order, once the erases are done
  function automatic void plan_layout();
    ck_usable.delete();
    for (int offset = 0; offset < int'(cfg.ckpt_area_pbs); offset++) begin
      if (!on_list(offset)) begin
        ck_usable.push_back(offset);
      end
    end
  endfunction

  // Everything a finished checkpoint must have done, on its event
  function automatic void close_checkpoint(bit committed);
    string name;
    if (ck_skip_overflow || int'(cfg.ckpt_area_pbs) - ck_skip.size() < ck_pbs) begin
      ck_expect_fail = 1'b1;
    end
    name = $sformatf(
        "checkpoint %0d (area %0d, generation %0d, %0d units)",
        ck_started,
        ck_area,
        ck_generation,
        ck_units
    );
    if (committed == ck_expect_fail) begin
      fail($sformatf(
           "%s: %s, expected %s",
           name,
           committed ? "committed" : "failed",
           ck_expect_fail ? "a failure" : "a commit"
           ));
    end
    if (hold || busy) begin
      fail($sformatf("%s: hold or busy still high with the event", name));
    end
    if (ck_spills > 1 || ck_flushes > 1) begin
      fail($sformatf("%s: %0d spills and %0d flushes", name, ck_spills, ck_flushes));
    end
    if (committed) begin
      if (ck_spills != 1 || ck_flushes != 1) begin
        fail($sformatf("%s: committed with %0d spills and %0d flushes", name, ck_spills, ck_flushes
             ));
      end
      for (int offset = 0; offset < int'(cfg.ckpt_area_pbs); offset++) begin
        int pb = ck_first_pb + offset;
        bit listed = 1'b0;
        foreach (ck_skip_at_start[i]) begin
          listed |= ck_skip_at_start[i] == offset;
        end
        if (listed && ck_erased.exists(pb)) begin
          fail($sformatf("%s: listed PB %0d erased", name, pb));
        end
        if (!listed && (!ck_erased.exists(pb) || ck_erased[pb] != 1)) begin
          fail($sformatf("%s: area PB %0d not erased exactly once", name, pb));
        end
      end
      for (int u = 0; u < ck_units; u++) begin
        if (!ck_programmed.exists(u) || ck_programmed[u] != 1 || !ck_program_ok.exists(u)) begin
          fail($sformatf("%s: image unit %0d not programmed exactly once", name, u));
        end
      end
      if (!ck_copy_ok[0] || !ck_copy_ok[1]) begin
        fail($sformatf("%s: committed without both record copies", name));
      end
      if (generation != ck_generation || erase_floor != expected_floor()) begin
        fail($sformatf(
             "%s: generation %0d and floors %h after the commit, expected %0d and %h",
             name,
             generation,
             erase_floor,
             ck_generation,
             expected_floor()
             ));
      end
      model_newest_valid = 1'b1;
      model_newest_area = ck_area;
      model_generation = ck_generation;
      model_floor = expected_floor();
      model_exponent = 10;
      ck_done_count++;
    end else begin
      if (ck_copy_issued[0] && fail_copy < 0) begin
        fail($sformatf("%s: record written although the checkpoint failed", name));
      end
      if (ck_copy_issued[1] && fail_copy != 1) begin
        fail($sformatf("%s: copy 1 written although the checkpoint failed", name));
      end
      if (generation != model_generation || erase_floor != model_floor) begin
        fail($sformatf("%s: committed state changed by a failed checkpoint", name));
      end

      // Retry delay from this event on, one step longer after each failure
      // in a row
      if (model_delay_armed) begin
        model_exponent = model_exponent < 24 ? model_exponent + 1 : 24;
      end
      model_delay_armed = 1'b1;
      model_delay = 1'b1;
      model_fail_time = timestamp;
      last_fail_cycle = cycle;
      ck_fail_count++;
    end
    if (committed) begin
      model_delay_armed = 1'b0;
    end
    model_skip[ck_area] = ck_skip;
    last_duration = cycle - ck_start_cycle;
    ck_active = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at each edge
  // ---------------------------------------------------------------------------
  bit hold_q = 1'b0;
  bit off_q = 1'b0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: test did not finish");
    end

    if (!rst_ni) begin
      if (busy || flush_busy || hold || spill_req || ended || cache_req_valid || flash_cmd_valid ||
          flash_cpl_ready || events != '0) begin
        fail("an output is high in reset");
      end
      cache_due.delete();
      cache_queue.delete();
      flash_due.delete();
      flash_status.delete();
      flash_is_erase.delete();
      flash_unit.delete();
      flash_cpl_taken = 1'b0;
      spill_due = -1;
      ck_active = 1'b0;
      flush_only_active = 1'b0;
      hold_q = 1'b0;
      off_q = 1'b0;
      model_newest_valid = 1'b0;
      model_newest_area = 1'b0;
      model_generation = '0;
      model_floor = '0;
      model_skip[0].delete();
      model_skip[1].delete();
      model_attempt = '0;
      model_delay = 1'b0;
      model_delay_armed = 1'b0;
      model_exponent = 10;
      last_fail_cycle = -1;
    end else begin
      en_cycles += int'(clk_en);
      if (!busy && !flush_busy && !ck_active) begin
        idle_cycles++;
        idle_en_cycles += int'(clk_en);
      end

      // Committed state on the outputs, all-ones floors a cycle after
      // checkpoints are turned off
      if (erase_floor != (off_q ? '1 : model_floor) && !events.ckpt_done) begin
        fail($sformatf("erase_floor_o %h, expected %h", erase_floor, model_floor));
      end
      off_q = cfg.ckpt_area_pbs == '0;
      if (generation != model_generation && !events.ckpt_done) begin
        fail($sformatf("generation_o %0d, expected %0d", generation, model_generation));
      end

      // CMD.CHECKPOINT ends a running retry delay, and a request waiting it out
      // does not show on pending_o
      if (cmd_ckpt) begin
        model_delay = 1'b0;
      end
      if (pending && model_delay) begin
        fail("pending_o high during the retry delay");
      end

      // Hold rises with a checkpoint and falls only with its event
      if (hold && !hold_q) begin
        if (cfg.ckpt_area_pbs == '0) begin
          fail("hold raised with checkpoints off");
        end
        if (other_busy) begin
          fail("checkpoint started while format or recovery runs");
        end
        if (flush_only_active) begin
          fail("checkpoint started during a flush");
        end
        open_checkpoint();
      end
      if (!hold && hold_q && !(events.ckpt_done || events.ckpt_fail)) begin
        fail("hold fell without a checkpoint event");
      end
      hold_q = hold;
      if (hold != busy) begin
        fail("hold and busy differ");
      end

      // Quiet point and spill
      if (hold && packer_quiet && gc_quiet && update_idle && blocks_idle) begin
        ck_quiet = 1'b1;
      end
      if (spill_req) begin
        if (!ck_active || !ck_quiet) begin
          fail("spill before the quiet point");
        end
        ck_spills++;
        spill_due = cycle + 1 + $urandom_range(spill_max);
      end

      // Cache: flushes only
      if (!busy && !flush_busy && cache_req_valid) begin
        fail("cache request while idle");
      end
      if (cache_req_valid && cache_req_ready) begin
        bit error;
        if (cache_req.op != CacheFlushAll) begin
          fail($sformatf("cache op %0d", cache_req.op));
        end
        error = $urandom_range(99) < cache_err_percent;
        if (flush_busy) begin
          flush_only_count++;
        end else if (ck_active) begin
          if (ck_spill_done_cycle < 0) begin
            fail("checkpoint flush before the spill finished");
          end
          ck_flushes++;
          ck_expect_fail |= error;
        end else begin
          fail("flush outside a checkpoint or a flush command");
        end
        cache_queue.push_back('{id: cache_req.id, status: error ? CacheErrAxi : CacheOk,
                              cas_ok: 1'b0, data: '0});
        cache_due.push_back(cycle + 1 + $urandom_range(cache_max_delay));
      end
      if (cache_rsp_valid && !cache_rsp_stray) begin
        if (flush_busy) begin
          flush_only_rsp++;
        end else begin
          ck_flush_rsp_cycle = cycle;
        end
      end
      if (flush_busy && hold) begin
        fail("flush and checkpoint overlap");
      end
      if (flush_busy && !flush_only_active) begin
        if (other_busy) begin
          fail("flush started while format or recovery runs");
        end
        flush_only_active = 1'b1;
      end else if (!flush_busy) begin
        flush_only_active = 1'b0;
      end

      // Flash commands
      if (!busy && (flash_cmd_valid || flash_cpl_ready)) begin
        fail("flash port driven while idle");
      end
      if (flash_cmd_valid && flash_cmd_ready) begin
        int tag;
        int pbn;
        int pos;
        thb_flash_status_e status;
        tag = int'(flash_cmd.id[FlashLocalW-1:0]);
        pbn = int'(flash_cmd.pua[PuaW-1:PosW]);
        pos = int'(flash_cmd.pua[PosW-1:0]);
        status = FlashOk;
        if (flash_cmd.id[FlashCmdIdW-1:FlashLocalW] != FlashClientCkpt) begin
          fail("command without the checkpoint's client number");
        end
        if (flash_due.exists(tag)) begin
          fail($sformatf("local tag %0d already in flight", tag));
        end
        if (!ck_active || ck_flush_rsp_cycle < 0) begin
          fail("flash command before the flush answered");
        end
        if (pbn < ck_first_pb || pbn >= ck_first_pb + int'(cfg.ckpt_area_pbs)) begin
          fail($sformatf("command to PB %0d outside area %0d", pbn, ck_area));
        end
        if (flash_cmd.op == FlashErase) begin
          if (pos != 0) begin
            fail("erase not block aligned");
          end
          if (ck_programmed.size() != 0 || ck_copy_issued[0]) begin
            fail("erase after a program");
          end
          foreach (ck_skip_at_start[i]) begin
            if (ck_skip_at_start[i] == pbn - ck_first_pb) begin
              fail($sformatf("erase of PB %0d, which is on the skip list", pbn));
            end
          end
          ck_erased[pbn] = ck_erased.exists(pbn) ? ck_erased[pbn] + 1 : 1;
          if ($urandom_range(99) < erase_fail_percent ||
              fail_erase_offset.exists(pbn - ck_first_pb)) begin
            status = FlashEraseFail;
          end
          flash_is_erase[tag] = 1'b1;
          flash_unit[tag] = pbn;
          flash_due[tag] = cycle + $urandom_range(erase_min, erase_max);
        end else if (flash_cmd.op == FlashProgramDram) begin
          int unit;
          int image_pb;
          if (ck_usable.size() == 0) begin
            if (ck_erased.size() + ck_skip_at_start.size() != int'(cfg.ckpt_area_pbs) ||
                ck_erase_ok.size() + ck_skip.size() != int'(cfg.ckpt_area_pbs) ||
                ck_skip_overflow) begin
              fail($sformatf("program before every erase completed or with the list full: %0d erased, %0d listed at start, %0d ok, %0d listed, overflow %0d, area %0d", ck_erased.size(), ck_skip_at_start.size(), ck_erase_ok.size(), ck_skip.size(), ck_skip_overflow, cfg.ckpt_area_pbs));
            end
            plan_layout();
          end
          image_pb = -1;
          foreach (ck_usable[k]) begin
            if (ck_usable[k] == pbn - ck_first_pb) begin
              image_pb = k;
            end
          end
          if (image_pb < 0) begin
            fail($sformatf("program into PB %0d, which is on the skip list", pbn));
          end
          unit = image_pb * UnitsPerPb + pos;
          if (ck_last_pos.exists(pbn) && pos <= ck_last_pos[pbn]) begin
            fail($sformatf("PB %0d: unit %0d after unit %0d", pbn, pos, ck_last_pos[pbn]));
          end
          ck_last_pos[pbn] = pos;
          if (unit < ck_units) begin
            if (ck_copy_issued[0]) begin
              fail("image unit after the record");
            end
            if (unit >= ck_addr.size() || flash_cmd.dram_addr != ck_addr[unit]) begin
              fail($sformatf("unit %0d from DRAM %h", unit, flash_cmd.dram_addr));
            end
            if (flash_cmd.oob != expected_image_oob()) begin
              fail($sformatf("unit %0d: wrong OOB", unit));
            end
            ck_programmed[unit] = ck_programmed.exists(unit) ? ck_programmed[unit] + 1 : 1;
            if ($urandom_range(99) < program_fail_percent ||
                fail_program_offset.exists(pbn - ck_first_pb)) begin
              status = FlashProgramFail;
            end
          end else if (unit == ck_record_unit || unit == ck_record_unit + 1) begin
            automatic int copy = unit - ck_record_unit;
            if (ck_program_ok.size() != ck_units) begin
              fail("record before every image unit completed cleanly");
            end
            if (copy == 1 && !ck_copy_ok[0]) begin
              fail("copy 1 before copy 0 completed cleanly");
            end
            if (ck_copy_issued[copy]) begin
              fail($sformatf("copy %0d sent twice", copy));
            end
            if (flash_cmd.dram_addr != cfg.ckpt_base) begin
              fail($sformatf("record from DRAM %h", flash_cmd.dram_addr));
            end
            if (flash_cmd.oob != expected_record(copy)) begin
              fail($sformatf("copy %0d OOB %h, expected %h", copy, flash_cmd.oob,
                             expected_record(copy)));
            end
            ck_copy_issued[copy] = 1'b1;
            if (fail_copy == copy || fail_program_offset.exists(pbn - ck_first_pb)) begin
              status = FlashProgramFail;
            end
          end else begin
            fail($sformatf("program of unit %0d, record at %0d", unit, ck_record_unit));
          end
          flash_is_erase[tag] = 1'b0;
          flash_unit[tag] = unit;
          flash_due[tag] = cycle + $urandom_range(program_min, program_max);
        end else begin
          fail($sformatf("flash op %0d", flash_cmd.op));
        end
        flash_status[tag] = status;
        if (status != FlashOk && flash_cmd.op != FlashErase) begin
          ck_expect_fail = 1'b1;
        end
      end

      flash_cpl_taken = flash_cpl_valid && flash_cpl_ready && !flash_cpl_stray;
      if (flash_cpl_valid && !flash_cpl_ready && !flash_cpl_stray) begin
        fail("completion not taken at once");
      end
      if (flash_cpl_taken) begin
        int tag;
        tag = int'(flash_cpl.id[FlashLocalW-1:0]);
        if (flash_is_erase[tag]) begin
          if (flash_cpl.status == FlashOk) begin
            ck_erase_ok[flash_unit[tag]] = 1;
          end else begin
            skip_pb(flash_unit[tag] - ck_first_pb);
          end
        end else begin
          automatic int unit = flash_unit[tag];
          if (flash_cpl.status != FlashOk) begin
            skip_pb(ck_usable[unit / UnitsPerPb]);
          end else if (unit >= ck_record_unit) begin
            ck_copy_ok[unit-ck_record_unit] = 1'b1;
          end else begin
            ck_program_ok[unit] = 1;
          end
        end
        flash_due.delete(tag);
        flash_status.delete(tag);
        flash_is_erase.delete(tag);
        flash_unit.delete(tag);
      end

      // Events
      if ((events.ckpt_done || events.ckpt_fail) != ended) begin
        fail("end_o differs from ckpt_done or ckpt_fail");
      end
      if (events.ckpt_done || events.ckpt_fail) begin
        if (events.ckpt_done && events.ckpt_fail) begin
          fail("done and fail together");
        end else if (!ck_active) begin
          fail("checkpoint event without a checkpoint");
        end else begin
          if (flash_due.size() != 0) begin
            fail($sformatf("event with %0d flash commands in flight", flash_due.size()));
          end
          close_checkpoint(events.ckpt_done);
        end
        last_event_cycle = cycle;
      end
      begin
        thb_event_t others;
        others = events;
        others.ckpt_done = 1'b0;
        others.ckpt_fail = 1'b0;
        if (others != '0) begin
          fail("unexpected event");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, a little after the falling edge
  // ---------------------------------------------------------------------------
  bit was_reset = 1'b1;
  int quiet_due = -1;

  always @(negedge clk_i) begin
    #1;
    timestamp = timestamp + 1'b1;
    if (rst_ni && was_reset) begin
      flash_cpl_valid = 1'b0;
      cache_rsp_valid = 1'b0;
      spill_done = 1'b0;
    end
    was_reset = !rst_ni;
    if (!rst_ni) begin
      cache_req_ready = 1'($urandom());
      flash_cmd_ready = 1'($urandom());
      flash_cpl_valid = 1'($urandom());
      cache_rsp_valid = 1'($urandom());
      spill_done = 1'($urandom());
      {packer_quiet, gc_quiet, update_idle, blocks_idle} = 4'($urandom());
      quiet_due = -1;
    end else begin
      cache_req_ready = $urandom_range(99) < cache_ready_percent;
      flash_cmd_ready = $urandom_range(99) < flash_ready_percent;

      // Write path: restless until hold, then quiet after a while and
      // frozen from the quiet point on
      if (!ck_quiet || !hold) begin
        if (hold && quiet_due < 0) begin
          quiet_due = cycle + $urandom_range(quiet_max);
        end else if (!hold) begin
          quiet_due = -1;
        end
        if (hold && !quiet_blocked && quiet_due >= 0 && cycle >= quiet_due) begin
          {packer_quiet, gc_quiet, update_idle, blocks_idle} = '1;
        end else begin
          {packer_quiet, gc_quiet, update_idle, blocks_idle} = 4'($urandom());
          if (quiet_blocked) begin
            packer_quiet = 1'b0;
          end
        end
        for (int i = 0; i < $bits(snapshot); i += 32) begin
          snapshot[i+:32] = $urandom();
        end
        for (int s = 0; s < NumStreams; s++) begin
          serial_next[s] = $urandom();
        end
      end
      if (ck_active && ck_quiet && ck_spills == 0 && spill_due < 0) begin
        ck_timestamp = timestamp - 1'b1;
        ck_snapshot = snapshot;
        ck_serial_next = serial_next;
      end

      // Heap spill
      spill_done = spill_due >= 0 && cycle >= spill_due;
      if (spill_done) begin
        spill_due = -1;
        ck_spill_done_cycle = cycle;
      end

      // Cache: the first response that is due, and now and then one for
      // another client while the unit is idle
      cache_rsp_valid = 1'b0;
      cache_rsp_stray = 1'b0;
      for (int i = 0; i < cache_queue.size(); i++) begin
        if (cache_due[i] <= cycle) begin
          cache_rsp = cache_queue[i];
          cache_rsp_valid = 1'b1;
          cache_queue.delete(i);
          cache_due.delete(i);
          break;
        end
      end
      if (!cache_rsp_valid && stray_traffic && !busy && !flush_busy && cache_queue.size() == 0 &&
          $urandom_range(
              99
          ) < 5) begin
        cache_rsp = '{
            id: 8'($urandom()),
            status: thb_cache_status_e'($urandom_range(2)),
            cas_ok: 1'b0,
            data: '0
        };
        cache_rsp_valid = 1'b1;
        cache_rsp_stray = 1'b1;
      end

      // Flash: any due command, in any order
      if (!flash_cpl_valid || flash_cpl_taken || flash_cpl_stray) begin
        int due[$];
        due.delete();
        flash_cpl_valid = 1'b0;
        flash_cpl_stray = 1'b0;
        foreach (flash_due[tag]) begin
          if (flash_due[tag] >= 0 && flash_due[tag] <= cycle) begin
            due.push_back(tag);
          end
        end
        if (due.size() != 0 && $urandom_range(99) < cpl_percent) begin
          int tag;
          tag = due[$urandom_range(due.size()-1)];
          flash_cpl = '0;
          flash_cpl.id = {FlashClientCkpt, FlashLocalW'(tag)};
          flash_cpl.status = flash_status[tag];
          flash_due[tag] = -1;
          flash_cpl_valid = 1'b1;
        end else if (stray_traffic && !busy && flash_due.size() == 0 && $urandom_range(
                99
            ) < 5) begin
          flash_cpl = '0;
          flash_cpl.id = {FlashClientCkpt, FlashLocalW'($urandom())};
          flash_cpl.status = thb_flash_status_e'($urandom_range(4));
          flash_cpl_valid = 1'b1;
          flash_cpl_stray = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  task automatic run(int cycles);
    repeat (cycles) @(negedge clk_i);
    #2;
  endtask

  // Small image: a few units in each region, bases 4 KiB apart or not
  task automatic configure(int area_pbs);
    cfg = '0;
    cfg.lb_count = LbnW'($urandom_range(1, 6000));
    cfg.pb_count = PbnW'($urandom_range(1, 400));
    cfg.heap_size = AddrW'($urandom_range(0, 80000));
    cfg.dir_base = {8'($urandom()), 32'($urandom())};
    cfg.heap_base = {8'($urandom()), 32'($urandom())};
    cfg.heap_meta_base = {8'($urandom()), 32'($urandom())};
    cfg.block_base = {8'($urandom()), 32'($urandom())};
    cfg.ckpt_base = {8'($urandom()), 32'($urandom())};
    cfg.ckpt_area_pbs = PbnW'(area_pbs);
  endtask

  task automatic pulse(ref logic signal);
    signal = 1'b1;
    run(1);
    signal = 1'b0;
  endtask

  task automatic pulse_source(int source);
    case (source)
      0: pulse(cmd_ckpt);
      1: pulse(timer);
      default: pulse(gc_req);
    endcase
  endtask

  // Waits until the unit and every model are quiet
  task automatic wait_idle(int limit = MaxCycles);
    int i;
    for (i = 0; i < limit; i++) begin
      if (!busy && !flush_busy && !ck_active && cache_queue.size() == 0 &&
          flash_due.size() == 0 && !u_dut.pending_q && !u_dut.flush_pending_q) begin
        break;
      end
      run(1);
    end
    if (i == limit) begin
      fail("unit did not become idle");
    end
    run(3);
  endtask

  task automatic expect_counts(string name, int done_count, int fail_count);
    if (ck_done_count != done_count || ck_fail_count != fail_count) begin
      fail($sformatf(
           "%s: %0d commits and %0d failures, expected %0d and %0d",
           name,
           ck_done_count,
           ck_fail_count,
           done_count,
           fail_count
           ));
    end
  endtask

  // The unit takes checkpoints only once format or recovery has told it where
  // the newest record is. A loaded record of generation 0 in area 1 makes the
  // next checkpoint go to area 0 with generation 1, as after a format.
  task automatic announce_areas();
    recover_area  = 1'b1;
    recover_gen   = '0;
    recover_floor = '0;
    recover_skip  = '0;
    pulse(recover_load);
    model_newest_valid = 1'b1;
    model_newest_area  = 1'b1;
    model_generation   = '0;
    model_floor        = '0;
    model_attempt      = '0;
    restart_delay();
    model_skip[0].delete();
    model_skip[1].delete();
    run(2);
  endtask

  // Format and a loaded record end the retry delay
  function automatic void restart_delay();
    model_delay = 1'b0;
    model_delay_armed = 1'b0;
    model_exponent = 10;
    last_fail_cycle = -1;
  endfunction

  task automatic format();
    pulse(format_done);
    model_newest_valid = 1'b0;
    model_generation = '0;
    model_attempt = '0;
    model_floor = '0;
    model_skip[0].delete();
    model_skip[1].delete();
    restart_delay();
  endtask

  // Waits for the next checkpoint to end, and gives its outcome
  task automatic wait_end(output bit committed);
    int i;
    for (i = 0; i < MaxCycles && !ended; i++) begin
      run(1);
    end
    committed = events.ckpt_done;
    run(1);
  endtask

  task automatic do_reset();
    @(negedge clk_i);
    rst_ni = 1'b0;
    run($urandom_range(1, 3));
    @(negedge clk_i);
    rst_ni = 1'b1;
    run(2);
    announce_areas();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) begin
      test = "basic";
    end
    configure(2);
    run(3);
    @(negedge clk_i);
    rst_ni = 1'b1;
    run(2);
    if (test == "unknown") begin
      // Requests before format or recovery are dropped
      pulse(cmd_ckpt);
      pulse(timer);
      pulse(gc_req);
      run(300);
      if (ck_started != 0) begin
        fail("checkpoint ran before the newest area was known");
      end
    end
    announce_areas();

    case (test)
      "unknown": begin
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("first request once the areas are known", 1, 0);
      end
      "basic": begin
        // Three checkpoints, one from each source: areas 0, 1, 0
        for (int i = 0; i < 3; i++) begin
          pulse_source(i);
          wait_idle();
          if (model_newest_area != 1'(i % 2) || generation != CkptGenW'(i + 1)) begin
            fail($sformatf(
                 "checkpoint %0d went to area %0d with generation %0d",
                 i,
                 model_newest_area,
                 generation
                 ));
          end
        end
        expect_counts("basic", 3, 0);
      end
      "random": begin
        // Random sizes, readiness, latencies and failures of every kind,
        // requests from every source at random times
        stray_traffic = 1'b1;
        for (int i = 0; i < 40; i++) begin
          // The lists hold area offsets, so the area keeps its size while
          // they are in use
          begin
            automatic int area_pbs = int'(cfg.ckpt_area_pbs);
            configure($urandom_range(2, 4));
            if (model_skip[0].size() != 0 || model_skip[1].size() != 0) begin
              cfg.ckpt_area_pbs = PbnW'(area_pbs);
            end
          end
          if (i % 7 == 6) begin
            cfg.heap_size = AddrW'($urandom_range(4000000, 6000000));
          end
          cache_ready_percent = $urandom_range(10, 100);
          flash_ready_percent = $urandom_range(10, 100);
          cpl_percent = $urandom_range(10, 100);
          program_fail_percent = i % 4 == 1 ? 1 : 0;
          erase_fail_percent = i % 5 == 2 ? 20 : 0;
          cache_err_percent = i % 6 == 3 ? 50 : 0;
          fail_copy = i % 9 == 4 ? int'($urandom_range(1)) : -1;
          program_min = $urandom_range(1, 40);
          program_max = program_min + $urandom_range(0, 300);
          pulse_source($urandom_range(2));
          run($urandom_range(0, 400));
          if ($urandom_range(1)) begin
            pulse_source($urandom_range(2));
          end
          wait_idle();
          fail_copy = -1;

          // Long retry delays and full lists would stall the rest of the run
          if (model_exponent > 12 || model_skip[0].size() > 2 || model_skip[1].size() > 2) begin
            erase_fail_percent = 0;
            format();
            wait_idle();
          end
        end
        $display("random: %0d commits, %0d failures", ck_done_count, ck_fail_count);
        if (ck_done_count < 15 || ck_fail_count < 5) begin
          fail("too few commits or failures to mean anything");
        end
      end
      "pending": begin
        // A request during the copy is served after it, and several count
        // as one; a request before the quiet point is covered by it
        configure(2);
        cfg.lb_count  = 4096;
        cfg.heap_size = 65536;
        cfg.pb_count  = 300;
        program_min   = 30;
        program_max   = 30;
        pulse(cmd_ckpt);
        wait (ck_programmed.size() > 2);
        run(1);
        pulse(timer);
        run(5);
        pulse(gc_req);
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("requests during the copy", 2, 0);

        quiet_blocked = 1'b1;
        pulse(gc_req);
        run(20);
        pulse(timer);
        run(20);
        quiet_blocked = 1'b0;
        wait_idle();
        expect_counts("requests before the quiet point", 3, 0);

        // Requests while format or recovery runs wait for them
        other_busy = 1'b1;
        pulse(cmd_ckpt);
        run(200);
        if (hold || ck_started != 3) begin
          fail("checkpoint started while another unit owned the ports");
        end
        other_busy = 1'b0;
        wait_idle();
        expect_counts("request behind another unit", 4, 0);
      end
      "fit": begin
        // 1,022 image units put the copies in units 1,022 and 1,023 of one
        // PB, which with a spare needs two PBs
        configure(2);
        cfg.lb_count  = 1;
        cfg.pb_count  = 1;
        cfg.heap_size = 1012 * PuBytes;
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("1,022 units in two PBs", 1, 0);
        cfg.ckpt_area_pbs = 1;
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("1,022 units without a spare", 1, 1);
        if (ck_erased.size() != 0) begin
          fail("an image that does not fit erased its area");
        end

        // 1,023 image units leave unit 1,023 empty and put the copies in the
        // next PB
        cfg.heap_size = 1013 * PuBytes;
        cfg.ckpt_area_pbs = 2;
        format();
        wait_idle();
        expect_counts("1,023 units in two PBs", 1, 2);
        cfg.ckpt_area_pbs = 3;
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("1,023 units in three PBs", 2, 2);
        if (ck_record_unit != 1024 || ck_programmed.exists(1023)) begin
          fail("copies of a 1,023-unit image not in the next PB");
        end

        // Heap metadata capped at 2^23 lines: 2^24 heap units and 2^17
        // metadata units, with the area one PB short of a spare
        cfg.heap_size = AddrW'(1) << 36;
        cfg.ckpt_area_pbs = PbnW'(used_pbs());
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("2^36-byte heap", 2, 3);
        if (ck_erased.size() != 0) begin
          fail("an image that does not fit erased its area");
        end
      end
      "end_on_fail": begin
        // Every kind of failure ends the checkpoint with end_o, and GC's
        // request after the end is served once the delay has run
        bit committed;
        for (int kind = 0; kind < 5; kind++) begin
          // Five failed erases overflow the list of a six-PB area
          configure(kind == 1 ? 6 : 3);
          format();
          wait_idle();
          cache_err_percent = kind == 0 ? 100 : 0;
          for (int pb = 0; pb < 5 && kind == 1; pb++) begin
            fail_erase_offset[pb] = 1'b1;
          end
          program_fail_percent = kind == 2 ? 100 : 0;
          fail_copy = kind >= 3 ? kind - 3 : -1;
          pulse(gc_req);
          wait_end(committed);
          if (committed) begin
            fail($sformatf("failure kind %0d committed", kind));
          end
          cache_err_percent = 0;
          fail_erase_offset.delete();
          program_fail_percent = 0;
          fail_copy = -1;
          pulse(gc_req);
          wait_end(committed);
          if (!committed) begin
            fail($sformatf("retry after failure kind %0d did not commit", kind));
          end
          wait_idle();
        end
        expect_counts("failures and retries", 10, 5);
      end
      "retry": begin
        // The delay is 2^10 steps after a failure, doubles with each failure
        // in a row, and a commit returns it to 2^10
        bit committed;
        configure(2);
        cache_err_percent = 100;
        for (int i = 0; i < 4; i++) begin
          pulse(gc_req);
          wait_end(committed);
        end
        pulse(timer);
        run(20);
        if (pending || !u_dut.pending_q) begin
          fail("a request waiting out the delay shows on pending_o, or is lost");
        end
        wait_end(committed);
        if (last_start_gap < (1 << 13) || last_start_gap > (1 << 13) + 4) begin
          fail($sformatf("fifth attempt %0d cycles after the fourth failure, expected 2^13",
                         last_start_gap));
        end
        cache_err_percent = 0;
        pulse(gc_req);
        wait_end(committed);
        if (!committed || last_start_gap < (1 << 14) || last_start_gap > (1 << 14) + 4) begin
          fail($sformatf("sixth attempt %0d cycles after the fifth failure, expected 2^14",
                         last_start_gap));
        end
        cache_err_percent = 100;
        pulse(timer);
        wait_end(committed);
        cache_err_percent = 0;
        pulse(timer);
        wait_end(committed);
        if (!committed || last_start_gap < (1 << 10) || last_start_gap > (1 << 10) + 4) begin
          fail($sformatf("attempt after a commit and a failure %0d cycles late, expected 2^10",
                         last_start_gap));
        end

        // CMD.CHECKPOINT ends a running delay and shows busy at once
        cache_err_percent = 100;
        pulse(gc_req);
        wait_end(committed);
        cache_err_percent = 0;
        run(50);
        pulse(cmd_ckpt);
        if (!pending && !busy) begin
          fail("no busy in the cycle after CMD.CHECKPOINT during the delay");
        end
        wait_end(committed);
        if (!committed || ck_start_cycle - last_fail_cycle > 60) begin
          fail("CMD.CHECKPOINT waited for the delay");
        end

        // Format ends a running delay
        cache_err_percent = 100;
        pulse(cmd_ckpt);
        wait_end(committed);
        cache_err_percent = 0;
        begin
          automatic int format_cycle = cycle;
          format();
          wait_end(committed);
          if (!committed || ck_start_cycle - format_cycle > 8) begin
            fail("checkpoint after format waited for the delay");
          end
        end
        wait_idle();
        expect_counts("retry", 4, 8);
      end
      "skip": begin
        // A PB that fails its erase is skipped at once, one that fails a
        // program from the next checkpoint of its area on
        bit committed;
        configure(4);
        fail_erase_offset[0] = 1'b1;
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!committed || model_skip[0].size() != 1) begin
          fail("erase failure not skipped");
        end
        fail_erase_offset.delete();
        fail_program_offset[0] = 1'b1;
        pulse(cmd_ckpt);
        wait_end(committed);
        if (committed || model_skip[1].size() != 1) begin
          fail("program failure not on the list");
        end
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!committed) begin
          fail("checkpoint after a program failure did not skip the PB");
        end
        fail_program_offset.delete();

        // A failed copy puts its PB on the list too
        fail_copy = 1;
        pulse(cmd_ckpt);
        wait_end(committed);
        fail_copy = -1;
        if (committed || model_skip[0].size() != 2) begin
          fail("failed copy not on the list");
        end
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!committed) begin
          fail("checkpoint after a failed copy did not commit");
        end

        // Three of four PBs on the list leave one, which is short of two
        // usable ones with a large image
        cfg.heap_size = 1100 * PuBytes;
        fail_erase_offset[2] = 1'b1;
        fail_erase_offset[3] = 1'b1;
        pulse(cmd_ckpt);
        wait_end(committed);
        if (committed) begin
          fail("checkpoint committed with too few usable PBs");
        end
        if (ck_programmed.size() != 0) begin
          fail("programs with too few usable PBs");
        end

        // A full list: every later failure fails the checkpoint
        fail_erase_offset.delete();
        configure(8);
        format();
        wait_end(committed);
        for (int pb = 0; pb < 5; pb++) begin
          fail_erase_offset[pb] = 1'b1;
        end
        pulse(cmd_ckpt);
        wait_end(committed);
        if (committed || !ck_skip_overflow) begin
          fail("fifth failed erase did not fail the checkpoint");
        end
        fail_erase_offset.delete();
        wait_idle();
      end
      "copies": begin
        // Copy 1 goes out only after copy 0 completed; a failed copy 0 sends
        // no copy 1, and a failed copy 1 does not commit
        bit committed;
        configure(3);
        for (int i = 0; i < 6; i++) begin
          fail_copy = i % 3 - 1;
          pulse(cmd_ckpt);
          wait_end(committed);
          if (committed != (fail_copy < 0)) begin
            fail($sformatf("failing copy %0d: committed %0d", fail_copy, committed));
          end
          if (fail_copy == 0 && ck_copy_issued[1]) begin
            fail("copy 1 after a failed copy 0");
          end
          fail_copy = -1;
          wait_idle();
          format();
          wait_idle();
        end
      end
      "generations": begin
        // Every attempt takes a new generation, so a retry never reuses the
        // one of a failed attempt, and generation_o shows commits only
        bit committed;
        configure(3);
        pulse(cmd_ckpt);
        wait_end(committed);
        cache_err_percent = 100;
        pulse(cmd_ckpt);
        wait_end(committed);
        cache_err_percent = 0;
        fail_copy = 0;
        pulse(cmd_ckpt);
        wait_end(committed);
        fail_copy = -1;
        if (generation != 1) begin
          fail("generation_o moved with a failed attempt");
        end
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!committed || generation != 4 || model_newest_area != 1'b1) begin
          fail($sformatf("retry committed generation %0d, expected 4 in area 1", generation));
        end
      end
      "flush": begin
        // Flush command: one flush-all, no hold, no event, errors ignored;
        // one during a checkpoint waits for it
        configure(2);
        cache_err_percent = 50;
        for (int i = 0; i < 10; i++) begin
          pulse(cmd_flush);
          wait_idle();
        end
        if (flush_only_count != 10 || flush_only_rsp != 10) begin
          fail($sformatf("%0d flushes, %0d answers", flush_only_count, flush_only_rsp));
        end
        cache_err_percent = 0;
        pulse(cmd_ckpt);
        run(3);
        pulse(cmd_flush);
        if (flush_busy) begin
          fail("flush started during a checkpoint");
        end
        wait_idle();
        expect_counts("flush during a checkpoint", 1, 0);
        if (flush_only_count != 11) begin
          fail("flush during a checkpoint was lost");
        end
        other_busy = 1'b1;
        pulse(cmd_flush);
        run(100);
        other_busy = 1'b0;
        wait_idle();
        if (flush_only_count != 12) begin
          fail("flush behind another unit was lost");
        end
        cfg.ckpt_area_pbs = 0;
        pulse(cmd_flush);
        wait_idle();
        if (flush_only_count != 13) begin
          fail("flush with checkpoints off was lost");
        end
      end
      "format_recover": begin
        // Format starts over from area 0 and generation 1; a loaded record
        // sets area, generation and floors, and recover_done checkpoints
        configure(3);
        pulse(cmd_ckpt);
        wait_idle();
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("two checkpoints", 2, 0);
        format();
        wait_idle();
        expect_counts("format", 3, 0);
        if (model_newest_area != 1'b0 || generation != 1) begin
          fail("first checkpoint after format not in area 0 with generation 1");
        end
        for (int i = 0; i < 2; i++) begin
          recover_area = 1'(i);
          recover_gen  = $urandom();
          for (int s = 0; s < NumStreams; s++) begin
            recover_floor[s] = $urandom();
          end
          recover_skip = '0;
          recover_skip[!recover_area][0] = {1'b1, PbnW'(1)};
          pulse(recover_load);
          model_newest_valid = 1'b1;
          model_newest_area = recover_area;
          model_generation = recover_gen;
          model_attempt = recover_gen;
          model_floor = recover_floor;
          model_skip[recover_area].delete();
          model_skip[!recover_area] = '{1};
          restart_delay();
          run(5);
          if (busy || generation != recover_gen || erase_floor != recover_floor) begin
            fail("loaded record not taken");
          end
          pulse(recover_done);
          wait_idle();
          expect_counts("recovery", 4 + i, 0);
          if (model_newest_area == recover_area || generation != recover_gen + 1) begin
            fail("checkpoint after recovery did not follow the loaded record");
          end
        end
      end
      "off": begin
        // Checkpoints off: floors all ones and every request dropped
        configure(0);
        model_floor = '0;
        pulse(cmd_ckpt);
        pulse(timer);
        pulse(gc_req);
        pulse(format_done);
        pulse(recover_done);
        run(500);
        if (ck_started != 0 || erase_floor != '1) begin
          fail("checkpoint ran with CKPT_AREA_PBS 0");
        end
        cfg.ckpt_area_pbs = 2;
        run(50);
        if (ck_started != 0) begin
          fail("a dropped request was served later");
        end
        pulse(timer);
        wait_idle();
        expect_counts("after turning them on", 1, 0);
      end
      "reset": begin
        // Reset in mid-checkpoint forgets everything; the next checkpoint
        // starts over in area 0 with generation 1
        for (int i = 0; i < 10; i++) begin
          configure($urandom_range(2, 3));
          pulse(cmd_ckpt);
          wait_idle();
          pulse(timer);
          run($urandom_range(1, 600));
          do_reset();
          pulse(gc_req);
          wait_idle();
          if (model_newest_area != 1'b0 || generation != 1) begin
            fail("checkpoint after reset not in area 0 with generation 1");
          end
        end
      end
      "duration": begin
        // Small image, prompt neighbours, 30-cycle programs and erases
        configure(2);
        cfg.lb_count = 4096;
        cfg.heap_size = 65536;
        cfg.pb_count = 1024;
        cache_ready_percent = 100;
        flash_ready_percent = 100;
        cpl_percent = 100;
        cache_max_delay = 6;
        spill_max = 10;
        quiet_max = 0;
        program_min = 30;
        program_max = 30;
        erase_min = 30;
        erase_max = 30;
        run(1000);
        idle_cycles = 0;
        idle_en_cycles = 0;
        run(2000);
        if (idle_en_cycles != 0) begin
          fail($sformatf("clock enable high on %0d idle cycles", idle_en_cycles));
        end
        en_cycles = 0;
        pulse(cmd_ckpt);
        wait_idle();
        $display("duration: %0d image units, %0d cycles, enable high on %0d cycles", ck_units,
                 last_duration, en_cycles);
        if (last_duration > 8 * ck_units + 200) begin
          fail("checkpoint slower than its programs allow");
        end
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", test, errors);
    end
    $display("PASS %s", test);
    $finish;
  end

endmodule
