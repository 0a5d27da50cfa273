// Occupancy of the 1,024 bucket lists: 32 words of 32 bits and a summary bit
// per word, with the priority encoders that find the lowest non-empty list
module thb_blocks_bitmap
  import thb_pkg::*;
  import thb_blocks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               clear_all_i,
    input logic               set_i,
    input logic               clear_i,
    input logic [BucketW-1:0] list_i,

    input  logic [BucketW-1:0] query_i,
    output logic               query_o,

    // Lowest non-empty list in two steps: the word, then the bit in it. List
    // 1,023 holds PBs that would free nothing, so it never gives a victim.
    output logic                   gain_empty_o,
    output logic [BitmapWordW-1:0] first_word_o,
    input  logic [BitmapWordW-1:0] word_i,
    output logic [            4:0] first_bit_o
);

  `include "thb_assert.svh"

  logic [BitmapWords-1:0][31:0] bitmap_q;
  logic [BitmapWords-1:0]       summary_q;

  function automatic logic [4:0] first_set(logic [31:0] bits);
    logic [4:0] index;
    index = '0;
    for (int i = 31; i >= 0; i--) begin
      if (bits[i]) index = 5'(i);
    end
    return index;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bitmap_q  <= '0;
      summary_q <= '0;
    end else if (clear_all_i) begin
      bitmap_q  <= '0;
      summary_q <= '0;
    end else if (set_i || clear_i) begin
      logic [31:0] word;
      word = bitmap_q[list_i[BucketW-1:5]];
      word[list_i[4:0]] = set_i;
      bitmap_q[list_i[BucketW-1:5]]  <= word;
      summary_q[list_i[BucketW-1:5]] <= word != '0;
    end
  end

  assign query_o = bitmap_q[query_i[BucketW-1:5]][query_i[4:0]];
  assign gain_empty_o = (summary_q[BitmapWords-2:0] == '0) && (bitmap_q[BitmapWords-1][30:0] == '0);
  assign first_word_o = first_set(summary_q);
  assign first_bit_o = first_set(bitmap_q[word_i]);

  // Assertions
  logic [BitmapWords-1:0] bitmap_any;
  for (genvar word = 0; word < BitmapWords; word++) begin : g_any
    assign bitmap_any[word] = bitmap_q[word] != '0;
  end

  `THB_ASSERT_INIT(shape, BitmapWords * 32 == NumBuckets)
  `THB_ASSERT(summary_matches_words, summary_q == bitmap_any)
  `THB_ASSERT(set_or_clear, !(set_i && clear_i))

endmodule
