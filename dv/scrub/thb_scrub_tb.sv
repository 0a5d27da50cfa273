// Scrub engine against models of the cache, the front end, the flash and the packer
module thb_scrub_tb;
  import thb_pkg::*;

  localparam int MaxCycles = 2000000;
  localparam longint unsigned DirBase = 64'h10_0000;
  localparam longint unsigned HeapBase = 64'h80_0000;
  localparam int unsigned FirstPbn = 'h100;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test;

  always #5 clk_i = !clk_i;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  thb_cfg_t cfg = '0;
  logic [TimestampW-1:0] timestamp = '0;
  logic token = 1'b0;
  logic gc_needed = 1'b0;
  logic arm;
  logic room = 1'b1;
  logic pending = 1'b0;
  logic fence_req = 1'b0;
  logic [PbnW-1:0] fence_pbn = '0;
  logic fence_ack;
  logic bg_req_valid;
  logic bg_req_ready = 1'b0;
  thb_bg_req_t bg_req;
  logic bg_rsp_valid = 1'b0;
  logic bg_rsp_ready;
  thb_lookup_rsp_t bg_rsp = '0;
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
  logic lu_valid;
  logic lu_ready = 1'b0;
  thb_reloc_lu_t lu;
  logic busy;
  thb_event_t events;
  logic clk_en;

  thb_scrub u_dut (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i            (cfg),
      .timestamp_i      (timestamp),
      .token_i          (token),
      .clear_i          (1'b0),
      .gc_needed_i      (gc_needed),
      .arm_o            (arm),
      .room_i           (room),
      .pending_i        (pending),
      .fence_req_i      (fence_req),
      .fence_pbn_i      (fence_pbn),
      .fence_ack_o      (fence_ack),
      .bg_req_valid_o   (bg_req_valid),
      .bg_req_ready_i   (bg_req_ready),
      .bg_req_o         (bg_req),
      .bg_rsp_valid_i   (bg_rsp_valid),
      .bg_rsp_ready_o   (bg_rsp_ready),
      .bg_rsp_i         (bg_rsp),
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
      .scrub_lu_valid_o (lu_valid),
      .scrub_lu_ready_i (lu_ready),
      .scrub_lu_o       (lu),
      .busy_o           (busy),
      .events_o         (events),
      .clk_en_o         (clk_en)
  );

  // ---------------------------------------------------------------------------
  // Knobs, in percent and cycles
  // ---------------------------------------------------------------------------
  int cache_ready_pct = 100;
  int cache_lat_min = 6, cache_lat_max = 6;
  int bg_ready_pct = 100;
  int bg_lat_min = 10, bg_lat_max = 20;
  int cmd_ready_pct = 100;
  int oob_lat_min = 30, oob_lat_max = 30;
  int cpl_gap_pct = 0;
  int lu_ready_pct = 100;
  int lu_stall_pct = 0;
  longint lu_stall_until = 0;
  int room_toggle_pct = 0;  // chance per cycle that room or pending changes

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic int between(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Directory, heap and the flash contents
  // ---------------------------------------------------------------------------
  int unsigned dir[int unsigned];  // LBN to entry
  thb_desc_hdr_t header[int unsigned];  // entry to header
  bit dir_err_line[longint unsigned];  // lines answered with an error
  bit hdr_err_line[longint unsigned];
  int unsigned next_entry = 16;

  // Lookup map: LPN to status and location
  thb_rsp_status_e map_status[longint unsigned];
  longint unsigned map_pua[longint unsigned];
  int unsigned map_slot[longint unsigned];

  // Flash: PU to record and read status, and the size of each slot
  thb_oob_t oob_of[longint unsigned];
  thb_flash_status_e pu_status[longint unsigned];
  int unsigned slot_size[longint unsigned];  // key pua * 8 + slot
  int unsigned next_pbn = FirstPbn;
  int unsigned next_unit = 0;
  int unsigned pb_units = 1024;  // units used per PB before the next one

  function automatic longint unsigned new_pua();
    longint unsigned pua;
    pua = (longint'(next_pbn) << 10) | longint'(next_unit);
    next_unit++;
    if (next_unit == pb_units) begin
      next_unit = 0;
      next_pbn++;
    end
    return pua;
  endfunction

  function automatic longint unsigned line_of(longint unsigned addr);
    return addr >> 6;
  endfunction

  function automatic longint unsigned dir_line(int unsigned lbn);
    return line_of(DirBase + 4 * longint'(lbn));
  endfunction

  function automatic longint unsigned hdr_line(int unsigned entry);
    return line_of(HeapBase + 16 * longint'(entry));
  endfunction

  // Programs one PU holding the given LPNs with the given sizes and returns it
  function automatic longint unsigned program_pu(longint unsigned lpns[$], int unsigned sizes[$],
                                                 thb_flash_status_e status);
    longint unsigned pua;
    thb_oob_t oob;
    int unsigned offset;
    pua = new_pua();
    oob = '0;
    oob.stream = StreamHost;
    oob.count = OobCountW'(lpns.size());
    offset = 0;
    foreach (lpns[i]) begin
      oob.slots[i].lpn = lpns[i];
      oob.slots[i].offset = OobOffsetW'(offset);
      slot_size[pua*8+i] = sizes[i];
      offset += sizes[i];
    end
    oob.end_offset = OobEndW'(offset);
    oob_of[pua] = oob;
    pu_status[pua] = status;
    return pua;
  endfunction

  function automatic void map_lu(longint unsigned lpn, longint unsigned pua, int unsigned slot);
    map_status[lpn] = RspOk;
    map_pua[lpn] = pua;
    map_slot[lpn] = slot;
  endfunction

  // Splits 4,096 bytes among count LUs, each at least 16
  function automatic void pick_sizes(int count, ref int unsigned sizes[$]);
    int left;
    sizes = {};
    if (count == 1) begin
      sizes.push_back(chance(50) ? 4096 : between(16, 4095));
      return;
    end
    left = 4096;
    for (int i = 0; i < count; i++) begin
      int most;
      most = left - 16 * (count - 1 - i);
      if (most > 4095) most = 4095;
      sizes.push_back((i == count - 1) ? between(16, most) : between(16, most / 2 + 16));
      left -= sizes[i];
    end
  endfunction

  // Fills LB lbn: runs of consecutive LUs share a PU, with gaps, stale records,
  // foreign LPNs, failed reads and failed lookups as the percentages say. Only
  // the LBs that are not fully mapped get gaps and failed lookups.
  int p_full_lb = 100;
  int p_unmapped = 10;
  int p_lookup_err = 0;
  int p_rewrite_err = 0;  // lookups of the rewrite pass answered with an error
  int p_stale = 0;
  int p_foreign = 0;
  int p_uncorrectable = 0;
  int p_erased = 0;
  int p_bad_count = 0;
  int per_pu_min = 1, per_pu_max = 8;

  function automatic void fill_lb(int unsigned lbn);
    int pos;
    bit full;
    pos  = 0;
    full = chance(p_full_lb);
    while (pos < LusPerLb) begin
      longint unsigned base;
      base = longint'(lbn) << 10;
      if (!full && chance(p_unmapped)) begin
        map_status.delete(base + pos);
        pos++;
      end else if (!full && chance(p_lookup_err)) begin
        map_status[base+pos] = RspErrMem;
        pos++;
      end else begin
        int count;
        int unsigned sizes[$];
        longint unsigned lpns[$];
        longint unsigned pua;
        thb_flash_status_e status;
        int foreign;
        count = between(per_pu_min, per_pu_max);
        if (count > LusPerLb - pos) count = LusPerLb - pos;
        foreign = (chance(p_foreign) && count > 1) ? between(0, count - 1) : -1;
        pick_sizes(count, sizes);
        for (int i = 0; i < count; i++) begin
          // A foreign LPN sits at the same position of the next LB
          lpns.push_back((i == foreign) ? base + (1 << 10) + pos + i : base + pos + i);
        end
        status = chance(p_uncorrectable) ? FlashUncorrectable :
            chance(p_erased) ? FlashErased : FlashOk;
        pua = program_pu(lpns, sizes, status);
        // A count past eight in a full PU must read as eight
        if (count == MaxLusPerPu && chance(p_bad_count)) begin
          oob_of[pua].count = OobCountW'(between(MaxLusPerPu + 1, 15));
        end
        // The LU at the foreign slot's position still names that slot, so only
        // the LBN of the slot's LPN shows that the mapping is stale
        for (int i = 0; i < count; i++) begin
          map_lu(base + pos + i, pua, i);
          // A stale record: the lookup names a slot holding another LPN
          if (chance(p_stale)) map_slot[base+pos+i] = (i + 1) % MaxLusPerPu;
        end
        pos += count;
      end
    end
  endfunction

  // Header for LB lbn at a fresh entry
  function automatic void place_header(int unsigned lbn, int unsigned hdr_lbn,
                                       int unsigned pm_count, int unsigned stamp);
    thb_desc_hdr_t hdr;
    hdr = '0;
    hdr.lbn = LbnW'(hdr_lbn);
    hdr.pm_count = CountW'(pm_count);
    hdr.timestamp = TimestampW'(stamp);
    hdr.size_class = 4'd3;
    dir[lbn] = next_entry;
    header[next_entry] = hdr;
    next_entry += 1 + $urandom_range(5);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference of the scan
  // ---------------------------------------------------------------------------
  int unsigned ref_cursor = 0;

  // The last two LBs rewritten with at least one LU handed, newest first, and
  // the timestamp at the end of each rewrite
  bit ref_mark_valid[2] = '{0, 0};
  int unsigned ref_mark_lbn[2] = '{0, 0};
  logic [TimestampW-1:0] ref_mark_stamp[2] = '{0, 0};
  int marks_passed = 0;  // LBs passed over for their mark
  int marks_landed = 0;

  function automatic void ref_mark(int unsigned lbn);
    ref_mark_valid[1] = ref_mark_valid[0];
    ref_mark_lbn[1]   = ref_mark_lbn[0];
    ref_mark_stamp[1] = ref_mark_stamp[0];
    ref_mark_valid[0] = 1;
    ref_mark_lbn[0]   = lbn;
    ref_mark_stamp[0] = timestamp;
  endfunction

  function automatic void ref_unmark();
    ref_mark_valid = '{0, 0};
  endfunction

  // Whether a mark keeps LB lbn back, dropping the marks its header shows landed
  function automatic bit ref_marked(int unsigned lbn, thb_desc_hdr_t hdr);
    bit early;
    early = 0;
    if (hdr.lbn != lbn) return 0;
    for (int mark = 0; mark < 2; mark++) begin
      logic [TimestampW-1:0] since;
      if (!ref_mark_valid[mark] || ref_mark_lbn[mark] != lbn) continue;
      since = hdr.timestamp - ref_mark_stamp[mark];
      if (since[TimestampW-1]) begin
        early = 1;
      end else begin
        ref_mark_valid[mark] = 0;
        marks_landed++;
      end
    end
    return early;
  endfunction

  function automatic bit is_candidate(int unsigned lbn);
    thb_desc_hdr_t hdr;
    int unsigned entry;
    int unsigned count_floor;
    logic [TimestampW-1:0] age;
    entry = dir.exists(lbn) ? dir[lbn] : 0;
    hdr = header.exists(entry) ? header[entry] : '0;
    count_floor = (cfg.scrub_count == 0) ? 1 : int'(cfg.scrub_count);
    age = timestamp - hdr.timestamp;
    return (hdr.lbn == lbn) && (hdr.pm_count >= count_floor) && (age >= cfg.scrub_age);
  endfunction

  // Walks the scan as specified and gives the LB found, the cache reads and
  // the errors it should meet
  function automatic void ref_scan(output bit found, output int unsigned lbn, output int reads,
                                   output int mem_errs);
    int unsigned cursor;
    bit have_group;
    int unsigned group;
    found = 0;
    lbn = 0;
    reads = 0;
    mem_errs = 0;
    have_group = 0;
    group = 0;
    cursor = (ref_cursor >= cfg.lb_count) ? 0 : ref_cursor;

    for (int n = 0; n < int'(cfg.scrub_scan); n++) begin
      int unsigned x;
      int unsigned entry;
      x = cursor;
      cursor = (x + 1 >= cfg.lb_count) ? 0 : x + 1;
      if (!(have_group && group == x / 16)) begin
        reads++;
        if (dir_err_line.exists(dir_line(x))) begin
          mem_errs++;
          have_group = 0;
          continue;
        end
        have_group = 1;
        group = x / 16;
      end
      entry = dir.exists(x) ? dir[x] : 0;
      if (entry == 0) continue;
      reads++;
      if (hdr_err_line.exists(hdr_line(entry))) begin
        mem_errs++;
        continue;
      end
      if (ref_marked(x, header.exists(entry) ? header[entry] : '0)) begin
        marks_passed++;
        continue;
      end
      if (is_candidate(x)) begin
        found = 1;
        lbn   = x;
        break;
      end
    end
    ref_cursor = cursor;
  endfunction

  // ---------------------------------------------------------------------------
  // Cache model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    thb_cache_rsp_t rsp;
  } cache_pending_t;
  cache_pending_t cache_q[$];
  int cache_reads = 0;
  int mem_err_events = 0;

  function automatic thb_cache_rsp_t cache_answer(thb_cache_req_t req);
    thb_cache_rsp_t  rsp;
    longint unsigned addr;
    rsp = '0;
    rsp.id = req.id;
    addr = longint'(req.line) << 6;
    if (dir_err_line.exists(req.line) || hdr_err_line.exists(req.line)) begin
      rsp.status = CacheErrEcc;
      return rsp;
    end
    rsp.status = CacheOk;
    if (addr >= HeapBase) begin
      for (int g = 0; g < 4; g++) begin
        int unsigned entry;
        entry = int'((addr - HeapBase) / 16) + g;
        if (header.exists(entry)) rsp.data[128*g+:128] = header[entry];
      end
    end else begin
      for (int w = 0; w < 16; w++) begin
        int unsigned lbn;
        lbn = int'((addr - DirBase) / 4) + w;
        if (dir.exists(lbn)) rsp.data[32*w+:32] = dir[lbn];
      end
    end
    return rsp;
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    thb_lookup_rsp_t rsp;
  } bg_pending_t;
  bg_pending_t bg_q[$];
  bit [15:0] bg_busy = '0;

  // What each LPN of the LB in hand was answered, in the check pass and in
  // the rewrite pass
  thb_lookup_rsp_t answered[longint unsigned];
  thb_lookup_rsp_t answered_check[longint unsigned];

  function automatic bit fully_mapped(int unsigned lbn);
    for (int pos = 0; pos < LusPerLb; pos++) begin
      longint unsigned lpn;
      lpn = (longint'(lbn) << 10) | longint'(pos);
      if (!map_status.exists(lpn) || map_status[lpn] != RspOk) return 0;
    end
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Flash model
  // ---------------------------------------------------------------------------
  typedef struct {
    longint due;
    thb_flash_cpl_t cpl;
  } flash_pending_t;
  flash_pending_t flash_q[$];
  bit [NumTags-1:0] tag_busy = '0;
  int reads_lb = 0;
  int uncorrectable_reads = 0;
  int uncorrectable_events = 0;

  // ---------------------------------------------------------------------------
  // LB bookkeeping
  // ---------------------------------------------------------------------------
  bit lb_active = 0;
  int unsigned lb_lbn = 0;
  bit lb_allowed = 0;
  bit check_active = 0;
  int unsigned check_lbn = 0;
  bit check_expect_pass = 0;
  bit check_cut = 0;  // gc_needed_i rose during the check pass, which ends it
  bit arm_cut = 0;  // gc_needed_i was high while the LB waited to start
  int checks_cut = 0;
  int lbs_given_up = 0;
  longint check_first_cycle = -1;
  longint check_last_cycle = -1;
  int lbs_rejected = 0;
  int fences_in_check = 0;
  int unsigned scrubbed_lbns[$];
  int unsigned rejected_lbns[$];
  thb_reloc_lu_t handed[$];
  int dropped_events = 0;
  int lb_done_events = 0;
  int lbs_checked = 0;
  int lus_handed = 0;
  int lus_dropped = 0;
  int lbs_with_lus = 0;
  int fence_flushes = 0;  // LUs handed with lb_last by a fence before the end of their LB
  bit flushed[$];  // per LU handed: lb_last set during a fence on its source PB
  longint first_req_cycle = -1;
  longint last_lu_cycle = 0;
  bit fence_tests = 0;
  int unsigned fenced_pbns[$];
  bit victim_erased[int unsigned];
  int fences = 0;

  // Scan bookkeeping
  bit scan_active = 0;
  bit scan_expect_found = 0;
  int unsigned scan_expect_lbn = 0;
  int scan_expect_reads = 0;
  int scan_expect_errs = 0;
  int scan_reads_start = 0;
  int scan_errs_start = 0;
  int scans = 0;
  int candidates = 0;

  // The update engine's commit of a rewrite: a new header at a new entry,
  // stamped now, keeping the page-mapped count. A lag of n tokens holds it back.
  // The count is kept so that only the marks keep the LB from the next scan.
  int commit_lag_max = 0;
  int unsigned lag_lbns[$];
  int lag_left[$];

  function automatic void commit_lb(int unsigned lbn);
    int unsigned count;
    count = 1024;
    if (dir.exists(lbn) && header.exists(dir[lbn])) count = header[dir[lbn]].pm_count;
    place_header(lbn, lbn, count, int'(timestamp));
  endfunction

  function automatic void commit_due();
    for (int i = lag_lbns.size() - 1; i >= 0; i--) begin
      if (lag_left[i] == 0) begin
        commit_lb(lag_lbns[i]);
        lag_lbns.delete(i);
        lag_left.delete(i);
      end else begin
        lag_left[i]--;
      end
    end
  endfunction

  function automatic bit pbn_fenced(longint unsigned pua);
    foreach (fenced_pbns[i]) begin
      if (pua[39:10] == fenced_pbns[i]) return 1;
    end
    return 0;
  endfunction

  // Everything the LB should have handed, from what the bench answered
  function automatic void check_lb();
    thb_reloc_lu_t expect_lus[$];
    int missing;
    int next;
    int reads_expected;
    longint unsigned last_pua;
    bit last_valid;

    reads_expected = 0;
    last_valid = 0;
    last_pua = 0;
    for (int pos = 0; pos < LusPerLb; pos++) begin
      longint unsigned lpn;
      thb_lookup_rsp_t rsp;
      thb_oob_t oob;
      lpn = (longint'(lb_lbn) << 10) | longint'(pos);
      if (!answered.exists(lpn)) begin
        fail($sformatf("LPN %h of LB %0d was never looked up", lpn, lb_lbn));
        continue;
      end
      rsp = answered[lpn];
      if (rsp.status != RspOk) continue;
      if (!(last_valid && last_pua == rsp.pua)) reads_expected++;
      last_valid = 1;
      last_pua   = rsp.pua;
      if (pu_status[rsp.pua] != FlashOk) continue;
      oob = oob_of[rsp.pua];
      if (rsp.slot >= oob.count || oob.slots[rsp.slot].lpn != lpn) continue;
      expect_lus.push_back('{lb_last: 1'b0, lpn: lpn,
                           size: CompSizeW'(slot_size[rsp.pua*8+rsp.slot]), src_pua: rsp.pua,
                           src_slot: rsp.slot, scrub_dir: '0});
    end

    // Handed LUs are the expected ones in order, some left out only by a fence
    next = 0;
    missing = 0;
    foreach (handed[i]) begin
      thb_reloc_lu_t got;
      got = handed[i];
      got.lb_last = 1'b0;
      while (next < expect_lus.size() && expect_lus[next].lpn < got.lpn) begin
        if (!pbn_fenced(expect_lus[next].src_pua)) begin
          fail($sformatf("LPN %h left out outside any fence", expect_lus[next].lpn));
        end
        missing++;
        next++;
      end
      if (next >= expect_lus.size() || expect_lus[next] != got) begin
        fail($sformatf(
             "handed LU %p not expected (next expected %p)",
             got,
             (next < expect_lus.size()) ? expect_lus[next] : '0
             ));
      end else begin
        next++;
      end
      // Before the end, lb_last only comes from a fence on the LU's own PB
      if (handed[i].lb_last && i != handed.size() - 1 && !flushed[i]) begin
        fail($sformatf("lb_last on LU %0d of %0d outside a fence", i, handed.size()));
      end
      if (flushed[i]) fence_flushes++;
    end
    for (; next < expect_lus.size(); next++) begin
      if (!pbn_fenced(expect_lus[next].src_pua)) begin
        fail($sformatf("LPN %h left out outside any fence", expect_lus[next].lpn));
      end
      missing++;
    end
    // The next LB must start a new PU, whatever the fence dropped
    if (handed.size() != 0 && !handed[$].lb_last) begin
      fail($sformatf("last LU %h of LB %0d handed without lb_last", handed[$].lpn, lb_lbn));
    end
    if (!fence_tests && reads_lb != reads_expected) begin
      fail($sformatf("%0d OOB reads for LB %0d, expected %0d", reads_lb, lb_lbn, reads_expected));
    end
    if (missing != dropped_events) begin
      fail($sformatf("%0d LUs left out but %0d drop events", missing, dropped_events));
    end
    if (lb_done_events != (handed.size() != 0)) begin
      fail($sformatf("%0d scrub_lb_done events for %0d LUs", lb_done_events, handed.size()));
    end
    lus_handed += handed.size();
    lus_dropped += missing;
    lbs_checked++;
    scrubbed_lbns.push_back(lb_lbn);
    if (handed.size() != 0) begin
      lbs_with_lus++;
      ref_mark(lb_lbn);
      // A lag below 0 leaves the commit to the test
      if (commit_lag_max >= 0) begin
        lag_lbns.push_back(lb_lbn);
        lag_left.push_back(between(0, commit_lag_max));
        if (commit_lag_max == 0) commit_due();
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Models, sampled on the rising edge, driven after it
  // ---------------------------------------------------------------------------
  logic   bg_req_valid_prev = 0;
  logic   bg_req_taken_prev = 0;
  logic   cmd_valid_prev = 0;
  logic   cmd_taken_prev = 0;
  logic   arm_prev = 0;
  logic   busy_prev = 0;
  logic   gc_needed_prev = 0;
  logic   online_prev = 0;
  longint fence_since = -1;
  longint ack_cycle = -1;
  longint clk_en_cycles = 0;
  longint counted_cycles = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      cache_q.delete();
      bg_q.delete();
      flash_q.delete();
      bg_busy  = '0;
      tag_busy = '0;
      cache_rsp_valid <= 1'b0;
      bg_rsp_valid <= 1'b0;
      flash_cpl_valid <= 1'b0;
      cache_req_ready <= 1'b0;
      bg_req_ready <= 1'b0;
      flash_cmd_ready <= 1'b0;
      lu_ready <= 1'b0;
      if (lu_valid || bg_req_valid || cache_req_valid || flash_cmd_valid || fence_ack) begin
        fail("output valid during reset");
      end
      arm_prev  <= 1'b0;
      busy_prev <= 1'b0;
      scan_active  = 0;
      check_active = 0;
    end else begin
      counted_cycles++;
      if (clk_en) clk_en_cycles++;

      // Cache: one request at a time is all the scan needs, but the model takes more
      if (cache_req_valid && cache_req_ready) begin
        thb_cache_rsp_t rsp;
        if (cache_req.op != CacheRead) fail("scan sent a cache operation other than a read");
        rsp = cache_answer(cache_req);
        cache_q.push_back('{due: cycle + between(cache_lat_min, cache_lat_max), rsp: rsp});
        cache_reads++;
      end
      cache_rsp_valid <= 1'b0;
      foreach (cache_q[i]) begin
        if (cache_q[i].due <= cycle) begin
          cache_rsp <= cache_q[i].rsp;
          cache_rsp_valid <= 1'b1;
          cache_q.delete(i);
          break;
        end
      end
      cache_req_ready <= chance(cache_ready_pct);
      if (events.mem_err) mem_err_events++;

      // Flash: OOB reads with the bench's records
      if (flash_cmd_valid && flash_cmd_ready) begin
        thb_flash_cpl_t  cpl;
        longint unsigned pua;
        pua = flash_cmd.pua;
        if (flash_cmd.op != FlashReadOob) fail("flash command other than FlashReadOob");
        if (check_active) fail("OOB read during the check pass");
        if (flash_cmd.id[7:6] != FlashClientScrub) fail("flash command of another client");
        if (tag_busy[flash_cmd.id[5:0]])
          fail($sformatf("local tag %0d reused while outstanding", flash_cmd.id[5:0]));
        tag_busy[flash_cmd.id[5:0]] = 1'b1;
        if (!oob_of.exists(pua)) fail($sformatf("read of PU %h never programmed", pua));
        if (victim_erased.exists(pua[39:10]))
          fail($sformatf("read of PU %h in an erased victim", pua));
        cpl = '0;
        cpl.id = flash_cmd.id;
        cpl.status = pu_status.exists(pua) ? pu_status[pua] : FlashErased;
        // A failed read still carries the record, which the engine must ignore
        cpl.oob = oob_of[pua];
        if (cpl.status == FlashUncorrectable) uncorrectable_reads++;
        flash_q.push_back('{due: cycle + between(oob_lat_min, oob_lat_max), cpl: cpl});
        reads_lb++;
      end
      if (flash_cmd_valid && !(cmd_valid_prev && !cmd_taken_prev) && fence_since >= 0 &&
          cycle >= fence_since + 3) begin
        fail("new OOB read during the fence");
      end
      cmd_valid_prev  <= flash_cmd_valid;
      cmd_taken_prev  <= flash_cmd_valid && flash_cmd_ready;
      flash_cmd_ready <= chance(cmd_ready_pct);

      flash_cpl_valid <= 1'b0;
      if (flash_q.size() != 0 && !chance(cpl_gap_pct)) begin
        int due[$];
        due.delete();
        foreach (flash_q[i]) if (flash_q[i].due <= cycle) due.push_back(i);
        if (due.size() != 0) begin
          int pick;
          if (!flash_cpl_ready) fail("flash_cpl_ready_o low with a completion due");
          pick = due[$urandom_range(due.size()-1)];
          flash_cpl <= flash_q[pick].cpl;
          flash_cpl_valid <= 1'b1;
          tag_busy[flash_q[pick].cpl.id[5:0]] = 1'b0;
          flash_q.delete(pick);
        end
      end
      if (events.read_uncorrectable) uncorrectable_events++;

      // Packer
      if (lu_valid && lu_ready) begin
        if (!lb_active) fail("LU handed outside an LB");
        if (!lb_allowed) fail("LU handed for an LB started without room");
        if (victim_erased.exists(lu.src_pua[39:10])) begin
          fail($sformatf("LU %h of the fenced PB %h handed after the ack", lu.lpn, lu.src_pua[39:10]
               ));
        end
        if (handed.size() != 0 && handed[$].lb_last && !flushed[$]) begin
          fail("LU handed after lb_last");
        end
        flushed.push_back(lu.lb_last && fence_req && lu.src_pua[39:10] == fence_pbn);
        // GC closes the scrub batch after the ack, so nothing may follow it
        if (fence_req && ack_cycle >= 0 && cycle > ack_cycle) begin
          fail($sformatf("LU %h handed after the fence was acknowledged", lu.lpn));
        end
        handed.push_back(lu);
        last_lu_cycle = cycle;
      end
      // The packer stalls now and then for a few hundred cycles
      if (chance(lu_stall_pct)) lu_stall_until = cycle + between(100, 600);
      lu_ready <= (cycle >= lu_stall_until) && chance(lu_ready_pct);
      if (events.scrub_dropped) dropped_events++;
      if (events.scrub_lb_done) lb_done_events++;

      // Scan: starts with busy, ends when busy falls or the check pass sends
      // its first lookup
      if (busy && !busy_prev) begin
        if (gc_needed_prev) fail("scan started while gc_needed_i was high");
        if (!online_prev) fail("scan started while the block was offline");
        scan_active = 1;
        scans++;
        ref_scan(scan_expect_found, scan_expect_lbn, scan_expect_reads, scan_expect_errs);
        scan_reads_start = cache_reads;
        scan_errs_start  = mem_err_events;
      end
      if (scan_active && (!busy || bg_req_valid || arm)) begin
        scan_active = 0;
        if (arm) fail("arm_o rose before the check pass");
        if (busy != scan_expect_found) begin
          fail($sformatf(
               "scan found %0d, expected %0d (LB %0d)", busy, scan_expect_found, scan_expect_lbn));
        end
        if (cache_reads - scan_reads_start != scan_expect_reads) begin
          fail($sformatf(
               "scan made %0d cache reads, expected %0d",
               cache_reads - scan_reads_start,
               scan_expect_reads
               ));
        end
        if (mem_err_events - scan_errs_start != scan_expect_errs) begin
          fail($sformatf(
               "scan met %0d cache errors, expected %0d",
               mem_err_events - scan_errs_start,
               scan_expect_errs
               ));
        end
        if (busy) begin
          check_active = 1;
          check_cut = 0;
          check_lbn = scan_expect_lbn;
          check_expect_pass = fully_mapped(scan_expect_lbn);
          answered_check.delete();
          check_first_cycle = -1;
          candidates++;
        end
      end

      // Check pass: ends with arm for a fully mapped LB, or with busy falling.
      // A GC shortage during the pass ends it whatever the answers.
      if (check_active && (gc_needed || gc_needed_prev)) check_cut = 1;
      if (check_active && !busy) begin
        check_active = 0;
        if (bg_busy != '0) fail("check pass ended with lookups in flight");
        if (check_cut) begin
          checks_cut++;
        end else begin
          lbs_rejected++;
          rejected_lbns.push_back(check_lbn);
          if (check_expect_pass) fail($sformatf("fully mapped LB %0d rejected", check_lbn));
          begin
            bit seen;
            seen = 0;
            foreach (answered_check[lpn]) if (answered_check[lpn].status != RspOk) seen = 1;
            if (!seen) fail($sformatf("LB %0d rejected with every lookup mapped", check_lbn));
          end
        end
      end
      busy_prev <= busy;
      gc_needed_prev <= gc_needed;
      online_prev <= cfg.enable;

      // Room and pending; an LB may start only after a cycle with room
      if (chance(room_toggle_pct)) room <= !room;
      if (chance(room_toggle_pct)) pending <= !pending;
      if (arm && !arm_prev) begin
        lb_active = 1;
        lb_allowed = 0;
        lb_lbn = check_lbn;
        if (!check_active) fail("arm_o rose without a check pass");
        if (!check_expect_pass) fail($sformatf("LB %0d armed with an unmapped LU", check_lbn));
        if (answered_check.size() != LusPerLb) begin
          fail($sformatf("LB %0d armed after %0d check lookups", check_lbn, answered_check.size()));
        end
        if (bg_busy != '0) fail("LB armed with check lookups in flight");
        if (check_cut) fail($sformatf("LB %0d armed after GC wanted the pool", check_lbn));
        check_active = 0;
        arm_cut = 0;
        check_last_cycle = cycle;
        handed.delete();
        flushed.delete();
        answered.delete();
        dropped_events = 0;
        lb_done_events = 0;
        reads_lb = 0;
        first_req_cycle = -1;
      end
      if (arm && room && !pending && !gc_needed && cfg.enable && !fence_req) lb_allowed = 1;
      if (arm && !lb_allowed && (gc_needed || gc_needed_prev || !cfg.enable || !online_prev))
        arm_cut = 1;
      // An LB that never started is given up once GC wants the pool or the
      // block goes offline
      if (!arm && arm_prev) begin
        lb_active = 0;
        if (answered.size() == 0 && handed.size() == 0 && first_req_cycle < 0) begin
          if (!arm_cut) fail($sformatf("LB %0d given up online with no GC shortage", lb_lbn));
          lbs_given_up++;
        end else begin
          check_lb();
        end
      end
      arm_prev <= arm;

      // Lookups: answer decided when the request is taken, returned in any order
      if (bg_req_valid && bg_req_ready) begin
        thb_lookup_rsp_t rsp;
        longint unsigned lpn;
        lpn = bg_req.lpn;
        if (bg_req.id < 8 || bg_req.id > 15) fail($sformatf("background id %0d", bg_req.id));
        if (bg_busy[bg_req.id[3:0]])
          fail($sformatf("background id %0d reused while busy", bg_req.id));
        bg_busy[bg_req.id[3:0]] = 1'b1;
        if (check_active) begin
          if (lpn[39:10] != check_lbn)
            fail($sformatf("check lookup of LPN %h outside LB %0d", lpn, check_lbn));
          if (answered_check.exists(lpn))
            fail($sformatf("LPN %h looked up twice in the check pass", lpn));
        end else begin
          if (!lb_active || lpn[39:10] != lb_lbn)
            fail($sformatf("lookup of LPN %h outside the LB", lpn));
          if (answered.exists(lpn)) fail($sformatf("LPN %h looked up twice", lpn));
          if (!lb_allowed) fail("lookup of an LB started without room");
        end
        rsp = '0;
        rsp.cls = LookupBg;
        rsp.id = bg_req.id;
        rsp.status = map_status.exists(lpn) ? map_status[lpn] : RspUnmapped;
        if (!check_active && rsp.status == RspOk && chance(p_rewrite_err)) rsp.status = RspErrMem;
        if (rsp.status == RspOk) begin
          rsp.pua  = map_pua[lpn];
          rsp.slot = SlotW'(map_slot[lpn]);
        end
        bg_q.push_back('{due: cycle + between(bg_lat_min, bg_lat_max), rsp: rsp});
        if (check_active) begin
          answered_check[lpn] = rsp;
          if (check_first_cycle < 0) check_first_cycle = cycle;
        end else begin
          answered[lpn] = rsp;
          if (first_req_cycle < 0) first_req_cycle = cycle;
        end
      end
      if (bg_req_valid && !(bg_req_valid_prev && !bg_req_taken_prev) && fence_since >= 0 &&
          cycle >= fence_since + 3) begin
        fail("new lookup during the fence");
      end
      bg_req_valid_prev <= bg_req_valid;
      bg_req_taken_prev <= bg_req_valid && bg_req_ready;
      bg_req_ready <= chance(bg_ready_pct);

      bg_rsp_valid <= 1'b0;
      if (bg_q.size() != 0) begin
        int pick;
        int due  [$];
        due.delete();
        foreach (bg_q[i]) if (bg_q[i].due <= cycle) due.push_back(i);
        if (due.size() != 0) begin
          if (!bg_rsp_ready) fail("bg_rsp_ready_o low with an answer due");
          pick = due[$urandom_range(due.size()-1)];
          bg_rsp <= bg_q[pick].rsp;
          bg_rsp_valid <= 1'b1;
          bg_busy[bg_q[pick].rsp.id[3:0]] = 1'b0;
          bg_q.delete(pick);
        end
      end


      // Fence acknowledgement: nothing of the engine's in flight
      if (fence_ack && fence_req && ack_cycle < 0 && cycle >= fence_since + 1) begin
        ack_cycle = cycle;
        if (bg_busy != '0) fail("fence acknowledged with lookups in flight");
        if (tag_busy != '0) fail("fence acknowledged with OOB reads in flight");
        victim_erased[fence_pbn] = 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic do_reset();
    ref_unmark();
    rst_ni <= 1'b0;
    wait_cycles(4);
    rst_ni <= 1'b1;
    wait_cycles(2);
  endtask

  task automatic pulse_token();
    commit_due();
    token <= 1'b1;
    @(posedge clk_i);
    token <= 1'b0;
  endtask

  task automatic wait_idle(int limit);
    int n;
    n = 0;
    @(posedge clk_i);
    while ((busy || scan_active || check_active || lb_active) && n < limit) begin
      @(posedge clk_i);
      n++;
    end
    if (n >= limit) fail("engine did not go idle");
  endtask

  task automatic wait_arm(int limit);
    int n;
    n = 0;
    while (!arm && busy && n < limit) begin
      @(posedge clk_i);
      n++;
    end
  endtask

  // One token and the scan and LB that follow
  task automatic token_round(int limit);
    pulse_token();
    wait_cycles(3);
    wait_idle(limit);
  endtask

  // LBs 0 to count-1 with a mix of entries, one candidate every few LBs
  task automatic build_lbs(int count, int candidate_pct);
    for (int lbn = 0; lbn < count; lbn++) begin
      int kind;
      kind = chance(candidate_pct) ? 0 : between(1, 5);
      case (kind)
        0: place_header(lbn, lbn, between(int'(cfg.scrub_count), 1024), int'(timestamp) - 50000);
        1: begin
        end  // no descriptor
        2: place_header(lbn, lbn + 1, 900, int'(timestamp) - 50000);  // recycled block
        3: place_header(lbn, lbn, 900, int'(timestamp) - 10);  // too young
        4: place_header(lbn, lbn, (cfg.scrub_count > 0) ? int'(cfg.scrub_count) - 1 : 0, 0);
        default: place_header(lbn, lbn, 0, 0);  // no page-mapped LU at all
      endcase
      fill_lb(lbn);
    end
  endtask

  // Raises the fence on a PB of the LB in hand, and moves its LUs away as GC would
  task automatic fence_once();
    int unsigned pbn;
    longint unsigned lpns[$];
    int hold;
    // Mostly a PB of the LUs answered last, which are the ones held in the
    // engine; otherwise any PB the LB maps to
    thb_lookup_rsp_t seen[longint unsigned];
    int unsigned lbn;
    pbn = 0;
    if (check_active) begin
      seen = answered_check;
      lbn  = check_lbn;
      fences_in_check++;
    end else begin
      seen = answered;
      lbn  = lb_lbn;
    end
    if (seen.size() != 0 && chance(80)) begin
      longint unsigned newest;
      longint unsigned recent [$];
      void'(seen.last(newest));
      foreach (seen[lpn]) begin
        if (seen[lpn].status == RspOk && lpn + 80 > newest) recent.push_back(lpn);
      end
      if (recent.size() != 0) pbn = seen[recent[$urandom_range(recent.size()-1)]].pua[39:10];
    end
    if (pbn == 0) begin
      foreach (map_pua[lpn]) begin
        if (lpn[39:10] == lbn && map_status[lpn] == RspOk && (pbn == 0 || chance(5))) begin
          pbn = map_pua[lpn][39:10];
        end
      end
    end
    if (pbn == 0) return;
    fence_pbn <= pbn;
    fence_req <= 1'b1;
    fence_since = cycle + 1;
    ack_cycle   = -1;
    fenced_pbns.push_back(pbn);
    fences++;
    foreach (map_pua[lpn]) begin
      if (map_status[lpn] == RspOk && map_pua[lpn][39:10] == pbn) lpns.push_back(lpn);
    end
    // GC's copies go to a fresh PB, never the victim
    next_pbn++;
    next_unit = 0;
    foreach (lpns[i]) begin
      int unsigned sizes[$];
      longint unsigned one[$];
      longint unsigned pua;
      one   = {lpns[i]};
      sizes = {slot_size[map_pua[lpns[i]]*8+map_slot[lpns[i]]]};
      pua   = program_pu(one, sizes, FlashOk);
      map_lu(lpns[i], pua, 0);
    end
    @(posedge clk_i);
    while (ack_cycle < 0) @(posedge clk_i);
    hold = between(1, 200);
    wait_cycles(hold);
    fence_req <= 1'b0;
    fence_since = -1;
    @(posedge clk_i);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic setup(int lbs);
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.lb_count = LbnW'(lbs);
    cfg.dir_base = AddrW'(DirBase);
    cfg.heap_base = AddrW'(HeapBase);
    cfg.scrub_scan = 10'd16;
    cfg.scrub_age = 28'd1000;
    cfg.scrub_count = 11'd100;
    timestamp = 28'd100000;
  endtask

  task automatic run_rounds(int rounds, int limit);
    for (int i = 0; i < rounds; i++) begin
      token_round(limit);
    end
  endtask

  task automatic test_basic();
    setup(4);
    p_unmapped = 5;
    place_header(0, 0, 500, 0);
    place_header(1, 1, 1024, 0);
    place_header(2, 2, 500, 0);
    for (int lbn = 0; lbn < 4; lbn++) fill_lb(lbn);
    do_reset();
    run_rounds(4, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1, 2});

    // Once older than the age, the rewritten LBs are candidates again
    timestamp += cfg.scrub_age;
    run_rounds(3, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1, 2, 0, 1, 2});
  endtask

  // Rewrites the test commits itself, late, early, never and across the wrap
  task automatic test_rewrite();
    int unsigned young;
    setup(4);
    cfg.scrub_scan = 10'd4;
    young = int'(timestamp) - 10;
    place_header(0, 0, 1024, 0);
    place_header(1, 1, 1024, 0);
    place_header(2, 2, 1024, young);
    place_header(3, 3, 1024, young);
    for (int lbn = 0; lbn < 4; lbn++) fill_lb(lbn);
    do_reset();
    commit_lag_max = -1;
    run_rounds(2, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1});

    // Neither committed: both are passed over although old and page-mapped
    run_rounds(1, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1});
    if (marks_passed != 2) fail($sformatf("%0d LBs passed over, expected 2", marks_passed));

    // LB 0 committed at its end stamp drops its mark, and is young now. LB 1
    // shows a group from before its end and stays marked.
    place_header(0, 0, 1024, int'(timestamp));
    place_header(1, 1, 1024, int'(timestamp) - 1);
    run_rounds(1, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1});
    if (marks_passed != 3 || marks_landed != 1) begin
      fail($sformatf("%0d passed over and %0d marks dropped, expected 3 and 1", marks_passed, marks_landed));
    end

    // Two more rewrites push LB 1's mark out, and it is picked again like a
    // failed rewrite
    timestamp += cfg.scrub_age;
    run_rounds(4, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1, 2, 3, 0, 1});

    // Across the timestamp wrap. LB 2 is rewritten at the end of the range and
    // its header is first dated before the end stamp, then after the wrap.
    timestamp = 28'hfff_fffe;
    run_rounds(1, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1, 2, 3, 0, 1, 2});
    place_header(2, 2, 1024, 28'hfff_fffd);
    place_header(3, 3, 1024, 28'hfff_fffe);
    place_header(0, 0, 1024, 28'hfff_fffe);
    run_rounds(1, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1, 2, 3, 0, 1, 2});
    place_header(2, 2, 1024, 1);
    place_header(3, 3, 1024, 5);
    place_header(0, 0, 1024, 5);
    cfg.scrub_age = 28'd4;
    timestamp = 28'd5;
    run_rounds(1, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{0, 1, 2, 3, 0, 1, 2, 2});
    if (marks_landed != 2) fail($sformatf("%0d marks dropped, expected 2", marks_landed));
  endtask

  task automatic test_scan();
    setup(200);
    p_full_lb  = 50;
    p_unmapped = 50;
    per_pu_max = 8;
    build_lbs(200, 15);
    for (int i = 0; i < 6; i++) begin
      dir_err_line[dir_line(between(0, 199))] = 1;
      hdr_err_line[hdr_line(dir.exists(i*30)?dir[i*30] : 1)] = 1;
    end
    do_reset();
    for (int i = 0; i < 40; i++) begin
      cfg.scrub_scan = ScrubScanW'(i % 7 == 0 ? 0 : between(1, 40));
      if (i == 20) cfg.scrub_count = 11'd0;
      // A smaller LB count puts the cursor past the end
      if (i == 30) cfg.lb_count = LbnW'(40);
      token_round(100000);
    end
    if (candidates == 0) fail("no candidate found");
    if (mem_err_events == 0) fail("no cache error met");
  endtask

  task automatic test_random();
    setup(64);
    p_full_lb = 60;
    p_unmapped = 1;
    p_lookup_err = 1;
    p_rewrite_err = 2;
    p_stale = 3;
    p_foreign = 10;
    p_uncorrectable = 3;
    p_erased = 2;
    p_bad_count = 30;
    cache_ready_pct = 60;
    cache_lat_min = 6;
    cache_lat_max = 100;
    bg_ready_pct = 60;
    bg_lat_min = 2;
    bg_lat_max = 60;
    cmd_ready_pct = 50;
    oob_lat_min = 5;
    oob_lat_max = 300;
    cpl_gap_pct = 30;
    lu_ready_pct = 40;
    room_toggle_pct = 2;
    commit_lag_max = 2;
    build_lbs(64, 40);
    do_reset();
    cfg.scrub_scan = 10'd8;
    run_rounds(30, 400000);
    if (lbs_checked == 0) fail("no LB scrubbed");
    if (lbs_rejected == 0) fail("no LB rejected by the check pass");
    if (uncorrectable_reads == 0) fail("no uncorrectable read met");
  endtask

  task automatic test_fence();
    setup(32);
    fence_tests = 1;
    p_full_lb = 70;
    p_unmapped = 1;
    per_pu_min = 1;
    per_pu_max = 4;
    bg_lat_min = 5;
    bg_lat_max = 40;
    oob_lat_min = 10;
    oob_lat_max = 200;
    lu_ready_pct = 50;
    lu_stall_pct = 1;
    pb_units = 4;
    build_lbs(32, 50);
    do_reset();
    cfg.scrub_scan = 10'd32;
    for (int round = 0; round < 12; round++) begin
      pulse_token();
      wait_cycles(3);
      while (busy || lb_active) begin
        if ((lb_active || check_active) && chance(2)) fence_once();
        else @(posedge clk_i);
      end
      wait_cycles(2);
    end
    if (fences == 0) fail("no fence raised");
    if (fences_in_check == 0) fail("no fence raised during a check pass");
    if (lus_dropped == 0) fail("no LU dropped by a fence");
  endtask

  // The fence takes the rest of the LB while the hand-off lags behind the
  // lookups, so the LU in the hold register is the last one that can be handed
  task automatic test_fence_tail();
    setup(4);
    fence_tests = 1;
    per_pu_min = 4;
    per_pu_max = 4;
    pb_units = 64;
    bg_lat_min = 2;
    bg_lat_max = 6;
    oob_lat_min = 20;
    oob_lat_max = 40;
    lu_ready_pct = 10;
    for (int lbn = 0; lbn < 4; lbn++) begin
      // Every LB starts on a fresh PB, so its last 256 LUs fill one PB
      next_pbn++;
      next_unit = 0;
      place_header(lbn, lbn, 1024, 0);
      fill_lb(lbn);
    end
    do_reset();
    for (int round = 0; round < 4; round++) begin
      bit fenced;
      int unsigned victim;
      fenced = 0;
      pulse_token();
      wait_cycles(3);
      while (busy || lb_active) begin
        if (!fenced && lb_active && answered.size() == LusPerLb &&
            handed.size() >= 770 + 50 * round) begin
          longint unsigned last;
          last = (longint'(lb_lbn) << 10) | 1023;
          victim = answered[last].pua[39:10];
          fence_pbn <= victim;
          fence_req <= 1'b1;
          fence_since = cycle + 1;
          ack_cycle = -1;
          fenced_pbns.push_back(victim);
          fences++;
          fenced = 1;
          @(posedge clk_i);
          while (ack_cycle < 0) @(posedge clk_i);
          wait_cycles(20);
          fence_req <= 1'b0;
          fence_since = -1;
        end
        @(posedge clk_i);
      end
      if (!fenced) fail($sformatf("round %0d ended before its fence", round));
      wait_cycles(2);
    end
    if (lbs_with_lus != 4) fail($sformatf("%0d LBs handed LUs, expected 4", lbs_with_lus));
    if (fence_flushes != 4) fail($sformatf("%0d LBs ended by a fence flush, expected 4", fence_flushes));
  endtask

  // Fences only during the check pass, which pauses and then passes
  task automatic test_fence_check();
    int rounds;
    setup(8);
    per_pu_min = 1;
    per_pu_max = 4;
    bg_lat_min = 5;
    bg_lat_max = 40;
    pb_units   = 4;
    build_lbs(8, 100);
    do_reset();
    rounds = 0;
    while (lbs_checked < 8 && rounds < 12) begin
      pulse_token();
      wait_cycles(3);
      while (busy || check_active || lb_active) begin
        if (check_active && chance(1)) fence_once();
        else @(posedge clk_i);
      end
      wait_cycles(2);
      rounds++;
    end
    if (lbs_checked != 8) fail($sformatf("%0d of 8 fully mapped LBs scrubbed", lbs_checked));
    if (fences_in_check < 4) fail($sformatf("only %0d fences in a check pass", fences_in_check));
    if (lbs_rejected != 0) fail("a fence made the check pass reject an LB");
    if (lus_dropped != 0) fail("LUs dropped by a fence that ended before the rewrite");
    if (lus_handed != 8 * LusPerLb) fail("fenced LBs did not hand every LU");
  endtask

  // Compares the LBs scrubbed and rejected with the lists given
  function automatic void expect_lbns(string what, int unsigned got[$], int unsigned want[$]);
    if (got != want) fail($sformatf("LBs %s: %p, expected %p", what, got, want));
  endfunction

  // Candidates half unmapped, every other LU unmapped, and fully mapped
  task automatic test_partial();
    setup(4);
    for (int lbn = 0; lbn < 4; lbn++) begin
      place_header(lbn, lbn, 1024, 0);
      fill_lb(lbn);
    end
    for (int pos = 512; pos < LusPerLb; pos++) map_status.delete(longint'(pos));
    for (int pos = 1; pos < LusPerLb; pos += 2) map_status.delete((longint'(2) << 10) | pos);
    do_reset();
    run_rounds(4, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{1, 3});
    expect_lbns("rejected", rejected_lbns, '{0, 2});
  endtask

  // One bad LU at the last position, or at the first, ends the LB
  task automatic test_last_unmapped();
    setup(5);
    for (int lbn = 0; lbn < 5; lbn++) begin
      place_header(lbn, lbn, 1024, 0);
      fill_lb(lbn);
    end
    map_status.delete(longint'(1023));
    map_status[(longint'(2)<<10)|1023] = RspErrMem;
    map_status.delete(longint'(3) << 10);
    do_reset();
    run_rounds(5, 50000);
    expect_lbns("scrubbed", scrubbed_lbns, '{1, 4});
    expect_lbns("rejected", rejected_lbns, '{0, 2, 3});
  endtask

  task automatic test_room();
    setup(8);
    build_lbs(8, 100);
    room <= 1'b0;
    pending <= 1'b1;
    do_reset();
    pulse_token();
    wait_cycles(5000);
    if (!arm) fail("arm_o low with an LB wanted");
    if (first_req_cycle >= 0) fail("LB started without room");
    room <= 1'b1;
    wait_cycles(2000);
    if (first_req_cycle >= 0) fail("LB started while pending");
    pending <= 1'b0;
    wait_idle(100000);
    room_toggle_pct = 5;
    run_rounds(6, 200000);
    if (lbs_checked < 3) fail("too few LBs scrubbed");
  endtask

  task automatic test_gc_needed();
    int scans_before;
    int check_count;
    setup(16);
    build_lbs(16, 100);
    do_reset();
    gc_needed <= 1'b1;
    for (int i = 0; i < 5; i++) begin
      pulse_token();
      wait_cycles(500);
    end
    if (scans != 0) fail("scan ran while gc_needed_i was high");
    gc_needed <= 1'b0;
    wait_cycles(3);
    wait_idle(100000);
    wait_cycles(100);
    if (scans != 1) fail($sformatf("%0d scans for the tokens held, expected 1", scans));

    // Many tokens during one LB leave one pending
    scans_before = scans;
    pulse_token();
    wait_cycles(20);
    for (int i = 0; i < 10; i++) pulse_token();
    wait_idle(100000);
    wait_cycles(20);
    wait_idle(100000);
    if (scans != scans_before + 2) fail($sformatf("%0d scans, expected 2", scans - scans_before));

    // gc_needed ends a check pass, and the engine goes idle with no arm
    room <= 1'b0;
    pulse_token();
    wait_cycles(100);
    if (!check_active) fail("no check pass running 100 cycles after the token");
    check_count = checks_cut;
    gc_needed <= 1'b1;
    wait_cycles(1000);
    if (busy || arm) fail("engine still busy 1,000 cycles after gc_needed_i cut its check pass");
    if (checks_cut != check_count + 1) fail("the check pass was not ended by gc_needed_i");
    gc_needed <= 1'b0;
    wait_idle(100000);

    // A checked LB waiting for room is given up when gc_needed rises
    check_count = lbs_given_up;
    room <= 1'b0;
    room_toggle_pct = 0;
    pulse_token();
    wait_cycles(10);
    wait_arm(200000);
    if (!arm) fail("no LB armed while it waits for room");
    gc_needed <= 1'b1;
    wait_cycles(20);
    if (arm || busy) fail("armed LB kept 20 cycles after gc_needed_i rose");
    if (lbs_given_up != check_count + 1) fail("the waiting LB was not given up");
    gc_needed <= 1'b0;
    room <= 1'b1;

    // The LB is found again when the cursor comes round, and scrubbed
    check_count = lbs_checked;
    for (int i = 0; i < 20 && lbs_checked == check_count; i++) begin
      pulse_token();
      wait_cycles(3);
      wait_idle(200000);
    end
    if (lbs_checked == check_count) fail("no LB scrubbed after the one given up");
  endtask

  // Tokens are dropped while the block is offline, also one kept from before,
  // and an LB waiting for room is given up when it goes offline
  task automatic test_offline();
    int count;
    setup(16);
    build_lbs(16, 100);
    do_reset();
    cfg.enable <= 1'b0;
    for (int i = 0; i < 5; i++) begin
      pulse_token();
      wait_cycles(500);
    end
    if (scans != 0 || busy) fail("scan ran while the block was offline");
    cfg.enable <= 1'b1;
    wait_cycles(500);
    if (scans != 0 || busy) fail("a token from while the block was offline was kept");

    // A token held behind gc_needed_i
    gc_needed <= 1'b1;
    pulse_token();
    wait_cycles(50);
    cfg.enable <= 1'b0;
    wait_cycles(5);
    gc_needed <= 1'b0;
    wait_cycles(500);
    cfg.enable <= 1'b1;
    wait_cycles(500);
    if (scans != 0 || busy) fail("a token held when the block went offline started a scan");

    // An LB waiting for room
    count = lbs_given_up;
    room <= 1'b0;
    room_toggle_pct = 0;
    pulse_token();
    wait_cycles(10);
    wait_arm(200000);
    if (!arm) fail("no LB armed while it waits for room");
    cfg.enable <= 1'b0;
    wait_cycles(20);
    if (arm || busy) fail("armed LB kept 20 cycles after the block went offline");
    if (lbs_given_up != count + 1) fail("the waiting LB was not given up");
    room <= 1'b1;
    wait_cycles(2000);
    if (busy || arm) fail("engine busy while offline with room");

    // Online again, the next tokens scrub
    cfg.enable <= 1'b1;
    count = lbs_checked;
    for (int i = 0; i < 20 && lbs_checked == count; i++) begin
      pulse_token();
      wait_cycles(3);
      wait_idle(200000);
    end
    if (lbs_checked == count) fail("no LB scrubbed once the block was online again");
  endtask

  task automatic test_reset();
    setup(16);
    bg_ready_pct = 70;
    lu_ready_pct = 60;
    oob_lat_min  = 20;
    oob_lat_max  = 120;
    build_lbs(16, 100);
    do_reset();
    for (int round = 0; round < 6; round++) begin
      int stop_after;
      pulse_token();
      wait_cycles(3);
      stop_after = between(1, 900);
      while (!(lb_active && handed.size() >= stop_after) && (busy || lb_active || cycle < 10)) begin
        @(posedge clk_i);
      end
      if (lb_active) begin
        // Reset in the middle of the LB: the models forget everything in flight
        rst_ni <= 1'b0;
        wait_cycles(3);
        lb_active = 0;
        scan_active = 0;
        check_active = 0;
        ref_cursor = 0;
        ref_unmark();
        fence_since = -1;
        rst_ni <= 1'b1;
        wait_cycles(3);
        if (busy || arm) fail("engine busy after reset");
      end
      token_round(200000);
    end
    if (lbs_checked == 0) fail("no LB finished after a reset");
  endtask

  task automatic test_wrap();
    setup(5);
    timestamp = 28'd200;
    cfg.scrub_age = 28'd300;
    // Stamped before the counter wrapped: 456 ticks old, a candidate
    place_header(0, 0, 500, 28'hfff_ff00);
    // 50 ticks old
    place_header(1, 1, 500, 150);
    // 264 ticks old across the wrap, still too young
    place_header(2, 2, 500, 28'hfff_ffc0);
    // Exactly 299 and 300 ticks old
    place_header(3, 3, 500, 28'hfff_ff9d);
    place_header(4, 4, 500, 28'hfff_ff9c);
    for (int lbn = 0; lbn < 5; lbn++) fill_lb(lbn);
    do_reset();
    run_rounds(2, 50000);
    if (lbs_checked != 2)
      fail($sformatf("%0d LBs scrubbed across the wrap, expected 2", lbs_checked));
  endtask

  task automatic test_perf(int lookup_latency_min, int lookup_latency_max, int read_latency_min,
                           int read_latency_max);
    longint span;
    bg_lat_min = lookup_latency_min;
    bg_lat_max = lookup_latency_max;
    setup(1);
    p_unmapped  = 0;
    per_pu_min  = 4;
    per_pu_max  = 4;
    oob_lat_min = read_latency_min;
    oob_lat_max = read_latency_max;
    place_header(0, 0, 1024, 0);
    fill_lb(0);
    do_reset();
    token_round(500000);
    span = last_lu_cycle - first_req_cycle + 1;
    $display("perf: check pass of %0d lookups in %0d cycles", LusPerLb,
             check_last_cycle - check_first_cycle + 1);
    $display(
        "perf: %0d LUs in %0d cycles from the first lookup, %0.3f LUs per cycle (lookups %0d-%0d cycles, OOB reads %0d-%0d cycles)",
        lus_handed, span, real'(lus_handed) / real'(span), bg_lat_min, bg_lat_max, oob_lat_min,
        oob_lat_max);
    if (lus_handed != 1024) fail("perf LB did not hand every LU");
  endtask

  task automatic test_idle_power();
    real low;
    setup(64);
    build_lbs(64, 0);
    do_reset();
    cfg.scrub_scan = 10'd4;
    counted_cycles = 0;
    clk_en_cycles  = 0;
    for (int i = 0; i < 40; i++) begin
      pulse_token();
      wait_cycles(2000);
      wait_idle(100000);
    end
    low = 1.0 - real'(clk_en_cycles) / real'(counted_cycles);
    $display("idle_power: enable low on %0.1f%% of %0d cycles, %0d scans", 100.0 * low,
             counted_cycles, scans);
    if (low < 0.9) fail("clock enable high on more than 10% of cycles");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    case (test)
      "basic": test_basic();
      "rewrite": test_rewrite();
      "scan": test_scan();
      "random": test_random();
      "fence": test_fence();
      "fence_check": test_fence_check();
      "fence_tail": test_fence_tail();
      "partial": test_partial();
      "last_unmapped": test_last_unmapped();
      "room": test_room();
      "gc_needed": test_gc_needed();
      "offline": test_offline();
      "reset": test_reset();
      "wrap": test_wrap();
      "perf": test_perf(10, 20, 30, 30);
      "perf_fast": test_perf(4, 4, 30, 30);
      "slow_flash": test_perf(10, 20, 2000, 4000);
      "idle_power": test_idle_power();
      default: fail({"unknown test ", test});
    endcase
    wait_cycles(10);
    if (mem_err_events != 0 && test != "scan" && test != "random") fail("unexpected mem_err");
    if (uncorrectable_events != uncorrectable_reads) begin
      fail($sformatf(
           "%0d read_uncorrectable events for %0d uncorrectable reads",
           uncorrectable_events,
           uncorrectable_reads
           ));
    end
    $display(
        "%s: %0d scans, %0d LBs rejected, %0d LBs checked (%0d with LUs), %0d LUs handed, %0d dropped, %0d fences, %0d cycles",
        test, scans, lbs_rejected, lbs_checked, lbs_with_lus, lus_handed, lus_dropped, fences,
        cycle);
    if (fence_flushes != 0) $display("%s: %0d held LUs handed with lb_last by a fence", test, fence_flushes);
    if (errors == 0) $display("PASS %s", test);
    else $display("FAIL %s: %0d errors", test, errors);
    $finish;
  end

  initial begin
    wait (cycle >= MaxCycles);
    fail("timeout");
    $display("FAIL %s: timeout", test);
    $finish;
  end

endmodule
