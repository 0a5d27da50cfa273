// Scrub candidate scan
//
// From the cursor we read each LB's directory entry and, for a nonzero entry,
// the descriptor header, both through the cache with one read in flight. An LB
// is a candidate when its header names it and is old and page-mapped enough.
// The scan stops at the first candidate or after the per-token LB budget, and
// the cursor moves past the last LB looked at. The last two LBs rewritten are
// passed over until their headers show the rewrite committed.
module thb_scrub_scan
  import thb_pkg::*;
  import thb_scrub_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t                  cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [TimestampW-1:0] timestamp_i,

    input  logic start_i,
    output logic done_o,

    // LB whose rewrite just ended
    input logic            mark_i,
    input logic [LbnW-1:0] mark_lbn_i,
    input logic            clear_i,

    output logic            found_o,
    output logic [LbnW-1:0] lbn_o,

    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input  thb_cache_rsp_t cache_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic mem_err_o,
    output logic busy_o,
    output logic work_o
);

  `include "thb_assert.svh"

  localparam int unsigned DirGroupW = LbnW - LineWordW;
  localparam int unsigned GranuleW = LineOffW - GranuleOffW;

  thb_scrub_scan_e state_q;
  thb_scrub_scan_e state_d;
  logic [LbnW-1:0] cursor_q;
  logic [LbnW-1:0] cursor_next;
  logic [ScrubScanW-1:0] left_q;
  logic stop_q;

  // Directory line kept for the next LBs of its group
  logic [LineW-1:0] dir_line_q;
  logic dir_valid_q;
  logic [DirGroupW-1:0] dir_group_q;
  logic dir_hit;
  logic [LineAddrW-1:0] dir_line;
  logic [DirEntryW-1:0] entry_q;
  logic [AddrW-GranuleOffW-1:0] hdr_addr;

  // Header and its checks
  logic [GranuleW-1:0] granule_q;
  logic [CountW-1:0] hdr_pm_count_q;
  logic [LbnW-1:0] hdr_lbn_q;
  logic [TimestampW-1:0] hdr_stamp_q;
  // Only the LBN, the page-mapped count and the timestamp are checked
  // verilator lint_off UNUSEDSIGNAL
  thb_desc_hdr_t hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic [TimestampW-1:0] age_q;
  logic lbn_ok_q;
  logic count_ok_q;
  logic candidate;

  // Marks of the last two rewrites, newest first
  localparam int unsigned NumMarks = 2;
  logic [NumMarks-1:0] mark_valid_q;
  logic [NumMarks-1:0][LbnW-1:0] mark_lbn_q;
  logic [NumMarks-1:0][TimestampW-1:0] mark_stamp_q;
  logic [NumMarks-1:0] mark_hit;
  logic [NumMarks-1:0] mark_early;
  logic [NumMarks-1:0] early_q;
  logic [NumMarks-1:0] landed_q;

  // Request register
  logic req_valid_q;
  logic [CacheReqIdW-1:0] req_id_q;
  logic [LineAddrW-1:0] req_line_q;
  logic rsp_ok;
  logic skip_scan;

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  assign dir_line = cfg_i.dir_base[AddrW-1:LineOffW] + LineAddrW'(cursor_q[LbnW-1:LineWordW]);
  assign dir_hit = dir_valid_q && (dir_group_q == cursor_q[LbnW-1:LineWordW]);
  // The entry is registered before this add, which keeps the line mux off the path
  assign hdr_addr = cfg_i.heap_base[AddrW-1:GranuleOffW] + (AddrW - GranuleOffW)'(entry_q);
  assign cursor_next = (cursor_q + 1'b1 >= cfg_i.lb_count) ? '0 : cursor_q + 1'b1;
  assign rsp_ok = (cache_rsp_i.status == CacheOk);
  assign skip_scan = (cfg_i.scrub_scan == '0) || (cfg_i.lb_count == '0);
  assign hdr = cache_rsp_i.data[DescHdrW*granule_q+:DescHdrW];

  // A header dated before the end stamp is one whose difference lands in the
  // upper half of the timestamp range
  for (genvar mark = 0; mark < NumMarks; mark++) begin : g_mark
    logic [TimestampW-1:0] since_end;
    assign since_end = hdr_stamp_q - mark_stamp_q[mark];
    assign mark_hit[mark] = mark_valid_q[mark] && (mark_lbn_q[mark] == cursor_q) &&
        (hdr_lbn_q == cursor_q);
    assign mark_early[mark] = since_end[TimestampW-1];
  end

  // Age modulo 2^28, so a timestamp that wrapped still gives the right age
  assign candidate = lbn_ok_q && count_ok_q && (age_q >= cfg_i.scrub_age) && (early_q == '0);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ScanIdle: begin
        if (start_i && !skip_scan) begin
          state_d = ScanDirReq;
        end
      end
      ScanDirReq: state_d = dir_hit ? ScanEntry : ScanDirWait;
      ScanDirWait: begin
        if (cache_rsp_valid_i) begin
          state_d = rsp_ok ? ScanEntry : ScanNext;
        end
      end
      ScanEntry: state_d = (entry_q == '0) ? ScanNext : ScanHdrWait;
      ScanHdrWait: begin
        if (cache_rsp_valid_i) begin
          state_d = rsp_ok ? ScanHdrAge : ScanNext;
        end
      end
      ScanHdrAge: state_d = ScanCheck;
      ScanCheck: state_d = ScanNext;
      ScanNext: begin
        if (stop_q || left_q == ScrubScanW'(1)) begin
          state_d = ScanIdle;
        end else begin
          state_d = ScanDirReq;
        end
      end
      default: state_d = ScanIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ScanIdle;
      cursor_q     <= '0;
      left_q       <= '0;
      stop_q       <= 1'b0;
      dir_valid_q  <= 1'b0;
      dir_group_q  <= '0;
      granule_q    <= '0;
      age_q        <= '0;
      lbn_ok_q     <= 1'b0;
      count_ok_q   <= 1'b0;
      mark_valid_q <= '0;
      mark_lbn_q   <= '0;
      mark_stamp_q <= '0;
      early_q      <= '0;
      landed_q     <= '0;
    end else begin
      state_q <= state_d;

      // A new scan starts with no directory line, since the entries may have moved
      if (state_q == ScanIdle && start_i) begin
        left_q      <= cfg_i.scrub_scan;
        stop_q      <= 1'b0;
        dir_valid_q <= 1'b0;
        if (cursor_q >= cfg_i.lb_count) begin
          cursor_q <= '0;
        end
      end

      if (state_q == ScanDirWait && cache_rsp_valid_i) begin
        dir_valid_q <= rsp_ok;
        dir_group_q <= cursor_q[LbnW-1:LineWordW];
      end

      if (state_q == ScanEntry) begin
        granule_q <= hdr_addr[GranuleW-1:0];
      end

      if (state_q == ScanHdrAge) begin
        age_q      <= timestamp_i - hdr_stamp_q;
        lbn_ok_q   <= (hdr_lbn_q == cursor_q);
        count_ok_q <= (hdr_pm_count_q != '0) && (hdr_pm_count_q >= cfg_i.scrub_count);
        early_q    <= mark_hit & mark_early;
        landed_q   <= mark_hit & ~mark_early;
      end

      // A header at or after the end stamp shows the rewrite committed
      if (state_q == ScanCheck) begin
        mark_valid_q <= mark_valid_q & ~landed_q;
      end

      // Only while the scan is idle, as the rewrite ends
      if (mark_i) begin
        mark_valid_q <= {mark_valid_q[0], 1'b1};
        mark_lbn_q   <= {mark_lbn_q[0], mark_lbn_i};
        mark_stamp_q <= {mark_stamp_q[0], timestamp_i};
      end
      if (clear_i) begin
        mark_valid_q <= '0;
      end

      if (state_q == ScanCheck && candidate) begin
        stop_q <= 1'b1;
      end

      if (state_q == ScanNext) begin
        cursor_q <= cursor_next;
        left_q   <= left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ScanDirWait && cache_rsp_valid_i) begin
      dir_line_q <= cache_rsp_i.data;
      entry_q    <= cache_rsp_i.data[32*cursor_q[LineWordW-1:0]+:DirEntryW];
    end
    if (state_q == ScanDirReq) begin
      entry_q <= dir_line_q[32*cursor_q[LineWordW-1:0]+:DirEntryW];
    end
    if (state_q == ScanHdrWait && cache_rsp_valid_i) begin
      hdr_pm_count_q <= hdr.pm_count;
      hdr_lbn_q      <= hdr.lbn;
      hdr_stamp_q    <= hdr.timestamp;
    end
  end

  // ---------------------------------------------------------------------------
  // Cache requests
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_id_q    <= '0;
      req_line_q  <= '0;
    end else if (state_q == ScanDirReq && !dir_hit) begin
      req_valid_q <= 1'b1;
      req_id_q    <= ScanIdDir;
      req_line_q  <= dir_line;
    end else if (state_q == ScanEntry && entry_q != '0) begin
      req_valid_q <= 1'b1;
      req_id_q    <= ScanIdHdr;
      req_line_q  <= hdr_addr[AddrW-GranuleOffW-1:GranuleW];
    end else if (cache_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_comb begin
    cache_req_o      = '0;
    cache_req_o.op   = CacheRead;
    cache_req_o.id   = req_id_q;
    cache_req_o.line = req_line_q;
  end

  assign cache_req_valid_o = req_valid_q;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  assign found_o = (state_q == ScanCheck) && candidate;
  assign lbn_o = cursor_q;
  assign done_o = (state_q == ScanNext && (stop_q || left_q == ScrubScanW'(1))) ||
      (state_q == ScanIdle && start_i && skip_scan);
  assign mem_err_o = cache_rsp_valid_i && !rsp_ok;
  assign busy_o = (state_q != ScanIdle);

  // The clock may stop only while a read is out and nothing has come back
  assign work_o = (state_q == ScanIdle) ? start_i :
      !((state_q inside {ScanDirWait, ScanHdrWait}) && !cache_rsp_valid_i &&
        !(req_valid_q && cache_req_ready_i));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(cache_req_ready_known, cache_req_ready_i)
  `THB_ASSERT_KNOWN(cache_rsp_valid_known, cache_rsp_valid_i)
  `THB_ASSERT_HANDSHAKE(cache_req_stable, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT(rsp_expected, cache_rsp_valid_i |-> state_q inside {ScanDirWait, ScanHdrWait})
  `THB_ASSERT(rsp_after_req, cache_rsp_valid_i |-> !req_valid_q)
  `THB_ASSERT(rsp_id, cache_rsp_valid_i |-> cache_rsp_i.id == req_id_q)
  `THB_ASSERT(start_when_idle, start_i |-> state_q == ScanIdle)
  `THB_ASSERT(mark_when_idle, mark_i |-> state_q == ScanIdle)
  `THB_ASSERT(dir_base_aligned, busy_o |-> cfg_i.dir_base[LineOffW-1:0] == '0)
  `THB_ASSERT(cursor_in_range, state_q inside {ScanDirReq, ScanCheck} |-> cursor_q < cfg_i.lb_count)

endmodule
