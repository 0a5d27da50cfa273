// One run-length decode lane of four entries
//
// The lane takes four consecutive entries of a group. It sums their lengths
// first, so the decoder can place the lane inside the group, then gets its
// first position back three cycles later and works out how many ones each entry
// puts into [lo, hi], the last one at or before hi and whether an entry covers
// hi. Invalid entries (past the stored words) have length 0 and count nothing.
module thb_lookup_rl_lane
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stage 1: entries
    input logic [RlLaneEntries-1:0]                  entry_valid_i,
    input logic [RlLaneEntries-1:0]                  entry_value_i,
    input logic [RlLaneEntries-1:0][RlLenFieldW-1:0] entry_len_i,

    // Stage 2: lane length
    output logic [RlPosW-1:0] total_o,

    // Stage 4: first position of the lane
    input logic [RlPosW-1:0] lane_base_i,

    // Stage 5: range of the scan
    input logic            invert_i,
    input logic [PosW-1:0] lo_i,
    input logic [PosW-1:0] hi_i,

    // Stage 7: lane result
    output logic [CountW-1:0] count_o,
    output logic              found_o,
    output logic [  PosW-1:0] last_o,
    output logic              cover_o,
    output logic              pass_o
);

  `include "thb_assert.svh"

  localparam int unsigned LocalW = 11;
  localparam int unsigned RunW = RlLenW;
  localparam logic [RlPosW-1:0] MapEnd = RlPosW'(LusPerLb);

  // Local ends
  logic [RlLaneEntries-1:0][  RunW-1:0] length;
  logic [RlLaneEntries-1:0][LocalW-1:0] local_end;

  always_comb begin
    for (int e = 0; e < RlLaneEntries; e++) begin
      length[e] = entry_valid_i[e] ? RunW'(entry_len_i[e]) + 1'b1 : '0;
    end
    local_end[0] = LocalW'(length[0]);
    local_end[1] = LocalW'(length[0]) + LocalW'(length[1]);
    local_end[2] = local_end[1] + LocalW'(length[2]);
    local_end[3] = local_end[1] + (LocalW'(length[2]) + LocalW'(length[3]));
  end

  logic [RlLaneEntries-1:0]             s2_valid_q;
  logic [RlLaneEntries-1:0]             s2_value_q;
  logic [RlLaneEntries-1:0][LocalW-1:0] s2_end_q;
  logic [RlLaneEntries-1:0]             s3_valid_q;
  logic [RlLaneEntries-1:0]             s3_value_q;
  logic [RlLaneEntries-1:0][LocalW-1:0] s3_end_q;
  logic [RlLaneEntries-1:0]             s4_valid_q;
  logic [RlLaneEntries-1:0]             s4_value_q;
  logic [RlLaneEntries-1:0][LocalW-1:0] s4_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= '0;
      s3_valid_q <= '0;
      s4_valid_q <= '0;
    end else begin
      s2_valid_q <= entry_valid_i;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_value_q <= entry_value_i;
    s2_end_q   <= local_end;
    s3_value_q <= s2_value_q;
    s3_end_q   <= s2_end_q;
    s4_value_q <= s3_value_q;
    s4_end_q   <= s3_end_q;
  end

  assign total_o = RlPosW'(s2_end_q[RlLaneEntries-1]);

  // Absolute ends
  logic [RlLaneEntries-1:0][RlPosW-1:0] abs_end;

  always_comb begin
    for (int e = 0; e < RlLaneEntries; e++) begin
      abs_end[e] = lane_base_i + RlPosW'(s4_end_q[e]);
    end
  end

  logic [RlLaneEntries-1:0]             s5_valid_q;
  logic [RlLaneEntries-1:0]             s5_value_q;
  logic [RlLaneEntries-1:0][RlPosW-1:0] s5_start_q;
  logic [RlLaneEntries-1:0][RlPosW-1:0] s5_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_value_q    <= s4_value_q;
    s5_end_q      <= abs_end;
    s5_start_q[0] <= lane_base_i;
    for (int e = 1; e < RlLaneEntries; e++) begin
      s5_start_q[e] <= abs_end[e-1];
    end
  end

  // Overlap of each entry with [lo, hi]
  logic [       RlPosW-1:0]             lo_pos;
  logic [       RlPosW-1:0]             hi_pos;
  logic [       RlPosW-1:0]             hi_end;
  logic [RlLaneEntries-1:0]             in_range;
  logic [RlLaneEntries-1:0]             counts;
  logic [RlLaneEntries-1:0][  RunW-1:0] overlap;
  logic [RlLaneEntries-1:0][  PosW-1:0] top;
  logic [RlLaneEntries-1:0]             covers;
  logic [RlLaneEntries-1:0][RlPosW-1:0] clip_start;
  logic [RlLaneEntries-1:0][RlPosW-1:0] clip_end;

  assign lo_pos = RlPosW'(lo_i);
  assign hi_pos = RlPosW'(hi_i);
  assign hi_end = hi_pos + 1'b1;

  always_comb begin
    for (int e = 0; e < RlLaneEntries; e++) begin
      in_range[e]   = s5_valid_q[e] && (s5_start_q[e] <= hi_pos) && (s5_end_q[e] > lo_pos);
      counts[e]     = in_range[e] && (s5_value_q[e] ^ invert_i);
      clip_start[e] = (s5_start_q[e] > lo_pos) ? s5_start_q[e] : lo_pos;
      clip_end[e]   = (s5_end_q[e] < hi_end) ? s5_end_q[e] : hi_end;
      overlap[e]    = counts[e] ? RunW'(clip_end[e] - clip_start[e]) : '0;
      top[e]        = PosW'(clip_end[e] - 1'b1);
      covers[e]     = s5_valid_q[e] && (s5_start_q[e] <= hi_pos) && (s5_end_q[e] > hi_pos);
    end
  end

  logic [RlLaneEntries-1:0]           s6_counts_q;
  logic [RlLaneEntries-1:0][RunW-1:0] s6_overlap_q;
  logic [RlLaneEntries-1:0][PosW-1:0] s6_top_q;
  logic [RlLaneEntries-1:0]           s6_covers_q;
  logic [RlLaneEntries-1:0]           s6_pass_q;

  always_ff @(posedge clk_i) begin
    s6_counts_q  <= counts;
    s6_overlap_q <= overlap;
    s6_top_q     <= top;
    s6_covers_q  <= covers;
    for (int e = 0; e < RlLaneEntries; e++) begin
      s6_pass_q[e] <= covers[e] && (s5_end_q[e] > MapEnd);
    end
  end

  // Lane sum and last one
  logic [CountW-1:0] lane_count;
  logic              lane_found;
  logic [  PosW-1:0] lane_last;

  always_comb begin
    lane_count = '0;
    lane_found = 1'b0;
    lane_last  = '0;
    for (int e = 0; e < RlLaneEntries; e++) begin
      lane_count = lane_count + CountW'(s6_overlap_q[e]);
      if (s6_counts_q[e]) begin
        lane_found = 1'b1;
        lane_last  = s6_top_q[e];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    count_o <= lane_count;
    found_o <= lane_found;
    last_o  <= lane_last;
    cover_o <= |s6_covers_q;
    pass_o  <= |s6_pass_q;
  end

  // Assertions
  `THB_ASSERT(valid_entries_first, ((s2_valid_q + 1'b1) & s2_valid_q) == '0)
  for (genvar e = 0; e < RlLaneEntries; e++) begin : g_entry_assert
    `THB_ASSERT(entry_has_length, s5_valid_q[e] |-> s5_end_q[e] > s5_start_q[e])
    `THB_ASSERT(no_count_while_invalid,
                !s5_valid_q[e] |=> !s6_counts_q[e] && s6_overlap_q[e] == '0 && !s6_covers_q[e])
  end

endmodule
