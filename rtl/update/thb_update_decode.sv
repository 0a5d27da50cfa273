// Old descriptor decode
//
// Lines of the old copy land in a line buffer in any order. A bit reader walks
// them in order from the descriptor's first bit and takes one field per cycle:
// the header, bp1, the map-header word, 512 bits of a plain map, up to four
// run-length entries, or sixteen ppa entries. Maps are expanded into flops and
// ppa entries go to the old ppa RAM, two rows of eight at a time, and the
// checks of a whole-descriptor decode run on the way.
module thb_update_decode
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    input logic            empty_i,
    input logic            abort_i,
    input logic [     1:0] granule_i,
    input logic [LbnW-1:0] lbn_i,

    input logic                 line_we_i,
    input logic [DescLineW-1:0] line_idx_i,
    input logic [    LineW-1:0] line_data_i,

    output logic [DescLineW:0] lines_need_o,
    output logic               maps_done_o,
    output logic               corrupt_o,

    output thb_desc_hdr_t                    hdr_o,
    output logic              [    PuaW-1:0] bp1_o,
    output logic              [    MapW-1:0] am_o,
    output logic              [    MapW-1:0] cm0_o,
    output logic              [    MapW-1:0] sm_o,
    output logic              [    MapW-1:0] cm1_o,
    output logic              [         1:0] ppa_we_o,
    output logic              [PpaPairW-1:0] ppa_waddr_o,
    output thb_upd_ppa_pair_t                ppa_wdata_o,
    output logic              [  CountW-1:0] num_ppa_o,
    output logic              [  CountW-1:0] ppa_avail_o,
    output logic                             busy_o
);

  `include "thb_assert.svh"

  typedef enum logic [3:0] {
    DecIdle   = 4'd0,
    DecHdr    = 4'd1,
    DecBp1    = 4'd2,
    DecMapHdr = 4'd3,
    DecMap    = 4'd4,
    DecSkip   = 4'd5,
    DecPpa    = 4'd6,
    DecDone   = 4'd7
  } dec_state_e;

  localparam int unsigned BitCntW = 16;
  localparam int unsigned RlLanes = 4;
  localparam int unsigned WinLines = 4;

  // -------------------------------------------------------------------------
  // Line buffer
  // -------------------------------------------------------------------------

  logic [MaxDescLines-1:0] present_q;
  logic buf_re;
  logic [DescLineW-1:0] buf_raddr;
  logic [LineW-1:0] buf_rdata;

  // Two ports, so the window refills while the fetched lines stream in
  thb_ram_1r1w #(
      .Depth(MaxDescLines),
      .Width(LineW)
  ) u_lines (
      .clk_i,
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata),
      .we_i   (line_we_i),
      .waddr_i(line_idx_i),
      .wdata_i(line_data_i)
  );

  // -------------------------------------------------------------------------
  // Bit reader
  // -------------------------------------------------------------------------

  dec_state_e state_q, state_d;

  logic [WinLines*LineW-1:0] win_q, win_d;
  logic [2:0] lines_in_q, lines_in_d;
  logic [8:0] ptr_q, ptr_d;
  logic [DescLineW:0] next_line_q;
  logic load_pending_q;
  logic [BitCntW-1:0] bit_cnt_q;

  logic [9:0] take_bits;
  logic [9:0] step_bits;
  logic [1:0] lines_used;
  logic rl_field;
  logic rl_first;
  logic rl_multi;
  logic [3:0] entry_bits;
  logic take;
  logic can_take;
  logic [63:0] field;
  logic [2*PpaRowBits-1:0] field_wide;
  logic [CountW-1:0] ppa_left;
  logic [PpaSelW+1:0] ppa_take;
  logic [10:0] avail;  // end of the field in the window

  assign avail = 11'(ptr_q) + 11'(take_bits);
  assign can_take = ({lines_in_q, 9'd0} >= 12'(avail));
  assign field = win_q[11'(ptr_q)+:64];
  assign field_wide = win_q[11'(ptr_q)+:2*PpaRowBits];

  // The next line is read as soon as the window will have room for it, the
  // cycle a line is used up included. A pair of ppa rows can reach into the
  // third line, and the fourth is read ahead, so the pairs go at the rate the
  // lines come in.
  logic [2:0] lines_after;
  assign lines_after = 3'(lines_in_q) + 3'(load_pending_q) - 3'(lines_used);
  logic window_wants;
  assign window_wants = (state_q != DecIdle) && (state_q != DecDone) &&
      (lines_after < 3'(WinLines)) && (next_line_q < (DescLineW + 1)'(MaxDescLines));
  assign buf_re = window_wants && present_q[next_line_q[DescLineW-1:0]];
  assign buf_raddr = next_line_q[DescLineW-1:0];

  // A line that arrives while the window waits for it goes straight in as
  // well, which saves the two cycles through the line buffer
  logic bypass;
  assign bypass = window_wants && !load_pending_q && !start_i && line_we_i &&
      (line_idx_i == next_line_q[DescLineW-1:0]) && !present_q[next_line_q[DescLineW-1:0]];


  always_comb begin
    win_d      = win_q;
    lines_in_d = lines_in_q;
    ptr_d      = ptr_q + (take ? 9'(step_bits) : 9'd0);
    if (lines_used == 2'd2) begin
      win_d      = {{2 * LineW{1'b0}}, win_q[WinLines*LineW-1:2*LineW]};
      lines_in_d = lines_in_q - 3'd2;
    end else if (lines_used == 2'd1) begin
      win_d      = {{LineW{1'b0}}, win_q[WinLines*LineW-1:LineW]};
      lines_in_d = lines_in_q - 3'd1;
    end
    if (load_pending_q) begin
      win_d[LineW*lines_in_d+:LineW] = buf_rdata;
      lines_in_d = lines_in_d + 1'b1;
    end else if (bypass) begin
      win_d[LineW*lines_in_d+:LineW] = line_data_i;
      lines_in_d = lines_in_d + 1'b1;
    end
  end

  // Several run-length entries are taken only inside the window's first line,
  // so the line is used up by a single entry at most. This keeps the lane
  // count out of the window shift.
  always_comb begin
    logic [10:0] field_end;
    field_end  = 11'(ptr_q) + (rl_field ? 11'(entry_bits) : 11'(take_bits));
    lines_used = take ? 2'(field_end >> 9) : 2'd0;
  end

  // -------------------------------------------------------------------------
  // Fields
  // -------------------------------------------------------------------------

  thb_desc_hdr_t hdr_q;
  thb_map_hdr_word_t map_hdr_q;
  logic [PuaW-1:0] bp1_q;
  logic [1:0] map_q;
  logic [MapWidthW-1:0] width;
  logic [MapLenW-1:0] len_words;
  logic map_is_stored;
  logic [BitCntW-1:0] map_start_q;
  logic [1:0] granule_q;
  logic map_done;
  logic [PlainChunkW-1:0] chunk_q;
  logic [PosW:0] rl_pos_q;
  logic [CountW-1:0] ppa_idx_q;
  logic corrupt_q;
  logic [DescLineW:0] lines_need_q;
  logic [MapW-1:0] am_q, cm0_q, sm_q, cm1_q;
  logic rl_pend_q;
  logic [1:0] rl_map_q;
  logic [MapW-1:0] rl_mask_q;

  assign map_done = (state_q == DecMap && !map_is_stored) ||
      (state_q == DecMap && width == '0 && take && chunk_q == PlainChunkW'(PlainChunks - 1)) ||
      (state_q == DecSkip && bit_cnt_q == map_start_q);

  thb_map_hdr_t cur_hdr;
  always_comb begin
    unique case (map_q)
      2'd0: cur_hdr = map_hdr_q.am;
      2'd1: cur_hdr = map_hdr_q.cm0;
      2'd2: cur_hdr = map_hdr_q.sm;
      default: cur_hdr = map_hdr_q.cm1;
    endcase
  end
  assign width     = cur_hdr.width;
  assign len_words = cur_hdr.len_words;

  always_comb begin
    unique case (map_q)
      2'd0: map_is_stored = hdr_q.flag_am;
      2'd1: map_is_stored = hdr_q.flag_cm;
      2'd2: map_is_stored = hdr_q.flag_sm;
      default: map_is_stored = hdr_q.flag_cm && hdr_q.flag_am;
    endcase
  end

  // Run-length lanes
  //
  // Up to four entries are taken a cycle. A lane is taken when its bits are in
  // the window and the lanes before it have not reached the end of the map.
  logic [11:0] window_bits;
  logic [7:0] rl_bits;
  logic [PosW:0] rl_end;
  logic [MapW-1:0] rl_mask;
  logic rl_bad;

  assign entry_bits  = 4'(width) + 4'd2;
  assign window_bits = {lines_in_q, 9'd0} - 12'(ptr_q);
  assign rl_field    = (state_q == DecMap) && map_is_stored && (width != '0);
  assign rl_first    = 12'(entry_bits) <= window_bits;
  assign rl_multi    = (lines_in_q != '0) && ({1'b0, ptr_q} + 10'({entry_bits, 2'b00}) < 10'd512);

  always_comb begin
    logic [8:0] lane_field;
    logic [8:0] lane_len;
    logic [7:0] lane_off;
    logic [PosW:0] lane_start;
    logic [PosW:0] lane_end;
    logic lane_take;
    lane_start = rl_pos_q;
    lane_take  = 1'b1;
    rl_bits    = '0;
    rl_end     = rl_pos_q;
    rl_mask    = '0;
    rl_bad     = 1'b0;
    for (int e = 0; e < RlLanes; e++) begin
      lane_off   = 8'(e) * 8'(entry_bits);
      lane_field = 9'(field >> lane_off);
      lane_len   = 9'(lane_field[8:1] & 8'((9'd2 << width) - 9'd1)) + 9'd1;
      lane_end   = lane_start + 11'(lane_len);
      lane_take  = (e == 0) ? rl_first : lane_take && rl_multi && (lane_start < 11'(LusPerLb));
      if (lane_take) begin
        rl_bits = lane_off + 8'(entry_bits);
        rl_end  = lane_end;
        if (lane_field[0]) begin
          rl_mask = rl_mask | (({MapW{1'b1}} << lane_start) & ~({MapW{1'b1}} << lane_end));
        end
        if ((lane_end > 11'(LusPerLb)) ||
            (bit_cnt_q + BitCntW'(rl_bits) > map_start_q + BitCntW'({len_words, 5'd0}))) begin
          rl_bad = 1'b1;
        end
      end
      lane_start = lane_end;
    end
  end

  assign step_bits = rl_field ? 10'(rl_bits) : take_bits;

  // Stored map header bytes and the total size of the old copy
  logic [NumMaps-1:0] stored;
  logic [NumMaps-1:0][MapLenW:0] map_words;
  logic [NumMaps-1:0] byte_bad;
  logic [11:0] total_words;
  logic [16:0] ppa_bits;
  thb_map_hdr_word_t map_hdr_in;
  thb_desc_hdr_t hdr_in;

  assign hdr_in     = thb_desc_hdr_t'(field_wide[DescHdrW-1:0]);
  assign map_hdr_in = thb_map_hdr_word_t'(field[31:0]);

  always_comb begin
    thb_map_hdr_t [NumMaps-1:0] bytes;
    bytes = map_hdr_in;
    stored = {hdr_q.flag_cm && hdr_q.flag_am, hdr_q.flag_sm, hdr_q.flag_cm, hdr_q.flag_am};
    total_words = 12'd4 + (hdr_q.flag_bp1 ? 12'd2 : 12'd0) + 12'd1;
    for (int m = 0; m < NumMaps; m++) begin
      map_words[m] = (bytes[m].width == '0) ? 6'd32 : 6'(bytes[m].len_words);
      byte_bad[m]  = stored[m] && ((bytes[m].width == '0) != (bytes[m].len_words == '0));
      if (stored[m]) begin
        total_words = total_words + 12'(map_words[m]);
      end
    end
    ppa_bits    = 17'(hdr_q.num_ppa) * 17'(PpaEntryW);
    total_words = total_words + 12'((ppa_bits + 17'd31) >> 5);
  end

  // Size of the old copy from its header alone, with every stored map at its
  // plain size, and no more than its class. Its lines are read while the
  // map-header word is on its way, and the word then gives the exact size.
  logic [11:0] hdr_bound_words;
  always_comb begin
    logic [ 2:0] maps_stored;
    logic [16:0] bound_ppa_bits;
    logic [11:0] class_words;
    maps_stored = 3'(hdr_in.flag_am) + 3'(hdr_in.flag_cm) + 3'(hdr_in.flag_sm) +
        3'(hdr_in.flag_cm && hdr_in.flag_am);
    bound_ppa_bits = 17'(hdr_in.num_ppa) * 17'(PpaEntryW);
    hdr_bound_words = 12'd4 + (hdr_in.flag_bp1 ? 12'd2 : 12'd0) +
        ((hdr_in.flag_am || hdr_in.flag_cm || hdr_in.flag_sm) ? 12'd1 : 12'd0) +
        12'({maps_stored, 5'd0}) + 12'((bound_ppa_bits + 17'd31) >> 5);
    class_words = (hdr_in.size_class >= SizeClassW'(NumSizeClasses)) ? 12'd4 :
        (12'd4 << hdr_in.size_class);
    if (hdr_bound_words > class_words) begin
      hdr_bound_words = class_words;
    end
  end

  function automatic logic [DescLineW:0] lines_for(logic [1:0] granule, logic [11:0] words);
    logic [13:0] end_words;
    end_words = 14'({granule, 2'b00}) + 14'(words) + 14'd15;
    return (DescLineW + 1)'(end_words >> 4);
  endfunction

  // -------------------------------------------------------------------------
  // Sequencer
  // -------------------------------------------------------------------------

  logic any_map;
  assign any_map = hdr_q.flag_am || hdr_q.flag_cm || hdr_q.flag_sm;

  // Up to a pair of RAM rows of ppa entries at once
  assign ppa_left = hdr_q.num_ppa - ppa_idx_q;
  assign ppa_take = (ppa_left > CountW'(2 * PpaPerRow)) ? (PpaSelW + 2)'(2 * PpaPerRow) :
      (PpaSelW + 2)'(ppa_left);

  always_comb begin
    take_bits = 10'd64;
    unique case (state_q)
      DecHdr: take_bits = 10'(DescHdrW);
      DecMapHdr: take_bits = 10'd32;
      DecMap: take_bits = (width == '0) ? 10'(PlainBits) : 10'(entry_bits);
      DecSkip:
      take_bits = ((map_start_q - bit_cnt_q) > 16'd64) ? 10'd64 : 10'(map_start_q - bit_cnt_q);
      DecPpa: take_bits = 10'(ppa_take) * 10'(PpaEntryW);
      default: take_bits = 10'd64;
    endcase
  end

  logic active;
  assign active = (state_q inside {DecHdr, DecBp1, DecMapHdr, DecMap, DecSkip,
                                   DecPpa}) && !corrupt_q;
  assign take = active && (rl_field ? rl_first : can_take && (take_bits != '0)) &&
      !(state_q == DecMap && !map_is_stored);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DecIdle: ;
      DecHdr: begin
        if (take) begin
          state_d = hdr_in.flag_bp1 ? DecBp1 :
              (hdr_in.flag_am || hdr_in.flag_cm || hdr_in.flag_sm) ? DecMapHdr : DecMap;
        end
      end
      DecBp1: if (take) state_d = any_map ? DecMapHdr : DecMap;
      DecMapHdr: if (take) state_d = DecMap;
      DecMap: ;
      DecSkip: ;
      DecPpa: ;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= DecIdle;
      present_q      <= '0;
      win_q          <= '0;
      lines_in_q     <= '0;
      ptr_q          <= '0;
      next_line_q    <= '0;
      load_pending_q <= 1'b0;
      bit_cnt_q      <= '0;
      hdr_q          <= '0;
      map_hdr_q      <= '0;
      bp1_q          <= '0;
      map_q          <= '0;
      map_start_q    <= '0;
      granule_q      <= '0;
      chunk_q        <= '0;
      rl_pos_q       <= '0;
      ppa_idx_q      <= '0;
      corrupt_q      <= 1'b0;
      lines_need_q   <= '0;
      am_q           <= '0;
      cm0_q          <= '0;
      sm_q           <= '0;
      cm1_q          <= '0;
      rl_pend_q      <= 1'b0;
      rl_map_q       <= '0;
      rl_mask_q      <= '0;
    end else begin
      if (line_we_i) begin
        present_q[line_idx_i] <= 1'b1;
      end
      load_pending_q <= buf_re;
      if (buf_re || bypass) begin
        next_line_q <= next_line_q + 1'b1;
      end
      win_q      <= win_d;
      lines_in_q <= lines_in_d;
      ptr_q      <= ptr_d;
      if (take) begin
        bit_cnt_q <= bit_cnt_q + BitCntW'(step_bits);
      end

      if (start_i) begin
        granule_q      <= granule_i;
        present_q      <= '0;
        win_q          <= '0;
        lines_in_q     <= '0;
        ptr_q          <= {granule_i, 7'd0};
        next_line_q    <= '0;
        load_pending_q <= 1'b0;
        bit_cnt_q      <= '0;
        corrupt_q      <= 1'b0;
        map_q          <= '0;
        rl_pos_q       <= '0;
        ppa_idx_q      <= '0;
        chunk_q        <= '0;
        rl_pend_q      <= 1'b0;
        bp1_q          <= '0;
        map_hdr_q      <= '0;
        am_q           <= '0;
        cm0_q          <= '0;
        sm_q           <= '0;
        cm1_q          <= '0;
        if (empty_i) begin
          // No descriptor: one NULL run over the whole LB
          state_q        <= DecDone;
          hdr_q          <= '0;
          hdr_q.bp0      <= PuaNull;
          hdr_q.lbn      <= lbn_i;
          hdr_q.num_ppa  <= CountW'(1);
          hdr_q.pm_count <= CountW'(LusPerLb);
          sm_q[0]        <= 1'b1;
          cm0_q          <= '1;
          cm1_q          <= '1;
          lines_need_q   <= '0;
        end else begin
          state_q      <= DecHdr;
          lines_need_q <= (DescLineW + 1)'(1);
        end
      end else if (abort_i) begin
        state_q   <= DecIdle;
        rl_pend_q <= 1'b0;
      end else begin
        state_q   <= state_d;

        // Runs of the last cycle, a cycle late to keep the lanes off the maps.
        // Every map is read at least two cycles after its last entry.
        rl_pend_q <= 1'b0;
        if (rl_pend_q) begin
          unique case (rl_map_q)
            2'd0: am_q <= am_q | rl_mask_q;
            2'd1: cm0_q <= cm0_q | rl_mask_q;
            2'd2: sm_q <= sm_q | rl_mask_q;
            default: cm1_q <= cm1_q | rl_mask_q;
          endcase
        end
        rl_map_q <= map_q;

        unique case (state_q)
          DecHdr: begin
            if (take) begin
              hdr_q <= hdr_in;
              if ((hdr_in.lbn != lbn_i) || (hdr_in.size_class >= SizeClassW'(NumSizeClasses)) ||
                  (hdr_in.flag_sm && !hdr_in.flag_am) ||
                  (!hdr_in.flag_am && (hdr_in.num_ppa != '0))) begin
                corrupt_q <= 1'b1;
              end
              lines_need_q <= lines_for(granule_q, hdr_bound_words);
            end
          end
          DecBp1:  if (take) bp1_q <= field[PuaW-1:0];
          DecMapHdr: begin
            if (take) begin
              map_hdr_q   <= map_hdr_in;
              map_start_q <= bit_cnt_q + 16'd32;
              if ((|byte_bad) || (total_words > (12'd4 << hdr_q.size_class))) begin
                corrupt_q <= 1'b1;
              end else begin
                lines_need_q <= lines_for(granule_q, total_words);
              end
            end
          end
          DecMap: begin
            if (!map_is_stored) begin
              // Default of a map that is not stored
              unique case (map_q)
                2'd0: am_q <= '1;
                2'd1: cm0_q <= '1;
                2'd2: sm_q <= ~am_q;
                default: cm1_q <= '1;
              endcase
            end else if (width == '0) begin
              if (take) begin
                unique case (map_q)
                  2'd0: am_q[PlainBits*chunk_q+:PlainBits] <= field_wide[PlainBits-1:0];
                  2'd1: cm0_q[PlainBits*chunk_q+:PlainBits] <= field_wide[PlainBits-1:0];
                  2'd2: sm_q[PlainBits*chunk_q+:PlainBits] <= field_wide[PlainBits-1:0];
                  default: cm1_q[PlainBits*chunk_q+:PlainBits] <= field_wide[PlainBits-1:0];
                endcase
                chunk_q <= chunk_q + 1'b1;
                if (chunk_q == PlainChunkW'(PlainChunks - 1)) begin
                  map_start_q <= bit_cnt_q + BitCntW'(PlainBits);
                end
              end
            end else if (take) begin
              if (rl_bad) begin
                corrupt_q <= 1'b1;
              end
              rl_pend_q <= 1'b1;
              rl_mask_q <= rl_mask;
              rl_pos_q  <= rl_end;
              if (rl_end == 11'(LusPerLb)) begin
                state_q     <= DecSkip;
                map_start_q <= map_start_q + BitCntW'({len_words, 5'd0});
              end
            end
          end
          // map_start_q holds the end of the run-length map while skipping
          DecSkip: ;
          DecPpa: begin
            if (take) begin
              ppa_idx_q <= ppa_idx_q + CountW'(ppa_take);
              if (ppa_left <= CountW'(2 * PpaPerRow)) begin
                state_q <= DecDone;
              end
            end
          end
          default: ;
        endcase

        // Next map, or the ppa after the last one
        if (map_done) begin
          chunk_q  <= '0;
          rl_pos_q <= '0;
          map_q    <= map_q + 1'b1;
          if (map_q == 2'd3) begin
            state_q <= (hdr_q.num_ppa == '0) ? DecDone : DecPpa;
          end else begin
            state_q <= DecMap;
          end
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------

  assign lines_need_o = lines_need_q;

  // The maps are final once the last runs are ORed in. The ppa entries below
  // ppa_avail_o are in the RAM, all of them once the decode is done.
  assign maps_done_o  = (state_q inside {DecPpa, DecDone}) && !rl_pend_q;
  assign ppa_avail_o  = (state_q == DecDone) ? '1 : ppa_idx_q;
  assign corrupt_o    = corrupt_q;
  assign hdr_o        = hdr_q;
  assign bp1_o        = bp1_q;
  assign am_o         = am_q;
  assign cm0_o        = cm0_q;
  assign sm_o         = sm_q;
  assign cm1_o        = cm1_q;
  assign num_ppa_o    = hdr_q.num_ppa;
  assign ppa_waddr_o  = (state_q == DecPpa) ? ppa_idx_q[PpaIdxW-1:PpaSelW+1] : '0;

  // Entries past the last are written as zero. No descriptor writes its one
  // NULL entry into the even row alone.
  always_comb begin
    ppa_we_o    = '0;
    ppa_wdata_o = '0;
    if (state_q == DecPpa) begin
      ppa_we_o = {2{take}};
      for (int e = 0; e < 2 * PpaPerRow; e++) begin
        if ((PpaSelW + 2)'(e) < ppa_take) begin
          ppa_wdata_o[e/PpaPerRow][e%PpaPerRow] = field_wide[PpaEntryW*e+:PpaEntryW];
        end
      end
    end else begin
      ppa_we_o[0]       = start_i && empty_i;
      ppa_wdata_o[0][0] = '{slot: '0, pua: PuaNull};
    end
  end

  // Busy while a field can be taken or a line is on its way
  assign busy_o = take || load_pending_q || buf_re || start_i || rl_pend_q ||
      (state_q == DecMap && !map_is_stored) || (state_q == DecSkip && bit_cnt_q == map_start_q);

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  `THB_ASSERT(window_never_overflows, load_pending_q |-> lines_after <= 3'(WinLines))
  `THB_ASSERT(window_room, 3'(lines_in_q) + 3'(load_pending_q) <= 3'(WinLines))
  `THB_ASSERT(line_in_range, line_we_i |-> !present_q[line_idx_i] || start_i)

endmodule
