// Format against models of the cache client port, the flash and the block table
module thb_format_tb;
  import thb_pkg::*;

  localparam int MaxCycles = 2000000;
  localparam int EntriesPerLine = LineBytes / (DirEntryW / 8);

  typedef logic [LineW-1:0] line_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk_i = !clk_i;

  // DUT ports
  thb_cfg_t cfg = '0;
  logic start = 1'b0;
  logic busy;
  logic heap_init;
  logic blk_op_valid;
  logic blk_op_ready = 1'b0;
  thb_blk_op_t blk_op;
  logic blk_idle = 1'b0;
  logic [PbnW-1:0] free_count = '0;
  logic flash_cmd_valid;
  logic flash_cmd_ready = 1'b0;
  thb_flash_cmd_t flash_cmd;
  logic flash_cpl_valid = 1'b0;
  logic flash_cpl_ready;
  thb_flash_cpl_t flash_cpl = '0;
  logic cache_req_valid;
  logic cache_req_ready = 1'b0;
  thb_cache_req_t cache_req;
  logic cache_rsp_valid = 1'b0;
  thb_cache_rsp_t cache_rsp = '0;
  thb_event_t events;
  logic [CkptGenW-1:0] format_gen;
  logic cfg_refused;
  logic clk_en;

  thb_format u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i            (cfg),
      .start_i          (start),
      .busy_o           (busy),
      .heap_init_o      (heap_init),
      .blk_op_valid_o   (blk_op_valid),
      .blk_op_ready_i   (blk_op_ready),
      .blk_op_o         (blk_op),
      .blk_idle_i       (blk_idle),
      .free_count_i     (free_count),
      .flash_cmd_valid_o(flash_cmd_valid),
      .flash_cmd_ready_i(flash_cmd_ready),
      .flash_cmd_o      (flash_cmd),
      .flash_cpl_valid_i(flash_cpl_valid),
      .flash_cpl_ready_o(flash_cpl_ready),
      .flash_cpl_i      (flash_cpl),
      .cache_req_valid_o(cache_req_valid),
      .cache_req_ready_i(cache_req_ready),
      .cache_req_o      (cache_req),
      .cache_rsp_valid_i(cache_rsp_valid),
      .cache_rsp_i      (cache_rsp),
      .events_o         (events),
      .format_gen_o     (format_gen),
      .cfg_refused_o    (cfg_refused),
      .clk_en_o         (clk_en)
  );

  // Knobs, in percent, and the erase time in cycles
  int unsigned cache_ready_percent = 70;
  int unsigned cache_max_delay = 30;
  int unsigned cache_err_percent = 0;
  int unsigned flash_ready_percent = 70;
  int unsigned cpl_percent = 70;
  int unsigned erase_min = 50;
  int unsigned erase_max = 400;
  int unsigned erase_fail_percent = 5;
  // PBs whose erase always fails
  bit fail_pbn[int];
  int unsigned blk_ready_percent = 70;
  int unsigned blk_busy_max = 120;

  // DRAM as the cache shows it, by line address
  line_t memory[logic [LineAddrW-1:0]];
  line_t initial_lines[logic [LineAddrW-1:0]];

  // Cache responses due, one per cycle at most
  thb_cache_rsp_t rsp_queue[$];
  int rsp_due[$];
  int writes_open = 0;
  int flushes = 0;
  int flush_cycle = -1;
  int flush_rsp_cycle = -1;
  bit cache_errors = 1'b0;

  // Flash: erases in flight by local tag, outcome of each PB
  int erase_pbn[int];
  int erase_due[int];
  thb_flash_status_e erase_status[int];
  int erased[int];
  thb_flash_status_e outcome[int];
  bit flash_cpl_taken;

  // Block table: operations seen per PB, the next PB due, the PBs in its free
  // pool, and the cycle up to which the table stays busy with the operations
  // it took
  int blk_ops[int];
  int blk_next_pbn = 0;
  int pool_pbs = 0;
  int blk_busy_until = -1;

  // Events
  int heap_inits = 0;
  int heap_init_cycle = -1;
  int dones = 0;
  int done_cycle = -1;
  int mem_errs = 0;
  int refusals = 0;
  int area_erased_at_done = -1;
  int read_due = -1;
  logic [CkptGenW-1:0] format_gen_at_done = '0;
  int read_anchor = 0;
  int read_unit = 0;
  bit read_cpl = 1'b0;
  int start_cycle = -1;
  int en_cycles = 0;
  int busy_cycles = 0;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // First PB past the anchors
  function automatic int area_end();
    return int'(cfg.pb_count) + (cfg.ckpt_on ? CkptAnchors : 0);
  endfunction

  // Anchor contents the earlier life left: per unit 0 erased, 1 a record of
  // generation anchor_gen, 2 uncorrectable, 3 readable but no record
  int anchor_kind[CkptAnchors][int];
  logic [SeqW-1:0] anchor_gen[CkptAnchors][int];
  int head_reads = 0;
  int head_next[CkptAnchors];

  function automatic int unit_kind(int anchor, int unit);
    return anchor_kind[anchor].exists(unit) ? anchor_kind[anchor][unit] : 0;
  endfunction

  // What the head search must find: the largest generation of the first
  // record in each anchor, plus 512
  function automatic logic [CkptGenW-1:0] expected_gen();
    bit found = 1'b0;
    logic [SeqW-1:0] best = '0;
    for (int a = 0; a < CkptAnchors; a++) begin
      for (int u = 0; u < 1024; u++) begin
        automatic int kind = unit_kind(a, u);
        if (kind == 0) break;
        if (kind == 1) begin
          if (!found || anchor_gen[a][u] > best) best = anchor_gen[a][u];
          found = 1'b1;
          break;
        end
      end
    end
    return found ? CkptGenW'(best) + CkptGenW'(CkptRecordsPerAnchor) : '0;
  endfunction

  function automatic void fill_anchors(int style);
    for (int a = 0; a < CkptAnchors; a++) begin
      int units;
      anchor_kind[a].delete();
      anchor_gen[a].delete();
      head_next[a] = 0;
      units = style == 0 ? 0 : $urandom_range(0, 12);
      for (int u = 0; u < units; u++) begin
        anchor_kind[a][u] = style == 2 ? 2 : $urandom_range(1, 3);
        anchor_gen[a][u] = {$urandom_range(0, 3), $urandom()};
      end
      if (style == 3 && a == 1) begin
        // An anchor unreadable throughout
        for (int u = 0; u < 1024; u++) anchor_kind[a][u] = 2;
      end
    end
  endfunction

  function automatic line_t random_line();
    line_t bits;
    for (int i = 0; i < LineW; i += 32) begin
      bits[i+:32] = $urandom() | 32'h1;
    end
    return bits;
  endfunction

  function automatic void clear_models();
    rsp_queue.delete();
    rsp_due.delete();
    writes_open = 0;
    flushes = 0;
    flush_cycle = -1;
    flush_rsp_cycle = -1;
    cache_errors = 1'b0;
    erase_pbn.delete();
    erase_due.delete();
    erase_status.delete();
    erased.delete();
    outcome.delete();
    blk_ops.delete();
    blk_next_pbn = 0;
    pool_pbs = 0;
    blk_busy_until = -1;
    heap_inits = 0;
    heap_init_cycle = -1;
    dones = 0;
    done_cycle = -1;
    mem_errs = 0;
    refusals = 0;
    area_erased_at_done = -1;
    read_due = -1;
    read_cpl = 1'b0;
    head_reads = 0;
    for (int a = 0; a < CkptAnchors; a++) head_next[a] = cfg.ckpt_on ? 0 : -1;
    en_cycles = 0;
    busy_cycles = 0;
  endfunction

  // Random DRAM contents over the directory and a line either side
  function automatic void fill_memory();
    logic [LineAddrW-1:0] first;
    int lines;
    memory.delete();
    initial_lines.delete();
    first = cfg.dir_base[AddrW-1:LineOffW];
    lines = (int'(cfg.lb_count) + EntriesPerLine - 1) / EntriesPerLine;
    for (int i = -1; i <= lines; i++) begin
      memory[first+LineAddrW'(i)] = random_line();
      initial_lines[first+LineAddrW'(i)] = memory[first+LineAddrW'(i)];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at each edge
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: test did not finish");
    end

    if (!rst_ni) begin
      if (busy || heap_init || blk_op_valid || flash_cmd_valid || flash_cpl_ready ||
          cache_req_valid || events != '0) begin
        fail("an output is high in reset");
      end
      rsp_queue.delete();
      rsp_due.delete();
      erase_pbn.delete();
      erase_due.delete();
      erase_status.delete();
      read_due = -1;
      read_cpl = 1'b0;
      flash_cpl_taken = 1'b0;
    end else begin
      if (busy) begin
        busy_cycles++;
        en_cycles += int'(clk_en);
      end

      // Cache requests: zero writes inside the directory, then one flush
      if (cache_req_valid && cache_req_ready) begin
        logic [LineAddrW-1:0] first;
        first = cfg.dir_base[AddrW-1:LineOffW];
        if (flushes != 0) begin
          fail("request after the flush");
        end
        case (cache_req.op)
          CacheWriteFull, CacheWriteMask: begin
            if (cache_req.data != '0) begin
              fail("directory write of non-zero data");
            end
            if (cache_req.line < first ||
                (cache_req.line - first) * EntriesPerLine >= cfg.lb_count) begin
              fail($sformatf("write to line %h outside the directory", cache_req.line));
            end else if (!memory.exists(cache_req.line)) begin
              fail("write to an unknown line");
            end else begin
              for (int b = 0; b < LineBytes; b++) begin
                if (cache_req.op == CacheWriteFull || cache_req.byte_en[b]) begin
                  memory[cache_req.line][8*b+:8] = cache_req.data[8*b+:8];
                end
              end
            end
            writes_open++;
          end
          CacheFlushAll: begin
            if (writes_open != 0) begin
              fail($sformatf("flush with %0d writes unanswered", writes_open));
            end
            if (blk_op_valid) begin
              fail("flush while a block-table operation is offered");
            end
            if (!blk_idle || blk_busy_until >= cycle) begin
              fail("flush while the block table is busy");
            end
            flushes++;
            flush_cycle = cycle;
          end
          default: fail($sformatf("unexpected cache op %0d", cache_req.op));
        endcase
        rsp_queue.push_back('{id: cache_req.id, status: CacheOk, cas_ok: 1'b0, data: '0});
        rsp_due.push_back(cycle + 1 + $urandom_range(cache_max_delay));
        if ($urandom_range(99) < cache_err_percent) begin
          rsp_queue[$].status = CacheErrAxi;
          cache_errors = 1'b1;
        end
      end
      if (cache_rsp_valid) begin
        if (writes_open > 0) begin
          writes_open--;
        end else begin
          flush_rsp_cycle = cycle;
        end
      end

      // Head reads of the anchors before any erase, each anchor's units in
      // order up to its first record or erased unit
      if (flash_cmd_valid && flash_cmd_ready && flash_cmd.op == FlashReadOob) begin
        int pbn;
        int unit;
        int anchor;
        pbn = int'(flash_cmd.pua[PuaW-1:PosW]);
        unit = int'(flash_cmd.pua[PosW-1:0]);
        anchor = pbn - int'(cfg.pb_count);
        if (!cfg.ckpt_on || anchor < 0 || anchor >= CkptAnchors) begin
          fail($sformatf("head read of PB %0d", pbn));
        end else begin
          if (erased.size() != 0) begin
            fail("head read after an erase");
          end
          if (read_due >= 0) begin
            fail("second head read in flight");
          end
          for (int a = 0; a < anchor; a++) begin
            if (head_next[a] >= 0) fail($sformatf("anchor %0d read before anchor %0d was done", anchor, a));
          end
          if (unit != head_next[anchor]) begin
            fail($sformatf("anchor %0d: unit %0d read, expected %0d", anchor, unit,
                           head_next[anchor]));
          end
          read_anchor = anchor;
          read_unit = unit;
          read_due = cycle + $urandom_range(erase_min, erase_max) / 4;
          head_reads++;
        end
      end

      // Erases: in range, block aligned, each PB once, local tags unique
      if (flash_cmd_valid && flash_cmd_ready && flash_cmd.op != FlashReadOob) begin
        int pbn;
        int tag;
        pbn = int'(flash_cmd.pua[PuaW-1:PosW]);
        tag = int'(flash_cmd.id);
        if (cfg.ckpt_on) begin
          for (int a = 0; a < CkptAnchors; a++) begin
            if (head_next[a] >= 0) fail("erase before the head search ended");
          end
        end
        if (flash_cmd.op != FlashErase || flash_cmd.pua[PosW-1:0] != '0) begin
          fail("not a block erase");
        end
        if (pbn >= area_end()) begin
          fail($sformatf("erase of PB %0d past the checkpoint areas", pbn));
        end
        if (erased.exists(pbn)) begin
          fail($sformatf("PB %0d erased twice", pbn));
        end
        if (tag >= 64 || erase_pbn.exists(tag)) begin
          fail($sformatf("local tag %0d out of range or in use", tag));
        end
        erased[pbn] = 1;
        erase_pbn[tag] = pbn;
        erase_due[tag] = cycle + $urandom_range(erase_min, erase_max);
        erase_status[tag] = fail_pbn.exists(pbn) || $urandom_range(99) < erase_fail_percent ?
            FlashEraseFail : FlashOk;
      end
      flash_cpl_taken = flash_cpl_valid && flash_cpl_ready;
      if (flash_cpl_taken && read_cpl) begin
        // The head of this anchor ends at a record or an erased unit
        automatic int kind = unit_kind(read_anchor, read_unit);
        head_next[read_anchor] = kind <= 1 || read_unit == 1023 ? -1 : read_unit + 1;
        read_cpl = 1'b0;
      end else if (flash_cpl_taken) begin
        int tag;
        tag = int'(flash_cpl.id[FlashLocalW-1:0]);
        outcome[erase_pbn[tag]] = flash_cpl.status;
        erase_pbn.delete(tag);
        erase_due.delete(tag);
        erase_status.delete(tag);
      end

      // Block-table operations follow the erase outcome
      if (blk_op_valid && blk_op_ready) begin
        int pbn;
        pbn = int'(blk_op.pbn);
        if (pbn >= int'(cfg.pb_count)) begin
          fail($sformatf("operation for PB %0d, which is in a checkpoint area", pbn));
        end
        if (!outcome.exists(pbn)) begin
          fail($sformatf("operation for PB %0d before its erase completed", pbn));
        end else if (blk_op.op != (outcome[pbn] == FlashOk ? BlkFormat : BlkFormatBad)) begin
          fail($sformatf(
               "PB %0d: operation %0d after erase status %0d", pbn, blk_op.op, outcome[pbn]));
        end
        if (blk_op.count != '0) begin
          fail("operation with a count");
        end
        if (pbn != blk_next_pbn) begin
          fail($sformatf("operation for PB %0d while PB %0d is due", pbn, blk_next_pbn));
        end
        blk_next_pbn   = pbn + 1;
        // PB 0 starts a new pool
        pool_pbs       = (pbn == 0 ? 0 : pool_pbs) + int'(blk_op.op == BlkFormat);
        blk_busy_until = cycle + 1 + $urandom_range(blk_busy_max);
        blk_ops[pbn]   = blk_ops.exists(pbn) ? blk_ops[pbn] + 1 : 1;
      end

      if (heap_init) begin
        heap_inits++;
        heap_init_cycle = cycle;
      end
      if (events.format_done) begin
        dones++;
        done_cycle = cycle;
        area_erased_at_done = 0;
        format_gen_at_done = format_gen;
        for (int pbn = int'(cfg.pb_count); pbn < area_end(); pbn++) begin
          area_erased_at_done += int'(outcome.exists(pbn));
        end
        if (busy) begin
          fail("busy still high with format_done");
        end
      end
      if (events.mem_err) begin
        mem_errs++;
      end
      if (cfg_refused) begin
        refusals++;
        if (!events.format_done) begin
          fail("cfg_refused without format_done");
        end
      end
      begin
        thb_event_t others;
        others = events;
        others.format_done = 1'b0;
        others.mem_err = 1'b0;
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

  always @(negedge clk_i) begin
    #1;
    if (rst_ni && was_reset) begin
      flash_cpl_valid = 1'b0;
      cache_rsp_valid = 1'b0;
    end
    was_reset = !rst_ni;
    if (!rst_ni) begin
      cache_req_ready = 1'($urandom());
      flash_cmd_ready = 1'($urandom());
      flash_cpl_valid = 1'($urandom());
      cache_rsp_valid = 1'($urandom());
      blk_op_ready = 1'($urandom());
      blk_idle = 1'($urandom());
    end else begin
      blk_idle = blk_busy_until < cycle;
      free_count = PbnW'(pool_pbs);
      cache_req_ready = $urandom_range(99) < cache_ready_percent;
      flash_cmd_ready = $urandom_range(99) < flash_ready_percent;
      blk_op_ready = $urandom_range(99) < blk_ready_percent;

      // Cache: the first response that is due
      cache_rsp_valid = 1'b0;
      for (int i = 0; i < rsp_queue.size(); i++) begin
        if (rsp_due[i] <= cycle) begin
          cache_rsp = rsp_queue[i];
          cache_rsp_valid = 1'b1;
          rsp_queue.delete(i);
          rsp_due.delete(i);
          break;
        end
      end

      // Flash: any due erase, in any order
      if (!flash_cpl_valid || flash_cpl_taken) begin
        int due[$];
        due.delete();
        flash_cpl_valid = 1'b0;
        foreach (erase_due[tag]) begin
          if (erase_due[tag] <= cycle && erase_due[tag] >= 0) begin
            due.push_back(tag);
          end
        end
        if (read_due >= 0 && read_due <= cycle && $urandom_range(99) < cpl_percent) begin
          thb_ckpt_record_t record;
          automatic int kind = unit_kind(read_anchor, read_unit);
          record = '0;
          for (int i = 0; i < $bits(thb_oob_t); i += 32) begin
            record[i+:32] = $urandom();
          end
          flash_cpl = '0;
          flash_cpl.id = {FlashClientCkpt, FlashLocalW'(0)};
          flash_cpl.status = kind == 0 ? FlashErased : kind == 2 ? FlashUncorrectable : FlashOk;
          if (kind == 1) begin
            record.stream = StreamCkpt;
            record.magic = CkptMagic;
            record.generation = anchor_gen[read_anchor][read_unit];
          end else if (kind == 3) begin
            record.stream = StreamHost;
          end
          flash_cpl.oob = thb_oob_t'(record);
          flash_cpl_valid = 1'b1;
          read_cpl = 1'b1;
          read_due = -1;
        end else if (due.size() != 0 && $urandom_range(99) < cpl_percent) begin
          int tag;
          tag = due[$urandom_range(due.size()-1)];
          flash_cpl = '0;
          for (int i = 0; i < $bits(thb_oob_t); i += 32) begin
            flash_cpl.oob[i+:32] = $urandom();
          end
          flash_cpl.id = {FlashClientCkpt, FlashLocalW'(tag)};
          flash_cpl.status = erase_status[tag];
          erase_due[tag] = -1;
          flash_cpl_valid = 1'b1;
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

  // A negative image size turns checkpoints on with a random one that fits,
  // 0 turns them off. The reserve is the smallest that format takes.
  task automatic configure(int lb_count, int pb_count, int image_pbs = -1, int reserve = 2,
                           int anchors_style = 1);
    cfg = '0;
    cfg.reserve = PbnW'(reserve);
    cfg.dir_base = {4'($urandom()), 30'($urandom()), 6'b0};
    cfg.lb_count = LbnW'(lb_count);
    cfg.pb_count = PbnW'(pb_count);
    if (image_pbs < 0) begin
      image_pbs = pb_count >= reserve + 7 ? $urandom_range(0, (pb_count - reserve - 5) / 2) : 0;
    end
    cfg.ckpt_on = image_pbs != 0;
    cfg.ckpt_pbs = PbnW'(image_pbs);
    cfg.heap_base = AddrW'($urandom());
    fill_memory();
    fill_anchors(anchors_style);
    clear_models();
    // An APB write of the configuration ends at least two cycles before the
    // command that starts a format
    run(2);
  endtask

  task automatic pulse_start();
    start = 1'b1;
    run(1);
    start = 1'b0;
    start_cycle = cycle;
  endtask

  task automatic wait_done(int limit);
    for (int i = 0; i < limit && dones == 0; i++) begin
      run(1);
    end
    run(4);
  endtask

  // Everything format must leave behind
  task automatic check_result(string name);
    logic [LineAddrW-1:0] first;
    int lines;
    int good;
    int bad;
    first = cfg.dir_base[AddrW-1:LineOffW];
    lines = (int'(cfg.lb_count) + EntriesPerLine - 1) / EntriesPerLine;
    if (dones != 1) begin
      fail($sformatf("%s: %0d format_done pulses", name, dones));
    end
    if (heap_inits != 1 || heap_init_cycle > start_cycle + 2) begin
      fail($sformatf(
           "%s: %0d heap_init pulses, last in cycle %0d", name, heap_inits, heap_init_cycle));
    end
    if (flushes != 1 || flush_rsp_cycle < 0 || done_cycle <= flush_rsp_cycle) begin
      fail($sformatf(
           "%s: %0d flushes, answered in %0d, done in %0d",
           name,
           flushes,
           flush_rsp_cycle,
           done_cycle
           ));
    end
    if (busy) begin
      fail($sformatf("%s: busy after format_done", name));
    end
    if ((mem_errs != 0) != cache_errors || mem_errs > 1) begin
      fail($sformatf("%s: %0d mem_err pulses with cache errors %0b", name, mem_errs, cache_errors));
    end

    // Directory entries zero, the rest of DRAM untouched
    foreach (memory[line]) begin
      for (int e = 0; e < EntriesPerLine; e++) begin
        longint entry;
        logic [DirEntryW-1:0] value;
        entry = (longint'(line) - longint'(first)) * EntriesPerLine + e;
        value = memory[line][DirEntryW*e+:DirEntryW];
        if (entry >= 0 && entry < longint'(cfg.lb_count)) begin
          if (value != '0) begin
            fail($sformatf("%s: directory entry %0d is %h", name, entry, value));
          end
        end else if (value != initial_lines[line][DirEntryW*e+:DirEntryW]) begin
          fail($sformatf("%s: word %0d of line %h outside the directory changed", name, e, line));
        end
      end
    end

    // One operation per PB, matching its erase
    good = 0;
    bad  = 0;
    for (int pbn = 0; pbn < int'(cfg.pb_count); pbn++) begin
      if (!blk_ops.exists(pbn) || blk_ops[pbn] != 1) begin
        fail($sformatf(
             "%s: PB %0d got %0d operations", name, pbn, blk_ops.exists(pbn) ? blk_ops[pbn] : 0));
      end else if (outcome[pbn] == FlashOk) begin
        good++;
      end else begin
        bad++;
      end
    end
    if (blk_ops.size() != int'(cfg.pb_count)) begin
      fail($sformatf("%s: operations for %0d PBs, PB_COUNT %0d", name, blk_ops.size(), cfg.pb_count
           ));
    end

    // Refused exactly when the good PBs fall below the configuration rule
    if ((refusals != 0) != (good < needed_pbs())) begin
      fail($sformatf("%s: %0d refusals with %0d good PBs, %0d needed", name, refusals, good,
                     needed_pbs()));
    end

    // Every anchor erased once before format_done, after the head search,
    // and the generation above every head record
    for (int pbn = int'(cfg.pb_count); pbn < area_end(); pbn++) begin
      if (!erased.exists(pbn)) begin
        fail($sformatf("%s: anchor PB %0d not erased", name, pbn));
      end
    end
    if (area_erased_at_done != area_end() - int'(cfg.pb_count)) begin
      fail($sformatf("%s: %0d of %0d anchor erases completed at format_done", name,
                     area_erased_at_done, area_end() - int'(cfg.pb_count)));
    end
    if (format_gen_at_done != (cfg.ckpt_on ? expected_gen() : '0)) begin
      fail($sformatf("%s: format_gen_o %0d, expected %0d", name, format_gen_at_done,
                     expected_gen()));
    end
    $display("%s: LB_COUNT %0d (%0d lines), PB_COUNT %0d (%0d bad), I %0d, %0d head reads, %0d cycles, %s",
             name, cfg.lb_count, lines, cfg.pb_count, bad, cfg.ckpt_pbs, head_reads,
             done_cycle - start_cycle, $sformatf("enable %0.1f%%", busy_cycles == 0 ? 0.0 :
                                                 100.0 * en_cycles / busy_cycles));
  endtask

  function automatic int needed_pbs();
    return int'(cfg.reserve) + 4 + (cfg.ckpt_on ? 2 * int'(cfg.ckpt_pbs) + 1 : 0);
  endfunction

  task automatic format_once(string name, int lb_count, int pb_count, int image_pbs = -1,
                             int reserve = 2, int anchors_style = 1);
    configure(lb_count, pb_count, image_pbs, reserve, anchors_style);
    pulse_start();
    wait_done(MaxCycles);
    check_result(name);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) begin
      test = "basic";
    end
    clear_models();
    run(3);
    @(negedge clk_i);
    rst_ni = 1'b1;
    run(2);

    case (test)
      "basic": begin
        // Edge sizes: empty, partial single line, exact lines, one PB
        format_once("empty", 0, 6);
        format_once("one entry", 1, 6);
        format_once("partial line", 15, 7);
        format_once("one line", 16, 64);
        format_once("tail", 16 * 40 + 7, 65);
        format_once("exact", 16 * 100, 200);
        for (int i = 0; i < 6; i++) begin
          format_once($sformatf("random %0d", i), $urandom_range(1, 5000), $urandom_range(6, 700));
        end
      end
      "stress": begin
        // Slow and fast neighbours, erase failures, cache errors, and a
        // start pulsed again while busy
        for (int i = 0; i < 8; i++) begin
          cache_ready_percent = $urandom_range(5, 100);
          cache_max_delay = $urandom_range(1, 200);
          flash_ready_percent = $urandom_range(5, 100);
          cpl_percent = $urandom_range(5, 100);
          blk_ready_percent = $urandom_range(2, 100);
          erase_fail_percent = $urandom_range(0, 50);
          erase_min = $urandom_range(1, 100);
          erase_max = erase_min + $urandom_range(0, 3000);
          cache_err_percent = i % 3 == 2 ? 2 : 0;
          configure($urandom_range(1, 3000), $urandom_range(6, 500));
          pulse_start();
          run($urandom_range(1, 300));
          if (busy) begin
            start = 1'b1;
            run(1);
            start = 1'b0;
          end
          wait_done(MaxCycles);
          check_result($sformatf("stress %0d", i));
        end
      end
      "reset": begin
        // Reset in mid-format, then a format started in the first cycle after
        // reset, which must complete as if nothing had happened before
        for (int i = 0; i < 12; i++) begin
          erase_min = 20;
          erase_max = 600;
          configure($urandom_range(100, 3000), $urandom_range(50, 400));
          pulse_start();
          run($urandom_range(1, 3000));
          @(negedge clk_i);
          rst_ni = 1'b0;
          run($urandom_range(1, 3));
          configure($urandom_range(1, 2000), $urandom_range(6, 300));
          start = 1'b1;
          @(negedge clk_i);
          rst_ni = 1'b1;
          @(negedge clk_i);
          start = 1'b0;
          start_cycle = cycle;
          #2;
          wait_done(MaxCycles);
          check_result($sformatf("after reset %0d", i));
        end
      end
      "duration": begin
        // Erases dominate: PB_COUNT / 64 rounds of one erase time
        cache_ready_percent = 100;
        flash_ready_percent = 100;
        cpl_percent = 100;
        blk_ready_percent = 100;
        blk_busy_max = 20;
        erase_fail_percent = 0;
        cache_max_delay = 6;
        erase_min = 2000;
        erase_max = 2000;
        format_once("4096 LBs, 1024 PBs, 2000-cycle erase", 4096, 1024, 0);
        if (done_cycle - start_cycle > 1024 / 64 * 2000 + 1000) begin
          fail("format took longer than its erases");
        end
        erase_min = 10;
        erase_max = 10;
        format_once("65536 LBs, 64 PBs, 10-cycle erase", 65536, 64, 0);
        if (done_cycle - start_cycle > 65536 / 16 + 1000) begin
          fail("directory clear slower than a line per cycle");
        end
      end
      "anchors": begin
        // Anchor heads of an earlier life: empty anchors, records behind
        // unreadable and foreign units, an anchor unreadable throughout, and
        // anchors that share a tag window with data PBs, with many failed
        // erases that format must ignore
        erase_fail_percent = 30;
        format_once("fewest data PBs", 20, 9, 1, 2, 0);
        format_once("records", 100, 11, 2, 2, 1);
        format_once("unreadable heads", 300, 50, 4, 2, 2);
        format_once("one anchor unreadable throughout", 64, 70, 3, 2, 3);
        for (int i = 0; i < 4; i++) begin
          format_once($sformatf("anchors random %0d", i), $urandom_range(1, 2000),
                      $urandom_range(8, 300), -1, 2, 1);
        end
      end
      "refuse": begin
        // A reserve below 2, too few PBs for the streams, two images and the
        // spare, or no PBN for the anchors: format_done at once with
        // cfg_refused, and nothing read, erased, written or sent to the block
        // table
        int cases[7][3] = '{'{1, 100, 0}, '{0, 100, 1}, '{2, 5, 0}, '{6, 9, 0}, '{2, 10, 2},
                            '{2, 8, 1}, '{2, (1 << 30) - 3, 1}};
        foreach (cases[i]) begin
          configure($urandom_range(1, 3000), cases[i][1], cases[i][2], cases[i][0]);
          pulse_start();
          wait_done(200);
          if (dones != 1 || refusals != 1 || done_cycle - start_cycle > 8) begin
            fail($sformatf("reserve %0d, %0d PBs: %0d done and %0d refused pulses, done %0d cycles after start",
                           cases[i][0], cases[i][1], dones, refusals, done_cycle - start_cycle));
          end
          if (erased.size() != 0 || blk_ops.size() != 0 || flushes != 0 || heap_inits != 0 ||
              head_reads != 0) begin
            fail($sformatf("reserve %0d, %0d PBs: %0d erases, %0d operations, %0d flushes, %0d heap inits",
                           cases[i][0], cases[i][1], erased.size(), blk_ops.size(), flushes, heap_inits));
          end
          foreach (memory[line]) begin
            if (memory[line] != initial_lines[line]) begin
              fail($sformatf("refused format changed line %h", line));
            end
          end
          if (busy) begin
            fail("busy after a refused format");
          end
        end

        // The smallest configurations that are taken
        erase_fail_percent = 0;
        format_once("reserve 2, 6 PBs", 100, 6, 0, 2);
        format_once("reserve 6, 10 PBs", 100, 10, 0, 6);
        format_once("reserve 2, 9 PBs, I 1", 100, 9, 1, 2);

        // Bad PBs found by the erases: refused at the end once the good PBs
        // fall below the rule, after a complete format. A failed anchor erase
        // does not count.
        fail_pbn[3] = 1;
        format_once("reserve 2, 6 PBs, PB 3 bad", 100, 6, 0, 2);
        if (refusals != 1) fail("6 PBs with one bad not refused");
        format_once("reserve 2, 7 PBs, PB 3 bad", 100, 7, 0, 2);
        if (refusals != 0) fail("7 PBs with one bad refused");
        fail_pbn.delete();
        fail_pbn[9] = 1;
        format_once("reserve 2, 9 PBs, I 1, anchor 0 bad", 100, 9, 1, 2);
        if (refusals != 0) fail("a failed anchor erase counted as a bad PB");
        fail_pbn.delete();
        erase_fail_percent = 100;
        format_once("reserve 2, 20 PBs, every erase failing", 100, 20, 0, 2);
        if (refusals != 1) fail("a drive with no good PB not refused");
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
