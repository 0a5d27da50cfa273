// Rank and last-one search over one plain map line
//
// Each cycle we take one 512-bit line of a plain map with the bit range of the
// scan inside it, and return the number of ones in that range and the map
// position of the highest one. Lines of one scan may come in any order, because
// the context adds the counts and keeps the highest position. Four stages: mask,
// per-word count and search, groups of four words, then the line total and
// position.
module thb_lookup_rank
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                             in_valid_i,
    input thb_lookup_rank_tag_t             in_tag_i,
    input logic                 [LineW-1:0] in_data_i,

    output thb_lookup_scan_upd_t upd_o,
    output logic                 busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned WordCountW = 6;
  localparam int unsigned GroupCountW = 8;
  localparam int unsigned LineCountW = 10;
  localparam int unsigned BitIdxW = 5;
  localparam int unsigned WordIdxW = 4;
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupWords = LineWords / Groups;

  // Mask and invert
  logic [LineW-1:0] low_mask;
  logic [LineW-1:0] high_mask;

  assign low_mask  = {LineW{1'b1}} << in_tag_i.lo_bit;
  assign high_mask = {LineW{1'b1}} >> (LineBitW'(LineW - 1) - in_tag_i.hi_bit);

  logic                             s1_valid_q;
  thb_lookup_rank_tag_t             s1_tag_q;
  logic                 [LineW-1:0] s1_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_tag_q  <= in_tag_i;
      s1_bits_q <= (in_data_i ^ {LineW{in_tag_i.invert}}) & low_mask & high_mask;
    end
  end

  // Per-word count and highest one
  logic [LineWords-1:0][WordCountW-1:0] word_count;
  logic [LineWords-1:0][   BitIdxW-1:0] word_top;
  logic [LineWords-1:0]                 word_any;

  always_comb begin
    for (int w = 0; w < LineWords; w++) begin
      word_count[w] = '0;
      word_top[w]   = '0;
      word_any[w]   = 1'b0;
      for (int b = 0; b < 32; b++) begin
        word_count[w] = word_count[w] + WordCountW'(s1_bits_q[32*w+b]);
        if (s1_bits_q[32*w+b]) begin
          word_top[w] = BitIdxW'(b);
          word_any[w] = 1'b1;
        end
      end
    end
  end

  logic                                                 s2_valid_q;
  thb_lookup_rank_tag_t                                 s2_tag_q;
  logic                 [LineWords-1:0][WordCountW-1:0] s2_count_q;
  logic                 [LineWords-1:0][   BitIdxW-1:0] s2_top_q;
  logic                 [LineWords-1:0]                 s2_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_tag_q   <= s1_tag_q;
      s2_count_q <= word_count;
      s2_top_q   <= word_top;
      s2_any_q   <= word_any;
    end
  end

  // Groups of four words
  logic [  Groups-1:0][GroupCountW-1:0] group_count;
  logic [LineBitW-1:0]                  line_top;
  logic                                 line_any;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_count[g] = '0;
      for (int w = 0; w < GroupWords; w++) begin
        group_count[g] = group_count[g] + GroupCountW'(s2_count_q[GroupWords*g+w]);
      end
    end
    line_top = '0;
    line_any = 1'b0;
    for (int w = 0; w < LineWords; w++) begin
      if (s2_any_q[w]) begin
        line_top = {WordIdxW'(w), s2_top_q[w]};
        line_any = 1'b1;
      end
    end
  end

  // The range fields of the tag are spent at the mask stage
  /* verilator lint_off UNUSEDSIGNAL */
  thb_lookup_rank_tag_t                                 s3_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 s3_valid_q;
  logic                 [  Groups-1:0][GroupCountW-1:0] s3_count_q;
  logic                 [LineBitW-1:0]                  s3_top_q;
  logic                                                 s3_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_tag_q   <= s2_tag_q;
      s3_count_q <= group_count;
      s3_top_q   <= line_top;
      s3_any_q   <= line_any;
    end
  end

  // Line total and map position
  logic [LineCountW-1:0] line_count;
  logic [RelBitW-1:0]    top_pos;

  always_comb begin
    line_count = '0;
    for (int g = 0; g < Groups; g++) begin
      line_count = line_count + LineCountW'(s3_count_q[g]);
    end
  end

  assign top_pos = s3_tag_q.line_bit0 + RelBitW'(s3_top_q) - s3_tag_q.map_bit0;

  thb_lookup_scan_upd_t upd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_q <= '0;
    end else begin
      upd_q.valid <= s3_valid_q;
      if (s3_valid_q) begin
        upd_q.ctx   <= s3_tag_q.ctx;
        upd_q.scan  <= s3_tag_q.scan;
        upd_q.count <= CountW'(line_count);
        upd_q.found <= s3_any_q;
        upd_q.last  <= top_pos[PosW-1:0];
        upd_q.err   <= 1'b0;
      end
    end
  end

  assign upd_o  = upd_q;
  assign busy_o = in_valid_i || s1_valid_q || s2_valid_q || s3_valid_q || upd_q.valid;

  // Assertions
  `THB_ASSERT(range_ordered, in_valid_i |-> in_tag_i.lo_bit <= in_tag_i.hi_bit)
  `THB_ASSERT(position_in_map, s3_valid_q && s3_any_q |-> top_pos < RelBitW'(LusPerLb))

endmodule
