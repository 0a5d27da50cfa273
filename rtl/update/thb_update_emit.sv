// New descriptor writer
//
// A field generator produces the descriptor one field per cycle: the header,
// bp1 with the map-header word, 512 bits of a plain map, up to four run-length
// entries, an entry of the operation list, or up to sixteen old ppa entries
// from two RAM rows. A bit packer appends each field at the current bit of a
// four-line window and hands one completed line a cycle to the cache port.
module thb_update_emit
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            start_i,
    input logic              [        1:0] granule_i,
    input thb_desc_hdr_t                   hdr_i,
    input logic              [   PuaW-1:0] bp1_i,
    input thb_map_hdr_word_t               map_hdr_i,
    input logic              [NumMaps-1:0] map_stored_i,
    input logic              [   MapW-1:0] am_i,
    input logic              [   MapW-1:0] cm0_i,
    input logic              [   MapW-1:0] sm_i,
    input logic              [   MapW-1:0] cm1_i,
    input logic              [ OpsAddrW:0] ops_count_i,

    output logic                            ops_re_o,
    output logic             [OpsAddrW-1:0] ops_raddr_o,
    input  thb_upd_op_t                     ops_rdata_i,
    input  logic             [  CountW-1:0] ppa_avail_i,
    output logic                            ppa_re_o,
    output logic             [ PpaRowW-1:0] ppa_raddr_o,
    input  thb_upd_ppa_row_t                ppa_rdata_i,
    input  thb_upd_ppa_row_t                ppa_next_i,

    output logic                 line_valid_o,
    input  logic                 line_ready_i,
    output logic [DescLineW-1:0] line_idx_o,
    output logic [    LineW-1:0] line_data_o,
    output logic                 done_o,
    output logic                 moves_o
);

  `include "thb_assert.svh"

  typedef enum logic [3:0] {
    EmIdle   = 4'd0,
    EmHdr    = 4'd1,
    EmBp1    = 4'd2,
    EmMapHdr = 4'd3,
    EmMap    = 4'd4,
    EmMapPad = 4'd5,
    EmOp     = 4'd6,
    EmPad    = 4'd7,
    EmFlush  = 4'd8,
    EmDone   = 4'd9
  } emit_state_e;

  emit_state_e state_q;

  // -------------------------------------------------------------------------
  // Bit packer
  // -------------------------------------------------------------------------

  localparam int unsigned FieldW = 2 * PpaRowBits;
  localparam int unsigned AccLines = 4;
  localparam int unsigned PtrW = $clog2(AccLines * LineW + 1);
  localparam int unsigned RlLanes = 4;
  localparam int unsigned BlockW = 4;
  localparam int unsigned BlockLen = 1 << BlockW;

  logic fld_valid_q;
  logic [FieldW-1:0] fld_data_q;
  logic [9:0] fld_bits_q;
  logic [AccLines*LineW-1:0] acc_q;
  logic [PtrW-1:0] ptr_q;
  logic out_valid_q;
  logic [LineW-1:0] out_data_q;
  logic [DescLineW-1:0] out_idx_q;
  logic [DescLineW-1:0] next_idx_q;
  logic pack;
  logic drain;
  logic flush;

  logic [FieldW-1:0] fld_mask;

  // A full first line leaves whenever the output register is free, and a field
  // goes in whenever it fits, so the two can happen in the same cycle. With
  // three lines, pairs of ppa rows would fit only four cycles in five.
  assign drain = (ptr_q >= PtrW'(LineW)) && (!out_valid_q || line_ready_i);
  assign pack     = fld_valid_q &&
      ((PtrW + 1)'(ptr_q) + (PtrW + 1)'(fld_bits_q) <= (PtrW + 1)'(AccLines * LineW));
  assign fld_mask = ~({FieldW{1'b1}} << fld_bits_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q       <= '0;
      ptr_q       <= '0;
      out_valid_q <= 1'b0;
      out_data_q  <= '0;
      out_idx_q   <= '0;
      next_idx_q  <= '0;
    end else if (start_i) begin
      acc_q       <= '0;
      ptr_q       <= PtrW'({granule_i, 7'd0});
      out_valid_q <= 1'b0;
      next_idx_q  <= '0;
    end else begin
      if (out_valid_q && line_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (pack || drain) begin
        logic [AccLines*LineW-1:0] acc;
        logic [PtrW-1:0] ptr;
        acc = acc_q;
        ptr = ptr_q;
        if (pack) begin
          acc = acc | ((AccLines * LineW)'(fld_data_q & fld_mask) << ptr_q);
          ptr = ptr + PtrW'(fld_bits_q);
        end
        if (drain) begin
          out_valid_q <= 1'b1;
          out_data_q  <= acc[LineW-1:0];
          out_idx_q   <= next_idx_q;
          next_idx_q  <= next_idx_q + 1'b1;
          acc = {{LineW{1'b0}}, acc[AccLines*LineW-1:LineW]};
          ptr = ptr - PtrW'(LineW);
        end
        acc_q <= acc;
        ptr_q <= ptr;
      end else if (flush) begin
        out_valid_q <= 1'b1;
        out_data_q  <= acc_q[LineW-1:0];
        out_idx_q   <= next_idx_q;
        next_idx_q  <= next_idx_q + 1'b1;
        acc_q       <= '0;
        ptr_q       <= '0;
      end
    end
  end

  assign line_valid_o = out_valid_q;
  assign line_idx_o   = out_idx_q;
  assign line_data_o  = out_data_q;

  // -------------------------------------------------------------------------
  // Field generator
  // -------------------------------------------------------------------------

  logic gen;
  logic [FieldW-1:0] gen_data;
  logic [9:0] gen_bits;
  logic [1:0] map_q;
  logic [PlainChunkW-1:0] chunk_q;
  logic [PosW:0] rl_pos_q;
  logic [OpsAddrW:0] op_idx_q;
  logic [CountW-1:0] old_ptr_q;
  logic any_map;
  logic can_gen;

  assign can_gen = !fld_valid_q || pack;
  assign any_map = hdr_i.flag_am || hdr_i.flag_cm || hdr_i.flag_sm;

  // Current map and its width
  logic [MapW-1:0] map_sel;
  // Only the width of the current map is used here
  /* verilator lint_off UNUSEDSIGNAL */
  thb_map_hdr_t map_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    unique case (map_q)
      2'd0: begin
        map_sel = am_i;
        map_hdr = map_hdr_i.am;
      end
      2'd1: begin
        map_sel = cm0_i;
        map_hdr = map_hdr_i.cm0;
      end
      2'd2: begin
        map_sel = sm_i;
        map_hdr = map_hdr_i.sm;
      end
      default: begin
        map_sel = cm1_i;
        map_hdr = map_hdr_i.cm1;
      end
    endcase
  end

  // The current map is held in flops a cycle after map_q moves, to keep the
  // map select and the canonical-form step off the entry search.
  logic [MapW-1:0] map_bits_q;
  logic [1:0] map_held_q;
  logic map_held_valid_q;
  logic map_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_bits_q       <= '0;
      map_held_q       <= '0;
      map_held_valid_q <= 1'b0;
    end else begin
      map_bits_q       <= map_sel;
      map_held_q       <= map_q;
      map_held_valid_q <= !start_i;
    end
  end
  assign map_ready = map_held_valid_q && (map_held_q == map_q);

  // Run-length lanes
  //
  // We look at the aligned block of 16 positions that holds rl_pos. Up to four
  // entries that end inside the block go out in a cycle, and the run that
  // leaves the block ends the cycle at the first change past it. Everything
  // about the changes of the map is worked out per block from map_bits_q, so
  // rl_pos only selects: the changes of its block past its offset give every
  // lane's end at once, and the far change is a search over 64 block flags.
  localparam int unsigned Blocks = MapW / BlockLen;
  localparam int unsigned BlockSelW = PosW - BlockW;

  logic [MapW-1:0] changes;
  logic [Blocks-1:0] block_any;
  logic [Blocks-1:0][BlockW-1:0] block_first;
  logic [Blocks-1:0][BlockW-1:0] block_last;

  // A change at j means the map differs from position j - 1
  assign changes = map_bits_q ^ {map_bits_q[MapW-2:0], 1'b0};

  // Per block: any change, the first, and the last one past its first position
  always_comb begin
    for (int b = 0; b < Blocks; b++) begin
      logic [BlockLen-1:0] here;
      here           = changes[BlockLen*b+:BlockLen];
      block_any[b]   = |here;
      block_first[b] = '0;
      block_last[b]  = '0;
      for (int o = BlockLen - 1; o >= 0; o--) begin
        if (here[o]) block_first[b] = BlockW'(o);
      end
      for (int o = 1; o < BlockLen; o++) begin
        if (here[o]) block_last[b] = BlockW'(o);
      end
    end
  end

  logic [BlockSelW-1:0] block;
  logic [BlockW-1:0] offset;
  logic [PosW:0] base;
  logic [BlockLen-1:0] ahead;
  logic [BlockW-1:0] last;
  logic start_bit;
  logic [PosW:0] max_len;
  logic [3:0] entry_bits;
  logic multi;

  assign block      = rl_pos_q[PosW-1:BlockW];
  assign offset     = rl_pos_q[BlockW-1:0];
  assign base       = {1'b0, block, {BlockW{1'b0}}};
  assign ahead      = changes[BlockLen*block+:BlockLen] & ({BlockLen{1'b1}} << offset << 1);
  assign last       = block_last[block];
  assign start_bit  = map_bits_q[rl_pos_q[PosW-1:0]];
  assign max_len    = 11'd2 << map_hdr.width;
  assign entry_bits = 4'(map_hdr.width) + 4'd2;
  assign multi      = map_hdr.width >= MapWidthW'(BlockW - 1);

  // Changes ahead counted up to each offset, as a prefix of thermometer
  // codes: seen[j][k] is set when at least k + 1 of them lie at or below j
  logic [BlockLen-1:0][RlLanes-1:0] seen;
  logic [RlLanes-1:0] more;

  always_comb begin
    logic [BlockLen-1:0][RlLanes-1:0] level;
    logic [BlockLen-1:0][RlLanes-1:0] wider;
    for (int j = 0; j < BlockLen; j++) begin
      level[j] = RlLanes'(ahead[j]);
    end
    for (int d = 0; d < BlockW; d++) begin
      wider = level;
      for (int j = 1 << d; j < BlockLen; j++) begin
        for (int k = 0; k < RlLanes; k++) begin
          wider[j][k] = level[j][k] | level[j-(1<<d)][k];
          for (int i = 0; i < k; i++) begin
            wider[j][k] = wider[j][k] | level[j-(1<<d)][i] & level[j][k-1-i];
          end
        end
      end
      level = wider;
    end
    seen = level;
  end
  assign more = seen[BlockLen-1];

  // Offset of the (k + 1)-th change ahead
  logic [RlLanes-1:0][BlockW-1:0] step;

  always_comb begin
    for (int k = 0; k < RlLanes; k++) begin
      step[k] = '0;
      for (int j = 1; j < BlockLen; j++) begin
        logic [RlLanes:0] at_least;
        at_least = {seen[j-1], 1'b1};
        if (ahead[j] && at_least[k] && !at_least[k+1]) begin
          step[k] = step[k] | BlockW'(j);
        end
      end
    end
  end

  // First change past the block
  logic far_found;
  logic [PosW-1:0] far_index;
  logic [PosW:0] far_change;

  always_comb begin
    logic [Blocks-1:0] found;
    logic [Blocks-1:0][PosW-1:0] index;
    for (int b = 0; b < Blocks; b++) begin
      found[b] = block_any[b] && (BlockSelW'(b) > block);
      index[b] = {BlockSelW'(b), block_first[b]};
    end
    for (int d = 0; d < BlockSelW; d++) begin
      for (int b = 0; b < Blocks; b += 2 << d) begin
        if (!found[b]) begin
          found[b] = found[b+(1<<d)];
          index[b] = index[b+(1<<d)];
        end
      end
    end
    far_found = found[0];
    far_index = index[0];
  end
  assign far_change = far_found ? {1'b0, far_index} : 11'(MapW);

  // The run that leaves the block starts at the block's last change, or at
  // rl_pos when no change lies ahead
  logic [PosW:0] leave_start;
  logic [PosW:0] far_stop;
  logic far_cut;
  logic [PosW:0] far_less;
  logic [PosW:0] far_end;

  assign leave_start = {1'b0, block, more[0] ? last : offset};
  assign far_stop    = leave_start + max_len;
  assign far_cut     = far_change > far_stop;
  assign far_less    = far_cut ? max_len - 1'b1 : far_change + ~leave_start;
  assign far_end     = far_cut ? far_stop : far_change;

  logic [FieldW-1:0] rl_data;
  logic [7:0] rl_bits;
  logic [PosW:0] rl_next;
  logic rl_last;

  always_comb begin
    logic [RlLanes-1:0][BlockW-1:0] from;
    logic [RlLanes-1:0] live;
    logic [BlockW:0] near_len;
    logic [PosW:0] near_stop;
    logic near_cut;
    logic [PosW:0] len_less;
    logic [7:0] lane_off;
    from    = {step[RlLanes-2:0], offset};
    live    = {more[RlLanes-2:0] & {(RlLanes - 1) {multi}}, 1'b1};
    rl_data = '0;
    rl_bits = '0;
    rl_next = rl_pos_q;
    rl_last = 1'b0;
    for (int e = 0; e < RlLanes; e++) begin
      lane_off  = 8'(e) * 8'(entry_bits);
      near_len  = {1'b0, step[e]} - {1'b0, from[e]};
      near_stop = base + 11'(from[e]) + max_len;
      near_cut  = 11'(near_len) > max_len;
      if (!more[e]) begin
        len_less = far_less;
      end else if (near_cut) begin
        len_less = max_len - 1'b1;
      end else begin
        len_less = 11'(near_len) - 1'b1;
      end
      if (live[e]) begin
        rl_data = rl_data | (FieldW'({len_less, start_bit ^ e[0]}) << lane_off);
        rl_bits = lane_off + 8'(entry_bits);
        rl_next = !more[e] ? far_end : near_cut ? near_stop : base + 11'(step[e]);
        rl_last = !more[e] && !far_found && (far_stop >= 11'(MapW));
      end
    end
  end

  // Words are counted from the descriptor's first bit, which starts a word
  logic [4:0] word_fill;
  assign word_fill = ptr_q[4:0] + (fld_valid_q ? fld_bits_q[4:0] : 5'd0);

  logic more_ops;
  logic copy_more;
  logic [CountW-1:0] copy_left;
  logic [PpaSelW+1:0] copy_count;
  logic [CountW-1:0] copy_next;
  // Block form has no ppa, whatever the walk listed
  assign more_ops  = (op_idx_q < ops_count_i) && (hdr_i.num_ppa != '0);
  assign copy_more = old_ptr_q < ops_rdata_i.copy_to;

  // Old entries taken this cycle: up to the end of the second RAM row or of
  // the copy
  always_comb begin
    logic [PpaSelW+1:0] row_left;
    row_left   = (PpaSelW + 2)'(2 * PpaPerRow) - (PpaSelW + 2)'(old_ptr_q[PpaSelW-1:0]);
    copy_left  = ops_rdata_i.copy_to - old_ptr_q;
    copy_count = (copy_left < CountW'(row_left)) ? (PpaSelW + 2)'(copy_left) : row_left;
    copy_next  = old_ptr_q + CountW'(copy_count);
  end

  // The op in ops_rdata_i and the two RAM rows from old_ptr_q's row are both
  // read a cycle ahead, the first op with the header, so an op costs its copy
  // cycles and one more for its entry, in which the next op and its rows are
  // read. The old copy may still
  // be decoding, so rows are read only once the decoder has written both, and
  // rows_q says the rows read are old_ptr_q's.
  // Only the row of the entry is read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CountW-1:0] ppa_from;
  /* verilator lint_on UNUSEDSIGNAL */
  logic next_op;
  logic rows_here;
  logic rows_q;
  logic have_op_q;
  emit_state_e ops_state;
  emit_state_e ops_state_first;

  // After the maps, the first op if the walk listed any
  assign ops_state       = have_op_q ? EmOp : EmPad;
  assign ops_state_first = more_ops ? EmOp : EmPad;

  always_comb begin
    logic [CountW-1:0] rows_end;
    rows_end  = {ppa_from[CountW-1:PpaSelW] + 1'b1, PpaSelW'(0)} + CountW'(PpaPerRow);
    rows_here = (ppa_avail_i == '1) || (rows_end <= ppa_avail_i);
  end

  always_comb begin
    gen      = 1'b0;
    gen_data = '0;
    gen_bits = '0;
    ops_re_o = 1'b0;
    ppa_re_o = 1'b0;
    ppa_from = old_ptr_q;
    next_op  = 1'b0;
    flush    = 1'b0;
    unique case (state_q)
      EmHdr: begin
        gen      = 1'b1;
        gen_data = FieldW'(hdr_i);
        gen_bits = 10'(DescHdrW);
        ops_re_o = more_ops;
        ppa_re_o = more_ops && rows_here;
      end
      EmBp1: begin
        gen      = 1'b1;
        gen_data = FieldW'({map_hdr_i, 64'(bp1_i)});
        gen_bits = any_map ? 10'd96 : 10'd64;
      end
      EmMapHdr: begin
        gen      = 1'b1;
        gen_data = FieldW'(map_hdr_i);
        gen_bits = 10'd32;
      end
      EmMap: begin
        if (map_stored_i[map_q] && map_hdr.width == '0) begin
          gen      = 1'b1;
          gen_data = FieldW'(map_sel[PlainBits*chunk_q+:PlainBits]);
          gen_bits = 10'(PlainBits);
        end else if (map_stored_i[map_q] && map_ready) begin
          gen      = 1'b1;
          gen_data = rl_data;
          gen_bits = 10'(rl_bits);
        end
      end
      EmMapPad, EmPad: begin
        gen      = (word_fill != '0);
        gen_bits = 10'(6'd32 - 6'(word_fill));
      end
      EmOp: begin
        if (copy_more && !rows_q) begin
          ppa_re_o = rows_here;
        end else if (copy_more) begin
          gen      = 1'b1;
          gen_data = FieldW'({ppa_next_i, ppa_rdata_i} >> (PpaEntryW * old_ptr_q[PpaSelW-1:0]));
          gen_bits = 10'(copy_count) * 10'(PpaEntryW);
          ppa_re_o = can_gen && rows_here;
          ppa_from = copy_next;
        end else begin
          gen      = ops_rdata_i.has_entry;
          gen_data = FieldW'(ops_rdata_i.entry);
          gen_bits = 10'(PpaEntryW);
          next_op  = !ops_rdata_i.has_entry || can_gen;
          ops_re_o = next_op && more_ops;
          ppa_re_o = next_op && more_ops && rows_here;
          ppa_from = ops_rdata_i.skip_to;
        end
      end
      EmFlush:
      flush = !fld_valid_q && (ptr_q != '0) && (ptr_q < PtrW'(LineW)) &&
          (!out_valid_q || line_ready_i);
      default: ;
    endcase
  end
  assign ops_raddr_o = op_idx_q[OpsAddrW-1:0];
  assign ppa_raddr_o = ppa_from[PpaIdxW-1:PpaSelW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= EmIdle;
      fld_valid_q <= 1'b0;
      fld_data_q  <= '0;
      fld_bits_q  <= '0;
      map_q       <= '0;
      chunk_q     <= '0;
      rl_pos_q    <= '0;
      op_idx_q    <= '0;
      old_ptr_q   <= '0;
      rows_q      <= 1'b0;
      have_op_q   <= 1'b0;
    end else if (start_i) begin
      state_q     <= EmHdr;
      fld_valid_q <= 1'b0;
      map_q       <= '0;
      chunk_q     <= '0;
      rl_pos_q    <= '0;
      op_idx_q    <= '0;
      old_ptr_q   <= '0;
    end else begin
      if (pack) begin
        fld_valid_q <= 1'b0;
      end
      if (gen && can_gen) begin
        fld_valid_q <= 1'b1;
        fld_data_q  <= gen_data;
        fld_bits_q  <= gen_bits;
      end

      unique case (state_q)
        EmHdr: begin
          if (can_gen) begin
            rows_q    <= rows_here;
            have_op_q <= more_ops;
            if (more_ops) begin
              op_idx_q <= op_idx_q + 1'b1;
            end
            state_q <= hdr_i.flag_bp1 ? EmBp1 : (any_map ? EmMapHdr : ops_state_first);
          end
        end
        EmBp1: if (can_gen) state_q <= any_map ? EmMap : ops_state;
        EmMapHdr: if (can_gen) state_q <= EmMap;
        EmMap: begin
          if (!map_stored_i[map_q]) begin
            map_q   <= map_q + 1'b1;
            state_q <= (map_q == 2'd3) ? ops_state : EmMap;
          end else if (map_hdr.width == '0) begin
            if (can_gen) begin
              chunk_q <= chunk_q + 1'b1;
              if (chunk_q == PlainChunkW'(PlainChunks - 1)) begin
                map_q   <= map_q + 1'b1;
                state_q <= (map_q == 2'd3) ? ops_state : EmMap;
              end
            end
          end else if (can_gen && map_ready) begin
            rl_pos_q <= rl_next;
            if (rl_last) begin
              state_q <= EmMapPad;
            end
          end
        end
        EmMapPad: begin
          if (can_gen) begin
            rl_pos_q <= '0;
            map_q    <= map_q + 1'b1;
            state_q  <= (map_q == 2'd3) ? ops_state : EmMap;
          end
        end
        EmOp: begin
          if (copy_more && !rows_q) begin
            rows_q <= rows_here;
          end else if (copy_more) begin
            if (can_gen) begin
              old_ptr_q <= copy_next;
              rows_q    <= rows_here;
            end
          end else if (next_op) begin
            old_ptr_q <= ops_rdata_i.skip_to;
            rows_q    <= rows_here;
            if (more_ops) begin
              op_idx_q <= op_idx_q + 1'b1;
            end else begin
              state_q <= EmPad;
            end
          end
        end
        EmPad: if (can_gen) state_q <= EmFlush;
        EmFlush: begin
          if (!fld_valid_q && (ptr_q == '0 || flush)) begin
            state_q <= EmDone;
          end
        end
        default: ;
      endcase
    end
  end

  assign done_o = (state_q == EmDone) && !out_valid_q;

  // Fields still go into the window while a finished line waits for the cache
  // port. This covers the generator too, because it only needs the field
  // register free.
  assign moves_o = pack || !fld_valid_q &&
      ((state_q inside {EmHdr, EmBp1, EmMapHdr, EmMap, EmMapPad, EmOp, EmPad}) ||
       (state_q == EmFlush) && (ptr_q == '0));

  `THB_ASSERT(window_holds_field, pack |-> ptr_q + PtrW'(fld_bits_q) <= PtrW'(AccLines * LineW))
  `THB_ASSERT(window_bounded, ptr_q <= PtrW'(AccLines * LineW))

  // A group that fails on a late line of its old copy drops the line waiting
  // here, and the next group's start clears it
  logic [DescLineW+LineW-1:0] line_out;
  assign line_out = {line_idx_o, line_data_o};
  `THB_ASSERT_PAST(line_stable,
                   line_valid_o && !line_ready_i && !start_i |=> line_valid_o && $stable(line_out))

endmodule
