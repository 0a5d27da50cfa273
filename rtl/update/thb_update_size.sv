// Coded size of one map
//
// The map is scanned 256 positions per cycle. A run-length entry of width k
// starts at every run start and every 2^(k+1) positions inside a run, so each
// position's distance from its run start gives the entry count of all seven
// widths at once. The smallest form wins, plain on a tie with run-length and
// the larger width between run-length forms.
module thb_update_size
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    input logic [MapW-1:0] map_i,

    output thb_map_hdr_t             hdr_o,
    output logic         [MapLenW:0] words_o,
    output logic                     done_o
);

  `include "thb_assert.svh"

  localparam int unsigned Chunk = 256;
  localparam int unsigned ChunkPosW = $clog2(Chunk);
  localparam int unsigned Chunks = MapW / Chunk;
  localparam int unsigned ChunkIdxW = $clog2(Chunks);
  localparam int unsigned NumWidths = 7;
  localparam int unsigned DistW = 8;

  typedef enum logic [1:0] {
    SizeIdle  = 2'd0,
    SizeScan  = 2'd1,
    SizeDrain = 2'd2,
    SizeDone  = 2'd3
  } size_state_e;

  size_state_e state_q;
  logic [ChunkIdxW-1:0] chunk_q;
  logic prev_bit_q;
  logic [DistW-1:0] prev_dist_q;

  // -------------------------------------------------------------------------
  // Stage A: distance of every position from its run start
  // -------------------------------------------------------------------------

  logic [Chunk-1:0] bits;
  logic [Chunk-1:0] starts;
  logic [Chunk-1:0][DistW-1:0] distance;
  localparam int unsigned ScanLevels = ChunkPosW;

  assign bits = map_i[Chunk*chunk_q+:Chunk];

  always_comb begin
    for (int i = 0; i < Chunk; i++) begin
      if (i == 0) begin
        starts[i] = (chunk_q == '0) || (bits[0] != prev_bit_q);
      end else begin
        starts[i] = bits[i] != bits[i-1];
      end
    end
  end

  // Last run start at or before each position, by a log-depth scan
  for (genvar level = 0; level <= ScanLevels; level++) begin : g_scan
    logic [Chunk-1:0] found;
    logic [Chunk-1:0][ChunkPosW-1:0] pos;
    for (genvar i = 0; i < Chunk; i++) begin : g_pos
      if (level == 0) begin : g_leaf
        assign found[i] = starts[i];
        assign pos[i]   = ChunkPosW'(i);
      end else begin : g_up
        localparam int unsigned Reach = 1 << (level - 1);
        if (i >= Reach) begin : g_reach
          assign found[i] = g_scan[level-1].found[i] || g_scan[level-1].found[i-Reach];
          assign pos[i]   = g_scan[level-1].found[i] ? g_scan[level-1].pos[i] :
              g_scan[level-1].pos[i-Reach];
        end else begin : g_keep
          assign found[i] = g_scan[level-1].found[i];
          assign pos[i]   = g_scan[level-1].pos[i];
        end
      end
    end
  end

  for (genvar i = 0; i < Chunk; i++) begin : g_distance
    assign distance[i] = g_scan[ScanLevels].found[i] ?
        DistW'(ChunkPosW'(i) - g_scan[ScanLevels].pos[i]) : prev_dist_q + DistW'(i + 1);
  end

  logic valid_b_q;
  logic last_b_q;
  logic [Chunk-1:0][DistW-1:0] distance_b_q;

  // -------------------------------------------------------------------------
  // Stage B: entry counts per width
  // -------------------------------------------------------------------------

  logic [NumWidths-1:0][CountW-1:0] entries_q;
  logic [NumWidths-1:0][ChunkPosW:0] chunk_entries;

  always_comb begin
    for (int k = 1; k <= NumWidths; k++) begin
      logic [Chunk-1:0] entry_start;
      for (int i = 0; i < Chunk; i++) begin
        entry_start[i] = (distance_b_q[i] & DistW'((2 << k) - 1)) == '0;
      end
      chunk_entries[k-1] = (ChunkPosW + 1)'($countones(entry_start));
    end
  end

  // -------------------------------------------------------------------------
  // Choice
  // -------------------------------------------------------------------------

  logic [NumWidths-1:0][MapLenW:0] words;
  logic [MapWidthW-1:0] best_width;
  logic [MapLenW:0] best_words;

  always_comb begin
    for (int k = 1; k <= NumWidths; k++) begin
      logic [14:0] bits_used;
      logic [14:0] rounded;
      bits_used = 15'(entries_q[k-1]) * 15'(k + 2);
      rounded = (bits_used + 15'd31) >> 5;
      words[k-1] = (rounded > 15'd32) ? 6'd33 : 6'(rounded);
    end
    best_width = '0;
    best_words = 6'd32;
    for (int k = 1; k <= NumWidths; k++) begin
      if ((words[k-1] < 6'd32) && ((best_width == '0) || (words[k-1] <= best_words))) begin
        best_width = MapWidthW'(k);
        best_words = words[k-1];
      end
    end
  end

  thb_map_hdr_t hdr_q;
  logic [MapLenW:0] words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SizeIdle;
      chunk_q      <= '0;
      prev_bit_q   <= 1'b0;
      prev_dist_q  <= '0;
      valid_b_q    <= 1'b0;
      last_b_q     <= 1'b0;
      distance_b_q <= '0;
      entries_q    <= '0;
      hdr_q        <= '0;
      words_q      <= '0;
    end else begin
      valid_b_q <= (state_q == SizeScan);
      last_b_q  <= (state_q == SizeScan) && (chunk_q == ChunkIdxW'(Chunks - 1));
      if (state_q == SizeScan) begin
        distance_b_q <= distance;
        prev_bit_q   <= bits[Chunk-1];
        prev_dist_q  <= distance[Chunk-1];
        chunk_q      <= chunk_q + 1'b1;
        if (chunk_q == ChunkIdxW'(Chunks - 1)) begin
          state_q <= SizeDrain;
        end
      end
      if (valid_b_q) begin
        for (int k = 0; k < NumWidths; k++) begin
          entries_q[k] <= entries_q[k] + CountW'(chunk_entries[k]);
        end
      end
      if (state_q == SizeDrain && !valid_b_q && !last_b_q) begin
        hdr_q.width     <= best_width;
        hdr_q.len_words <= (best_width == '0) ? '0 : MapLenW'(best_words);
        words_q         <= best_words;
        state_q         <= SizeDone;
      end
      if (start_i) begin
        state_q <= SizeScan;
        chunk_q <= '0;
        entries_q <= '0;
        prev_bit_q <= 1'b0;
        prev_dist_q <= '0;
      end
    end
  end

  assign hdr_o   = hdr_q;
  assign words_o = words_q;
  assign done_o  = (state_q == SizeDone);

  `THB_ASSERT(len_fits, done_o && hdr_o.width != '0 |-> hdr_o.len_words != '0)

endmodule
