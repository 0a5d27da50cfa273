// Context step pipeline
//
// A context that has all the lines of its current phase asks for a step. One
// context a cycle enters this four-stage pipeline, which does the arithmetic
// that moves the lookup on: the header checks and map layout, the ppa entry
// position after the sm rank, and the final PUA and slot. The last stage writes the whole context back with
// its next phase and the lines to read, or with its response.
module thb_lookup_step
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input thb_lookup_ctx_t [NumCtx-1:0] ctx_i,
    input logic            [NumCtx-1:0] ready_i,

    output logic [NumCtx-1:0] grant_o,

    output logic                       wb_valid_o,
    output logic            [CtxW-1:0] wb_ctx_o,
    output thb_lookup_ctx_t            wb_o,

    output logic busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned MapSizeW = 6;
  localparam int unsigned EntryBitW = RelBitW;
  localparam logic [SizeClassW-1:0] MaxSizeClass = SizeClassW'(9);
  localparam logic [SlotW:0] MaxSlot = (SlotW + 1)'(MaxLusPerPu - 1);
  localparam logic [CountW-1:0] MapEnd = CountW'(LusPerLb);
  // A ppa entry starting past this bit of a line runs into the next line
  localparam logic [LineBitW-1:0] EntryLastStart = LineBitW'(LineW - PpaEntryW);

  // Stored size of one map in words
  function automatic logic [MapSizeW-1:0] map_size(thb_map_hdr_t hdr, logic stored);
    if (!stored) begin
      return '0;
    end
    return (hdr.width == '0) ? MapSizeW'(MapWords) : MapSizeW'(hdr.len_words);
  endfunction

  function automatic logic byte_bad(thb_map_hdr_t hdr, logic stored);
    return stored && ((hdr.width == '0) != (hdr.len_words == '0));
  endfunction

  // Lines and bit range of a scan over [lo, hi]
  function automatic thb_lookup_scan_t scan_setup(thb_map_hdr_t hdr, logic [RelBitW-1:0] bit0,
                                                  logic [PosW-1:0] lo, logic [PosW-1:0] hi,
                                                  logic invert);
    thb_lookup_scan_t scan;
    logic [RelBitW-1:0] first_bit;
    logic [RelBitW-1:0] last_bit;
    scan           = '0;
    scan.active    = 1'b1;
    scan.rl        = (hdr.width != '0);
    scan.invert    = invert;
    scan.width     = hdr.width;
    scan.len_words = hdr.len_words;
    scan.bit0      = bit0;
    scan.lo        = lo;
    scan.hi        = hi;
    if (scan.rl) begin
      first_bit = bit0;
      last_bit  = bit0 + RelBitW'({hdr.len_words, 5'd0}) - 1'b1;
    end else begin
      first_bit = bit0 + RelBitW'(lo);
      last_bit  = bit0 + RelBitW'(hi);
    end
    scan.lo_bit = first_bit[LineBitW-1:0];
    scan.hi_bit = last_bit[LineBitW-1:0];
    scan.first_line = first_bit[RelBitW-1:LineBitW];
    scan.num_lines = LineIdxW'(last_bit[RelBitW-1:LineBitW] - first_bit[RelBitW-1:LineBitW]) + 1'b1;
    return scan;
  endfunction

  function automatic logic [NumSlots-1:0] line_mask(logic [SlotIdW-1:0] first_slot,
                                                    logic [LineIdxW-1:0] num_lines);
    logic [NumSlots-1:0] mask;
    mask = '0;
    for (int i = 0; i < MaxScanLines; i++) begin
      if (LineIdxW'(i) < num_lines) begin
        mask[int'(first_slot)+i] = 1'b1;
      end
    end
    return mask;
  endfunction

  // A run-length map that starts in the header line, or in the line after it
  // when that was read, takes its first line from the line buffer
  function automatic thb_lookup_scan_t keep_first(thb_lookup_scan_t scan, logic ext_read);
    thb_lookup_scan_t result;
    result = scan;
    if (scan.rl && ((scan.first_line == '0) || ((scan.first_line == RelLineW'(1)) && ext_read)))
    begin
      result.first_kept  = 1'b1;
      result.first_place = KeptLines;
      result.first_idx   = LineIdxW'(scan.first_line);
      result.lines_seen  = LineIdxW'(1);
    end
    return result;
  endfunction

  // A run-length cm1 that starts in the last line of a run-length sm takes
  // that line from the line buffer
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic thb_lookup_scan_t follow_sm(thb_lookup_scan_t scan, thb_lookup_scan_t sm);
    thb_lookup_scan_t result;
    logic [LineIdxW-1:0] sm_last;
    result  = scan;
    sm_last = sm.num_lines - 1'b1;
    if (scan.rl && !scan.first_kept && sm.active && sm.rl &&
        (scan.first_line == sm.first_line + RelLineW'(sm_last))) begin
      result.first_kept = 1'b1;
      result.lines_seen = LineIdxW'(1);
      if (sm.first_kept && (sm_last == '0)) begin
        result.first_place = sm.first_place;
        result.first_idx   = sm.first_idx;
      end else begin
        result.first_place = ScanB;
        result.first_idx   = sm_last;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lines a scan still has to read
  function automatic logic [NumSlots-1:0] scan_reads(
      logic [LineIdxW-1:0] num_lines, logic first_kept, logic [SlotIdW-1:0] first_slot);
    logic [NumSlots-1:0] mask;
    mask = line_mask(first_slot, num_lines);
    if (first_kept) begin
      mask[first_slot] = 1'b0;
    end
    return mask;
  endfunction

  // -------------------------------------------------------------------------
  // Stage 0: pick a context
  // -------------------------------------------------------------------------

  logic [NumCtx-1:0] step_req;
  logic [  CtxW-1:0] grant_idx;

  for (genvar c = 0; c < NumCtx; c++) begin : g_req
    assign step_req[c] = (ctx_i[c].state == CtxStepReq) || ready_i[c];
  end

  thb_rr_arb #(
      .N(NumCtx)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (step_req),
      .grant_o    (grant_o),
      .grant_idx_o(grant_idx),
      .advance_i  (|step_req)
  );

  logic [4:1]           stage_valid_q;
  logic [4:1][CtxW-1:0] stage_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_ctx_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[3:1], |step_req};
      stage_ctx_q   <= {stage_ctx_q[3:1], grant_idx};
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1
  // -------------------------------------------------------------------------

  // Each stage reads only the context fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  thb_lookup_ctx_t c1;
  thb_lookup_ctx_t c2;
  thb_lookup_ctx_t c3;
  thb_lookup_ctx_t c4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PosW-1:0] p1;

  assign c1 = ctx_i[stage_ctx_q[1]];
  assign p1 = c1.lpn[PosW-1:0];

  logic                hdr_bad;
  logic                any_map;
  logic                layout_bad;
  logic [WordOffW-1:0] base_word;
  logic [MapSizeW-1:0] size_am;
  logic [MapSizeW-1:0] size_cm0;
  logic [MapSizeW-1:0] size_sm;
  logic [  MapSizeW:0] pair_low;
  logic [  MapSizeW:0] pair_high;
  logic                am_bit;
  logic [  CountW-1:0] sm_rank;
  logic [    PosW-1:0] sm_last;
  logic                sm_found;
  logic                block_part;
  logic [  CountW-1:0] block_count;
  logic                block_found;
  logic [    PosW-1:0] block_last;
  logic [    PosW-1:0] block_offset;
  logic [    PosW-1:0] block_slot;
  logic [  CountW-1:0] offset_sum;
  logic [    PosW-1:0] run_offset;
  logic [  CountW-1:0] run_pus;
  logic                scan_bad;
  logic [    PosW-1:0] cm1_last;

  always_comb begin
    // Header checks and map sizes
    any_map = c1.flag_am || c1.flag_cm || c1.flag_sm;
    hdr_bad = (c1.lbn != c1.lpn[LpnW-1:PosW]) || (c1.size_class > MaxSizeClass) ||
        (c1.flag_sm && !c1.flag_am) || ((c1.num_ppa != '0) && !c1.flag_am);
    layout_bad = byte_bad(c1.map_hdr.am, c1.flag_am) || byte_bad(c1.map_hdr.cm0, c1.flag_cm) ||
        byte_bad(c1.map_hdr.sm, c1.flag_sm) || byte_bad(c1.map_hdr.cm1, c1.flag_cm && c1.flag_am);
    base_word = WordOffW'(4) + (c1.flag_bp1 ? WordOffW'(2) : '0) + WordOffW'(any_map);
    size_am = map_size(c1.map_hdr.am, c1.flag_am);
    size_cm0 = map_size(c1.map_hdr.cm0, c1.flag_cm);
    size_sm = map_size(c1.map_hdr.sm, c1.flag_sm);
    pair_low = (MapSizeW + 1)'(size_am) + (MapSizeW + 1)'(size_cm0);
    pair_high = (MapSizeW + 1)'(size_sm) +
        (MapSizeW + 1)'(map_size(c1.map_hdr.cm1, c1.flag_cm && c1.flag_am));

    // Phase A results
    if (c1.flag_sm) begin
      am_bit   = c1.scan[ScanA].found;
      sm_rank  = c1.scan[ScanB].count;
      sm_last  = c1.scan[ScanB].last;
      sm_found = c1.scan[ScanB].found;
    end else begin
      am_bit   = !(c1.scan[ScanA].found && (c1.scan[ScanA].last == p1));
      sm_rank  = c1.scan[ScanA].count;
      sm_last  = c1.scan[ScanA].last;
      sm_found = c1.scan[ScanA].found;
    end

    // Block part, answered in the Map A step itself when cm0 is not stored
    block_part = !c1.flag_am || ((c1.phase == PhMapA) ? am_bit : c1.am_bit);
    if (c1.flag_cm) begin
      block_count = c1.scan[ScanC].count;
      block_found = c1.scan[ScanC].found;
      block_last  = c1.scan[ScanC].last;
    end else begin
      block_count = CountW'(p1) + 1'b1;
      block_found = 1'b1;
      block_last  = p1;
    end
    block_offset = PosW'(block_count - 1'b1);
    block_slot = p1 - block_last;
    offset_sum = CountW'(c1.bp0[PosW-1:0]) + CountW'(block_offset);

    // Run-length faults of the scans the translation uses. Map A reads sm and
    // cm0 before am[p] is known, so each counts only on its own side.
    scan_bad = c1.scan[ScanA].active && c1.scan[ScanA].err;
    if (c1.scan[ScanB].active && c1.scan[ScanB].err && !am_bit) begin
      scan_bad = 1'b1;
    end
    if (c1.scan[ScanC].active && c1.scan[ScanC].err && ((c1.phase != PhMapA) || am_bit)) begin
      scan_bad = 1'b1;
    end

    // Page-mapped run
    run_offset = p1 - c1.pbase;
    if (!c1.flag_cm) begin
      run_pus  = CountW'(run_offset);
      cm1_last = p1;
    end else begin
      run_pus  = (c1.pbase < p1) ? c1.scan[ScanA].count : '0;
      cm1_last = c1.scan[ScanA].last;
    end
  end

  // Stage 1 registers
  logic                s2_hdr_bad_q;
  logic                s2_layout_bad_q;
  logic [WordOffW-1:0] s2_base_word_q;
  logic [MapSizeW-1:0] s2_size_am_q;
  logic [MapSizeW-1:0] s2_size_sm_q;
  logic [  MapSizeW:0] s2_pair_low_q;
  logic [  MapSizeW:0] s2_pair_high_q;
  logic                s2_am_bit_q;
  logic [  CountW-1:0] s2_sm_rank_q;
  logic [    PosW-1:0] s2_sm_last_q;
  logic                s2_sm_found_q;
  logic                s2_block_part_q;
  logic                s2_block_found_q;
  logic [    PosW-1:0] s2_block_offset_q;
  logic [    PosW-1:0] s2_block_slot_q;
  logic [  CountW-1:0] s2_offset_sum_q;
  logic [    PosW-1:0] s2_run_offset_q;
  logic [  CountW-1:0] s2_run_pus_q;
  logic                s2_scan_bad_q;
  logic [    PosW-1:0] s2_cm1_last_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[1]) begin
      s2_hdr_bad_q      <= hdr_bad;
      s2_layout_bad_q   <= layout_bad;
      s2_base_word_q    <= base_word;
      s2_size_am_q      <= size_am;
      s2_size_sm_q      <= size_sm;
      s2_pair_low_q     <= pair_low;
      s2_pair_high_q    <= pair_high;
      s2_am_bit_q       <= am_bit;
      s2_sm_rank_q      <= sm_rank;
      s2_sm_last_q      <= sm_last;
      s2_sm_found_q     <= sm_found;
      s2_block_part_q   <= block_part;
      s2_block_found_q  <= block_found;
      s2_block_offset_q <= block_offset;
      s2_block_slot_q   <= block_slot;
      s2_offset_sum_q   <= offset_sum;
      s2_run_offset_q   <= run_offset;
      s2_run_pus_q      <= run_pus;
      s2_scan_bad_q     <= scan_bad;
      s2_cm1_last_q     <= cm1_last;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 2
  // -------------------------------------------------------------------------

  logic [PosW-1:0] p2;

  assign c2 = ctx_i[stage_ctx_q[2]];
  assign p2 = c2.lpn[PosW-1:0];

  logic            [ WordOffW-1:0] am_word;
  logic            [ WordOffW-1:0] cm0_word;
  logic            [ WordOffW-1:0] sm_word;
  logic            [ WordOffW-1:0] cm1_word;
  logic            [ WordOffW-1:0] ppa_word;
  logic            [   CountW-1:0] rank_minus_one;
  logic            [EntryBitW-1:0] entry_bits;
  logic                            page_bad;
  logic                            block_wrap;
  logic            [     PuaW-1:0] pointer;
  logic            [     PuaW-1:0] increment;
  logic            [    SlotW-1:0] final_slot;
  logic            [       PosW:0] run_slot;
  thb_rsp_status_e                 final_status;

  always_comb begin
    // Map word offsets
    am_word = s2_base_word_q;
    cm0_word = s2_base_word_q + WordOffW'(s2_size_am_q);
    sm_word = s2_base_word_q + WordOffW'(s2_pair_low_q);
    cm1_word = s2_base_word_q + WordOffW'(s2_pair_low_q) + WordOffW'(s2_size_sm_q);
    ppa_word = s2_base_word_q + WordOffW'(s2_pair_low_q) + WordOffW'(s2_pair_high_q);

    // ppa entry r - 1 starts at bit 43 * (r - 1) of the array
    rank_minus_one = s2_sm_rank_q - 1'b1;
    entry_bits = (EntryBitW'(rank_minus_one) << 5) + (EntryBitW'(rank_minus_one) << 3) +
        ((EntryBitW'(rank_minus_one) << 1) + EntryBitW'(rank_minus_one));
    page_bad = !s2_sm_found_q || (s2_sm_rank_q > c2.num_ppa);

    // Final PUA operands and checks
    pointer = PuaNull;
    increment = '0;
    final_slot = '0;
    final_status = RspOk;
    block_wrap = s2_offset_sum_q >= MapEnd;
    run_slot = '0;
    if (s2_block_part_q) begin
      pointer    = block_wrap ? c2.bp1 : c2.bp0;
      increment  = block_wrap ? PuaW'(s2_offset_sum_q[PosW-1:0]) : PuaW'(s2_block_offset_q);
      final_slot = SlotW'(s2_block_slot_q);
      if (!s2_block_found_q || (block_wrap && !c2.flag_bp1) || (pointer == PuaNull) ||
          (s2_block_slot_q > PosW'(MaxSlot))) begin
        final_status = RspErrDesc;
      end
    end else begin
      pointer   = c2.ppa.entry.pua;
      increment = PuaW'(s2_run_pus_q);
      if (s2_run_pus_q == '0) begin
        run_slot = (PosW + 1)'(c2.ppa.entry.slot) + (PosW + 1)'(s2_run_offset_q);
      end else begin
        run_slot = (PosW + 1)'(p2 - s2_cm1_last_q);
      end
      final_slot = SlotW'(run_slot);
      if (pointer == PuaNull) begin
        final_status = RspUnmapped;
      end else if (run_slot > (PosW + 1)'(MaxSlot)) begin
        final_status = RspErrDesc;
      end
    end
  end

  // Stage 2 registers
  logic            [ WordOffW-1:0] s3_am_word_q;
  logic            [ WordOffW-1:0] s3_cm0_word_q;
  logic            [ WordOffW-1:0] s3_sm_word_q;
  logic            [ WordOffW-1:0] s3_cm1_word_q;
  logic            [ WordOffW-1:0] s3_ppa_word_q;
  logic            [EntryBitW-1:0] s3_entry_bits_q;
  logic                            s3_page_bad_q;
  logic            [     PuaW-1:0] s3_pointer_q;
  logic            [     PuaW-1:0] s3_increment_q;
  logic            [    SlotW-1:0] s3_final_slot_q;
  thb_rsp_status_e                 s3_final_status_q;

  // Stage 1 results still needed later
  logic                            s3_hdr_bad_q;
  logic                            s3_layout_bad_q;
  logic                            s3_am_bit_q;
  logic            [     PosW-1:0] s3_sm_last_q;
  logic                            s3_scan_bad_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[2]) begin
      s3_am_word_q      <= am_word;
      s3_cm0_word_q     <= cm0_word;
      s3_sm_word_q      <= sm_word;
      s3_cm1_word_q     <= cm1_word;
      s3_ppa_word_q     <= ppa_word;
      s3_entry_bits_q   <= entry_bits;
      s3_page_bad_q     <= page_bad;
      s3_pointer_q      <= pointer;
      s3_increment_q    <= increment;
      s3_final_slot_q   <= final_slot;
      s3_final_status_q <= final_status;
      s3_hdr_bad_q      <= s2_hdr_bad_q;
      s3_layout_bad_q   <= s2_layout_bad_q;
      s3_am_bit_q       <= s2_am_bit_q;
      s3_sm_last_q      <= s2_sm_last_q;
      s3_scan_bad_q     <= s2_scan_bad_q;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 3
  // -------------------------------------------------------------------------

  logic [RelBitW-1:0] header_bit;

  assign c3         = ctx_i[stage_ctx_q[3]];
  assign header_bit = RelBitW'({c3.addr[LineOffW-1:GranuleOffW], 7'd0});

  function automatic logic [RelBitW-1:0] word_bit(logic [RelBitW-1:0] header,
                                                  logic [WordOffW-1:0] word);
    return header + RelBitW'({word, 5'd0});
  endfunction

  logic [PuaW-1:0] final_pua;

  assign final_pua = s3_pointer_q + s3_increment_q;

  // Stage 3 registers
  logic            [RelBitW-1:0] s4_am_bit0_q;
  logic            [RelBitW-1:0] s4_cm0_bit0_q;
  logic            [RelBitW-1:0] s4_sm_bit0_q;
  logic            [RelBitW-1:0] s4_cm1_bit0_q;
  logic            [RelBitW-1:0] s4_ppa_bit0_q;
  logic            [RelBitW-1:0] s4_entry_bit_q;
  logic                          s4_page_bad_q;
  logic            [   PuaW-1:0] s4_pua_q;
  logic            [  SlotW-1:0] s4_final_slot_q;
  thb_rsp_status_e               s4_final_status_q;
  logic                          s4_hdr_bad_q;
  logic                          s4_layout_bad_q;
  logic                          s4_am_bit_q;
  logic            [   PosW-1:0] s4_sm_last_q;
  logic                          s4_scan_bad_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[3]) begin
      s4_am_bit0_q      <= word_bit(header_bit, s3_am_word_q);
      s4_cm0_bit0_q     <= word_bit(header_bit, s3_cm0_word_q);
      s4_sm_bit0_q      <= word_bit(header_bit, s3_sm_word_q);
      s4_cm1_bit0_q     <= word_bit(header_bit, s3_cm1_word_q);
      s4_ppa_bit0_q     <= word_bit(header_bit, s3_ppa_word_q);
      s4_entry_bit_q    <= c3.ppa_bit0 + s3_entry_bits_q;
      s4_page_bad_q     <= s3_page_bad_q;
      s4_pua_q          <= final_pua;
      s4_final_slot_q   <= s3_final_slot_q;
      s4_final_status_q <= s3_final_status_q;
      s4_hdr_bad_q      <= s3_hdr_bad_q;
      s4_layout_bad_q   <= s3_layout_bad_q;
      s4_am_bit_q       <= s3_am_bit_q;
      s4_sm_last_q      <= s3_sm_last_q;
      s4_scan_bad_q     <= s3_scan_bad_q;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: next phase or response
  // -------------------------------------------------------------------------

  thb_lookup_ctx_t            next;
  logic            [PosW-1:0] p4;

  assign c4 = ctx_i[stage_ctx_q[4]];
  assign p4 = c4.lpn[PosW-1:0];

  function automatic thb_lookup_ctx_t reply(thb_lookup_ctx_t ctx, thb_rsp_status_e status,
                                            logic [PuaW-1:0] pua, logic [SlotW-1:0] slot);
    thb_lookup_ctx_t result;
    result         = ctx;
    result.state   = CtxReply;
    result.phase   = PhFinal;
    result.pending = '0;
    result.spec    = '0;
    result.status  = status;
    result.pua     = (status == RspOk) ? pua : PuaNull;
    result.slot    = (status == RspOk) ? slot : '0;
    return result;
  endfunction

  function automatic thb_lookup_ctx_t advance(thb_lookup_ctx_t ctx, thb_lookup_phase_e phase,
                                              logic [NumSlots-1:0] pending);
    thb_lookup_ctx_t result;
    result         = ctx;
    result.phase   = phase;
    result.pending = pending;
    result.spec    = '0;
    result.state   = CtxWait;
    return result;
  endfunction

  always_comb begin
    thb_lookup_scan_t scan_a;
    thb_lookup_scan_t scan_b;
    thb_lookup_scan_t scan_c;
    logic [PosW-1:0] run_start;
    logic [NumSlots-1:0] reads;
    logic [NumSlots-1:0] spec;

    next      = c4;
    spec      = '0;
    scan_a    = '0;
    scan_b    = '0;
    scan_c    = '0;
    run_start = s4_sm_last_q;
    reads     = '0;

    if (c4.err_mem) begin
      next = reply(c4, RspErrMem, '0, '0);
    end else if (s4_scan_bad_q) begin
      next = reply(c4, RspErrDesc, '0, '0);
    end else begin
      case (c4.phase)
        PhHdr: begin
          if (s4_hdr_bad_q) begin
            next = reply(c4, RspErrDesc, '0, '0);
          end else if (s4_layout_bad_q) begin
            next = reply(c4, RspErrDesc, '0, '0);
          end else begin
            next.cm1_bit0 = s4_cm1_bit0_q;
            next.ppa_bit0 = s4_ppa_bit0_q;
            if (c4.flag_cm) begin
              scan_c =
                  keep_first(scan_setup(c4.map_hdr.cm0, s4_cm0_bit0_q, '0, p4, 1'b0), c4.ext_read);
              reads = scan_reads(scan_c.num_lines, scan_c.first_kept, SlotScanC);
            end
            if (c4.flag_am) begin
              if (c4.flag_sm) begin
                scan_a = scan_setup(c4.map_hdr.am, s4_am_bit0_q, p4, p4, 1'b0);
                scan_b =
                    keep_first(scan_setup(c4.map_hdr.sm, s4_sm_bit0_q, '0, p4, 1'b0), c4.ext_read);
                reads = reads | scan_reads(scan_b.num_lines, scan_b.first_kept, SlotScanB);
              end else begin
                scan_a = scan_setup(c4.map_hdr.am, s4_am_bit0_q, '0, p4, 1'b1);
              end
              scan_a = keep_first(scan_a, c4.ext_read);
              // sm and cm0 wait behind every other read until am[p] picks one
              spec = reads;
              reads = reads | scan_reads(scan_a.num_lines, scan_a.first_kept, SlotScanA);
              next = advance(next, PhMapA, reads);
              next.spec = spec;
            end else if (c4.flag_cm) begin
              next = advance(next, PhMapB, reads);
            end else begin
              next = reply(next, s4_final_status_q, s4_pua_q, s4_final_slot_q);
            end
            next.scan[ScanA] = scan_a;
            next.scan[ScanB] = scan_b;
            next.scan[ScanC] = scan_c;
          end
        end

        PhMapA: begin
          next.am_bit = s4_am_bit_q;
          next.pbase  = run_start;
          if (s4_am_bit_q) begin
            next = reply(next, s4_final_status_q, s4_pua_q, s4_final_slot_q);
          end else if (s4_page_bad_q) begin
            next = reply(c4, RspErrDesc, '0, '0);
          end else begin
            next.ppa = '0;
            next.ppa.active = 1'b1;
            next.ppa.first_line = s4_entry_bit_q[RelBitW-1:LineBitW];
            next.ppa.bit_off = s4_entry_bit_q[LineBitW-1:0];
            next.ppa.num_lines = (s4_entry_bit_q[LineBitW-1:0] > EntryLastStart) ? LineIdxW'(2) :
                LineIdxW'(1);
            // A run-length cm1 is decoded up to p even at a run start, where
            // d is 0, so that its faults are seen for every position of the run
            if (c4.flag_cm && (run_start < p4)) begin
              scan_a = scan_setup(c4.map_hdr.cm1, c4.cm1_bit0, run_start + 1'b1, p4, 1'b0);
            end else if (c4.flag_cm && (c4.map_hdr.cm1.width != '0)) begin
              scan_a = scan_setup(c4.map_hdr.cm1, c4.cm1_bit0, p4, p4, 1'b0);
            end
            scan_a = keep_first(scan_a, c4.ext_read);
            if (c4.flag_sm) begin
              scan_a = follow_sm(scan_a, c4.scan[ScanB]);
            end
            reads = line_mask(SlotPpa, next.ppa.num_lines);
            if (scan_a.active) begin
              reads = reads | scan_reads(scan_a.num_lines, scan_a.first_kept, SlotScanA);
            end
            next = advance(next, PhMapB, reads);
            next.scan[ScanA] = scan_a;
            next.scan[ScanB] = scan_b;
            next.scan[ScanC] = scan_c;
          end
        end

        default: begin
          next = reply(c4, s4_final_status_q, s4_pua_q, s4_final_slot_q);
        end
      endcase
    end
  end

  assign wb_valid_o = stage_valid_q[4];
  assign wb_ctx_o   = stage_ctx_q[4];
  assign wb_o       = next;
  assign busy_o     = |stage_valid_q;

  // Assertions
  `THB_ASSERT(step_context_steps, stage_valid_q[1] |-> c1.state == CtxStep)
  `THB_ASSERT(step_nothing_outstanding, stage_valid_q[4] |-> c4.outstanding == '0)
  `THB_ASSERT(step_one_context_once,
              stage_valid_q[2] && stage_valid_q[1] |-> stage_ctx_q[2] != stage_ctx_q[1])

endmodule
