// Checkpoint unit against models of the write path, heap, block table, cache
// and flash
module thb_ckpt_tb;
  import thb_pkg::*;

  localparam int MaxCycles = 6000000;
  localparam int UnitsPerPb = 1 << PosW;
  localparam int NumRegions = 4;
  localparam int LastUnit = UnitsPerPb - 1;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk_i = !clk_i;

  // DUT ports
  thb_cfg_t                                          cfg = '0;
  logic              [ TimestampW-1:0]               timestamp = '0;
  logic                                              cmd_ckpt = 1'b0;
  logic                                              cmd_flush = 1'b0;
  logic                                              timer = 1'b0;
  logic                                              gc_req = 1'b0;
  logic                                              released_valid = 1'b0;
  logic              [       PbnW-1:0]               released_pbn = '0;
  logic                                              released_take;
  logic                                              format_done = 1'b0;
  logic              [   CkptGenW-1:0]               format_gen = '0;
  logic                                              recover_done = 1'b0;
  logic                                              recover_image_valid = 1'b0;
  logic              [  CkptListW-1:0]               recover_image_index = '0;
  logic              [       PbnW-1:0]               recover_image_pbn = '0;
  logic                                              recover_load = 1'b0;
  logic              [   CkptGenW-1:0]               recover_gen = '0;
  logic              [ NumStreams-1:0][ SerialW-1:0] recover_floor = '0;
  logic              [CkptAnchorW-1:0]               recover_anchor = '0;
  logic              [       PosW:0]                 recover_write = '0;
  logic              [  CkptAnchorW:0]               recover_next = '0;
  logic              [CkptAnchors-1:0]               recover_anchor_bad = '0;
  logic              [       PbnW-1:0]               recover_image_pbs = '0;
  logic                                              other_busy = 1'b0;
  logic                                              busy;
  logic                                              pending;
  logic                                              flush_busy;
  logic                                              hold;
  logic                                              packer_quiet = 1'b0;
  logic                                              gc_quiet = 1'b0;
  logic                                              update_idle = 1'b0;
  logic                                              blocks_idle = 1'b0;
  thb_wr_snapshot_t                                  snapshot = '0;
  logic              [ NumStreams-1:0][ SerialW-1:0] serial_next = '0;
  logic              [       PbnW-1:0]               free_count = '0;
  logic                                              pb_req_valid;
  logic                                              pb_req_ready = 1'b0;
  logic                                              pb_gnt_valid = 1'b0;
  thb_pb_grant_t                                     pb_gnt = '0;
  logic              [       PbnW-1:0]               pb_need;
  logic                                              ckpt_release;
  logic                                              blk_op_valid;
  logic                                              blk_op_ready = 1'b0;
  thb_blk_op_t                                       blk_op;
  logic                                              spill_req;
  logic                                              spill_done = 1'b0;
  logic              [ NumStreams-1:0][ SerialW-1:0] erase_floor;
  logic              [   CkptGenW-1:0]               generation;
  logic                                              ended;
  logic                                              cache_req_valid;
  logic                                              cache_req_ready = 1'b0;
  thb_cache_req_t                                    cache_req;
  logic                                              cache_rsp_valid = 1'b0;
  thb_cache_rsp_t                                    cache_rsp = '0;
  logic                                              flash_cmd_valid;
  logic                                              flash_cmd_ready = 1'b0;
  thb_flash_cmd_t                                    flash_cmd;
  logic                                              flash_cpl_valid = 1'b0;
  logic                                              flash_cpl_ready;
  thb_flash_cpl_t                                    flash_cpl = '0;
  thb_event_t                                        events;
  logic                                              clk_en;

  thb_ckpt u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i            (1'b0),
      .cfg_i                (cfg),
      .timestamp_i          (timestamp),
      .cmd_ckpt_i           (cmd_ckpt),
      .cmd_flush_i          (cmd_flush),
      .timer_i              (timer),
      .gc_req_i             (gc_req),
      .format_done_i        (format_done),
      .format_gen_i         (format_gen),
      .recover_done_i       (recover_done),
      .recover_image_valid_i(recover_image_valid),
      .recover_image_index_i(recover_image_index),
      .recover_image_pbn_i  (recover_image_pbn),
      .recover_load_i       (recover_load),
      .recover_gen_i        (recover_gen),
      .recover_floor_i      (recover_floor),
      .recover_anchor_i     (recover_anchor),
      .recover_write_i      (recover_write),
      .recover_next_i       (recover_next),
      .recover_anchor_bad_i (recover_anchor_bad),
      .recover_image_pbs_i  (recover_image_pbs),
      .other_busy_i         (other_busy),
      .busy_o               (busy),
      .pending_o            (pending),
      .flush_busy_o         (flush_busy),
      .hold_o               (hold),
      .packer_quiet_i       (packer_quiet),
      .gc_quiet_i           (gc_quiet),
      .update_idle_i        (update_idle),
      .blocks_idle_i        (blocks_idle),
      .blocks_lost_i        (1'b0),
      .snapshot_i           (snapshot),
      .serial_next_i        (serial_next),
      .free_count_i         (free_count),
      .pb_req_valid_o       (pb_req_valid),
      .pb_req_ready_i       (pb_req_ready),
      .pb_gnt_valid_i       (pb_gnt_valid),
      .pb_gnt_i             (pb_gnt),
      .pb_need_o            (pb_need),
      .release_o            (ckpt_release),
      .blk_op_valid_o       (blk_op_valid),
      .blk_op_ready_i       (blk_op_ready),
      .blk_op_o             (blk_op),
      .released_valid_i     (released_valid),
      .released_pbn_i       (released_pbn),
      .released_take_o      (released_take),
      .spill_req_o          (spill_req),
      .spill_done_i         (spill_done),
      .erase_floor_o        (erase_floor),
      .generation_o         (generation),
      .end_o                (ended),
      .cache_req_valid_o    (cache_req_valid),
      .cache_req_ready_i    (cache_req_ready),
      .cache_req_o          (cache_req),
      .cache_rsp_valid_i    (cache_rsp_valid),
      .cache_rsp_i          (cache_rsp),
      .flash_cmd_valid_o    (flash_cmd_valid),
      .flash_cmd_ready_i    (flash_cmd_ready),
      .flash_cmd_o          (flash_cmd),
      .flash_cpl_valid_i    (flash_cpl_valid),
      .flash_cpl_ready_o    (flash_cpl_ready),
      .flash_cpl_i          (flash_cpl),
      .events_o             (events),
      .clk_en_o             (clk_en)
  );

  // Knobs, in percent, and latencies in cycles
  int unsigned cache_ready_percent = 70;
  int unsigned cache_max_delay = 30;
  int unsigned cache_err_percent = 0;
  int unsigned flash_ready_percent = 70;
  int unsigned cpl_percent = 70;
  int unsigned op_ready_percent = 70;
  int unsigned grant_max = 10;
  int unsigned write_max = 15;
  int unsigned program_min = 10;
  int unsigned program_max = 200;
  int unsigned erase_min = 50;
  int unsigned erase_max = 400;
  int unsigned program_fail_percent = 0;
  int unsigned anchor_program_fail_percent = 0;
  int unsigned anchor_erase_fail_percent = 0;
  int unsigned release_fail_percent = 0;
  int unsigned spill_max = 40;
  int unsigned quiet_max = 30;
  int          fail_copies = 0;  // the next N record programs fail
  int          fail_copy_one = 0;  // the next N programs of copy 1 fail
  bit          fail_anchor_erase[int];  // anchor index
  bit          fail_image_pb[int];  // image PB index, every program in it fails
  bit          quiet_blocked = 1'b0;
  bit          snapshot_fixed = 1'b0;
  bit          stray_traffic = 1'b0;

  // Model of the committed state and the record log
  logic [CkptGenW-1:0] model_generation = '0;
  logic [NumStreams-1:0][SerialW-1:0] model_floor = '0;
  logic [CkptGenW-1:0] model_attempt = '0;
  int model_image[$];  // PBNs of the committed image
  int model_anchor = 3;
  int model_write = 0;
  bit model_home_valid = 1'b0;
  int model_home = 0;
  bit [CkptAnchors-1:0] model_bad = '0;
  bit model_leave = 1'b1;
  bit model_prep_valid = 1'b0;
  int model_prep = 0;
  bit model_seq_known = 1'b0;
  logic [SeqW-1:0] model_seq = '0;
  int model_records = 0;
  bit model_delay = 1'b0;
  logic [TimestampW-1:0] model_fail_time;
  int model_exponent = 10;
  int model_delay_exponent = 10;
  bit model_delay_armed = 1'b0;
  int last_fail_cycle = -1;
  int last_idle_cycle = -1;
  int last_start_gap = -1;

  // Block-table model
  int pool_free = 1000;
  bit held[int];  // PBNs out of the pool: images and releases
  int grant_due = -1;
  int write_due = -1;
  bit idle_since_grant = 1'b1;
  bit pb_req_q = 1'b0;

  // The checkpoint in progress, as the bench expects it
  bit ck_active = 1'b0;
  bit ck_quiet = 1'b0;
  bit ck_captured = 1'b0;
  int ck_units;
  int ck_pbs;
  int ck_list[$];
  int ck_bad_pb[int];  // image PBs with a failed program
  bit ck_copy_ok[2];
  int ck_copy_next;  // copy the log expects next
  int ck_opens;
  int ck_open_cand;
  bit ck_prep_given_up;
  bit ck_copy0_done;
  bit ck_forced;
  int anchor_bad_due;
  logic [CkptGenW-1:0] ck_generation;
  logic [TimestampW-1:0] ck_timestamp;
  thb_wr_snapshot_t ck_snapshot;
  logic [NumStreams-1:0][SerialW-1:0] ck_serial_next;
  logic [AddrW-1:0] ck_addr[$];
  bit ck_expect_fail;
  bit ck_no_pb;
  int ck_spills;
  int ck_spill_done_cycle;
  int ck_flushes;
  int ck_flush_rsp_cycle;
  int ck_start_cycle;
  int ck_programmed[int];
  int ck_program_ok[int];
  int ck_last_pos[int];
  int ck_record_programs;

  // Release in progress
  bit rel_active = 1'b0;
  // GC's set-aside PBs: those a test sets aside, offered once a checkpoint
  // ends, and the erases of them the release reported
  int gc_aside[$];
  int gc_offered[$];
  bit gc_release_on_fail = 1'b0;
  int gc_taken = 0;
  int gc_erased = 0;
  int gc_done_events = 0;
  bit gc_pbs[int];
  bit rel_expect[int];  // PBN, erase expected
  bit rel_badprog[int];  // PBN, BlkBad without an erase
  int rel_erased[int];  // PBN, erase count
  bit rel_erase_ok[int];
  bit rel_op_done[int];

  // Results
  int ck_done_count = 0;
  int ck_fail_count = 0;
  int ck_started = 0;
  int drop_ends = 0;  // ends with no checkpoint behind them
  int last_duration = 0;
  int last_event_cycle = -1;
  int flush_only_count = 0;
  int flush_only_rsp = 0;
  int en_cycles = 0;
  int idle_cycles = 0;
  int idle_en_cycles = 0;
  int anchor_erases = 0;
  int released_pbs = 0;
  int skips = 0;
  int anchor_bad_events = 0;
  int anchor_bad_expected = 0;

  // Cache and flash models
  int cache_due[$];
  thb_cache_rsp_t cache_queue[$];
  int flash_due[int];
  thb_flash_status_e flash_status[int];
  int flash_kind[int];  // 0 image, 1 record, 2 anchor erase, 3 release erase
  int flash_unit[int];
  bit flash_cpl_taken;
  bit flash_cpl_stray;
  bit cache_rsp_stray;
  int spill_due = -1;
  bit flush_only_active = 1'b0;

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

  function automatic int image_pbs();
    return int'(ceil_div(image_units(), UnitsPerPb));
  endfunction

  function automatic logic [NumStreams-1:0][SerialW-1:0] expected_floor();
    logic [NumStreams-1:0][SerialW-1:0] floor;
    for (int s = 0; s < NumStreams; s++) begin
      floor[s] = ck_snapshot.start[s].valid ? ck_snapshot.start[s].serial : ck_serial_next[s];
    end
    return floor;
  endfunction

  function automatic thb_oob_t expected_image_oob(int index);
    thb_ckpt_image_oob_t oob = '0;
    oob.stream = StreamCkpt;
    oob.timestamp = ck_timestamp;
    oob.generation = SeqW'(ck_generation);
    oob.index = PbnW'(index);
    oob.next = index + 1 < ck_pbs ? PbnW'(ck_list[index+1]) : '1;
    return thb_oob_t'(oob);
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
    record.image_head = PbnW'(ck_list[0]);
    record.image_pbs = PbnW'(ck_pbs);
    record.anchor_bad = model_bad;
    record.next_ready = model_prep_valid;
    record.next_anchor = model_prep_valid ? CkptAnchorW'(model_prep) : '0;
    return thb_oob_t'(record);
  endfunction

  // The anchor the log opens next: after the active one, neither bad nor home
  function automatic int next_anchor();
    for (int step = 1; step <= CkptAnchors; step++) begin
      automatic int a = (model_anchor + step) % CkptAnchors;
      if (!model_bad[a] && !(model_home_valid && model_home == a)) begin
        return a;
      end
    end
    return -1;
  endfunction

  // Whether the log must leave the active anchor before the next copy
  function automatic bit open_needed();
    return model_leave || (ck_copy_next == 0 ? model_write > LastUnit - 1 : model_write > LastUnit);
  endfunction

  function automatic bit may_prepare();
    return ck_copy_next == 0 && !open_needed() && model_write >= CkptRecordsPerAnchor &&
        !model_prep_valid && !ck_prep_given_up;
  endfunction

  // A prepared anchor takes the log without an erase
  function automatic void move_if_prepared();
    if (open_needed() && model_prep_valid) begin
      model_anchor = model_prep;
      model_write = 0;
      model_leave = 1'b0;
      model_prep_valid = 1'b0;
      ck_copy_next = 0;
      ck_copy_ok = '{1'b0, 1'b0};
    end
  endfunction

  function automatic int free_pbn();
    int pbn;
    do begin
      pbn = $urandom_range(int'(cfg.pb_count) - 1);
    end while (held.exists(pbn));
    return pbn;
  endfunction

  // Opens the bench's record of a checkpoint when hold rises
  function automatic void open_checkpoint();
    logic [TimestampW-1:0] elapsed;
    ck_active = 1'b1;
    ck_quiet = 1'b0;
    ck_captured = 1'b0;
    ck_units = int'(image_units());
    ck_pbs = image_pbs();
    ck_list.delete();
    ck_bad_pb.delete();
    ck_generation = model_attempt + 1;
    ck_expect_fail = 1'b0;
    ck_no_pb = 1'b0;
    ck_copy_ok = '{1'b0, 1'b0};
    ck_copy_next = 0;
    ck_opens = 0;
    ck_open_cand = -1;
    ck_prep_given_up = 1'b0;
    ck_copy0_done = 1'b0;
    ck_spills = 0;
    ck_spill_done_cycle = -1;
    ck_flushes = 0;
    ck_flush_rsp_cycle = -1;
    ck_start_cycle = cycle;
    ck_programmed.delete();
    ck_program_ok.delete();
    ck_last_pos.delete();
    ck_record_programs = 0;
    ck_addr.delete();
    for (int r = 0; r < NumRegions; r++) begin
      for (longint k = 0; k < region_units(r); k++) begin
        ck_addr.push_back(region_base(r) + AddrW'(k * PuBytes));
      end
    end
    if (rel_active) begin
      fail("checkpoint started before the last release ended");
    end

    // The decision to start was taken in the cycle before hold rose
    if (last_fail_cycle >= 0) begin
      last_start_gap = cycle - last_fail_cycle;
    end
    if (model_delay) begin
      elapsed = timestamp - 1'b1 - model_fail_time;
      if (longint'(elapsed) < (longint'(1) << model_delay_exponent)) begin
        fail($sformatf("checkpoint started %0d steps after a failure or skip, delay is 2^%0d",
                       elapsed, model_delay_exponent));
      end
      model_delay = 1'b0;
    end
    ck_started++;
  endfunction

  // Sets up the release that follows a commit or a failure
  function automatic void start_release(int pbs[$], int badprog[int]);
    rel_expect.delete();
    rel_badprog.delete();
    rel_erased.delete();
    rel_erase_ok.delete();
    rel_op_done.delete();
    foreach (pbs[i]) begin
      if (badprog.exists(i)) begin
        rel_badprog[pbs[i]] = 1'b1;
      end else begin
        rel_expect[pbs[i]] = 1'b1;
      end
    end
    rel_active = 1'b1;
  endfunction

  function automatic void end_release();
    foreach (rel_expect[pbn]) begin
      if (!rel_erased.exists(pbn) || rel_erased[pbn] != 1) begin
        fail($sformatf("released PB %0d not erased exactly once", pbn));
      end
      if (!rel_op_done.exists(pbn)) begin
        fail($sformatf("released PB %0d got no block-table operation", pbn));
      end
    end
    foreach (rel_badprog[pbn]) begin
      if (rel_erased.exists(pbn)) begin
        fail($sformatf("PB %0d with a failed program erased", pbn));
      end
      if (!rel_op_done.exists(pbn)) begin
        fail($sformatf("PB %0d with a failed program not retired", pbn));
      end
    end
    rel_active = 1'b0;
  endfunction

  // Everything a finished checkpoint must have done, on its event
  function automatic void close_checkpoint(bit committed);
    string name;
    int no_bad[int];
    name = $sformatf(
        "checkpoint %0d (generation %0d, %0d units in %0d PBs)",
        ck_started,
        ck_generation,
        ck_units,
        ck_pbs
    );
    if (committed == ck_expect_fail) begin
      fail($sformatf(
           "%s: %s, expected %s",
           name,
           committed ? "committed" : "failed",
           ck_expect_fail ? "a failure" : "a commit"
           ));
    end
    if (hold) begin
      fail($sformatf("%s: hold still high with the event", name));
    end
    if (ck_spills > 1 || ck_flushes > 1) begin
      fail($sformatf("%s: %0d spills and %0d flushes", name, ck_spills, ck_flushes));
    end
    if (committed) begin
      if (ck_spills != 1 || ck_flushes != 1 || ck_list.size() != ck_pbs) begin
        fail($sformatf("%s: committed with %0d spills, %0d flushes and %0d grants", name,
                       ck_spills, ck_flushes, ck_list.size()));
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
      start_release(model_image, no_bad);
      model_image = ck_list;
      model_seq_known = 1'b1;
      model_seq = ck_snapshot.seq_next;
      model_generation = ck_generation;
      model_floor = expected_floor();
      model_home_valid = 1'b1;
      model_home = model_anchor;
      model_exponent = 10;
      model_records++;
      ck_done_count++;
    end else begin
      if (ck_copy_ok[1]) begin
        fail($sformatf("%s: failed after copy 1 completed", name));
      end
      if (generation != model_generation || erase_floor != model_floor) begin
        fail($sformatf("%s: committed state changed by a failed checkpoint", name));
      end
      if (ck_copy0_done) begin
        // Copy 0 names this image, so it replaces the held one
        start_release(model_image, no_bad);
        model_image = ck_list;
      end else begin
        start_release(ck_list, ck_bad_pb);
      end

      // Retry delay from this event on, one step longer after each failure
      // in a row, and the first delay after a failure for want of a PB
      if (ck_spills == 0 && ck_list.size() < ck_pbs) begin
        model_exponent = 10;
      end else if (model_delay_armed) begin
        model_exponent = model_exponent < 24 ? model_exponent + 1 : 24;
      end
      model_delay_armed = 1'b1;
      model_delay = 1'b1;
      model_delay_exponent = model_exponent;
      model_fail_time = timestamp;
      last_fail_cycle = cycle;
      ck_fail_count++;
    end
    if (committed) begin
      model_delay_armed = 1'b0;
    end
    last_duration = cycle - ck_start_cycle;
    ck_active = 1'b0;
  endfunction

  // A checkpoint that only the timer or GC asked for ends at the quiet point
  // when nothing was programmed and no floor would rise
  function automatic bit expect_skip();
    return !ck_forced && model_seq_known && ck_snapshot.seq_next == model_seq &&
        expected_floor() == model_floor;
  endfunction

  function automatic void close_skip();
    if (!expect_skip()) begin
      fail("checkpoint skipped with something new to write");
    end
    if (ck_list.size() != 0 || ck_spills != 0 || ck_flushes != 0) begin
      fail("a skipped checkpoint took PBs, spilled or flushed");
    end
    model_attempt = ck_generation - 1;

    // The shortest delay, and the failures in a row go on counting past it
    model_delay = 1'b1;
    model_delay_exponent = 10;
    model_fail_time = timestamp;
    last_fail_cycle = cycle;
    skips++;
    ck_active = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at each edge
  // ---------------------------------------------------------------------------
  bit hold_q = 1'b0;
  bit busy_q = 1'b0;
  bit off_q = 1'b0;
  bit end_q = 1'b0;
  bit forced_pending = 1'b0;
  bit reset_recent = 1'b0;
  thb_cfg_t cfg_q = '0;
  int cfg_change_cycle = 0;

  // Requests owed an end. Every request from GC, the command, format or
  // recovery is owed one, taken or not, and so is a timer token the unit
  // takes. Any end at the same edge or later pays it.
  bit end_owed = 1'b0;
  bit log_known = 1'b0;
  thb_cfg_t cfg_prev = '0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: test did not finish");
    end

    if (!rst_ni) begin
      if (busy || flush_busy || hold || spill_req || ended || cache_req_valid || flash_cmd_valid ||
          flash_cpl_ready || pb_req_valid || blk_op_valid || events != '0) begin
        fail("an output is high in reset");
      end
      cache_due.delete();
      cache_queue.delete();
      flash_due.delete();
      flash_status.delete();
      flash_kind.delete();
      flash_unit.delete();
      flash_cpl_taken = 1'b0;
      spill_due = -1;
      grant_due = -1;
      ck_active = 1'b0;
      rel_active = 1'b0;
      flush_only_active = 1'b0;
      hold_q = 1'b0;
      busy_q = 1'b0;
      off_q = 1'b0;
      end_q = 1'b0;
      pb_req_q = 1'b0;
      held.delete();
      model_image.delete();
      model_generation = '0;
      model_floor = '0;
      model_attempt = '0;
      model_anchor = 3;
      model_write = 0;
      model_home_valid = 1'b0;
      model_bad = '0;
      model_leave = 1'b1;
      model_prep_valid = 1'b0;
      model_seq_known = 1'b0;
      forced_pending = 1'b0;
      model_delay = 1'b0;
      model_delay_armed = 1'b0;
      model_exponent = 10;
      last_fail_cycle = -1;
      reset_recent = 1'b1;
      end_owed = 1'b0;
      log_known = 1'b0;
      gc_offered.delete();
      gc_aside.delete();
      released_valid <= 1'b0;
    end else begin
      en_cycles += int'(clk_en);
      if (!busy && !flush_busy && !ck_active) begin
        idle_cycles++;
        idle_en_cycles += int'(clk_en);
      end

      // A take pulses the cycle after the release saw the offer, and GC holds
      // the offer until then. The erase it issued may show in the same cycle.
      if (released_take) begin
        if (!released_valid || !rel_active || hold || gc_offered.size() == 0) begin
          fail("set-aside PB taken with none offered or outside a release");
        end else begin
          rel_expect[int'(released_pbn)] = 1'b1;
          gc_taken++;
          void'(gc_offered.pop_front());
        end
      end

      // Committed state on the outputs, all-ones floors a cycle after
      // checkpoints are turned off
      if (erase_floor != (off_q ? '1 : model_floor) && !events.ckpt_done) begin
        fail($sformatf("erase_floor_o %h, expected %h", erase_floor, model_floor));
      end
      off_q = !cfg.ckpt_on;
      if (generation != model_generation && !events.ckpt_done) begin
        fail($sformatf("generation_o %0d, expected %0d", generation, model_generation));
      end

      // PBs kept in the pool: the image less this attempt's grants, one cycle
      // late, and I again from the cycle after the end
      if (cfg != cfg_q || reset_recent) begin
        cfg_change_cycle = cycle;
      end
      reset_recent = 1'b0;
      cfg_q = cfg;
      if (!ck_active && !end_q && !ended && cycle > cfg_change_cycle + 1 && !reset_recent &&
          pb_need != (cfg.ckpt_on ? PbnW'(image_pbs()) : '0)) begin
        fail($sformatf("pb_need_o %0d with no attempt, expected %0d", pb_need, image_pbs()));
      end
      if (ck_active && !pb_gnt_valid && !ended &&
          pb_need != PbnW'(ck_pbs - ck_list.size())) begin
        fail($sformatf("pb_need_o %0d after %0d grants of %0d", pb_need, ck_list.size(),
                       ck_pbs));
      end

      // CMD.CHECKPOINT ends a running retry delay, and a request waiting it out
      // does not show on pending_o
      if (cmd_ckpt) begin
        model_delay = 1'b0;
      end
      if (cfg.ckpt_on && (cmd_ckpt || format_done || recover_done)) begin
        if (ck_active && !ck_quiet) begin
          ck_forced = 1'b1;
        end else begin
          forced_pending = 1'b1;
        end
      end
      if (pending && model_delay) begin
        fail("pending_o high during the retry delay");
      end

      // Hold rises with a checkpoint and falls only with its event; busy
      // stays high through the release after it
      if (hold && !hold_q) begin
        if (!cfg.ckpt_on) begin
          fail("hold raised with checkpoints off");
        end
        if (other_busy) begin
          fail("checkpoint started while format or recovery runs");
        end
        if (flush_only_active) begin
          fail("checkpoint started during a flush");
        end
        open_checkpoint();
        ck_forced = forced_pending;
        forced_pending = 1'b0;
      end
      if (!hold && hold_q && !ended) begin
        fail("hold fell without a checkpoint event");
      end
      if (hold && !busy) begin
        fail("hold without busy");
      end
      if (busy && !hold && !rel_active && !(busy_q && !hold_q) && !ended) begin
        fail("busy without hold outside a release");
      end
      if (!busy && busy_q) begin
        last_idle_cycle = cycle;
        if (rel_active) begin
          end_release();
        end
      end
      hold_q = hold;
      busy_q = busy;
      end_q = ended;

      // Quiet point and spill
      if (hold && packer_quiet && gc_quiet && update_idle && blocks_idle && !ck_quiet) begin
        ck_quiet = 1'b1;
        model_attempt = ck_generation;
      end
      if (spill_req) begin
        if (!ck_active || !ck_quiet) begin
          fail("spill before the quiet point");
        end
        if (ck_list.size() != ck_pbs || !blocks_idle) begin
          fail("spill before every image PB was granted and written");
        end
        ck_spills++;
        spill_due = cycle + 1 + $urandom_range(spill_max);
      end

      // Block table: image PB grants
      if (blocks_idle) begin
        idle_since_grant = 1'b1;
      end
      if (pb_req_valid && !pb_req_q) begin
        if (!ck_active || !ck_quiet || ck_spills != 0) begin
          fail("PB request outside the checkpoint's grant phase");
        end
        if (ck_list.size() >= ck_pbs) begin
          fail("more PB requests than image PBs");
        end
        if (free_count == '0) begin
          fail("PB request with an empty pool");
        end
        grant_due = cycle + 1 + $urandom_range(grant_max);
      end
      if (!pb_req_valid && pb_req_q && !pb_gnt_valid) begin
        fail("PB request withdrawn");
      end
      if (pb_gnt_valid) begin
        idle_since_grant = 1'b0;
        ck_list.push_back(int'(pb_gnt.pbn));
        write_due = cycle + 1 + $urandom_range(write_max);
      end
      pb_req_q = pb_req_valid && !pb_gnt_valid;
      if (ck_active && ck_quiet && ck_list.size() < ck_pbs && free_count == '0 && !pb_req_valid &&
          blocks_idle && write_due < 0) begin
        ck_no_pb = 1'b1;
        ck_expect_fail = 1'b1;
      end

      // Block table: operations of the release
      if (blk_op_valid && blk_op_ready) begin
        automatic int pbn = int'(blk_op.pbn);
        if (!busy || hold || !rel_active) begin
          fail("block-table operation outside a release");
        end
        if (blk_op.count != '0 || blk_op.serial != '0) begin
          fail("release operation with a count or serial");
        end
        if (rel_op_done.exists(pbn)) begin
          fail($sformatf("second operation for released PB %0d", pbn));
        end else if (rel_badprog.exists(pbn)) begin
          if (blk_op.op != BlkBad) begin
            fail($sformatf("PB %0d with a failed program sent op %0d", pbn, blk_op.op));
          end
        end else if (!rel_expect.exists(pbn)) begin
          fail($sformatf("operation for PB %0d, which is not released", pbn));
        end else if (!rel_erase_ok.exists(pbn)) begin
          fail($sformatf("operation for PB %0d before its erase completed", pbn));
        end else if (blk_op.op != (rel_erase_ok[pbn] ? BlkErased : BlkBad)) begin
          fail($sformatf("PB %0d: op %0d after erase status %0d", pbn, blk_op.op,
                         rel_erase_ok[pbn]));
        end
        rel_op_done[pbn] = 1'b1;
        held.delete(pbn);
        if (blk_op.op == BlkErased) begin
          pool_free++;
        end
        if (gc_pbs.exists(pbn)) begin
          gc_erased += int'(blk_op.op == BlkErased);
        end else begin
          released_pbs++;
        end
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
      if (flush_busy && busy) begin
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
        if (pbn >= int'(cfg.pb_count) + CkptAnchors) begin
          fail($sformatf("command to PB %0d beyond the anchors", pbn));
        end

        if (pbn >= int'(cfg.pb_count)) begin
          // Record log
          automatic int anchor = pbn - int'(cfg.pb_count);
          if (!ck_active || !hold || ck_program_ok.size() != ck_units || ck_units == 0) begin
            fail("anchor command before every image unit completed");
          end
          if (flash_due.size() != 0) begin
            fail("anchor command with another command in flight");
          end
          if (flash_cmd.op == FlashErase) begin
            automatic int cand = next_anchor();
            if (pos != 0) begin
              fail("anchor erase not block aligned");
            end
            if (open_needed() && model_prep_valid) begin
              fail("anchor erased while a prepared one could take the log");
            end
            if (!open_needed() && !may_prepare()) begin
              fail($sformatf("anchor %0d erased with %0d units written", anchor, model_write));
            end
            if (anchor != cand) begin
              fail($sformatf("anchor %0d opened, expected %0d", anchor, cand));
            end
            if (model_home_valid && anchor == model_home) begin
              fail("the anchor with the newest record erased");
            end
            ck_opens++;
            if (ck_opens > 3) begin
              fail("a fourth anchor erased in one attempt");
            end
            ck_open_cand = anchor;
            anchor_erases++;
            if (fail_anchor_erase.exists(anchor) ||
                $urandom_range(99) < anchor_erase_fail_percent) begin
              status = FlashEraseFail;
            end
            flash_kind[tag] = open_needed() ? 2 : 4;
            flash_unit[tag] = anchor;
            flash_due[tag] = cycle + $urandom_range(erase_min, erase_max);
          end else if (flash_cmd.op == FlashProgramDram) begin
            move_if_prepared();
            if (open_needed()) begin
              fail("record programmed where an anchor must be opened first");
            end
            if (may_prepare()) begin
              if (next_anchor() >= 0 && ck_opens < 3) begin
                fail("record programmed without preparing the next anchor");
              end
              ck_prep_given_up = 1'b1;
            end
            if (anchor != model_anchor || pos != model_write) begin
              fail($sformatf("record copy to anchor %0d unit %0d, expected %0d unit %0d",
                             anchor, pos, model_anchor, model_write));
            end
            if (flash_cmd.dram_addr != cfg.ckpt_base) begin
              fail($sformatf("record from DRAM %h", flash_cmd.dram_addr));
            end
            if (flash_cmd.oob != expected_record(ck_copy_next)) begin
              fail($sformatf("copy %0d OOB %h, expected %h", ck_copy_next, flash_cmd.oob,
                             expected_record(ck_copy_next)));
            end
            ck_record_programs++;
            if (fail_copies > 0) begin
              fail_copies--;
              status = FlashProgramFail;
            end else if (fail_copy_one > 0 && ck_copy_next == 1) begin
              fail_copy_one--;
              status = FlashProgramFail;
            end else if ($urandom_range(99) < anchor_program_fail_percent) begin
              status = FlashProgramFail;
            end
            flash_kind[tag] = 1;
            flash_unit[tag] = ck_copy_next;
            flash_due[tag] = cycle + $urandom_range(program_min, program_max);
          end else begin
            fail($sformatf("flash op %0d to an anchor", flash_cmd.op));
          end
        end else if (flash_cmd.op == FlashErase) begin
          // Release of a replaced or failed image
          if (pos != 0) begin
            fail("release erase not block aligned");
          end
          if (hold || !rel_active) begin
            fail($sformatf("erase of data PB %0d outside a release", pbn));
          end else if (!rel_expect.exists(pbn)) begin
            fail($sformatf("erase of PB %0d, which is not released", pbn));
          end
          rel_erased[pbn] = rel_erased.exists(pbn) ? rel_erased[pbn] + 1 : 1;
          if ($urandom_range(99) < release_fail_percent) begin
            status = FlashEraseFail;
          end
          flash_kind[tag] = 3;
          flash_unit[tag] = pbn;
          flash_due[tag] = cycle + $urandom_range(erase_min, erase_max);
        end else if (flash_cmd.op == FlashProgramDram) begin
          int unit;
          int index;
          index = -1;
          foreach (ck_list[k]) begin
            if (ck_list[k] == pbn) begin
              index = k;
            end
          end
          if (!ck_active || ck_flush_rsp_cycle < 0) begin
            fail("image program before the flush answered");
          end
          if (index < 0) begin
            fail($sformatf("program into PB %0d, which was not granted", pbn));
            index = 0;
          end
          unit = index * UnitsPerPb + pos;
          if (ck_last_pos.exists(pbn) && pos <= ck_last_pos[pbn]) begin
            fail($sformatf("PB %0d: unit %0d after unit %0d", pbn, pos, ck_last_pos[pbn]));
          end
          ck_last_pos[pbn] = pos;
          if (unit >= ck_units) begin
            fail($sformatf("image unit %0d of %0d", unit, ck_units));
          end else begin
            if (flash_cmd.dram_addr != ck_addr[unit]) begin
              fail($sformatf("unit %0d from DRAM %h", unit, flash_cmd.dram_addr));
            end
            if (flash_cmd.oob != expected_image_oob(index)) begin
              fail($sformatf("unit %0d: OOB %h, expected %h", unit, flash_cmd.oob,
                             expected_image_oob(index)));
            end
          end
          if (pos != 0 && !ck_program_ok.exists(index * UnitsPerPb)) begin
            fail($sformatf("unit %0d of image PB %0d before its unit 0 completed", pos, index));
          end
          ck_programmed[unit] = ck_programmed.exists(unit) ? ck_programmed[unit] + 1 : 1;
          if ($urandom_range(99) < program_fail_percent || fail_image_pb.exists(index)) begin
            status = FlashProgramFail;
            ck_expect_fail = 1'b1;
            ck_bad_pb[index] = 1;
          end
          flash_kind[tag] = 0;
          flash_unit[tag] = unit;
          flash_due[tag] = cycle + $urandom_range(program_min, program_max);
        end else begin
          fail($sformatf("flash op %0d", flash_cmd.op));
        end
        flash_status[tag] = status;
      end

      flash_cpl_taken = flash_cpl_valid && flash_cpl_ready && !flash_cpl_stray;
      if (flash_cpl_taken) begin
        int tag;
        tag = int'(flash_cpl.id[FlashLocalW-1:0]);
        unique case (flash_kind[tag])
          0: begin
            if (flash_cpl.status == FlashOk) begin
              ck_program_ok[flash_unit[tag]] = 1;
            end
          end
          1: begin
            model_write++;
            if (flash_cpl.status == FlashOk) begin
              ck_copy_ok[flash_unit[tag]] = 1'b1;
              ck_copy_next = 1;
              ck_copy0_done = 1'b1;
            end

            // Copy 1 with no unit left: the whole record starts again in a
            // newly opened anchor
            if (!ck_copy_ok[1] && ck_copy_next == 1 && model_write > LastUnit) begin
              ck_copy_next = 0;
              ck_copy_ok[0] = 1'b0;
            end
          end
          2, 4: begin
            if (flash_cpl.status != FlashOk) begin
              model_bad[flash_unit[tag]] = 1'b1;
              anchor_bad_expected++;
              anchor_bad_due = cycle + 1;
            end else if (flash_kind[tag] == 2) begin
              model_anchor = flash_unit[tag];
              model_write = 0;
              model_leave = 1'b0;
              ck_copy_next = 0;
              ck_copy_ok = '{1'b0, 1'b0};
            end else begin
              model_prep_valid = 1'b1;
              model_prep = flash_unit[tag];
            end
          end
          default: begin
            rel_erase_ok[flash_unit[tag]] = flash_cpl.status == FlashOk;
          end
        endcase

        // The log has no anchor left, or the attempt would open a fourth
        if (flash_kind[tag] inside {1, 2, 4} && !ck_copy_ok[1] && open_needed() &&
            !model_prep_valid && (next_anchor() < 0 || ck_opens == 3)) begin
          ck_expect_fail = 1'b1;
        end
        flash_due.delete(tag);
        flash_status.delete(tag);
        flash_kind.delete(tag);
        flash_unit.delete(tag);
      end

      // Events
      if (gc_req || cmd_ckpt || format_done || recover_done ||
          (timer && cfg_prev.ckpt_on && cfg_prev.enable && log_known)) begin
        end_owed = 1'b1;
      end
      if (format_done || recover_load) begin
        log_known = 1'b1;
      end
      cfg_prev = cfg;
      if ((events.ckpt_done || events.ckpt_fail) && !ended) begin
        fail("checkpoint event without end_o");
      end
      if (ended && !events.ckpt_done && !events.ckpt_fail) begin
        if (ck_active) begin
          close_skip();
        end else if (end_owed) begin
          drop_ends++;
        end else begin
          fail("end_o with no checkpoint and no request");
        end
      end
      if (ended) begin
        end_owed = 1'b0;
      end
      if (events.bad_block) begin
        anchor_bad_events++;
        if (anchor_bad_events > anchor_bad_expected) begin
          fail("bad_block without a failed anchor erase");
        end
      end
      if (events.gc_victim_done) begin
        gc_done_events++;
      end
      // GC offers what the end released from a flop, a cycle after its list
      // has the entries, and the release takes them after the image's PBs one
      // at a time. The offer is low in the cycle after a take.
      if (released_valid) begin
        released_valid <= !released_take;
      end else begin
        released_valid <= gc_offered.size() > 0;
        released_pbn   <= gc_offered.size() > 0 ? PbnW'(gc_offered[0]) : '0;
      end
      if (events.ckpt_done || (events.ckpt_fail && gc_release_on_fail)) begin
        foreach (gc_aside[i]) begin
          gc_offered.push_back(gc_aside[i]);
          gc_pbs[gc_aside[i]] = 1'b1;
        end
        gc_aside.delete();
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
        others.bad_block = 1'b0;
        others.gc_victim_done = 1'b0;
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
      pb_req_ready = 1'b0;
      pb_gnt_valid = 1'b0;
    end
    was_reset = !rst_ni;
    if (!rst_ni) begin
      cache_req_ready = 1'($urandom());
      flash_cmd_ready = 1'($urandom());
      flash_cpl_valid = 1'($urandom());
      cache_rsp_valid = 1'($urandom());
      spill_done = 1'($urandom());
      blk_op_ready = 1'($urandom());
      pb_req_ready = 1'($urandom());
      pb_gnt_valid = 1'($urandom());
      {packer_quiet, gc_quiet, update_idle, blocks_idle} = 4'($urandom());
      quiet_due = -1;
      write_due = -1;
    end else begin
      cache_req_ready = $urandom_range(99) < cache_ready_percent;
      flash_cmd_ready = $urandom_range(99) < flash_ready_percent;
      blk_op_ready = $urandom_range(99) < op_ready_percent;
      free_count = PbnW'(pool_free);

      // Write path: restless until hold, then quiet after a while and
      // frozen from the quiet point on, apart from the block table's idle
      // after each grant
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
        if (!snapshot_fixed) begin
          for (int i = 0; i < $bits(snapshot); i += 32) begin
            snapshot[i+:32] = $urandom();
          end
          for (int s = 0; s < NumStreams; s++) begin
            serial_next[s] = {$urandom(), $urandom()};
          end
        end
      end else begin
        blocks_idle = write_due < 0;
      end
      if (write_due >= 0 && cycle >= write_due) begin
        write_due = -1;
      end
      if (ck_active && ck_quiet && !ck_captured) begin
        ck_timestamp = timestamp - 1'b1;
        ck_snapshot = snapshot;
        ck_serial_next = serial_next;
        ck_captured = 1'b1;
      end

      // Block table: grant a PB that is in neither image nor release
      pb_req_ready = 1'b0;
      pb_gnt_valid = 1'b0;
      if (grant_due >= 0 && cycle >= grant_due && pb_req_valid) begin
        automatic int pbn = free_pbn();
        pb_req_ready = 1'b1;
        pb_gnt_valid = 1'b1;
        pb_gnt.pbn = PbnW'(pbn);
        pb_gnt.serial = '0;
        held[pbn] = 1'b1;
        pool_free--;
        grant_due = -1;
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

  // Small image: a few units in each region, bases 4 KiB apart or not, and
  // the block online
  task automatic configure(bit on = 1'b1);
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.lb_count = LbnW'($urandom_range(1, 6000));
    cfg.pb_count = PbnW'($urandom_range(64, 400));
    cfg.heap_size = AddrW'($urandom_range(0, 80000));
    cfg.dir_base = {8'($urandom()), 32'($urandom())};
    cfg.heap_base = {8'($urandom()), 32'($urandom())};
    cfg.heap_meta_base = {8'($urandom()), 32'($urandom())};
    cfg.block_base = {8'($urandom()), 32'($urandom())};
    cfg.ckpt_base = {8'($urandom()), 32'($urandom())};
    set_on(on);
  endtask

  // The register unit gives I with CKPT_ON, 0 without
  function automatic void set_on(bit on);
    cfg.ckpt_on  = on;
    cfg.ckpt_pbs = on ? PbnW'(image_pbs()) : '0;
  endfunction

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
      if (!busy && !flush_busy && !ck_active && !rel_active && cache_queue.size() == 0 &&
          flash_due.size() == 0 && !u_dut.pending_q && !u_dut.flush_pending_q) begin
        break;
      end
      run(1);
    end
    if (i == limit) begin
      fail("unit did not become idle");
    end
    run(3);
    if (end_owed) begin
      fail("a request was left without an end");
    end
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

  // A request the unit does not serve ends a few cycles later, with end_o
  // alone: no checkpoint starts and no event is raised
  task automatic expect_drop(string what, int ends_before, int started_before, bit ends = 1'b1);
    run(4);
    if (drop_ends != ends_before + int'(ends)) begin
      fail($sformatf("%s: %0d ends, expected %0d", what, drop_ends - ends_before, int'(ends)));
    end
    if (ck_started != started_before) begin
      fail($sformatf("%s: a checkpoint started", what));
    end
  endtask

  // Format and a loaded record end the retry delay
  function automatic void restart_delay();
    model_delay = 1'b0;
    model_delay_armed = 1'b0;
    model_exponent = 10;
    last_fail_cycle = -1;
  endfunction

  // Recovery names the image PBs, then loads the record
  task automatic load_record(logic [CkptGenW-1:0] gen, int anchor, bit [CkptAnchors-1:0] bad,
                             int pbs[$], int write = 1024, int next = -1);
    foreach (pbs[k]) begin
      recover_image_valid = 1'b1;
      recover_image_index = CkptListW'(k);
      recover_image_pbn = PbnW'(pbs[k]);
      run(1);
    end
    recover_image_valid = 1'b0;
    recover_gen = gen;
    recover_anchor = CkptAnchorW'(anchor);
    recover_anchor_bad = bad;
    recover_write = (PosW + 1)'(write);
    recover_next = next < 0 ? '0 : {1'b1, CkptAnchorW'(next)};
    recover_image_pbs = PbnW'(pbs.size());
    pulse(recover_load);
    held.delete();
    foreach (pbs[k]) begin
      held[pbs[k]] = 1'b1;
    end
    model_image = pbs;
    model_generation = gen;
    model_attempt = gen;
    model_floor = recover_floor;
    model_anchor = anchor;
    model_home = anchor;
    model_home_valid = 1'b1;
    model_bad = bad;
    model_leave = 1'b0;
    model_write = write;
    model_prep_valid = next >= 0;
    model_prep = next < 0 ? 0 : next;
    model_seq_known = 1'b0;
    restart_delay();
    run(2);
  endtask

  // The unit takes checkpoints only once format or recovery has told it where
  // the newest record is. A record of generation 0 in anchor 3 with no image
  // makes the next checkpoint open anchor 0 with generation 1.
  task automatic announce();
    int none[$];
    recover_floor = '0;
    load_record('0, 3, '0, none);
  endtask

  task automatic format();
    format_gen = $urandom_range(3) == 0 ? '0 : CkptGenW'($urandom_range(1, 100000));
    pulse(format_done);
    held.delete();
    model_image.delete();
    model_generation = '0;
    model_attempt = format_gen;
    model_prep_valid = 1'b0;
    model_seq_known = 1'b0;
    model_floor = '0;
    model_anchor = 3;
    model_write = 0;
    model_home_valid = 1'b0;
    model_bad = '0;
    model_leave = 1'b1;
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
    announce();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) begin
      test = "basic";
    end
    configure();
    run(3);
    @(negedge clk_i);
    rst_ni = 1'b1;
    run(2);
    if (test == "unknown") begin
      // Requests before format or recovery are dropped, and the command's and
      // GC's end at once
      pulse(cmd_ckpt);
      expect_drop("command before the log is known", 0, 0);
      pulse(timer);
      expect_drop("timer before the log is known", 1, 0, 1'b0);
      pulse(gc_req);
      expect_drop("GC before the log is known", 1, 0);
      run(300);
      if (ck_started != 0) begin
        fail("checkpoint ran before the newest record was known");
      end
    end
    announce();

    case (test)
      "unknown": begin
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("first request once the log is known", 1, 0);
      end
      "aside": begin
        // GC's PBs set aside before a commit are taken by its release after
        // the image's, erased once each and counted as GC victims. A failed
        // checkpoint takes none, unless GC offers some after it.
        configure();
        release_fail_percent = 0;
        pulse(cmd_ckpt);
        wait_idle();
        for (int i = 0; i < 6; i++) begin
          automatic int pbn = free_pbn();
          gc_aside.push_back(pbn);
          held[pbn] = 1'b1;
        end
        pulse(gc_req);
        wait_idle();
        if (gc_taken != 6 || gc_erased != 6 || gc_done_events != 6) begin
          fail($sformatf("%0d taken, %0d erased, %0d victim events for 6 set aside", gc_taken,
                         gc_erased, gc_done_events));
        end
        pool_free = 0;
        for (int i = 0; i < 3; i++) begin
          automatic int pbn = free_pbn();
          gc_aside.push_back(pbn);
          held[pbn] = 1'b1;
        end
        gc_release_on_fail = 1'b1;
        pulse(gc_req);
        wait_idle();
        if (gc_taken != 9 || gc_erased != 9 || gc_done_events != 9) begin
          fail($sformatf("%0d taken after a failure GC released, expected 9", gc_taken));
        end
        expect_counts("aside", 2, 1);
      end
      "basic": begin
        // Three checkpoints, one from each source: anchor 0 opened once, the
        // records in units 0 to 5, generations 1 to 3, each image released
        // after the next commit
        for (int i = 0; i < 3; i++) begin
          pulse_source(i);
          wait_idle();
          if (model_anchor != 0 || model_write != 2 * (i + 1) || generation != CkptGenW'(i + 1))
          begin
            fail($sformatf(
                 "checkpoint %0d: anchor %0d, write point %0d, generation %0d",
                 i,
                 model_anchor,
                 model_write,
                 generation
                 ));
          end
        end
        if (anchor_erases != 1 || released_pbs != 2 * image_pbs()) begin
          fail($sformatf("%0d anchor erases and %0d released PBs", anchor_erases,
                         released_pbs));
        end
        expect_counts("basic", 3, 0);
      end
      "random": begin
        // Random sizes, readiness, latencies and failures of every kind,
        // requests from every source at random times
        stray_traffic = 1'b1;
        for (int i = 0; i < 40; i++) begin
          // The held image's PBs must stay within PB_COUNT
          automatic int pb_count = int'(cfg.pb_count);
          configure();
          cfg.pb_count = PbnW'(pb_count);
          set_on(1'b1);
          if (i % 7 == 6) begin
            cfg.heap_size = AddrW'($urandom_range(4000000, 6000000));
            set_on(1'b1);
          end
          cache_ready_percent = $urandom_range(10, 100);
          flash_ready_percent = $urandom_range(10, 100);
          cpl_percent = $urandom_range(10, 100);
          op_ready_percent = $urandom_range(10, 100);
          program_fail_percent = i % 4 == 1 ? 3 : 0;
          anchor_program_fail_percent = i % 5 == 2 ? 30 : 0;
          anchor_erase_fail_percent = i % 11 == 7 ? 50 : 0;
          release_fail_percent = i % 3 == 0 ? 20 : 0;
          cache_err_percent = i % 6 == 3 ? 50 : 0;
          program_min = $urandom_range(1, 40);
          program_max = program_min + $urandom_range(0, 300);
          pulse_source($urandom_range(2));
          run($urandom_range(0, 400));
          if ($urandom_range(1)) begin
            pulse_source($urandom_range(2));
          end
          wait_idle();

          // Long retry delays and a log short of anchors would stall the rest
          if (model_exponent > 12 || $countones(model_bad) > 1) begin
            anchor_erase_fail_percent = 0;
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
        configure();
        cfg.lb_count  = 4096;
        cfg.heap_size = 65536;
        cfg.pb_count  = 300;
        set_on(1'b1);
        program_min = 30;
        program_max = 30;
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
      "image_size": begin
        // 1,024 units fill one PB, 1,025 take two with one unit in the
        // second, and 2,509 take three
        bit committed;
        configure();
        cfg.lb_count  = 1;
        cfg.pb_count  = 128;
        cfg.heap_size = 1014 * PuBytes;
        set_on(1'b1);
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!committed || ck_units != 1024 || ck_pbs != 1) begin
          fail($sformatf("%0d units in %0d PBs", ck_units, ck_pbs));
        end
        wait_idle();
        cfg.heap_size = 1015 * PuBytes;
        set_on(1'b1);
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!committed || ck_units != 1025 || ck_pbs != 2) begin
          fail($sformatf("%0d units in %0d PBs", ck_units, ck_pbs));
        end
        wait_idle();
        cfg.heap_size = 2500 * PuBytes;
        set_on(1'b1);
        pulse(timer);
        wait_idle();
        expect_counts("images of one, two and three PBs", 3, 0);
      end
      "end_on_fail": begin
        // Every kind of failure ends the checkpoint with end_o and returns
        // its PBs, and GC's request after the end commits once the delay has
        // run. With every anchor failing its erase, format's own checkpoint
        // finds no anchor.
        bit committed;
        for (int kind = 0; kind < 4; kind++) begin
          configure();
          if (kind == 3) begin
            for (int a = 0; a < CkptAnchors; a++) begin
              fail_anchor_erase[a] = 1'b1;
            end
            format();
          end else begin
            format();
            wait_idle();
            cache_err_percent = kind == 0 ? 100 : 0;
            if (kind == 1) begin
              pool_free = 0;
            end
            if (kind == 2) begin
              fail_image_pb[0] = 1'b1;
            end
            pulse(gc_req);
          end
          wait_end(committed);
          if (committed) begin
            fail($sformatf("failure kind %0d committed", kind));
          end
          wait_idle();
          cache_err_percent = 0;
          pool_free = 1000;
          fail_image_pb.delete();
          fail_anchor_erase.delete();
          if (kind == 3) begin
            format();
          end else begin
            pulse(gc_req);
          end
          wait_end(committed);
          if (!committed) begin
            fail($sformatf("retry after failure kind %0d did not commit", kind));
          end
          wait_idle();
        end
        expect_counts("failures and retries", 7, 4);
      end
      "retry": begin
        // The delay is 2^10 steps after a failure, doubles with each failure
        // in a row, and a commit returns it to 2^10
        bit committed;
        configure();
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

        // CMD.CHECKPOINT ends a running delay and starts as soon as the
        // failed attempt's PBs are back
        cache_err_percent = 100;
        pulse(gc_req);
        wait_end(committed);
        cache_err_percent = 0;
        wait_idle();
        run(50);
        begin
          automatic int command_cycle = cycle;
          pulse(cmd_ckpt);
          if (!pending && !busy) begin
            fail("no busy in the cycle after CMD.CHECKPOINT during the delay");
          end
          wait_end(committed);
          if (!committed || ck_start_cycle - command_cycle > 8) begin
            fail("CMD.CHECKPOINT waited for the delay");
          end
        end

        // Format ends a running delay
        cache_err_percent = 100;
        pulse(cmd_ckpt);
        wait_end(committed);
        cache_err_percent = 0;
        wait_idle();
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
      "anchors": begin
        // The log over the anchors: record 257 prepares the next anchor, where
        // anchor 1 fails its erase and anchor 2 is prepared instead, and
        // record 513 moves there without an erase. The newest record's anchor
        // is never erased, and with anchors 1 and 3 bad and anchor 0 failing
        // too, a full anchor 2 leaves the log nowhere to go.
        bit committed;
        configure();
        cfg.lb_count  = 64;
        cfg.heap_size = 4096;
        cfg.pb_count  = 64;
        set_on(1'b1);
        program_min = 2;
        program_max = 6;
        erase_min = 4;
        erase_max = 10;
        quiet_max = 2;
        spill_max = 2;
        cache_max_delay = 2;
        fail_anchor_erase[1] = 1'b1;
        for (int i = 0; i < 514; i++) begin
          pulse(timer);
          wait_end(committed);
          if (!committed) begin
            fail($sformatf("record %0d did not commit", i));
          end
          wait_idle();
        end
        if (model_anchor != 2 || model_write != 4 || model_bad != 4'b0010 ||
            anchor_erases != 3 || anchor_bad_events != 1) begin
          fail($sformatf("after 514 records: anchor %0d, unit %0d, bad %b, %0d erases", model_anchor,
                         model_write, model_bad, anchor_erases));
        end
        fail_anchor_erase.delete();

        // A failed program of either copy is stepped over
        fail_copies = 1;
        pulse(timer);
        wait_end(committed);
        wait_idle();
        if (!committed || model_write != 7) begin
          fail("failed copy 0 not stepped over");
        end
        fail_copies = 0;
        fail_copy_one = 1;
        pulse(timer);
        wait_end(committed);
        wait_idle();
        if (!committed || model_write != 10) begin
          fail("failed copy 1 not stepped over");
        end

        // Anchor 3 bad and anchor 0 failing its erase: once anchor 2 is full
        // no anchor is left
        model_bad[3] = 1'b1;
        load_record(model_generation, 2, 4'b1010, model_image);
        fail_anchor_erase[0] = 1'b1;
        pulse(cmd_ckpt);
        wait_end(committed);
        if (committed) begin
          fail("record written with no anchor to open");
        end
        wait_idle();
        fail_anchor_erase.delete();
      end
      "copies": begin
        // Copy 1 goes out only after copy 0 completed, and a failed copy is
        // written again in the next unit, the record moving to a fresh anchor
        // when the active one runs out
        bit committed;
        configure();
        for (int i = 0; i < 6; i++) begin
          fail_copies = i;
          pulse(cmd_ckpt);
          wait_end(committed);
          if (!committed || ck_record_programs != 2 + i) begin
            fail($sformatf("%0d failed copies: committed %0d after %0d programs", i, committed,
                           ck_record_programs));
          end
          wait_idle();
        end
        if (model_write != 2 * 6 + 15) begin
          fail($sformatf("write point %0d after 6 records and 15 failed units", model_write));
        end
        fail_copies = 0;
      end
      "generations": begin
        // Every attempt takes a new generation, so a retry never reuses the
        // one of a failed attempt, and generation_o shows commits only
        bit committed;
        configure();
        pulse(cmd_ckpt);
        wait_end(committed);
        wait_idle();
        cache_err_percent = 100;
        pulse(cmd_ckpt);
        wait_end(committed);
        wait_idle();
        cache_err_percent = 0;
        fail_image_pb[0] = 1'b1;
        pulse(cmd_ckpt);
        wait_end(committed);
        wait_idle();
        fail_image_pb.delete();
        if (generation != 1) begin
          fail("generation_o moved with a failed attempt");
        end
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!committed || generation != 4) begin
          fail($sformatf("retry committed generation %0d, expected 4", generation));
        end
        wait_idle();
      end
      "release": begin
        // Replaced images go back after each commit and failed attempts'
        // PBs after each failure; failed erases retire their PB, and a PB with
        // a failed program is retired without an erase
        bit committed;
        configure();
        cfg.heap_size = 3000 * PuBytes;
        set_on(1'b1);
        release_fail_percent = 30;
        for (int i = 0; i < 6; i++) begin
          fail_image_pb.delete();
          if (i % 3 == 1) begin
            fail_image_pb[1] = 1'b1;
          end
          pulse(cmd_ckpt);
          wait_end(committed);
          wait_idle();
        end
        release_fail_percent = 0;
        fail_image_pb.delete();
        expect_counts("release", 4, 2);
      end
      "skip": begin
        // With the write path unchanged since the last commit, the timer gets
        // a skip at the quiet point, which starts the retry delay; a command
        // and GC always write, and a new sequence number ends the skips
        bit committed;
        configure();
        snapshot_fixed = 1'b1;
        pulse(cmd_ckpt);
        wait_idle();
        pulse(timer);
        wait_idle();
        pulse(gc_req);
        wait_idle();
        if (skips != 1 || ck_done_count != 2 || anchor_erases != 1) begin
          fail($sformatf("%0d skips and %0d commits", skips, ck_done_count));
        end
        pulse(cmd_ckpt);
        wait_idle();
        snapshot.seq_next = snapshot.seq_next + 1'b1;
        pulse(timer);
        wait_idle();
        snapshot.start[1].valid = 1'b0;
        serial_next[1] = serial_next[1] + 1'b1;
        pulse(gc_req);
        wait_idle();
        expect_counts("skip", 5, 0);
        if (skips != 1) begin
          fail("a checkpoint with something new was skipped");
        end
        snapshot_fixed = 1'b0;
      end
      "skip_retry": begin
        // A skip waits 2^10 steps and is no failure: skips in a row keep that
        // delay, and the first failure after them is followed by 2^10 steps,
        // the second in a row by 2^11
        bit committed;
        configure();
        snapshot_fixed = 1'b1;
        pulse(cmd_ckpt);
        wait_idle();
        for (int i = 0; i < 4; i++) begin
          pulse(timer);
          wait_end(committed);
          if (committed || skips != i + 1) begin
            fail($sformatf("timer request %0d with nothing new was not skipped", i));
          end
          if (i > 0 && (last_start_gap < (1 << 10) || last_start_gap > (1 << 10) + 4)) begin
            fail($sformatf("skip %0d started %0d cycles after the one before, expected 2^10", i,
                           last_start_gap));
          end
        end

        // New writes, then two failures in a row and a commit
        snapshot.seq_next = snapshot.seq_next + 1'b1;
        cache_err_percent = 100;
        pulse(timer);
        wait_end(committed);
        if (committed || last_start_gap < (1 << 10) || last_start_gap > (1 << 10) + 4) begin
          fail($sformatf("first attempt with new writes %0d cycles after the last skip",
                         last_start_gap));
        end
        pulse(timer);
        wait_end(committed);
        if (committed || last_start_gap < (1 << 10) || last_start_gap > (1 << 10) + 4) begin
          fail($sformatf("retry %0d cycles after a first failure after skips, expected 2^10",
                         last_start_gap));
        end
        cache_err_percent = 0;
        pulse(timer);
        wait_end(committed);
        if (!committed || last_start_gap < (1 << 11) || last_start_gap > (1 << 11) + 4) begin
          fail($sformatf("retry %0d cycles after the second failure in a row, expected 2^11",
                         last_start_gap));
        end
        wait_idle();
        expect_counts("skip_retry", 2, 2);
        snapshot_fixed = 1'b0;
      end
      "offline": begin
        // Timer requests count only while the block is online, and one that
        // waits out a retry delay is dropped when the block goes offline.
        // Commands and GC are served either way.
        bit committed;
        int started;
        configure();
        pulse(cmd_ckpt);
        wait_idle();
        cfg.enable = 1'b0;
        run(2);
        for (int i = 0; i < 3; i++) begin
          pulse(timer);
          run(1000);
        end
        if (ck_started != 1 || pending || drop_ends != 0) begin
          fail("a timer request taken or ended while offline");
        end
        pulse(gc_req);
        wait_end(committed);
        if (!committed) begin
          fail("GC's request while offline not served");
        end
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!committed) begin
          fail("CMD.CHECKPOINT while offline not served");
        end
        wait_idle();

        // A timer request in a retry delay, then offline past its end
        cfg.enable = 1'b1;
        cache_err_percent = 100;
        pulse(cmd_ckpt);
        wait_end(committed);
        cache_err_percent = 0;
        while (busy) begin
          run(1);
        end
        pulse(timer);
        run(20);
        if (!u_dut.pending_q) begin
          fail("timer request during the retry delay lost while online");
        end
        started = ck_started;
        cfg.enable = 1'b0;
        expect_drop("timer request in a retry delay when the block went offline", 0, started);
        run((1 << 10) + 200);
        if (ck_started != started) begin
          fail("a timer request ran after the block went offline");
        end
        cfg.enable = 1'b1;
        run(200);
        if (ck_started != started) begin
          fail("a dropped timer request ran once the block was online again");
        end
        pulse(timer);
        wait_end(committed);
        if (!committed || ck_started != started + 1) begin
          fail("timer request once online again not served");
        end
        wait_idle();

        // GC's request in a retry delay is kept offline
        cache_err_percent = 100;
        pulse(cmd_ckpt);
        wait_end(committed);
        cache_err_percent = 0;
        pulse(gc_req);
        run(20);
        cfg.enable = 1'b0;
        wait_end(committed);
        if (!committed) begin
          fail("GC's request in a retry delay dropped when the block went offline");
        end
        wait_idle();
        expect_counts("offline", 5, 2);
      end
      "drop": begin
        // Pending requests that are dropped end with end_o alone: GC's in a
        // retry delay when checkpoints are turned off, and one taken during a
        // release, whose end waits for the release. One dropped while a
        // checkpoint runs ends with that checkpoint.
        bit committed;
        int ends;
        int started;
        configure();
        cache_err_percent = 100;
        pulse(cmd_ckpt);
        wait_end(committed);
        cache_err_percent = 0;
        while (busy) begin
          run(1);
        end
        pulse(gc_req);
        run(20);
        if (!u_dut.pending_q || drop_ends != 0) begin
          fail("GC's request not waiting out the retry delay");
        end
        started = ck_started;
        set_on(1'b0);
        expect_drop("GC's request in a retry delay with checkpoints turned off", 0, started);
        set_on(1'b1);
        run((1 << 10) + 200);
        if (ck_started != started || drop_ends != 1) begin
          fail("the dropped request was served or ended again");
        end
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("drop in a retry delay", 1, 1);

        // During a release
        erase_min = 600;
        erase_max = 800;
        pulse(cmd_ckpt);
        wait_end(committed);
        if (!busy) begin
          fail("no release after the commit");
        end
        pulse(gc_req);
        run(2);
        started = ck_started;
        ends = drop_ends;
        set_on(1'b0);
        run(4);
        while (busy) begin
          if (ended) begin
            fail("a drop ended before the release did");
          end
          run(1);
        end
        expect_drop("GC's request dropped during a release", ends, started);
        erase_min = 50;
        erase_max = 400;
        set_on(1'b1);
        run(2);
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("drop during a release", 3, 1);

        // A periodic request taken during the spill and dropped when the block
        // goes offline is covered by the running checkpoint's end
        pulse(cmd_ckpt);
        while (!spill_req) begin
          run(1);
        end
        pulse(timer);
        run(2);
        if (!u_dut.pending_q || !hold) begin
          fail("no periodic request pending during the checkpoint");
        end
        started = ck_started;
        ends = drop_ends;
        cfg.enable = 1'b0;
        wait_end(committed);
        wait_idle();
        if (drop_ends != ends || ck_started != started) begin
          fail("a drop during a checkpoint ended on its own or was served");
        end
        cfg.enable = 1'b1;
        expect_counts("drop during a checkpoint", 4, 1);
      end
      "flush": begin
        // Flush command: one flush-all, no hold, no event, errors ignored;
        // one during a checkpoint waits for it
        configure();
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
        set_on(1'b0);
        pulse(cmd_flush);
        wait_idle();
        if (flush_only_count != 13) begin
          fail("flush with checkpoints off was lost");
        end
      end
      "format_recover": begin
        // Format goes on above its generation in anchor 0; a loaded record
        // sets generation, floors, log and image, recover_done checkpoints
        // at the loaded anchor's write point or in its prepared anchor, and
        // the loaded image is released after that commit
        int released_before;
        configure();
        cfg.heap_size = 2000 * PuBytes;
        set_on(1'b1);
        pulse(cmd_ckpt);
        wait_idle();
        pulse(cmd_ckpt);
        wait_idle();
        expect_counts("two checkpoints", 2, 0);
        format();
        wait_idle();
        expect_counts("format", 3, 0);
        if (model_anchor != 0 || generation != format_gen + 1) begin
          fail("first checkpoint after format not in anchor 0 above the format's generation");
        end
        for (int i = 0; i < 6; i++) begin
          int pbs[$];
          int anchor;
          int write;
          int next;
          bit [CkptAnchors-1:0] bad;
          pbs.delete();
          held.delete();
          for (int k = 0; k < image_pbs(); k++) begin
            automatic int pbn = free_pbn();
            pbs.push_back(pbn);
            held[pbn] = 1'b1;
          end
          for (int s = 0; s < NumStreams; s++) begin
            recover_floor[s] = {$urandom(), $urandom()};
          end
          anchor = i % CkptAnchors;
          write = i < 2 ? 1024 : $urandom_range(0, 1024);
          next = i % 2 == 1 ? (anchor + 2) % CkptAnchors : -1;
          bad = i == 4 ? 4'b1 << ((anchor + 1) % CkptAnchors) : '0;
          released_before = released_pbs;
          load_record($urandom(), anchor, bad, pbs, write, next);
          run(5);
          if (busy || generation != model_generation || erase_floor != recover_floor) begin
            fail("loaded record not taken");
          end
          pulse(recover_done);
          wait_idle();
          expect_counts("recovery", 4 + i, 0);
          if (generation != model_attempt || released_pbs - released_before != pbs.size()) begin
            fail("checkpoint after recovery did not follow the loaded record");
          end
        end
      end
      "off": begin
        // Checkpoints off: floors all ones, no PBs kept, every request dropped
        configure(1'b0);
        model_floor = '0;
        pulse(cmd_ckpt);
        expect_drop("command with checkpoints off", 0, 0);
        pulse(timer);
        expect_drop("timer with checkpoints off", 1, 0, 1'b0);
        pulse(gc_req);
        expect_drop("GC with checkpoints off", 1, 0);
        pulse(format_done);
        expect_drop("format with checkpoints off", 2, 0);
        pulse(recover_done);
        expect_drop("recovery with checkpoints off", 3, 0);
        pulse(gc_req);
        pulse(cmd_ckpt);
        expect_drop("command right behind GC", 4, 0);
        run(500);
        if (ck_started != 0 || erase_floor != '1 || pb_need != '0) begin
          fail("checkpoint ran with CKPT_ON 0");
        end
        format();
        set_on(1'b1);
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
        // starts over with generation 1 in anchor 0
        for (int i = 0; i < 10; i++) begin
          // A new configuration needs the unit to forget the held image
          configure();
          do_reset();
          pulse(cmd_ckpt);
          wait_idle();
          pulse(timer);
          run($urandom_range(1, 600));
          do_reset();
          pulse(gc_req);
          wait_idle();
          if (model_anchor != 0 || generation != 1) begin
            fail("checkpoint after reset not in anchor 0 with generation 1");
          end
        end
      end
      "duration": begin
        // Small image, prompt neighbours, 30-cycle programs and erases
        bit committed;
        configure();
        cfg.lb_count = 4096;
        cfg.heap_size = 65536;
        cfg.pb_count = 1024;
        set_on(1'b1);
        cache_ready_percent = 100;
        flash_ready_percent = 100;
        cpl_percent = 100;
        op_ready_percent = 100;
        cache_max_delay = 6;
        spill_max = 10;
        quiet_max = 0;
        grant_max = 0;
        write_max = 4;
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
        pulse(cmd_ckpt);
        wait_idle();
        en_cycles = 0;
        pulse(cmd_ckpt);
        wait_end(committed);
        $display("duration: %0d image units, %0d cycles to the commit, enable high on %0d cycles",
                 ck_units, last_duration, en_cycles);
        wait_idle();
        $display("duration: release ended %0d cycles after the commit", last_idle_cycle -
                                                                            last_event_cycle);
        if (last_duration > 8 * ck_units + 300) begin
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
