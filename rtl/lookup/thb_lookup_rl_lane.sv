// One run-length decode lane
//
// A lane holds one map and decodes four entries of it a cycle, or eight when
// they are at most five bits wide. The running position is a one-cycle loop, so
// the lane stops right after the entry that covers hi and takes its next map in
// that same cycle. Three stages behind the loop work out how many ones each
// entry puts into [lo, hi], the last one at or before hi and whether an entry
// covers hi, and add them up over the job.
module thb_lookup_rl_lane
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic                            free_o,
    input  logic                            start_i,
    // Only the decode fields of the job are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  thb_lookup_rl_job_t              job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [RlMapW-1:0] map_i,

    output thb_lookup_scan_upd_t upd_o,
    output logic                 busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned RunW = RlLenW;
  localparam int unsigned BaseW = 12;
  localparam int unsigned StepW = 6;
  localparam logic [RlPosW-1:0] MapEnd = RlPosW'(LusPerLb);

  typedef struct packed {
    logic                valid;
    logic                first;
    logic                last;
    logic [CtxW-1:0]     ctx;
    logic [ScanIdxW-1:0] scan;
    logic                invert;
    logic [PosW-1:0]     lo;
    logic [PosW-1:0]     hi;
  } tag_t;

  // -------------------------------------------------------------------------
  // Issue loop
  // -------------------------------------------------------------------------

  logic                                active_q;
  logic                                first_q;
  logic [       RlMapW-1:0]            map_q;
  logic [    MapWidthW-1:0]            width_q;
  logic [       RlRemW-1:0]            rem_q;
  logic [        BaseW-1:0]            base_q;
  tag_t                                tag_q;

  logic [        StepW-1:0]            entry_bits;
  logic [        StepW-1:0]            step_bits;
  logic [RlLaneEntries-1:0]            entry_valid;
  logic [RlLaneEntries-1:0]            entry_value;
  logic [RlLaneEntries-1:0][ RunW-1:0] length;
  logic [RlLaneEntries-1:0][BaseW-1:0] entry_end;
  logic                                last;

  logic                                narrow;
  logic [        BaseW-1:0]            sum_low;
  logic [        BaseW-1:0]            sum_high;
  logic [        BaseW-1:0]            step_end;

  assign narrow     = (width_q <= MapWidthW'(RlNarrowMaxWidth));
  assign entry_bits = StepW'(width_q) + StepW'(2);
  assign step_bits  = narrow ? entry_bits << 3 : entry_bits << 2;

  // Entry e starts at bit e * (width + 2) of the map register. Entries 4 to 7
  // exist only at the narrow widths.
  always_comb begin
    for (int e = 0; e < RlLaneEntries; e++) begin
      logic [RlMaxEntryW-1:0] raw;
      case (width_q)
        3'd1: raw = RlMaxEntryW'(map_q[e*3+:3]);
        3'd2: raw = RlMaxEntryW'(map_q[e*4+:4]);
        3'd3: raw = RlMaxEntryW'(map_q[e*5+:5]);
        3'd4: raw = (e < RlWideEntries) ? RlMaxEntryW'(map_q[e*6+:6]) : '0;
        3'd5: raw = (e < RlWideEntries) ? RlMaxEntryW'(map_q[e*7+:7]) : '0;
        3'd6: raw = (e < RlWideEntries) ? RlMaxEntryW'(map_q[e*8+:8]) : '0;
        default: raw = (e < RlWideEntries) ? map_q[e*9+:9] : '0;
      endcase
      entry_valid[e] = (narrow || (e < RlWideEntries)) && (RlRemW'((e + 1) * entry_bits) <= rem_q);
      entry_value[e] = raw[0];
      length[e] = entry_valid[e] ? RunW'(raw[RlMaxEntryW-1:1]) + 1'b1 : '0;
    end

    // Running ends, as a prefix sum over pairs
    sum_low = (BaseW'(length[0]) + BaseW'(length[1])) + (BaseW'(length[2]) + BaseW'(length[3]));
    sum_high = (BaseW'(length[4]) + BaseW'(length[5])) + (BaseW'(length[6]) + BaseW'(length[7]));
    entry_end[0] = base_q + BaseW'(length[0]);
    entry_end[1] = base_q + (BaseW'(length[0]) + BaseW'(length[1]));
    entry_end[2] = entry_end[1] + BaseW'(length[2]);
    entry_end[3] = base_q + sum_low;
    entry_end[4] = entry_end[3] + BaseW'(length[4]);
    entry_end[5] = entry_end[3] + (BaseW'(length[4]) + BaseW'(length[5]));
    entry_end[6] = entry_end[5] + BaseW'(length[6]);
    entry_end[7] = base_q + sum_low + sum_high;
    step_end = entry_end[RlLaneEntries-1];
  end

  // The job ends once the entry covering hi or the last stored entry is out
  assign last = active_q && ((step_end > BaseW'(tag_q.hi)) ||
                             (rem_q < RlRemW'(step_bits) + RlRemW'(entry_bits)));
  assign free_o = !active_q || last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      first_q  <= 1'b0;
      width_q  <= MapWidthW'(1);
      rem_q    <= '0;
      base_q   <= '0;
      tag_q    <= '0;
    end else if (start_i) begin
      active_q     <= 1'b1;
      first_q      <= 1'b1;
      width_q      <= job_i.width;
      rem_q        <= {job_i.len_words, 5'd0};
      base_q       <= '0;
      tag_q.ctx    <= job_i.ctx;
      tag_q.scan   <= job_i.scan;
      tag_q.invert <= job_i.invert;
      tag_q.lo     <= job_i.lo;
      tag_q.hi     <= job_i.hi;
    end else if (active_q) begin
      first_q <= 1'b0;
      rem_q   <= (rem_q > RlRemW'(step_bits)) ? rem_q - RlRemW'(step_bits) : '0;
      base_q  <= step_end;
      if (last) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      map_q <= map_i;
    end else if (active_q) begin
      map_q <= map_q >> step_bits;
    end
  end

  // -------------------------------------------------------------------------
  // Entry placement
  // -------------------------------------------------------------------------

  tag_t                                 s1_tag_q;
  logic [RlLaneEntries-1:0]             s1_valid_q;
  logic [RlLaneEntries-1:0]             s1_value_q;
  logic [RlLaneEntries-1:0][RlPosW-1:0] s1_start_q;
  logic [RlLaneEntries-1:0][RlPosW-1:0] s1_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_tag_q   <= '0;
      s1_valid_q <= '0;
    end else begin
      s1_tag_q       <= tag_q;
      s1_tag_q.valid <= active_q;
      s1_tag_q.first <= first_q;
      s1_tag_q.last  <= last;
      s1_valid_q     <= active_q ? entry_valid : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_value_q    <= entry_value;
    s1_start_q[0] <= RlPosW'(base_q);
    for (int e = 0; e < RlLaneEntries; e++) begin
      s1_end_q[e] <= RlPosW'(entry_end[e]);
      if (e > 0) begin
        s1_start_q[e] <= RlPosW'(entry_end[e-1]);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Overlap of each entry with [lo, hi]
  // -------------------------------------------------------------------------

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

  assign lo_pos = RlPosW'(s1_tag_q.lo);
  assign hi_pos = RlPosW'(s1_tag_q.hi);
  assign hi_end = hi_pos + 1'b1;

  always_comb begin
    for (int e = 0; e < RlLaneEntries; e++) begin
      in_range[e]   = s1_valid_q[e] && (s1_start_q[e] <= hi_pos) && (s1_end_q[e] > lo_pos);
      counts[e]     = in_range[e] && (s1_value_q[e] ^ s1_tag_q.invert);
      clip_start[e] = (s1_start_q[e] > lo_pos) ? s1_start_q[e] : lo_pos;
      clip_end[e]   = (s1_end_q[e] < hi_end) ? s1_end_q[e] : hi_end;
      overlap[e]    = counts[e] ? RunW'(clip_end[e] - clip_start[e]) : '0;
      top[e]        = PosW'(clip_end[e] - 1'b1);
      covers[e]     = s1_valid_q[e] && (s1_start_q[e] <= hi_pos) && (s1_end_q[e] > hi_pos);
    end
  end

  // The range is no longer needed after the overlap stage
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t                               s2_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RlLaneEntries-1:0]           s2_counts_q;
  logic [RlLaneEntries-1:0][RunW-1:0] s2_overlap_q;
  logic [RlLaneEntries-1:0][PosW-1:0] s2_top_q;
  logic [RlLaneEntries-1:0]           s2_covers_q;
  logic [RlLaneEntries-1:0]           s2_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_tag_q <= '0;
    end else begin
      s2_tag_q <= s1_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_counts_q  <= counts;
    s2_overlap_q <= overlap;
    s2_top_q     <= top;
    s2_covers_q  <= covers;
    for (int e = 0; e < RlLaneEntries; e++) begin
      s2_pass_q[e] <= covers[e] && (s1_end_q[e] > MapEnd);
    end
  end

  // -------------------------------------------------------------------------
  // Job totals
  // -------------------------------------------------------------------------

  logic [CountW-1:0] step_count;
  logic              step_found;
  logic [  PosW-1:0] step_last;
  logic [CountW-1:0] acc_count_q;
  logic              acc_found_q;
  logic [  PosW-1:0] acc_last_q;
  logic              acc_cover_q;
  logic              acc_pass_q;
  logic [CountW-1:0] new_count;
  logic              new_found;
  logic [  PosW-1:0] new_last;
  logic              new_cover;
  logic              new_pass;

  always_comb begin
    step_count = '0;
    step_found = 1'b0;
    step_last  = '0;
    for (int e = 0; e < RlLaneEntries; e++) begin
      step_count = step_count + CountW'(s2_overlap_q[e]);
      if (s2_counts_q[e]) begin
        step_found = 1'b1;
        step_last  = s2_top_q[e];
      end
    end

    if (s2_tag_q.first) begin
      new_count = step_count;
      new_found = step_found;
      new_last  = step_last;
      new_cover = |s2_covers_q;
      new_pass  = |s2_pass_q;
    end else begin
      new_count = acc_count_q + step_count;
      new_found = acc_found_q || step_found;
      new_last  = step_found ? step_last : acc_last_q;
      new_cover = acc_cover_q || (|s2_covers_q);
      new_pass  = acc_pass_q || (|s2_pass_q);
    end
  end

  thb_lookup_scan_upd_t upd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_count_q <= '0;
      acc_found_q <= 1'b0;
      acc_last_q  <= '0;
      acc_cover_q <= 1'b0;
      acc_pass_q  <= 1'b0;
      upd_q       <= '0;
    end else begin
      if (s2_tag_q.valid) begin
        acc_count_q <= new_count;
        acc_found_q <= new_found;
        acc_last_q  <= new_last;
        acc_cover_q <= new_cover;
        acc_pass_q  <= new_pass;
      end
      upd_q.valid <= s2_tag_q.valid && s2_tag_q.last;
      if (s2_tag_q.valid && s2_tag_q.last) begin
        upd_q.ctx   <= s2_tag_q.ctx;
        upd_q.scan  <= s2_tag_q.scan;
        upd_q.count <= new_count;
        upd_q.found <= new_found;
        upd_q.last  <= new_last;
        upd_q.err   <= !new_cover || new_pass;
      end
    end
  end

  assign upd_o  = upd_q;
  assign busy_o = active_q || s1_tag_q.valid || s2_tag_q.valid || upd_q.valid;

  // Assertions
  `THB_ASSERT(start_when_free, start_i |-> free_o)
  `THB_ASSERT(start_has_entries, start_i |-> job_i.width != '0 && job_i.len_words != '0)
  `THB_ASSERT(valid_entries_first, ((s1_valid_q + 1'b1) & s1_valid_q) == '0)
  `THB_ASSERT(issue_below_hi, active_q |-> base_q <= BaseW'(tag_q.hi))
  `THB_ASSERT_PAST(one_last_per_job,
                   s2_tag_q.valid && s2_tag_q.last |=> !s2_tag_q.valid || s2_tag_q.first)
  for (genvar e = 0; e < RlLaneEntries; e++) begin : g_entry_assert
    `THB_ASSERT(entry_has_length, s1_valid_q[e] |-> s1_end_q[e] > s1_start_q[e])
  end

endmodule
