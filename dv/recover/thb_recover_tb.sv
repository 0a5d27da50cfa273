// Recovery against models of the flash, the cache, the block table and the update engine
module thb_recover_tb;
  import thb_pkg::*;

  localparam int MaxCycles = 3000000;
  localparam int EntriesPerLine = LineBytes / 4;
  localparam int UnitsPerPb = 1 << PosW;

  typedef logic [LineW-1:0] line_t;

  // Replay events as the bench sees them on the op and update ports
  typedef enum int {
    EvRecover,
    EvProgrammed,
    EvLu,
    EvClose,
    EvErased,
    EvBad
  } ev_kind_e;

  typedef struct {
    ev_kind_e    kind;
    longint      pbn;
    longint      serial;
    int          count;
    thb_upd_lu_t lu;
    int          cycle;
  } ev_t;

  // One unit of the history the bench writes into flash
  typedef struct {
    int     stream;
    longint pbn;
    int     unit;
    longint seq;
    int     count;
    longint first_seq;     // seq of the PU's first program
    longint first_serial;  // serial of the PB of that program
    bit     first_ok;      // first unit of its PB that reads OK
  } unit_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  bit   trace = 1'b0;

  always #5 clk_i = !clk_i;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  thb_cfg_t cfg = '0;
  logic start = 1'b0;
  logic busy;
  logic done;
  logic image_valid;
  logic [CkptListW-1:0] image_index;
  logic [PbnW-1:0] image_pbn;
  logic load_valid;
  logic [CkptGenW-1:0] load_gen;
  logic [NumStreams-1:0][SerialW-1:0] load_floor;
  logic [CkptAnchorW-1:0] load_anchor;
  logic [PosW:0] load_write;
  logic [CkptAnchors-1:0] load_anchor_bad;
  logic [CkptAnchorW:0] load_next;
  logic [PbnW-1:0] load_image_pbs;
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
  logic blk_op_valid;
  logic blk_op_ready = 1'b0;
  thb_blk_op_t blk_op;
  logic rebuild;
  logic [NumStreams-1:0][SerialW-1:0] rebuild_serial;
  logic blk_idle = 1'b1;
  logic upd_lu_valid;
  logic upd_lu_ready = 1'b0;
  thb_upd_lu_t upd_lu;
  logic update_idle = 1'b1;
  logic commit_valid = 1'b0;
  logic commit_ready;
  thb_commit_t commit = '0;
  logic seq_load_valid;
  logic [SeqW-1:0] seq_load;
  thb_event_t events;
  logic clk_en;

  thb_recover u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i            (cfg),
      .start_i          (start),
      .busy_o           (busy),
      .done_o           (done),
      .image_valid_o    (image_valid),
      .image_index_o    (image_index),
      .image_pbn_o      (image_pbn),
      .load_valid_o     (load_valid),
      .load_gen_o       (load_gen),
      .load_floor_o     (load_floor),
      .load_anchor_o    (load_anchor),
      .load_write_o     (load_write),
      .load_anchor_bad_o(load_anchor_bad),
      .load_next_o      (load_next),
      .load_image_pbs_o (load_image_pbs),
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
      .blk_op_valid_o   (blk_op_valid),
      .blk_op_ready_i   (blk_op_ready),
      .blk_op_o         (blk_op),
      .rebuild_o        (rebuild),
      .rebuild_serial_o (rebuild_serial),
      .blk_idle_i       (blk_idle),
      .upd_lu_valid_o   (upd_lu_valid),
      .upd_lu_ready_i   (upd_lu_ready),
      .upd_lu_o         (upd_lu),
      .update_idle_i    (update_idle),
      .commit_valid_i   (commit_valid),
      .commit_ready_o   (commit_ready),
      .commit_i         (commit),
      .seq_load_valid_o (seq_load_valid),
      .seq_load_o       (seq_load),
      .events_o         (events),
      .clk_en_o         (clk_en)
  );

  // ---------------------------------------------------------------------------
  // Knobs: percentages and latencies in cycles
  // ---------------------------------------------------------------------------
  int unsigned       cache_ready_percent = 70;
  int unsigned       cache_min_delay = 6;
  int unsigned       cache_max_delay = 40;
  // One error response, on the request of this op after skipping as many
  int                cache_err_op = -1;
  int                cache_err_skip = 0;
  int unsigned       flash_ready_percent = 70;
  int unsigned       cpl_percent = 70;
  int unsigned       flash_min_delay = 10;
  int unsigned       flash_max_delay = 120;
  int unsigned       blk_ready_percent = 70;
  int unsigned       rebuild_min = 20;
  int unsigned       rebuild_max = 300;
  int unsigned       upd_ready_percent = 60;
  int unsigned       update_busy_max = 30;
  int unsigned       commit_percent = 10;

  // ---------------------------------------------------------------------------
  // Flash contents
  // ---------------------------------------------------------------------------
  thb_oob_t          oob_at                   [longint];
  thb_flash_status_e bad_at                   [longint];

  function automatic longint pua_of(longint pbn, int unit);
    return (pbn << PosW) | longint'(unit);
  endfunction

  function automatic thb_flash_status_e status_at(longint pua);
    if (bad_at.exists(pua)) return bad_at[pua];
    if (oob_at.exists(pua)) return FlashOk;
    return FlashErased;
  endfunction

  // ---------------------------------------------------------------------------
  // History generator
  // ---------------------------------------------------------------------------
  longint                               next_seq;
  longint                               serial_count        [NumStreams];
  longint                               open_pbn            [NumStreams];
  longint                               open_serial         [NumStreams];
  int                                   open_unit           [NumStreams];
  int                                   open_len            [NumStreams];
  longint                               pool                [         $];
  unit_t                                history             [NumStreams] [$];
  longint                               pb_serial           [longint];
  int                                   pb_stream           [longint];
  int                                   max_pb_len = 6;
  int                                   long_pb_stream = -1;
  int                                   gap_percent = 10;
  int                                   interleave_percent = 0;
  int                                   seq_batch_lus       [] = '{30, 64, 50, 20, 64};

  // What the checkpoint recorded
  logic   [NumStreams-1:0]              rec_valid;
  logic   [NumStreams-1:0][SerialW-1:0] rec_serial;
  logic   [NumStreams-1:0][   SeqW-1:0] rec_seq;
  logic   [NumStreams-1:0][  SlotW-1:0] rec_slot;
  logic   [NumStreams-1:0][SerialW-1:0] rec_serial_next;
  logic   [      SeqW-1:0]              rec_seq_next;

  function automatic longint serial_of(int s, longint count);
    return longint'({2'(s), (SerialW - 2)'(count)});
  endfunction

  // Serials as unsigned SerialW-bit values, for the compares of the model
  function automatic logic [SerialW-1:0] serial_bits(longint serial);
    return SerialW'(serial);
  endfunction

  function automatic void clear_flash();
    oob_at.delete();
    bad_at.delete();
    pool.delete();
    pb_serial.delete();
    pb_stream.delete();
    for (int s = 0; s < NumStreams; s++) begin
      history[s].delete();
      open_pbn[s] = -1;
      serial_count[s] = $urandom_range(0, 40);
    end
    next_seq = $urandom_range(1, 100000);
    for (int pbn = 0; pbn < int'(cfg.pb_count); pbn++) begin
      pool.push_back(pbn);
    end
    pool.shuffle();
    for (int a = 0; a < CkptAnchors; a++) begin
      anchor_w[a] = 0;
    end
    image_pool.delete();
    erase_fail_pbs.delete();
  endfunction

  function automatic thb_oob_t data_oob(int s, longint serial);
    thb_oob_t oob;
    longint lpn;
    int count;
    oob = '0;
    count = $urandom_range(1, MaxLusPerPu);
    oob.stream = thb_stream_e'(s);
    oob.seq = SeqW'(next_seq);
    oob.first_seq = SeqW'(next_seq);
    oob.open_serial = SerialW'(serial);
    oob.count = OobCountW'(count);
    oob.timestamp = TimestampW'($urandom());
    oob.end_offset = OobEndW'(count * 512);

    // LPNs rise within the unit and often cross an LB boundary
    lpn = longint'($urandom_range(0, 60)) * LusPerLb +
        ($urandom_range(1) ? $urandom_range(1010, 1023) : $urandom_range(0, 1000));
    for (int slot = 0; slot < count; slot++) begin
      oob.slots[slot].lpn = LpnW'(lpn);
      oob.slots[slot].offset = OobOffsetW'(slot * 512);
      if (s == int'(StreamHost)) begin
        oob.slots[slot].src_pua  = PuaNull;
        oob.slots[slot].src_slot = '0;
      end else begin
        oob.slots[slot].src_pua  = PuaW'({$urandom_range(0, 1000), PosW'($urandom())});
        oob.slots[slot].src_slot = SlotW'($urandom());
      end
      lpn += $urandom_range(1, 3);
    end
    return oob;
  endfunction

  function automatic void program_unit(int s);
    program_oob(s, '0, 1'b0);
  endfunction

  // Programs the stream's next unit with the given record, or with a random
  // one when given is 0
  function automatic void program_oob(int s, thb_oob_t given, bit use_given);
    thb_oob_t oob;
    unit_t unit;
    if (open_pbn[s] < 0) begin
      if (pool.size() == 0) return;
      if ($urandom_range(99) < gap_percent) begin
        serial_count[s]++;
      end
      open_pbn[s] = pool.pop_front();
      open_serial[s] = serial_of(s, serial_count[s]);
      serial_count[s]++;
      open_unit[s] = 0;
      open_len[s]  = (s == long_pb_stream) ? UnitsPerPb : $urandom_range(1, max_pb_len);
      if (s == long_pb_stream) long_pb_stream = -1;
      pb_serial[open_pbn[s]] = open_serial[s];
      pb_stream[open_pbn[s]] = s;
    end
    if (use_given) begin
      oob = given;
      oob.seq = SeqW'(next_seq);
      oob.first_seq = SeqW'(next_seq);
      oob.open_serial = SerialW'(open_serial[s]);
    end else begin
      oob = data_oob(s, open_serial[s]);
    end
    oob_at[pua_of(open_pbn[s], open_unit[s])] = oob;
    unit = '{
        stream: s,
        pbn: open_pbn[s],
        unit: open_unit[s],
        seq: next_seq,
        count: int'(oob.count),
        first_seq: next_seq,
        first_serial: open_serial[s],
        first_ok: 1'b0
    };
    history[s].push_back(unit);
    next_seq++;
    open_unit[s]++;
    if (open_unit[s] == open_len[s]) begin
      open_pbn[s] = -1;
    end
  endfunction

  // A program to the stream's open PB fails: the unit reads uncorrectable,
  // up to three programs already on their way still go to that PB, and the
  // PU is programmed again in the next PB with its first sequence number as
  // first_seq
  function automatic void fail_unit(int s);
    thb_oob_t oob;
    unit_t failed;
    int behind;
    int size;
    if (open_pbn[s] < 0) program_unit(s);
    if (open_pbn[s] < 0) return;
    program_unit(s);
    failed = history[s][$];
    oob = oob_at[pua_of(failed.pbn, failed.unit)];
    bad_at[pua_of(failed.pbn, failed.unit)] = FlashUncorrectable;
    behind = $urandom_range(0, 3);
    for (int i = 0; i < behind && open_pbn[s] == failed.pbn; i++) program_unit(s);
    open_pbn[s] = -1;
    size = history[s].size();
    program_unit(s);
    if (history[s].size() == size) return;
    oob.seq = SeqW'(next_seq - 1);
    oob.open_serial = SerialW'(pb_serial[history[s][$].pbn]);
    oob.first_seq = SeqW'(failed.seq);
    oob_at[pua_of(history[s][$].pbn, history[s][$].unit)] = oob;
    history[s][$].count = int'(oob.count);
    history[s][$].first_seq = failed.seq;
    history[s][$].first_serial = failed.first_serial;
  endfunction

  function automatic void program_units(int unit_count);
    for (int i = 0; i < unit_count; i++) begin
      program_unit($urandom_range(NumStreams - 1));
    end
  endfunction

  function automatic longint last_lpn(int s);
    thb_oob_t oob;
    oob = oob_at[pua_of(history[s][$].pbn, history[s][$].unit)];
    return longint'(oob.slots[count_of(oob)-1].lpn);
  endfunction

  // A batch as the packer writes it: LPNs sorted, packed into PUs by the
  // packing rule. The LPNs are spread over the given LBs from first_lpn on,
  // and size 0 picks a random size per LU.
  function automatic void program_batch(int s, longint first_lpn, int lus, int lbs, int size);
    longint lpns[$];
    int sizes[$];
    longint lpn;
    thb_oob_t oob;
    int fill;
    lpn = first_lpn;
    for (int i = 0; i < lus; i++) begin
      int lu_size;
      lpns.push_back(lpn);
      lu_size = size != 0 ? size : ($urandom_range(3) == 0 ? 4096 : $urandom_range(100, 2500));
      sizes.push_back(lu_size);
      if (lbs > 1 && $urandom_range(lus - 1) < lbs - 1) lpn = (lpn / LusPerLb + 1) * LusPerLb;
      lpn += $urandom_range(1, 3);
    end

    oob = '0;
    fill = 0;
    foreach (lpns[i]) begin
      int count;
      count = int'(oob.count);
      if (count != 0 && (fill + sizes[i] > 4096 || count == MaxLusPerPu)) begin
        program_oob(s, oob, 1'b1);
        if ($urandom_range(99) < interleave_percent)
          program_unit((s + $urandom_range(1, NumStreams - 1)) % NumStreams);
        oob = '0;
        fill = 0;
        count = 0;
      end
      oob.stream = thb_stream_e'(s);
      oob.timestamp = TimestampW'($urandom());
      oob.slots[count].lpn = LpnW'(lpns[i]);
      oob.slots[count].offset = OobOffsetW'(fill);
      if (s == int'(StreamHost)) begin
        oob.slots[count].src_pua = PuaNull;
      end else begin
        oob.slots[count].src_pua  = PuaW'({$urandom_range(0, 1000), PosW'($urandom())});
        oob.slots[count].src_slot = SlotW'($urandom());
      end
      fill += sizes[i];
      oob.count = OobCountW'(count + 1);
      oob.end_offset = OobEndW'(fill);
    end
    if (oob.count != 0) program_oob(s, oob, 1'b1);
  endfunction

  // The packer's snapshot: the oldest uncommitted unit a few units back, or
  // the next unit the stream will program
  function automatic void take_checkpoint();
    rec_seq_next = SeqW'(next_seq);
    for (int s = 0; s < NumStreams; s++) begin
      int back;
      rec_serial_next[s] = SerialW'(serial_of(s, serial_count[s]));
      back = $urandom_range(0, 3);
      if (back == 0 || history[s].size() < back) begin
        rec_valid[s]  = open_pbn[s] >= 0;
        rec_serial[s] = open_pbn[s] >= 0 ? SerialW'(open_serial[s]) : '0;
        rec_seq[s]    = SeqW'(next_seq);
        rec_slot[s]   = '0;
      end else begin
        unit_t unit;
        unit = history[s][history[s].size()-back];
        rec_valid[s]  = 1'b1;
        rec_serial[s] = SerialW'(unit.first_serial);
        rec_seq[s]    = SeqW'(unit.first_seq);
        rec_slot[s]   = SlotW'($urandom_range(0, unit.count - 1));
      end
    end
  endfunction

  function automatic longint floor_of(int s);
    return rec_valid[s] ? longint'(rec_serial[s]) : longint'(rec_serial_next[s]);
  endfunction

  // GC erases closed PBs below their floor and hands them out again
  function automatic void erase_old_pbs(int percent);
    longint victims[$];
    foreach (pb_serial[pbn]) begin
      int s;
      s = pb_stream[pbn];
      if (serial_bits(pb_serial[pbn]) < serial_bits(floor_of(s)) && open_pbn[s] != pbn &&
          $urandom_range(99) < percent) begin
        victims.push_back(pbn);
      end
    end
    foreach (victims[i]) begin
      for (int unit = 0; unit < UnitsPerPb; unit++) begin
        oob_at.delete(pua_of(victims[i], unit));
        bad_at.delete(pua_of(victims[i], unit));
      end
      pb_serial.delete(victims[i]);
      pb_stream.delete(victims[i]);
      pool.push_front(victims[i]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checkpoint areas
  // ---------------------------------------------------------------------------
  longint image_units;
  longint region_base  [4];
  longint region_units [4];
  longint dram_expected[longint];
  longint expected_images[$];

  function automatic void size_image();
    longint meta;
    region_base[0] = longint'(cfg.dir_base);
    region_base[1] = longint'(cfg.heap_base);
    region_base[2] = longint'(cfg.heap_meta_base);
    region_base[3] = longint'(cfg.block_base);
    meta = longint'(cfg.heap_size) / 8192;
    if (meta > (longint'(1) << 23)) meta = longint'(1) << 23;
    region_units[0] = (4 * longint'(cfg.lb_count) + 4095) / 4096;
    region_units[1] = (longint'(cfg.heap_size) + 4095) / 4096;
    region_units[2] = (64 * meta + 4095) / 4096;
    region_units[3] = (32 * longint'(cfg.pb_count) + 4095) / 4096;
    image_units = region_units[0] + region_units[1] + region_units[2] + region_units[3];
    image_pbs_count = (image_units + UnitsPerPb - 1) / UnitsPerPb;
  endfunction

  longint image_pbs_count;

  // Anchor PB a follows the data PBs. The log writer keeps each anchor's next
  // unit, and image PBs come from a pool of their own.
  int     anchor_w       [CkptAnchors];
  longint image_pool     [$];
  longint erase_fail_pbs [longint];

  function automatic longint anchor_pbn(int a);
    return longint'(cfg.pb_count) + a;
  endfunction

  // One image of generation gen, chained through its PBs; returns image PB 0
  function automatic longint write_image(longint gen);
    longint pbs[$];
    for (longint k = 0; k < image_pbs_count; k++) begin
      if (image_pool.size() == 0) image_pool.push_back(pool.pop_back());
      pbs.push_back(image_pool.pop_front());
    end
    for (longint unit = 0; unit < image_units; unit++) begin
      thb_ckpt_image_oob_t oob;
      int k;
      k = int'(unit >> PosW);
      oob = '0;
      oob.stream = StreamCkpt;
      oob.generation = SeqW'(gen);
      oob.index = PbnW'(k);
      oob.next = k + 1 < pbs.size() ? PbnW'(pbs[k+1]) : '1;
      oob_at[pua_of(pbs[k], int'(unit % UnitsPerPb))] = thb_oob_t'(oob);
      bad_at.delete(pua_of(pbs[k], int'(unit % UnitsPerPb)));
    end
    return pbs[0];
  endfunction

  // One copy of a record of generation gen at the anchor's next unit
  function automatic void write_record(int a, longint gen, int copy, longint head,
                                       logic [CkptAnchors-1:0] anchor_bad = '0,
                                       logic [CkptAnchorW:0] next = '0, bit magic_ok = 1'b1,
                                       bit units_ok = 1'b1, bit pbs_ok = 1'b1);
    thb_ckpt_record_t record;
    record = '0;
    record.stream = StreamCkpt;
    record.generation = SeqW'(gen);
    record.seq_next = rec_seq_next;
    for (int s = 0; s < NumStreams; s++) begin
      record.start[s].valid = rec_valid[s];
      record.start[s].serial = rec_serial[s];
      record.start[s].seq = rec_seq[s];
      record.start[s].slot = rec_slot[s];
      record.serial_next[s] = rec_serial_next[s];
    end
    record.units = 32'(units_ok ? image_units : image_units + 1);
    record.magic = magic_ok ? CkptMagic : CkptMagic ^ 40'h1;
    record.copy = 1'(copy);
    record.image_head = PbnW'(head);
    record.image_pbs = PbnW'(pbs_ok ? image_pbs_count : image_pbs_count + 1);
    record.anchor_bad = anchor_bad;
    record.next_ready = next[CkptAnchorW];
    record.next_anchor = next[CkptAnchorW-1:0];
    oob_at[pua_of(anchor_pbn(a), anchor_w[a])] = thb_oob_t'(record);
    bad_at.delete(pua_of(anchor_pbn(a), anchor_w[a]));
    anchor_w[a]++;
  endfunction

  // A unit of the anchor that reads uncorrectable, as a failed program does
  function automatic void write_bad_unit(int a);
    bad_at[pua_of(anchor_pbn(a), anchor_w[a])] = FlashUncorrectable;
    anchor_w[a]++;
  endfunction

  // A checkpoint: its image and both copies of its record in anchor a. The
  // copies whose bit in copies is 0 are stepped over as failed programs,
  // except that copy 1 is left erased when only copy 0 is written.
  function automatic void write_area(int a, longint gen, bit magic_ok = 1'b1, bit units_ok = 1'b1,
                                     bit [1:0] copies = 2'b11,
                                     logic [CkptAnchorW:0] next = '0,
                                     logic [CkptAnchors-1:0] anchor_bad = '0);
    longint head;
    head = write_image(gen);
    if (copies[0]) write_record(a, gen, 0, head, anchor_bad, next, magic_ok, units_ok);
    if (copies[1]) write_record(a, gen, 1, head, anchor_bad, next, magic_ok, units_ok);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the record search
  // ---------------------------------------------------------------------------
  // Written from the specification: the heads of the four anchors, the active
  // anchor, its walk to the first erased unit and the checks of the record
  // and its image chain.
  typedef enum int {
    AnchorUsed,
    AnchorEmpty,
    AnchorSuspect
  } anchor_class_e;

  bit                                   model_found;
  int                                   area_chosen;
  longint                               gen_chosen;
  logic   [NumStreams-1:0][   SeqW-1:0] rec_seq_chosen;
  logic   [NumStreams-1:0][  SlotW-1:0] rec_slot_chosen;
  logic   [      SeqW-1:0]              rec_seq_next_chosen;
  logic   [NumStreams-1:0][SerialW-1:0] floor_chosen;
  logic   [NumStreams-1:0][SerialW-1:0] serial_next_chosen;
  int                                   write_chosen;
  logic   [CkptAnchors-1:0]             anchor_bad_chosen;
  logic   [CkptAnchorW:0]               next_chosen;
  longint                               chain_chosen         [$];
  bit                                   image_ok_chosen;
  int                                   anchor_reads_expected[CkptAnchors];

  // valid 2, erased 1, unreadable 0
  function automatic int anchor_kind(int a, int unit);
    thb_ckpt_record_t record;
    longint pua;
    pua = pua_of(anchor_pbn(a), unit);
    if (status_at(pua) == FlashErased) return 1;
    if (status_at(pua) != FlashOk) return 0;
    record = thb_ckpt_record_t'(oob_at[pua]);
    if (record.stream == StreamCkpt && record.magic == CkptMagic &&
        longint'(record.units) == image_units && longint'(record.image_pbs) == image_pbs_count)
      return 2;
    return 0;
  endfunction

  function automatic longint load_floor_expected(int s);
    return longint'(floor_chosen[s]);
  endfunction

  function automatic longint record_gen(longint pua);
    thb_ckpt_record_t record;
    record = thb_ckpt_record_t'(oob_at[pua]);
    return longint'(record.generation);
  endfunction

  function automatic void model_record();
    anchor_class_e cls[CkptAnchors];
    longint first_gen[CkptAnchors];
    int active;
    int end_unit;
    int best_unit;
    longint best_gen;
    int behind;
    thb_ckpt_record_t r;
    model_found = 1'b0;
    image_ok_chosen = 1'b0;
    chain_chosen.delete();
    if (!cfg.ckpt_on) return;

    // Heads
    for (int a = 0; a < CkptAnchors; a++) begin
      int bad;
      bad = 0;
      cls[a] = AnchorSuspect;
      anchor_reads_expected[a] = 0;
      for (int unit = 0; unit < UnitsPerPb; unit++) begin
        int kind;
        kind = anchor_kind(a, unit);
        anchor_reads_expected[a]++;
        if (kind == 2) begin
          cls[a] = AnchorUsed;
          first_gen[a] = record_gen(pua_of(anchor_pbn(a), unit));
          break;
        end
        if (kind == 1) begin
          cls[a] = bad >= 2 ? AnchorSuspect : AnchorEmpty;
          break;
        end
        bad++;
      end
    end
    active = -1;
    for (int a = 0; a < CkptAnchors; a++) begin
      if (cls[a] == AnchorUsed && (active < 0 || first_gen[a] > first_gen[active])) active = a;
    end
    if (active < 0) return;

    // Walk the active anchor to its first erased unit
    end_unit = UnitsPerPb;
    best_unit = -1;
    best_gen = 0;
    behind = 0;
    for (int unit = 0; unit < UnitsPerPb; unit++) begin
      int kind;
      kind = anchor_kind(active, unit);
      if (kind == 1) begin
        end_unit = unit;
        break;
      end
      if (kind == 2) begin
        longint gen;
        gen = record_gen(pua_of(anchor_pbn(active), unit));
        if (best_unit < 0 || gen > best_gen) begin
          best_unit = unit;
          best_gen = gen;
          behind = 0;
        end else if (gen == best_gen) begin
          behind = 0;
        end
      end else begin
        behind++;
      end
    end
    if (best_unit < 0 || behind >= 2) return;
    r = thb_ckpt_record_t'(oob_at[pua_of(anchor_pbn(active), best_unit)]);
    if (r.next_ready && cls[r.next_anchor] == AnchorSuspect && !r.anchor_bad[r.next_anchor])
      return;
    if (longint'(r.image_head) >= longint'(cfg.pb_count)) return;

    model_found = 1'b1;
    area_chosen = active;
    gen_chosen = longint'(r.generation) & 64'hffff_ffff;
    rec_seq_next_chosen = r.seq_next;
    for (int s = 0; s < NumStreams; s++) begin
      rec_seq_chosen[s] = r.start[s].seq;
      rec_slot_chosen[s] = r.start[s].slot;
      serial_next_chosen[s] = r.serial_next[s];
      floor_chosen[s] = r.start[s].valid ? r.start[s].serial : r.serial_next[s];
    end
    write_chosen = end_unit;
    anchor_bad_chosen = r.anchor_bad;
    next_chosen = {r.next_ready, r.next_anchor};

    // The image chain: every unit OK, of this generation and PB index, and
    // the last PB's next all ones
    image_ok_chosen = 1'b1;
    chain_chosen.push_back(longint'(r.image_head));
    for (longint unit = 0; unit < image_units; unit++) begin
      longint k;
      longint pua;
      thb_ckpt_image_oob_t oob;
      k = unit >> PosW;
      if (k >= chain_chosen.size()) begin
        image_ok_chosen = 1'b0;
        break;
      end
      pua = pua_of(chain_chosen[k], int'(unit % UnitsPerPb));
      oob = thb_ckpt_image_oob_t'(oob_at.exists(pua) ? oob_at[pua] : '0);
      if (status_at(pua) != FlashOk || oob.stream != StreamCkpt ||
          (longint'(oob.generation) & 64'hffff_ffff) != gen_chosen || longint'(oob.index) != k ||
          (k == image_pbs_count - 1 ? oob.next != '1 : longint'(oob.next) >= longint'(cfg.pb_count))) begin
        image_ok_chosen = 1'b0;
      end else if (k + 1 < image_pbs_count && chain_chosen.size() == k + 1) begin
        chain_chosen.push_back(longint'(oob.next));
      end
    end
  endfunction

  // The test's intent against the model: the record of generation gen in
  // anchor a, or a failure when a is negative
  function automatic void choose_current(int a, longint gen);
    model_record();
    if (a < 0) begin
      if (model_found && image_ok_chosen) fail($sformatf("model takes generation %0d, the test expects a failure", gen_chosen));
    end else if (!model_found || area_chosen != a || gen_chosen != gen) begin
      fail($sformatf("model: found %0b anchor %0d generation %0d, the test expects anchor %0d generation %0d",
                     model_found, area_chosen, gen_chosen, a, gen));
    end
  endfunction

  function automatic void expect_image(int a = 0);
    longint unit;
    dram_expected.delete();
    expected_images.delete();
    unit = 0;
    foreach (chain_chosen[k]) expected_images.push_back(chain_chosen[k]);
    for (int region = 0; region < 4; region++) begin
      for (longint k = 0; k < region_units[region]; k++) begin
        if ((unit >> PosW) < chain_chosen.size()) begin
          dram_expected[pua_of(chain_chosen[unit>>PosW], int'(unit % UnitsPerPb))] =
              region_base[region] + 4096 * k;
        end
        unit++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of the replay
  // ---------------------------------------------------------------------------
  ev_t    expected[$];
  longint expected_close[longint];
  longint expected_erased[longint];
  longint expected_bad[longint];
  longint expected_image_erase[longint];
  longint erases_seen[longint];
  longint images_seen[$];
  longint expected_array[longint];
  longint expected_seq_load;
  longint expected_units;
  unit_t  replay_units_model[$];
  int     expected_groups;
  int     expected_joins;       // groups going on into the next unit
  int     expected_host_ahead;  // host units taken ahead of older ones
  int     expected_unreadable;

  function automatic int count_of(thb_oob_t oob);
    return int'(oob.count) > MaxLusPerPu ? MaxLusPerPu : int'(oob.count);
  endfunction

  // The unit that stands for unit 0 of a PB: unit 0 itself unless it reads
  // anything but OK or erased, else the first later unit that reads OK
  // before an erased one; -1 when there is none. Counts the unreadable units
  // on the way.
  function automatic int scan_unit(longint pbn);
    for (int unit = 0; unit < UnitsPerPb; unit++) begin
      thb_flash_status_e status;
      status = status_at(pua_of(pbn, unit));
      if (status == FlashOk) return unit;
      if (status == FlashErased) return -1;
      expected_unreadable++;
    end
    return -1;
  endfunction

  // A PU of a batch ends only when the batch's next LU would not fit it
  function automatic bit unit_full(thb_oob_t oob, thb_oob_t next);
    int next_size;
    next_size = count_of(next) >= 2 ? int'(next.slots[1].offset) : int'(next.end_offset);
    return count_of(oob) == MaxLusPerPu || int'(oob.end_offset) + next_size > 4096;
  endfunction

  // First slot a unit sends: its stream's start slot in the unit at the start
  function automatic int first_slot_of(int i);
    thb_oob_t oob;
    int s;
    s = replay_units_model[i].stream;
    oob = oob_at[pua_of(replay_units_model[i].pbn, replay_units_model[i].unit)];
    return (oob.first_seq == rec_seq_chosen[s]) ? int'(rec_slot_chosen[s]) : 0;
  endfunction

  // Whether the group of the held LU goes on into unit i; group_len counts
  // the group's LUs with the held one
  function automatic bit unit_joins(thb_upd_lu_t held, int i, int group_len);
    thb_oob_t oob;
    int first;
    oob = oob_at[pua_of(replay_units_model[i].pbn, replay_units_model[i].unit)];
    first = first_slot_of(i);
    if (int'(held.stream) != replay_units_model[i].stream || first >= count_of(oob)) return 1'b0;
    return oob.slots[first].lpn / LusPerLb == held.lpn / LusPerLb &&
        oob.slots[first].lpn > held.lpn && group_len < 64 && unit_full(oob_at[held.pua], oob);
  endfunction

  function automatic void build_expected();
    longint placed[NumStreams][longint];
    longint high;
    int queues[NumStreams][$];
    bit have_tail;
    int tail_k;
    int group_len;
    expected.delete();
    replay_units_model.delete();
    expected_close.delete();
    expected_erased.delete();
    expected_bad.delete();
    expected_image_erase.delete();
    expected_array.delete();
    expected_unreadable = 0;
    high = -1;

    // Unit 0 of every data PB, or the unit that stands for it. Image PBs of
    // another generation are erased, and a PB without a unit that reads OK
    // goes out of use unless unit 0 reads erased.
    for (longint pbn = 0; pbn < longint'(cfg.pb_count); pbn++) begin
      int unit;
      if (status_at(pua_of(pbn, 0)) == FlashErased) expected_erased[pbn] = 1;
      unit = scan_unit(pbn);
      if (unit < 0 && status_at(pua_of(pbn, 0)) != FlashErased) expected_bad[pbn] = 1;
      if (unit >= 0 && oob_at[pua_of(pbn, unit)].stream == StreamCkpt &&
          (longint'(oob_at[pua_of(pbn, unit)].seq) & 64'hffff_ffff) != gen_chosen) begin
        expected_image_erase[pbn] = 1;
        if (erase_fail_pbs.exists(pbn)) expected_bad[pbn] = 1;
        else expected_erased[pbn] = 1;
      end
      if (unit >= 0 && oob_at[pua_of(pbn, unit)].stream != StreamCkpt) begin
        thb_oob_t oob;
        int s;
        logic [SerialW-1:0] diff;
        oob = oob_at[pua_of(pbn, unit)];
        s   = int'(oob.stream);
        if (longint'(oob.seq) > high) high = longint'(oob.seq);
        diff = oob.open_serial - serial_bits(load_floor_expected(s));
        if (oob.open_serial >= serial_bits(load_floor_expected(s)) && diff < SerialW'(cfg.pb_count)) begin
          placed[s][longint'(diff)] = pbn;
          expected_array[s*longint'(cfg.pb_count)+longint'(diff)] = pbn;
          expected_close[pbn] = 1;
        end
      end
    end

    // Each stream's walk steps over unreadable and erased units
    for (int s = 0; s < NumStreams; s++) begin
      longint stream_placed[longint];
      stream_placed = placed[s];
      foreach (stream_placed[index]) begin
        longint pbn;
        bit seen_ok;
        int erased_at;
        pbn = stream_placed[index];
        seen_ok = 1'b0;
        erased_at = -1;
        for (int unit = 0; unit < UnitsPerPb; unit++) begin
          longint   pua;
          thb_oob_t oob;
          bit       first_ok;
          pua = pua_of(pbn, unit);
          // Reads end 31 units past the first erased unit
          if (erased_at >= 0 && unit > erased_at + 31) break;
          if (status_at(pua) == FlashErased) begin
            if (erased_at < 0) erased_at = unit;
            continue;
          end
          if (status_at(pua) != FlashOk) begin
            expected_unreadable++;
            continue;
          end
          oob = oob_at[pua];
          first_ok = !seen_ok;
          seen_ok = 1'b1;
          if (longint'(oob.seq) > high) high = longint'(oob.seq);
          if (oob.first_seq < rec_seq_chosen[s]) continue;
          replay_units_model.push_back('{stream: s, pbn: pbn, unit: unit, seq: longint'(oob.seq), count: 0,
                                 first_seq: longint'(oob.first_seq), first_serial: 0,
                                 first_ok: first_ok});
        end
      end
    end

    // Merge by sequence number, except that an open host group takes the
    // host stream's next unit first when the group goes on into it. The
    // last LU of each unit ends its group or not by the next unit taken.
    replay_units_model.sort() with (item.seq);
    expected_units = replay_units_model.size();
    foreach (replay_units_model[i]) queues[replay_units_model[i].stream].push_back(i);
    have_tail = 1'b0;
    tail_k = 0;
    group_len = 0;
    expected_groups = 0;
    expected_joins = 0;
    expected_host_ahead = 0;
    while (queues[0].size() + queues[1].size() + queues[2].size() != 0) begin
      thb_oob_t oob;
      ev_t ev;
      int first;
      int count;
      int s;
      int i;
      bit joins;
      s = -1;
      if (have_tail && expected[tail_k].lu.stream == StreamHost && queues[0].size() != 0 &&
          unit_joins(expected[tail_k].lu, queues[0][0], group_len)) begin
        s = 0;
        for (int t = 1; t < NumStreams; t++) begin
          if (queues[t].size() != 0 &&
              replay_units_model[queues[t][0]].seq < replay_units_model[queues[0][0]].seq)
            s = -1;
        end
        if (s < 0) expected_host_ahead++;
        s = 0;
      end else begin
        for (int t = 0; t < NumStreams; t++) begin
          if (queues[t].size() != 0 &&
              (s < 0 || replay_units_model[queues[t][0]].seq < replay_units_model[queues[s][0]].seq))
            s = t;
        end
      end
      i = queues[s].pop_front();
      if (have_tail) begin
        joins = unit_joins(expected[tail_k].lu, i, group_len);
        expected[tail_k].lu.last = !joins;
        if (joins) expected_joins++;
        if (!joins) begin
          group_len = 0;
          expected_groups++;
        end
        have_tail = 1'b0;
      end

      oob = oob_at[pua_of(replay_units_model[i].pbn, replay_units_model[i].unit)];
      if (replay_units_model[i].seq >= longint'(rec_seq_next_chosen)) begin
        if (replay_units_model[i].first_ok) begin
          ev = '{
              kind: EvRecover,
              pbn: replay_units_model[i].pbn,
              serial: longint'(oob.open_serial),
              count: 0,
              lu: '0,
              cycle: 0
          };
          expected.push_back(ev);
        end
        ev = '{
            kind: EvProgrammed,
            pbn: replay_units_model[i].pbn,
            serial: 0,
            count: int'(oob.count),
            lu: '0,
            cycle: 0
        };
        expected.push_back(ev);
      end
      count = count_of(oob);
      first = first_slot_of(i);
      for (int slot = first; slot < count; slot++) begin
        thb_upd_lu_t lu;
        lu = '0;
        lu.stream = thb_stream_e'(s);
        lu.lpn = oob.slots[slot].lpn;
        lu.pua = PuaW'(pua_of(replay_units_model[i].pbn, replay_units_model[i].unit));
        lu.slot = SlotW'(slot);
        lu.src_pua = s == 0 ? PuaNull : oob.slots[slot].src_pua;
        lu.src_slot = s == 0 ? '0 : oob.slots[slot].src_slot;
        group_len++;
        if (slot == count - 1) begin
          have_tail = 1'b1;
          tail_k = expected.size();
        end else begin
          lu.last = oob.slots[slot+1].lpn / LusPerLb != oob.slots[slot].lpn / LusPerLb ||
              group_len == 64;
          if (lu.last) begin
            group_len = 0;
            expected_groups++;
          end
        end
        ev = '{kind: EvLu, pbn: replay_units_model[i].pbn, serial: 0, count: 0, lu: lu, cycle: 0};
        expected.push_back(ev);
      end
    end
    if (have_tail) begin
      expected[tail_k].lu.last = 1'b1;
      expected_groups++;
    end

    expected_seq_load = longint'(rec_seq_next_chosen);
    if (high + 1 > expected_seq_load) expected_seq_load = high + 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Observed behaviour
  // ---------------------------------------------------------------------------
  line_t                            memory               [logic     [LineAddrW-1:0]];
  line_t                            initial_lines        [logic     [LineAddrW-1:0]];
  ev_t                              seen                 [$];
  longint                           dram_seen            [longint];
  longint                           oob_reads            [longint];
  int                               flash_tag_pua        [int];
  int                               flash_due            [int];
  thb_flash_cmd_t                   flash_pending        [int];
  thb_cache_rsp_t                   rsp_queue            [$];
  int                               rsp_due              [$];
  int                               cache_open;
  int                               cache_requests;
  int                               inval_cycle;
  int                               inval_rsp_cycle;
  logic           [CacheReqIdW-1:0] inval_id;
  int                               image_cpls;
  int                               last_image_cpl_cycle;
  int                               load_cycle;
  int                               loads;
  int                               rebuilds;
  int                               rebuild_cycle;
  int                               rebuild_until;
  int                               dones;
  int                               unreadable_seen;
  int                               done_cycle;
  int                               fails;
  int                               seq_loads;
  longint                           seq_load_seen;
  int                               update_busy_until;
  int                               last_lu_cycle;
  int                               first_close_cycle;
  int                               first_lu_cycle;
  int                               start_cycle;
  int                               busy_cycles;
  int                               en_cycles;
  int                               commits_sent;
  bit                               flash_cpl_taken;
  bit                               cache_error_injected;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic void clear_observed();
    seen.delete();
    dram_seen.delete();
    erases_seen.delete();
    images_seen.delete();
    oob_reads.delete();
    flash_tag_pua.delete();
    flash_due.delete();
    flash_pending.delete();
    rsp_queue.delete();
    rsp_due.delete();
    cache_open = 0;
    cache_requests = 0;
    inval_cycle = -1;
    inval_rsp_cycle = -1;
    image_cpls = 0;
    last_image_cpl_cycle = -1;
    load_cycle = -1;
    loads = 0;
    rebuilds = 0;
    rebuild_cycle = -1;
    rebuild_until = -1;
    dones = 0;
    unreadable_seen = 0;
    done_cycle = -1;
    fails = 0;
    seq_loads = 0;
    seq_load_seen = -1;
    update_busy_until = -1;
    last_lu_cycle = -1;
    first_close_cycle = -1;
    first_lu_cycle = -1;
    busy_cycles = 0;
    en_cycles = 0;
    commits_sent = 0;
    cache_error_injected = 1'b0;
  endfunction

  function automatic line_t random_line();
    line_t bits;
    for (int i = 0; i < LineW; i += 32) begin
      bits[i+:32] = $urandom();
    end
    return bits;
  endfunction

  // Random DRAM over the array and a line either side
  function automatic void fill_memory();
    logic [LineAddrW-1:0] first;
    longint lines;
    memory.delete();
    initial_lines.delete();
    first = cfg.ckpt_base[AddrW-1:LineOffW];
    lines = (3 * longint'(cfg.pb_count) + EntriesPerLine - 1) / EntriesPerLine;
    for (longint i = -1; i <= lines; i++) begin
      memory[first+LineAddrW'(i)] = random_line();
      initial_lines[first+LineAddrW'(i)] = memory[first+LineAddrW'(i)];
    end
  endfunction

  function automatic bit in_array_lines(logic [LineAddrW-1:0] line);
    logic [LineAddrW-1:0] first;
    longint lines;
    first = cfg.ckpt_base[AddrW-1:LineOffW];
    lines = (3 * longint'(cfg.pb_count) + EntriesPerLine - 1) / EntriesPerLine;
    return line >= first && longint'(line - first) < lines;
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
      if (busy || load_valid || cache_req_valid || flash_cmd_valid || flash_cpl_ready || blk_op_valid ||
          rebuild || upd_lu_valid || seq_load_valid || done || events != '0) begin
        fail("an output is high in reset");
      end
    end else begin
      if (busy) begin
        busy_cycles++;
        en_cycles += int'(clk_en);
      end
      if (!busy && (cache_req_valid || flash_cmd_valid || blk_op_valid || upd_lu_valid)) begin
        fail("a valid is high while idle");
      end
      if (!commit_ready) begin
        fail("commit_ready low");
      end
      if (commit_valid) begin
        commits_sent++;
      end

      // Cache requests
      if (cache_req_valid && cache_req_ready) begin
        thb_cache_rsp_t rsp;
        cache_requests++;
        rsp = '{id: cache_req.id, status: CacheOk, cas_ok: 1'b0, data: '0};
        if (cache_requests == 1 && cache_req.op != CacheInvalAll) begin
          fail("the first cache request is not an invalidate-all");
        end
        case (cache_req.op)
          CacheInvalAll: begin
            if (inval_cycle >= 0) fail("second invalidate-all");
            if (image_cpls != dram_expected.size() || flash_pending.size() != 0) begin
              fail("invalidate-all before every image read completed");
            end
            inval_cycle = cycle;
            inval_id = cache_req.id;
          end
          CacheWriteFull, CacheWriteMask: begin
            if (!in_array_lines(cache_req.line)) begin
              fail($sformatf("write to line %h outside the array", cache_req.line));
            end else begin
              for (int b = 0; b < LineBytes; b++) begin
                if (cache_req.op == CacheWriteFull || cache_req.byte_en[b]) begin
                  memory[cache_req.line][8*b+:8] = cache_req.data[8*b+:8];
                end
              end
            end
            if (rebuild_cycle < 0) fail("array write before the rebuild pulse");
          end
          CacheRead: begin
            if (!in_array_lines(cache_req.line)) begin
              fail($sformatf("read of line %h outside the array", cache_req.line));
            end else begin
              rsp.data = memory[cache_req.line];
            end
          end
          default: fail($sformatf("unexpected cache op %0d", cache_req.op));
        endcase
        if (int'(cache_req.op) == cache_err_op && !cache_error_injected) begin
          if (cache_err_skip == 0) begin
            rsp.status = CacheErrAxi;
            rsp.data = '0;
            cache_error_injected = 1'b1;
          end else begin
            cache_err_skip--;
          end
        end
        rsp_queue.push_back(rsp);
        rsp_due.push_back(cycle + $urandom_range(cache_min_delay, cache_max_delay));
        cache_open++;
      end
      if (cache_rsp_valid) begin
        cache_open--;
        if (inval_cycle >= 0 && inval_rsp_cycle < 0 && cache_rsp.id == inval_id)
          inval_rsp_cycle = cycle;
      end

      // Flash commands
      if (flash_cmd_valid && flash_cmd_ready) begin
        int tag;
        longint pua;
        tag = int'(flash_cmd.id[FlashLocalW-1:0]);
        pua = longint'(flash_cmd.pua);
        if (flash_cmd.id[7:6] != FlashClientCkpt) fail("command of another client");
        if (flash_pending.exists(tag)) fail($sformatf("local tag %0d in use", tag));
        case (flash_cmd.op)
          FlashReadOob: begin
            oob_reads[pua] = oob_reads.exists(pua) ? oob_reads[pua] + 1 : 1;
          end
          FlashReadDram: begin
            if (!dram_expected.exists(pua)) begin
              fail($sformatf("image read of PUA %h outside the image", pua));
            end else if (longint'(flash_cmd.dram_addr) != dram_expected[pua]) begin
              fail($sformatf(
                   "image read of PUA %h to %h, expected %h",
                   pua,
                   flash_cmd.dram_addr,
                   dram_expected[pua]
                   ));
            end
            if (dram_seen.exists(pua)) fail($sformatf("PUA %h read to DRAM twice", pua));
            dram_seen[pua] = longint'(flash_cmd.dram_addr);
          end
          FlashErase: begin
            longint pbn;
            pbn = pua >> PosW;
            if (!expected_image_erase.exists(pbn)) begin
              fail($sformatf("erase of PB %0d, which holds no image of another generation", pbn));
            end
            if (erases_seen.exists(pbn)) fail($sformatf("PB %0d erased twice", pbn));
            if ((pua & (UnitsPerPb - 1)) != 0) fail("erase with a unit other than 0");
            if (load_cycle < 0) fail("erase before load_valid");
            erases_seen[pbn] = 1;
          end
          default: fail($sformatf("unexpected flash op %0d", flash_cmd.op));
        endcase
        flash_pending[tag] = flash_cmd;
        flash_due[tag] = cycle + $urandom_range(flash_min_delay, flash_max_delay);
      end
      flash_cpl_taken = flash_cpl_valid && flash_cpl_ready;
      if (trace && flash_cmd_valid && flash_cmd_ready) begin
        $display("%0d cmd op %0d pua %h id %h", cycle, flash_cmd.op, flash_cmd.pua, flash_cmd.id);
      end
      if (trace && flash_cpl_taken) begin
        $display("%0d cpl id %h status %0d", cycle, flash_cpl.id, flash_cpl.status);
      end
      if (flash_cpl_taken) begin
        int tag;
        tag = int'(flash_cpl.id[FlashLocalW-1:0]);
        if (flash_pending[tag].op == FlashReadDram) begin
          image_cpls++;
          last_image_cpl_cycle = cycle;
        end
        flash_pending.delete(tag);
        flash_due.delete(tag);
      end

      if (load_valid) begin
        loads++;
        load_cycle = cycle;
        if (inval_rsp_cycle < 0 || inval_rsp_cycle >= cycle)
          fail("load_valid before the invalidate-all answered");
        if (int'(load_anchor) != area_chosen || longint'(load_gen) != gen_chosen) begin
          fail($sformatf(
               "loaded anchor %0d generation %0d, expected anchor %0d generation %0d",
               load_anchor,
               load_gen,
               area_chosen,
               gen_chosen
               ));
        end
        if (load_floor != floor_chosen) fail("floors differ");
        if (int'(load_write) != write_chosen)
          fail($sformatf("load_write %0d, expected %0d", load_write, write_chosen));
        if (load_anchor_bad != anchor_bad_chosen || load_next != next_chosen)
          fail("anchor_bad or next differ from the record");
        if (longint'(load_image_pbs) != image_pbs_count) fail("load_image_pbs differs from I");
        if (images_seen.size() != expected_images.size())
          fail($sformatf("%0d image PBs named before load_valid, expected %0d", images_seen.size(),
                         expected_images.size()));
      end
      if (image_valid) begin
        if (load_cycle >= 0) fail("image PB named after load_valid");
        if (int'(image_index) != images_seen.size() || images_seen.size() >= expected_images.size() ||
            longint'(image_pbn) != expected_images[images_seen.size()]) begin
          fail($sformatf("image PB %0d named as %0d, expected index %0d", image_index, image_pbn,
                         images_seen.size()));
        end
        images_seen.push_back(longint'(image_pbn));
      end

      // Block table
      if (rebuild) begin
        rebuilds++;
        rebuild_cycle = cycle;
        rebuild_until = cycle + $urandom_range(rebuild_min, rebuild_max);
        if (rebuild_serial != serial_next_chosen) fail("rebuild serials differ from the record");
        if (load_cycle < 0 || load_cycle > cycle) fail("rebuild before load_valid");
      end
      if (blk_op_valid && (rebuild_cycle < 0 || cycle <= rebuild_until)) begin
        fail("block-table operation offered before the rebuild ended");
      end
      if (blk_op_valid && blk_op_ready) begin
        ev_t ev;
        ev = '{
            kind: EvProgrammed,
            pbn: longint'(blk_op.pbn),
            serial: longint'(blk_op.serial),
            count: int'(blk_op.count),
            lu: '0,
            cycle: cycle
        };
        case (blk_op.op)
          BlkRecover: begin
            ev.kind = EvRecover;
            if (blk_op.count != '0) fail("BlkRecover with a count");
          end
          BlkProgrammed: begin
            if (blk_op.serial != '0) fail("BlkProgrammed with a serial");
          end
          BlkErased, BlkBad: begin
            ev.kind = blk_op.op == BlkBad ? EvBad : EvErased;
            if (blk_op.serial != '0 || blk_op.count != '0) fail("BlkErased or BlkBad with a count or serial");
            foreach (seen[i]) begin
              if (!(seen[i].kind inside {EvErased, EvBad})) begin
                fail("BlkErased or BlkBad after a replay operation");
                break;
              end
            end
          end
          BlkClose: begin
            ev.kind = EvClose;
            if (blk_op.serial != '0 || blk_op.count != '0) fail("BlkClose with a count or serial");
            if (first_close_cycle < 0) first_close_cycle = cycle;
            if (cycle <= update_busy_until) fail("BlkClose while the update engine is busy");
          end
          default: fail($sformatf("unexpected block-table op %0d", blk_op.op));
        endcase
        seen.push_back(ev);
      end

      // Update engine
      if (upd_lu_valid && upd_lu_ready) begin
        ev_t ev;
        ev = '{
            kind: EvLu,
            pbn: longint'(upd_lu.pua >> PosW),
            serial: 0,
            count: 0,
            lu: upd_lu,
            cycle: cycle
        };
        seen.push_back(ev);
        if (first_lu_cycle < 0) first_lu_cycle = cycle;
        last_lu_cycle = cycle;
        if (first_close_cycle >= 0) fail("LU after a BlkClose");
        if (upd_lu.last) begin
          update_busy_until = cycle + $urandom_range(0, update_busy_max);
        end
      end

      if (done) begin
        dones++;
        done_cycle = cycle;
        if (!seq_load_valid) fail("done without seq_load_valid");
      end
      if (seq_load_valid) begin
        seq_loads++;
        seq_load_seen = longint'(seq_load);
      end
      if (events.recover_fail) fails++;
      if (events.read_uncorrectable) unreadable_seen++;
      if (events.recover_done != done) fail("recover_done differs from done_o");
      begin
        thb_event_t others;
        others = events;
        others.recover_done = 1'b0;
        others.recover_fail = 1'b0;
        others.read_uncorrectable = 1'b0;
        if (others != '0) fail("unexpected event");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, a little after the falling edge
  // ---------------------------------------------------------------------------
  always @(negedge clk_i) begin
    #1;
    if (!rst_ni) begin
      cache_req_ready = 1'b0;
      flash_cmd_ready = 1'b0;
      flash_cpl_valid = 1'b0;
      cache_rsp_valid = 1'b0;
      blk_op_ready = 1'b0;
      upd_lu_ready = 1'b0;
      commit_valid = 1'b0;
      flash_pending.delete();
      flash_due.delete();
      rsp_queue.delete();
      rsp_due.delete();
    end else begin
      blk_idle = rebuild_until < cycle;
      update_idle = update_busy_until < cycle;
      cache_req_ready = $urandom_range(99) < cache_ready_percent;
      flash_cmd_ready = $urandom_range(99) < flash_ready_percent;
      blk_op_ready = blk_idle && $urandom_range(99) < blk_ready_percent;
      upd_lu_ready = $urandom_range(99) < upd_ready_percent;
      commit_valid = busy && $urandom_range(99) < commit_percent;
      commit = '{tag: TagW'($urandom()), status: RspOk, slot: '0, pua: '0};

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

      // Any due command, in any order
      if (!flash_cpl_valid || flash_cpl_taken) begin
        int due[$];
        due.delete();
        flash_cpl_valid = 1'b0;
        foreach (flash_due[tag]) begin
          if (flash_due[tag] >= 0 && flash_due[tag] <= cycle) due.push_back(tag);
        end
        if (due.size() != 0 && $urandom_range(99) < cpl_percent) begin
          int tag;
          longint pua;
          tag = due[$urandom_range(due.size()-1)];
          pua = longint'(flash_pending[tag].pua);
          flash_cpl = '0;
          flash_cpl.id = flash_pending[tag].id;
          flash_cpl.status = status_at(pua);
          if (flash_pending[tag].op inside {FlashReadOob, FlashReadDram} &&
              flash_cpl.status == FlashOk) begin
            flash_cpl.oob = oob_at[pua];
          end
          if (flash_pending[tag].op == FlashErase) begin
            if (erase_fail_pbs.exists(pua >> PosW)) begin
              flash_cpl.status = FlashEraseFail;
            end else begin
              flash_cpl.status = FlashOk;
              for (int unit = 0; unit < UnitsPerPb; unit++) begin
                oob_at.delete(pua_of(pua >> PosW, unit));
                bad_at.delete(pua_of(pua >> PosW, unit));
              end
            end
          end
          flash_due[tag]  = -1;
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

  // The second argument is kept for the callers and unused
  function automatic void configure(int pb_count, int unused = 1);
    cfg = '0;
    cfg.lb_count = LbnW'($urandom_range(1, 5000));
    cfg.pb_count = PbnW'(pb_count);
    cfg.ckpt_on = 1'b1;
    cfg.dir_base = AddrW'(40'h01_0000_0000);
    cfg.heap_base = AddrW'(40'h02_0000_0000);
    cfg.heap_size =
        AddrW'($urandom_range(1, 40) * 4096 + $urandom_range(0, 1) * $urandom_range(1, 4095));
    cfg.heap_meta_base = AddrW'(40'h03_0000_0000);
    cfg.block_base = AddrW'(40'h04_0000_0000);
    cfg.ckpt_base = AddrW'({8'h05, 20'($urandom()), 6'b0});
    clear_flash();
    clear_observed();
    fill_memory();
    size_image();
    cfg.ckpt_pbs = PbnW'(image_pbs_count);
    dram_expected.delete();
    // PBs for a few images, away from the history's PBs
    for (int i = 0; i < 4 * image_pbs_count; i++) image_pool.push_back(pool.pop_back());
  endfunction

  task automatic pulse_start();
    start = 1'b1;
    run(1);
    start = 1'b0;
    start_cycle = cycle;
  endtask

  task automatic wait_end();
    for (int i = 0; i < MaxCycles && dones == 0 && fails == 0; i++) begin
      run(1);
    end
    run(8);
  endtask

  // Everything a successful recovery leaves behind
  task automatic check_success(string name);
    int next;
    logic [LineAddrW-1:0] first;
    longint closes[longint];
    longint erased[longint];
    longint bad[longint];
    if (dones != 1 || fails != 0 || busy) begin
      fail($sformatf("%s: %0d done, %0d fail, busy %0b", name, dones, fails, busy));
    end
    if (loads != 1 || rebuilds != 1)
      fail($sformatf("%s: %0d loads, %0d rebuilds", name, loads, rebuilds));
    if (seq_loads != 1 || seq_load_seen != expected_seq_load) begin
      fail($sformatf(
           "%s: seq_load %0d (%0d pulses), expected %0d",
           name,
           seq_load_seen,
           seq_loads,
           expected_seq_load
           ));
    end
    if (cache_open != 0 || flash_pending.size() != 0)
      fail($sformatf("%s: requests left open", name));
    if (unreadable_seen != expected_unreadable) begin
      fail($sformatf("%s: %0d read_uncorrectable events, expected %0d", name, unreadable_seen,
                     expected_unreadable));
    end

    // Image reads
    if (dram_seen.size() != dram_expected.size()) begin
      fail($sformatf(
           "%s: %0d image reads, expected %0d", name, dram_seen.size(), dram_expected.size()));
    end

    // Every anchor's head and every data PB's unit 0 read
    for (int a = 0; a < CkptAnchors; a++) begin
      for (int unit = 0; unit < anchor_reads_expected[a]; unit++) begin
        if (!oob_reads.exists(pua_of(anchor_pbn(a), unit)))
          fail($sformatf("%s: unit %0d of anchor %0d not read", name, unit, a));
      end
    end
    for (longint pbn = 0; pbn < longint'(cfg.pb_count); pbn++) begin
      if (!oob_reads.exists(pua_of(pbn, 0)))
        fail($sformatf("%s: unit 0 of PB %0d not read", name, pbn));
    end

    // Array contents, and DRAM past the array untouched
    first = cfg.ckpt_base[AddrW-1:LineOffW];
    foreach (memory[line]) begin
      for (int word = 0; word < EntriesPerLine; word++) begin
        longint entry;
        logic [31:0] value;
        entry = (longint'(line) - longint'(first)) * EntriesPerLine + word;
        value = memory[line][32*word+:32];
        if (entry >= 0 && entry < 3 * longint'(cfg.pb_count)) begin
          logic [31:0] want;
          want = expected_array.exists(entry) ? {2'b10, 30'(expected_array[entry])} : '0;
          if (value != want)
            fail($sformatf("%s: array entry %0d is %h, expected %h", name, entry, value, want));
        end else if (value != initial_lines[line][32*word+:32]) begin
          fail($sformatf("%s: word %0d of line %h outside the array changed", name, word, line));
        end
      end
    end

    // Replay in order, then the closes in any order
    next = 0;
    foreach (seen[i]) begin
      if (seen[i].kind == EvErased) begin
        if (erased.exists(seen[i].pbn) || !expected_erased.exists(seen[i].pbn))
          fail($sformatf("%s: unexpected BlkErased for PB %0d", name, seen[i].pbn));
        erased[seen[i].pbn] = 1;
        continue;
      end
      if (seen[i].kind == EvBad) begin
        if (bad.exists(seen[i].pbn) || !expected_bad.exists(seen[i].pbn))
          fail($sformatf("%s: unexpected BlkBad for PB %0d", name, seen[i].pbn));
        bad[seen[i].pbn] = 1;
        continue;
      end
      if (seen[i].kind == EvClose) begin
        if (closes.exists(seen[i].pbn))
          fail($sformatf("%s: PB %0d closed twice", name, seen[i].pbn));
        closes[seen[i].pbn] = 1;
        continue;
      end
      if (next >= expected.size()) begin
        fail($sformatf("%s: event %0d beyond the %0d expected", name, i, expected.size()));
        break;
      end
      if (seen[i].kind != expected[next].kind || seen[i].pbn != expected[next].pbn ||
          seen[i].serial != expected[next].serial || seen[i].count != expected[next].count ||
          seen[i].lu != expected[next].lu) begin
        fail($sformatf(
             "%s: event %0d is kind %0d PB %0d serial %h count %0d LU %p, expected kind %0d PB %0d serial %h count %0d LU %p",
             name,
             next,
             seen[i].kind,
             seen[i].pbn,
             seen[i].serial,
             seen[i].count,
             seen[i].lu,
             expected[next].kind,
             expected[next].pbn,
             expected[next].serial,
             expected[next].count,
             expected[next].lu
             ));
        break;
      end
      next++;
    end
    if (next != expected.size())
      fail($sformatf("%s: %0d of %0d events seen", name, next, expected.size()));
    if (closes.size() != expected_close.size()) begin
      fail($sformatf("%s: %0d PBs closed, expected %0d", name, closes.size(), expected_close.size()
           ));
    end
    foreach (expected_close[pbn]) begin
      if (!closes.exists(pbn)) fail($sformatf("%s: PB %0d not closed", name, pbn));
    end
    foreach (expected_erased[pbn]) begin
      if (!erased.exists(pbn)) fail($sformatf("%s: erased PB %0d not sent BlkErased", name, pbn));
    end
    foreach (expected_bad[pbn]) begin
      if (!bad.exists(pbn)) fail($sformatf("%s: PB %0d not sent BlkBad", name, pbn));
    end
    foreach (expected_image_erase[pbn]) begin
      if (!erases_seen.exists(pbn)) fail($sformatf("%s: image PB %0d not erased", name, pbn));
    end
    if (images_seen.size() != expected_images.size())
      fail($sformatf("%s: %0d image PBs named, expected %0d", name, images_seen.size(),
                     expected_images.size()));

    $display(
        "%s: PB_COUNT %0d, image %0d units, %0d units replayed, %0d events, %0d PBs placed, %0d cycles, enable %0.1f%%",
        name, cfg.pb_count, image_units, expected_units, expected.size(), expected_close.size(),
        done_cycle - start_cycle, busy_cycles == 0 ? 0.0 : 100.0 * en_cycles / busy_cycles);
    if (first_lu_cycle >= 0) begin
      $display(
          "%s: load_valid at %0d, first LU at %0d, last LU at %0d, first close at %0d, done at %0d",
          name, load_cycle - start_cycle, first_lu_cycle - start_cycle,
          last_lu_cycle - start_cycle, first_close_cycle - start_cycle, done_cycle - start_cycle);
    end
  endtask

  task automatic check_failure(string name, bit image_loaded);
    if (fails != 1 || dones != 0 || busy || seq_loads != 0) begin
      fail($sformatf(
           "%s: %0d fail, %0d done, busy %0b, %0d seq loads", name, fails, dones, busy, seq_loads));
    end
    if (!image_loaded && (loads != 0 || rebuilds != 0))
      fail($sformatf("%s: loaded after a failure", name));
    if (!image_loaded && seen.size() != 0) fail($sformatf("%s: replay after a failure", name));
    if (cache_open != 0 || flash_pending.size() != 0)
      fail($sformatf("%s: requests left open", name));
    $display("%s: failed as expected after %0d cycles", name, cycle - start_cycle);
  endtask

  // A history with a checkpoint in the middle; returns the generation written
  function automatic longint build_history(int units_before, int units_after, int erase_percent,
                                           bit bad_unit);
    longint gen;
    program_units(units_before);
    take_checkpoint();
    erase_old_pbs(erase_percent);
    program_units(units_after);
    if (bad_unit) begin
      // A unit written since the checkpoint reads uncorrectable
      longint candidates[$];
      foreach (oob_at[pua]) begin
        if ((pua >> PosW) < longint'(cfg.pb_count) && oob_at[pua].seq >= rec_seq_next)
          candidates.push_back(pua);
      end
      if (candidates.size() != 0)
        bad_at[candidates[$urandom_range(candidates.size()-1)]] = FlashUncorrectable;
    end
    gen = $urandom_range(2, 100000);
    return gen;
  endfunction

  // Units of random streams, some of them failed programs
  function automatic void program_failing(int unit_count, int fail_percent);
    for (int i = 0; i < unit_count; i++) begin
      if ($urandom_range(99) < fail_percent) fail_unit($urandom_range(NumStreams - 1));
      else program_unit($urandom_range(NumStreams - 1));
    end
  endfunction

  // Single retention errors in units written since the checkpoint
  function automatic void spoil_units(int unit_count, bit first_units);
    longint candidates[$];
    foreach (oob_at[pua]) begin
      if ((pua >> PosW) < longint'(cfg.pb_count) && oob_at[pua].seq >= rec_seq_next &&
          (!first_units || (pua & (UnitsPerPb - 1)) == 0))
        candidates.push_back(pua);
    end
    candidates.shuffle();
    for (int i = 0; i < unit_count && i < candidates.size(); i++) begin
      bad_at[candidates[i]] = FlashUncorrectable;
    end
  endfunction

  task automatic recover_built(string name, longint gen);
    write_area(0, gen);
    choose_current(0, gen);
    expect_image(0);
    build_expected();
    pulse_start();
    wait_end();
    check_success(name);
  endtask

  task automatic recover_once(string name, int pb_count, int units_before, int units_after,
                              int erase_percent = 20, bit bad_unit = 1'b0, int older = 1);
    longint gen;
    int area;
    configure(pb_count, $urandom_range(1, 2));
    gen  = build_history(units_before, units_after, erase_percent, bad_unit);
    area = $urandom_range(1);
    write_area(area, gen);
    // The other area holds an older record, an invalid one or nothing
    if (older == 1) begin
      write_area(1 - area, gen - 1);
    end
    choose_current(area, gen);
    expect_image(area);
    build_expected();
    pulse_start();
    wait_end();
    check_success(name);
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) begin
      test = "basic";
    end
    trace = $test$plusargs("trace");
    clear_flash();
    clear_observed();
    run(3);
    @(negedge clk_i);
    rst_ni = 1'b1;
    run(2);

    case (test)
      "basic": begin
        recover_once("one stream unit", 64, 0, 1, 0, 1'b0, 0);
        recover_once("nothing after", 64, 20, 0);
        recover_once("small", 80, 30, 30);
        recover_once("erased old PBs", 100, 80, 40, 60);
        recover_once("uncorrectable unit", 100, 40, 60, 20, 1'b1);
      end
      "groups": begin
        int host_ahead_total;
        host_ahead_total = 0;
        // Batches of 100-byte LUs in one LB with rising LPNs. No last PU is
        // full, so every batch must go out as a group of its own.
        begin
          longint gen;
          int batches;
          longint lpn;
          configure(96, 1);
          take_checkpoint();
          batches = 0;
          lpn = 7 * LusPerLb;
          for (int b = 0; b < 8; b++) begin
            int lus;
            lus = $urandom_range(1, 36);
            if (lus % MaxLusPerPu == 0) lus++;
            program_batch(int'(StreamHost), lpn, lus, 1, 100);
            lpn = last_lpn(int'(StreamHost)) + $urandom_range(1, 10);
            batches++;
          end
          gen = $urandom_range(2, 100000);
          write_area(0, gen);
          choose_current(0, gen);
          expect_image(0);
          build_expected();
          if (expected_groups != batches)
            fail($sformatf("model: %0d groups for %0d batches", expected_groups, batches));
          pulse_start();
          wait_end();
          check_success("batches in one LB");
        end
        // 4,096-byte LUs in LPN order: batches cannot be told apart, so the
        // groups run across them up to 64 LUs
        begin
          longint gen;
          longint lpn;
          configure(96, 1);
          max_pb_len = 200;
          take_checkpoint();
          lpn = 3 * LusPerLb + 500;
          foreach (seq_batch_lus[b]) begin
            program_batch(int'(StreamGc), lpn, seq_batch_lus[b], 1, 4096);
            lpn = last_lpn(int'(StreamGc)) + 1;
          end
          gen = $urandom_range(2, 100000);
          write_area(0, gen);
          choose_current(0, gen);
          expect_image(0);
          build_expected();
          if (expected_joins == 0) fail("model: no group across units");
          pulse_start();
          wait_end();
          check_success("4096-byte LUs");
          max_pb_len = 6;
        end
        // Batches of every stream over one to three LBs, with units of other
        // streams between their units and the checkpoint among them
        for (int i = 0; i < 4; i++) begin
          longint gen;
          configure(200, 1);
          max_pb_len = $urandom_range(2, 40);
          upd_ready_percent = $urandom_range(20, 100);
          for (int b = 0; b < 30; b++) begin
            if (b == 10) take_checkpoint();
            interleave_percent = (i == 0) ? 0 : 20;
            program_batch($urandom_range(NumStreams - 1),
                          longint'($urandom_range(0, 8)) * LusPerLb + $urandom_range(0, 900),
                          $urandom_range(1, 64), $urandom_range(1, 3), 0);
          end
          interleave_percent = 0;
          gen = $urandom_range(2, 100000);
          write_area(0, gen);
          choose_current(0, gen);
          expect_image(0);
          build_expected();
          host_ahead_total += expected_host_ahead;
          $display("mixed batches %0d: %0d groups, %0d across units, %0d host units ahead", i,
                   expected_groups, expected_joins, expected_host_ahead);
          pulse_start();
          wait_end();
          check_success($sformatf("mixed batches %0d", i));
        end
        if (host_ahead_total == 0) fail("no host unit was taken ahead of an older unit");
        max_pb_len = 6;
      end
      "erased_pbs": begin
        // Most PBs below the floors erased after the checkpoint, a slow rebuild
        rebuild_min = 300;
        rebuild_max = 1500;
        recover_once("erased after the checkpoint", 64, 120, 10, 90);
        rebuild_min = 20;
        rebuild_max = 300;
        recover_once("all PBs erased", 64, 0, 0, 0, 1'b0, 0);
        recover_once("erased and replayed", 200, 150, 60, 70);
      end
      "random": begin
        for (int i = 0; i < 6; i++) begin
          max_pb_len = $urandom_range(1, 12);
          gap_percent = $urandom_range(0, 30);
          cache_ready_percent = $urandom_range(20, 100);
          flash_ready_percent = $urandom_range(20, 100);
          cpl_percent = $urandom_range(20, 100);
          blk_ready_percent = $urandom_range(10, 100);
          upd_ready_percent = $urandom_range(10, 100);
          flash_max_delay = $urandom_range(10, 400);
          recover_once($sformatf("random %0d", i), $urandom_range(64, 300), $urandom_range(0, 150),
                       $urandom_range(0, 150), $urandom_range(0, 80), 1'($urandom()),
                       $urandom_range(0, 1));
        end
      end
      "long_pb": begin
        // One PB written to its last unit after the checkpoint
        max_pb_len = 4;
        configure(64, 1);
        begin
          longint gen;
          int stream;
          gen = build_history(10, 0, 0, 1'b0);
          stream = $urandom_range(NumStreams - 1);
          long_pb_stream = stream;
          open_pbn[stream] = -1;
          for (int i = 0; i < UnitsPerPb + 5; i++) program_unit(stream);
          program_units(20);
          write_area(0, gen);
          choose_current(0, gen);
          expect_image(0);
          build_expected();
          pulse_start();
          wait_end();
          check_success("long PB");
        end
      end
      "records": begin
        // The log and the choice of the active anchor and its newest record
        for (int variant = 0; variant < 7; variant++) begin
          longint gen;
          int a;
          configure(96, 1);
          gen = build_history(40, 40, 20, 1'b0);
          a = $urandom_range(0, CkptAnchors - 1);
          case (variant)
            0: begin
              // Records over all four anchors, the active one by first
              // generation, full anchors before it
              for (int i = 0; i < CkptAnchors; i++) begin
                int b;
                b = (a + 1 + i) % CkptAnchors;
                if (b == a) break;
                for (int r = 0; r < 3; r++) write_area(b, gen - 100 + 10 * i + r);
              end
              write_area(a, gen - 2);
              write_area(a, gen);
              choose_current(a, gen);
            end
            1: begin
              // Newer units with a wrong magic, a wrong U and a wrong I count
              // as unreadable, one of them is allowed
              write_area(a, gen);
              write_record(a, gen + 1, 0, 0, '0, '0, 1'b0);
              choose_current(a, gen);
            end
            2: begin
              write_area(a, gen);
              write_record(a, gen + 1, 0, 0, '0, '0, 1'b1, 1'b0);
              choose_current(a, gen);
            end
            3: begin
              write_area(a, gen);
              write_record(a, gen + 1, 0, 0, '0, '0, 1'b1, 1'b1, 1'b0);
              choose_current(a, gen);
            end
            4: begin
              // Copy 0 followed by an erased unit, cut by a reset: taken
              write_area(a, gen - 1);
              write_area(a, gen, 1'b1, 1'b1, 2'b01);
              choose_current(a, gen);
            end
            5: begin
              // Stepped-over units before and between the copies, and unit 0
              // of the anchor unreadable
              write_bad_unit(a);
              write_area(a, gen - 1);
              begin
                longint head;
                head = write_image(gen);
                write_record(a, gen, 0, head);
                write_bad_unit(a);
                write_record(a, gen, 1, head);
              end
              choose_current(a, gen);
            end
            default: begin
              // A full anchor: no erased unit, so the write point is 1,024
              longint head;
              head = write_image(gen - 1);
              while (anchor_w[a] < UnitsPerPb - 2) write_record(a, gen - 1, anchor_w[a] % 2, head);
              write_area(a, gen);
              choose_current(a, gen);
              if (write_chosen != UnitsPerPb) fail("model: a full anchor has a write point");
            end
          endcase
          expect_image();
          build_expected();
          pulse_start();
          wait_end();
          check_success($sformatf("records %0d", variant));
        end
      end
      "record_copies": begin
        // Unreadable units after the newest record, suspect anchors, and the
        // image checks
        for (int variant = 0; variant < 12; variant++) begin
          longint gen;
          int a;
          int b;
          bit expect_fail;
          configure(96, 1);
          gen = build_history(40, 40, 20, 1'b0);
          a = $urandom_range(0, CkptAnchors - 1);
          b = (a + 1) % CkptAnchors;
          expect_fail = 1'b0;
          case (variant)
            0: begin
              // Copy 0 of the newest record unreadable, copy 1 is enough
              write_area(a, gen - 1);
              write_area(a, gen);
              bad_at[pua_of(anchor_pbn(a), anchor_w[a] - 2)] = FlashUncorrectable;
              choose_current(a, gen);
            end
            1: begin
              // Copy 1 unreadable
              write_area(a, gen - 1);
              write_area(a, gen);
              bad_at[pua_of(anchor_pbn(a), anchor_w[a] - 1)] = FlashUncorrectable;
              choose_current(a, gen);
            end
            2: begin
              // One unreadable unit after the newest record
              write_area(a, gen);
              write_bad_unit(a);
              choose_current(a, gen);
            end
            3: begin
              // Two: they may be both copies of a newer record
              write_area(a, gen);
              write_bad_unit(a);
              write_bad_unit(a);
              choose_current(-1, 0);
              expect_fail = 1'b1;
            end
            4: begin
              // A suspect anchor that the record names as prepared
              for (int i = 0; i < 3; i++) write_bad_unit(b);
              write_area(a, gen, 1'b1, 1'b1, 2'b11, {1'b1, 2'(b)});
              choose_current(-1, 0);
              expect_fail = 1'b1;
            end
            5: begin
              // The same anchor marked bad by the record is ignored
              for (int i = 0; i < 3; i++) write_bad_unit(b);
              write_area(a, gen, 1'b1, 1'b1, 2'b11, {1'b1, 2'(b)}, 4'(1 << b));
              choose_current(a, gen);
            end
            6: begin
              // A suspect anchor that no record names is ignored, and an
              // empty anchor with one unreadable unit
              for (int i = 0; i < 2; i++) write_bad_unit(b);
              write_bad_unit((a + 2) % CkptAnchors);
              write_area(a, gen, 1'b1, 1'b1, 2'b11, {1'b0, 2'(b)});
              choose_current(a, gen);
            end
            7: begin
              // An image unit of another generation fails the image
              write_area(a, gen);
              choose_current(a, gen);
              expect_image();
              begin
                longint pua;
                pua = pua_of(expected_images[0], 0);
                oob_at[pua].seq = SeqW'(gen + 1);
              end
              expect_fail = 1'b1;
            end
            8: begin
              // An image unit with the wrong index fails the image
              write_area(a, gen);
              choose_current(a, gen);
              expect_image();
              begin
                thb_ckpt_image_oob_t oob;
                longint pua;
                pua = pua_of(expected_images[0], int'(image_units - 1) % UnitsPerPb);
                oob = thb_ckpt_image_oob_t'(oob_at[pua]);
                oob.index = oob.index + 1'b1;
                oob_at[pua] = thb_oob_t'(oob);
              end
              expect_fail = 1'b1;
            end
            9: begin
              // The last image PB's next is not all ones
              write_area(a, gen);
              choose_current(a, gen);
              expect_image();
              begin
                thb_ckpt_image_oob_t oob;
                longint pua;
                pua = pua_of(expected_images[$], 0);
                oob = thb_ckpt_image_oob_t'(oob_at[pua]);
                oob.next = PbnW'(3);
                oob_at[pua] = thb_oob_t'(oob);
              end
              expect_fail = 1'b1;
            end
            10: begin
              // Image PBs of an older and of a newer attempt in the scan
              // are erased and returned, one of them failing its erase
              longint older;
              longint newer;
              write_area(b, gen - 1);
              write_area(a, gen);
              newer = write_image(gen + 1);
              older = write_image(gen - 3);
              erase_fail_pbs[older] = 1;
              choose_current(a, gen);
            end
            default: begin
              // An image PB released since the checkpoint reads erased
              longint older;
              older = write_image(gen - 1);
              for (int unit = 0; unit < UnitsPerPb; unit++) begin
                oob_at.delete(pua_of(older, unit));
              end
              write_area(a, gen);
              choose_current(a, gen);
            end
          endcase
          if (!expect_fail) begin
            expect_image();
            build_expected();
          end
          pulse_start();
          wait_end();
          if (expect_fail) begin
            check_failure($sformatf("record copies %0d", variant), 1'b0);
          end else begin
            check_success($sformatf("record copies %0d", variant));
          end
        end
      end
      "reset": begin
        // Reset in mid-recovery, then a full recovery of another history
        for (int i = 0; i < 4; i++) begin
          configure(96, 1);
          void'(build_history(40, 40, 20, 1'b0));
          write_area(0, 9);
          choose_current(0, 9);
          expect_image(0);
          pulse_start();
          run($urandom_range(20, 2500));
          @(negedge clk_i);
          rst_ni = 1'b0;
          run($urandom_range(1, 4));
          @(negedge clk_i);
          rst_ni = 1'b1;
          run(2);
          recover_once($sformatf("after reset %0d", i), $urandom_range(64, 160), $urandom_range(
                       0, 80), $urandom_range(0, 80));
        end
      end
      "big_image": begin
        // An image past one PB, so the reads and the record cross PBs
        configure(96, 2);
        cfg.heap_size = AddrW'(5 * 1024 * 1024 + 100);
        size_image();
        begin
          longint gen;
          gen = build_history(30, 30, 20, 1'b0);
          write_area(1, gen);
          write_area(0, gen - 1);
          choose_current(1, gen);
          expect_image(1);
          build_expected();
          pulse_start();
          wait_end();
          check_success("big image");
        end
      end
      "out_of_range": begin
        // A floor far below the serials places nothing
        configure(64, 1);
        for (int s = 0; s < NumStreams; s++) serial_count[s] = 500;
        begin
          longint gen;
          gen = build_history(20, 20, 0, 1'b0);
          rec_valid = '0;
          for (int s = 0; s < NumStreams; s++) rec_serial_next[s] = SerialW'(serial_of(s, 0));
          write_area(0, gen);
          choose_current(0, gen);
          expect_image(0);
          build_expected();
          pulse_start();
          wait_end();
          check_success("out of range");
        end
      end
      "no_record": begin
        // Every anchor empty or suspect, a record of another configuration,
        // and checkpoints off
        for (int variant = 0; variant < 4; variant++) begin
          configure(64, 1);
          void'(build_history(20, 20, 0, 1'b0));
          if (variant == 1) write_area(0, 7, 1'b0, 1'b1);
          if (variant == 2) begin
            for (int a = 0; a < CkptAnchors; a++) begin
              for (int i = 0; i < 2; i++) write_bad_unit(a);
            end
          end
          if (variant == 3) begin
            write_area(1, 7);
            cfg.ckpt_on = 1'b0;
          end
          choose_current(-1, 0);
          pulse_start();
          wait_end();
          check_failure($sformatf("no record %0d", variant), 1'b0);
          if (variant == 3 && oob_reads.size() != 0) fail("no record 3: read with checkpoints off");
        end
      end
      "image_fail": begin
        longint gen;
        longint image_puas[$];
        configure(64, 1);
        gen = build_history(20, 20, 0, 1'b0);
        write_area(0, gen);
        choose_current(0, gen);
        expect_image(0);
        foreach (dram_expected[pua]) image_puas.push_back(pua);
        bad_at[image_puas[$urandom_range(image_puas.size()-1)]] = FlashUncorrectable;
        pulse_start();
        wait_end();
        check_failure("image read fails", 1'b0);
      end
      "cache_error": begin
        // An error on the invalidate-all, a zeroing write, an entry write and
        // an array read
        thb_cache_op_e ops[4];
        ops = '{CacheInvalAll, CacheWriteFull, CacheWriteMask, CacheRead};
        foreach (ops[variant]) begin
          longint gen;
          configure(64, 1);
          gen = build_history(30, 30, 0, 1'b0);
          write_area(0, gen);
          choose_current(0, gen);
          expect_image(0);
          build_expected();
          cache_err_op = int'(ops[variant]);
          cache_err_skip = ops[variant] inside {CacheInvalAll, CacheRead} ? 0 :
              $urandom_range(0, 3);
          pulse_start();
          wait_end();
          if (!cache_error_injected) fail("no cache error was injected");
          check_failure($sformatf("cache error on op %0d", ops[variant]), 1'b1);
        end
        cache_err_op = -1;
      end
      "timing": begin
        // Fixed latencies and no backpressure: 100 units replayed
        cache_ready_percent = 100;
        flash_ready_percent = 100;
        cpl_percent = 100;
        blk_ready_percent = 100;
        upd_ready_percent = 100;
        commit_percent = 0;
        cache_min_delay = 6;
        cache_max_delay = 6;
        flash_min_delay = 100;
        flash_max_delay = 100;
        rebuild_min = 64;
        rebuild_max = 64;
        update_busy_max = 0;
        gap_percent = 0;
        max_pb_len = 12;
        configure(64, 1);
        cfg.lb_count  = LbnW'(4096);
        cfg.heap_size = AddrW'(64 * 1024);
        size_image();
        begin
          longint gen;
          gen = build_history(0, 0, 0, 1'b0);
          for (int s = 0; s < NumStreams; s++) begin
            rec_valid[s] = 1'b0;
            rec_seq[s]   = SeqW'(next_seq);
          end
          program_units(100);
          write_area(0, gen);
          choose_current(0, gen);
          expect_image(0);
          build_expected();
          if (expected_units != 100) fail($sformatf("timing: %0d units to replay", expected_units));
          pulse_start();
          wait_end();
          check_success("timing");
        end
      end
      "w3_gap": begin
        // Failed programs in mid-PB with later units of the PB completing,
        // before and after the checkpoint, and single uncorrectable units
        for (int i = 0; i < 4; i++) begin
          longint gen;
          max_pb_len = 24;
          configure(96, 1);
          program_failing(60, 10);
          take_checkpoint();
          erase_old_pbs(20);
          program_failing(80, 10);
          spoil_units(3, 1'b0);
          gen = $urandom_range(2, 100000);
          recover_built($sformatf("gap %0d", i), gen);
        end
        max_pb_len = 6;
      end
      "cut_programs": begin
        // A reset cut a program in mid-PB while later programs to the same PB
        // completed. The units past the hole are replayed, and the newest of
        // them must raise the sequence load.
        for (int i = 0; i < 6; i++) begin
          longint gen;
          int s;
          int written;
          int hole;
          max_pb_len = 8;
          configure(96, 1);
          program_units(40);
          take_checkpoint();
          program_units(60);
          s = $urandom_range(NumStreams - 1);
          open_pbn[s] = -1;
          long_pb_stream = s;
          written = $urandom_range(3, 40);
          for (int k = 0; k < written; k++) program_unit(s);
          hole = $urandom_range(written - 1 > 32 ? written - 32 : 1, written - 2);
          oob_at.delete(pua_of(history[s][$].pbn, hole));
          gen = $urandom_range(2, 100000);
          recover_built($sformatf("cut programs %0d", i), gen);
        end
        max_pb_len = 6;
      end
      "unit0_unreadable": begin
        // Unit 0 unreadable in PBs written before and after the checkpoint,
        // and a PB whose only programmed unit failed
        for (int i = 0; i < 4; i++) begin
          longint gen;
          max_pb_len = 8;
          configure(96, 1);
          program_units(40);
          take_checkpoint();
          program_units(60);
          spoil_units(4, 1'b1);
          begin
            int s;
            s = $urandom_range(NumStreams - 1);
            open_pbn[s] = -1;
            program_unit(s);
            bad_at[pua_of(history[s][$].pbn, history[s][$].unit)] = FlashUncorrectable;
            open_pbn[s] = -1;
          end
          program_units(10);
          gen = $urandom_range(2, 100000);
          recover_built($sformatf("unit 0 unreadable %0d", i), gen);
        end
        max_pb_len = 6;
      end
      "retry_order": begin
        // The checkpoint's start names a PU whose first program failed, while
        // later PUs of the stream were programmed before its retry
        for (int i = 0; i < 6; i++) begin
          longint gen;
          unit_t failed;
          int s;
          int slot;
          max_pb_len = 16;
          configure(96, 1);
          program_units(30);
          s = $urandom_range(NumStreams - 1);
          fail_unit(s);
          take_checkpoint();
          foreach (history[s][k]) begin
            if (bad_at.exists(pua_of(history[s][k].pbn, history[s][k].unit))) failed = history[s][k];
          end
          slot = $urandom_range(0, 7);
          rec_valid[s] = 1'b1;
          rec_seq[s] = SeqW'(failed.first_seq);
          rec_serial[s] = SerialW'(failed.first_serial);
          rec_slot[s] = SlotW'(slot);
          program_failing(30, 5);
          gen = $urandom_range(2, 100000);
          recover_built($sformatf("retry order %0d", i), gen);
        end
        max_pb_len = 6;
      end
      "wrap": begin
        // Counters just below the 32-bit wrap points, and far above them
        for (int i = 0; i < 4; i++) begin
          longint gen;
          configure(96, 1);
          for (int s = 0; s < NumStreams; s++) begin
            serial_count[s] = i < 2 ? (longint'(1) << 30) - $urandom_range(1, 6) :
                (longint'(1) << 61) - $urandom_range(1, 6);
          end
          next_seq = i < 2 ? (longint'(1) << 32) - $urandom_range(1, 80) :
              (longint'(1) << 62) - $urandom_range(1, 80);
          program_failing(40, 5);
          take_checkpoint();
          erase_old_pbs(30);
          program_failing(60, 5);
          gen = $urandom_range(2, 100000);
          recover_built($sformatf("wrap %0d", i), gen);
        end
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (errors == 0) begin
      $display("PASS %s", test);
    end else begin
      $display("FAIL %s: %0d errors", test, errors);
    end
    $finish;
  end

endmodule
