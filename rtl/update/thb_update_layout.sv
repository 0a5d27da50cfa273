// Layout of the new copy
//
// Four sizers choose the form of each map at once. The stored maps, their
// header bytes and the ppa then give the descriptor's size in words and its
// class. The sizers start with the canonical-form step, and cm0's starts again
// when that step changes cm0.
module thb_update_layout
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     start_i,
    input logic                     cm0_start_i,
    // Flags and num_ppa only
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_desc_hdr_t            hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [MapW-1:0] am_i,
    input logic          [MapW-1:0] cm0_i,
    input logic          [MapW-1:0] sm_i,
    input logic          [MapW-1:0] cm1_i,

    output logic              [   NumMaps-1:0] map_stored_o,
    output thb_map_hdr_word_t                  map_hdr_o,
    output logic              [SizeClassW-1:0] class_o,
    output logic                               done_o
);

  `include "thb_assert.svh"

  // One sizer per map; maps that are not stored are sized anyway and ignored
  logic [NumMaps-1:0] size_done;
  logic [NumMaps-1:0][MapW-1:0] size_map;
  thb_map_hdr_t [NumMaps-1:0] size_hdr;
  logic [NumMaps-1:0][MapLenW:0] size_words;

  assign size_map[MapAm]  = am_i;
  assign size_map[MapCm0] = cm0_i;
  assign size_map[MapSm]  = sm_i;
  assign size_map[MapCm1] = cm1_i;

  for (genvar map = 0; map < NumMaps; map++) begin : g_size
    thb_update_size u_size (
        .clk_i  (clk_i),
        .rst_ni,
        .start_i(start_i || (cm0_start_i && (map == MapCm0))),
        .map_i  (size_map[map]),
        .hdr_o  (size_hdr[map]),
        .words_o(size_words[map]),
        .done_o (size_done[map])
    );
  end

  // Stored maps and total size in words
  logic [NumMaps-1:0] map_stored;
  thb_map_hdr_word_t map_hdr_word;
  logic [11:0] map_words_total;
  logic [10:0] ppa_words;
  logic [11:0] desc_words;
  logic [SizeClassW-1:0] desc_class;

  assign map_stored[MapAm]  = hdr_i.flag_am;
  assign map_stored[MapCm0] = hdr_i.flag_cm;
  assign map_stored[MapSm]  = hdr_i.flag_sm;
  assign map_stored[MapCm1] = hdr_i.flag_cm && hdr_i.flag_am;

  always_comb begin
    map_hdr_word    = '0;
    map_words_total = '0;
    if (map_stored[MapAm]) begin
      map_hdr_word.am = size_hdr[MapAm];
      map_words_total = map_words_total + 12'(size_words[MapAm]);
    end
    if (map_stored[MapCm0]) begin
      map_hdr_word.cm0 = size_hdr[MapCm0];
      map_words_total  = map_words_total + 12'(size_words[MapCm0]);
    end
    if (map_stored[MapSm]) begin
      map_hdr_word.sm = size_hdr[MapSm];
      map_words_total = map_words_total + 12'(size_words[MapSm]);
    end
    if (map_stored[MapCm1]) begin
      map_hdr_word.cm1 = size_hdr[MapCm1];
      map_words_total  = map_words_total + 12'(size_words[MapCm1]);
    end
  end

  // 43 bits per entry, rounded up to words
  logic [16:0] ppa_bits;
  assign ppa_bits = 17'(hdr_i.num_ppa) * 17'(PpaEntryW);
  assign ppa_words = 11'((ppa_bits + 17'd31) >> 5);
  assign desc_words = 12'd4 + (hdr_i.flag_bp1 ? 12'd2 : 12'd0) +
      ((hdr_i.flag_am || hdr_i.flag_cm || hdr_i.flag_sm) ? 12'd1 : 12'd0) +
      map_words_total + 12'(ppa_words);

  always_comb begin
    desc_class = SizeClassW'(NumSizeClasses - 1);
    for (int c = NumSizeClasses - 1; c >= 0; c--) begin
      if (desc_words <= (12'd4 << c)) begin
        desc_class = SizeClassW'(c);
      end
    end
  end

  assign map_stored_o = map_stored;
  assign map_hdr_o    = map_hdr_word;
  assign class_o      = desc_class;
  assign done_o       = &size_done;

  `THB_ASSERT(fits_largest_class, done_o |-> desc_words <= 12'd2048)

endmodule
