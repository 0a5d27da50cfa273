// Cache response capture and steering
//
// Every cache response is registered, then steered by the slot in its id: the
// directory word, the header and the words after it go straight into the
// context, plain map lines go to the rank pipeline, run-length map lines go to
// the line buffer, and ppa lines give up their part of the 43-bit entry. The
// header line and the line after it are kept in the buffer too, for a
// run-length map that starts in them. When
// the last line of a run-length scan is in the buffer, the decoder can pick
// the scan.
module thb_lookup_line
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic           cache_rsp_valid_i,
    // Reads never carry a compare-and-swap result
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_cache_rsp_t cache_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input thb_lookup_ctx_t [NumCtx-1:0] ctx_i,

    output thb_lookup_line_upd_t upd_o,

    // Plain map line to the rank pipeline
    output logic                             rank_valid_o,
    output thb_lookup_rank_tag_t             rank_tag_o,
    output logic                 [LineW-1:0] rank_data_o,

    // Run-length map line to the buffer
    output logic                  buf_we_o,
    output logic [RlBufAddrW-1:0] buf_waddr_o,
    output logic [     LineW-1:0] buf_wdata_o,

    output logic busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned TailWords = 3;
  localparam int unsigned GranuleIdxW = LineOffW - GranuleOffW;
  localparam int unsigned GranuleWordW = LineWordW - GranuleIdxW;
  localparam int unsigned GranuleWords = 2 ** GranuleWordW;
  localparam logic [GranuleIdxW-1:0] LastGranule = '1;

  // Capture
  logic                       cap_valid_q;
  logic [     CtxW-1:0]       cap_ctx_q;
  logic [  SlotIdW-1:0]       cap_slot_q;
  logic                       cap_err_q;
  logic [LineWords-1:0][31:0] cap_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_valid_q <= 1'b0;
      cap_ctx_q   <= '0;
      cap_slot_q  <= '0;
      cap_err_q   <= 1'b0;
    end else begin
      cap_valid_q <= cache_rsp_valid_i;
      if (cache_rsp_valid_i) begin
        {cap_ctx_q, cap_slot_q} <= cache_rsp_i.id;
        cap_err_q <= (cache_rsp_i.status != CacheOk);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cache_rsp_valid_i) begin
      cap_data_q <= cache_rsp_i.data;
    end
  end

  // Slot decode, reading only a few fields of the context and scan
  /* verilator lint_off UNUSEDSIGNAL */
  thb_lookup_ctx_t                    ctx;
  thb_lookup_scan_t                   scan;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               is_scan;
  logic             [   ScanIdxW-1:0] scan_idx;
  logic             [   LineIdxW-1:0] line_idx;
  logic                               is_ppa;
  logic             [GranuleIdxW-1:0] header_pos;

  assign ctx        = ctx_i[cap_ctx_q];
  assign header_pos = ctx.addr[LineOffW-1:GranuleOffW];

  always_comb begin
    is_scan  = 1'b0;
    is_ppa   = 1'b0;
    scan_idx = '0;
    line_idx = '0;
    if ((cap_slot_q >= SlotScanA) && (cap_slot_q < SlotScanB)) begin
      is_scan  = 1'b1;
      scan_idx = ScanA;
      line_idx = LineIdxW'(cap_slot_q - SlotScanA);
    end else if ((cap_slot_q >= SlotScanB) && (cap_slot_q < SlotScanC)) begin
      is_scan  = 1'b1;
      scan_idx = ScanB;
      line_idx = LineIdxW'(cap_slot_q - SlotScanB);
    end else if ((cap_slot_q >= SlotScanC) && (cap_slot_q < SlotPpa)) begin
      is_scan  = 1'b1;
      scan_idx = ScanC;
      line_idx = LineIdxW'(cap_slot_q - SlotScanC);
    end else if (cap_slot_q >= SlotPpa) begin
      is_ppa   = 1'b1;
      line_idx = LineIdxW'(cap_slot_q - SlotPpa);
    end
  end

  assign scan = ctx.scan[scan_idx];

  // Header and the words after it
  thb_desc_hdr_t                       header;
  logic          [TailWords-1:0][31:0] tail;
  logic                                tail_bp1;
  logic                                is_ext;

  assign is_ext   = (cap_slot_q == SlotExt);
  assign header   = cap_data_q[GranuleWords*header_pos+:GranuleWords];
  assign tail_bp1 = is_ext ? ctx.flag_bp1 : header.flag_bp1;

  always_comb begin
    for (int w = 0; w < TailWords; w++) begin
      logic [LineWordW-1:0] word;
      word    = {header_pos, GranuleWordW'(0)} + LineWordW'(GranuleWords + w);
      tail[w] = is_ext ? cap_data_q[w] : cap_data_q[word];
    end
  end

  // ppa entry part in this line
  logic [PpaEntryW-1:0] ppa_bits;

  // Only the low 43 bits of the shifted line hold the entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    LineW-1:0] line_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign line_shifted = cap_data_q >> ctx.ppa.bit_off;

  always_comb begin
    if (line_idx == '0) begin
      ppa_bits = line_shifted[PpaEntryW-1:0];
    end else begin
      ppa_bits = {cap_data_q[1][PpaEntryW-33:0], cap_data_q[0]} << (LineBitW'(0) - ctx.ppa.bit_off);
    end
  end

  // Context update
  always_comb begin
    upd_o = '0;
    upd_o.valid = cap_valid_q;
    upd_o.ctx = cap_ctx_q;
    upd_o.slot = cap_slot_q;
    upd_o.err = cap_err_q;
    upd_o.dir = cap_valid_q && (cap_slot_q == SlotDir);
    upd_o.entry = cap_data_q[ctx.addr[LineOffW-1:2]];
    upd_o.header = cap_valid_q && (cap_slot_q == SlotHdr);
    upd_o.hdr = header;
    upd_o.tail = cap_valid_q &&
        (is_ext || ((cap_slot_q == SlotHdr) && (header_pos != LastGranule)));
    upd_o.bp1 = {tail[1][PuaW-33:0], tail[0]};
    upd_o.map_hdr = tail_bp1 ? tail[2] : tail[0];
    upd_o.need_ext = upd_o.header && !cap_err_q && (header_pos == LastGranule) &&
        (header.flag_bp1 || header.flag_am || header.flag_cm || header.flag_sm);
    upd_o.rl_line = cap_valid_q && is_scan && scan.active && scan.rl;
    upd_o.kept = cap_valid_q && (is_ext || (cap_slot_q == SlotHdr));
    upd_o.scan = scan_idx;
    upd_o.ppa_line = cap_valid_q && is_ppa;
    upd_o.ppa_bits = ppa_bits;
  end

  // Plain line to the rank pipeline
  assign rank_valid_o = cap_valid_q && is_scan && scan.active && !scan.rl;
  assign rank_data_o = cap_data_q;
  assign rank_tag_o.ctx = cap_ctx_q;
  assign rank_tag_o.scan = scan_idx;
  assign rank_tag_o.invert = scan.invert;
  assign rank_tag_o.lo_bit = (line_idx == '0) ? scan.lo_bit : '0;
  assign rank_tag_o.hi_bit = (line_idx == scan.num_lines - 1'b1) ? scan.hi_bit : '1;
  assign rank_tag_o.line_bit0 = {scan.first_line + RelLineW'(line_idx), LineBitW'(0)};
  assign rank_tag_o.map_bit0 = scan.bit0;

  // Run-length lines and the header lines to the buffer. A line of a scan
  // that am[p] has dropped is discarded.
  assign buf_we_o = upd_o.rl_line || upd_o.kept;
  assign buf_waddr_o          = upd_o.kept ? {cap_ctx_q, KeptLines, LineIdxW'(is_ext)} :
      {cap_ctx_q, scan_idx, line_idx};
  assign buf_wdata_o = cap_data_q;

  assign busy_o = cap_valid_q;

  // Assertions
  `THB_ASSERT(line_slot_in_range, cap_valid_q |-> 32'(cap_slot_q) < NumSlots)
  `THB_ASSERT(line_was_requested, cap_valid_q |-> ctx.outstanding[cap_slot_q])
  `THB_ASSERT(
      scan_line_in_range,
      cap_valid_q && is_scan && scan.active |-> line_idx < scan.num_lines && !(scan.first_kept && line_idx == '0))
  `THB_ASSERT(ppa_line_in_range,
              cap_valid_q && is_ppa |-> ctx.ppa.active && line_idx < ctx.ppa.num_lines)

endmodule
