// Lookup engine internal types
package thb_lookup_pkg;

  import thb_pkg::*;

  // Contexts and cache request ids
  localparam int unsigned NumCtx = 16;
  localparam int unsigned CtxW = 4;
  localparam int unsigned SlotIdW = 4;
  localparam int unsigned NumScans = 3;
  localparam int unsigned ScanIdxW = 2;
  localparam int unsigned MaxScanLines = 3;
  localparam int unsigned LineIdxW = 2;

  // Offsets from the first bit of the line holding the header
  localparam int unsigned RelBitW = 16;
  localparam int unsigned RelLineW = RelBitW - 9;
  localparam int unsigned LineBitW = 9;
  localparam int unsigned WordOffW = 8;

  // Run-length decode
  localparam int unsigned RlMaxWords = 31;
  localparam int unsigned RlMapW = RlMaxWords * 32;
  localparam int unsigned RlRemW = 10;
  localparam int unsigned RlLanes = 4;
  // A lane decodes four entries a cycle, or eight of up to five bits
  localparam int unsigned RlLaneEntries = 8;
  localparam int unsigned RlWideEntries = 4;
  localparam int unsigned RlNarrowMaxWidth = 3;
  localparam int unsigned RlMaxEntryW = 9;
  localparam int unsigned RlLenW = 9;
  localparam int unsigned RlPosW = 13;
  localparam int unsigned RlBufAddrW = CtxW + ScanIdxW + LineIdxW;
  localparam int unsigned RlBufDepth = 2 ** RlBufAddrW;

  // Cache request slots, one outstanding request each
  typedef enum logic [SlotIdW-1:0] {
    SlotDir   = 4'd0,
    SlotHdr   = 4'd1,
    SlotExt   = 4'd2,
    SlotScanA = 4'd3,
    SlotScanB = 4'd6,
    SlotScanC = 4'd9,
    SlotPpa   = 4'd12
  } thb_lookup_slot_e;
  localparam int unsigned NumSlots = 14;

  // The header line and the line after it stay in the line buffer, in the
  // places no scan uses
  localparam logic [ScanIdxW-1:0] KeptLines = 2'd3;

  // Scan A holds am and then cm1, scan B sm, scan C cm0
  localparam logic [ScanIdxW-1:0] ScanA = 2'd0;
  localparam logic [ScanIdxW-1:0] ScanB = 2'd1;
  localparam logic [ScanIdxW-1:0] ScanC = 2'd2;

  typedef enum logic [2:0] {
    CtxIdle    = 3'd0,
    CtxWait    = 3'd1,
    CtxStepReq = 3'd2,
    CtxStep    = 3'd3,
    CtxReply   = 3'd4
  } thb_lookup_state_e;

  typedef enum logic [2:0] {
    PhDir   = 3'd0,
    PhHdr   = 3'd1,
    PhMapA  = 3'd2,
    PhMapB  = 3'd3,
    PhFinal = 3'd4
  } thb_lookup_phase_e;

  // One range scan over a map: rank, last one and coverage of [lo, hi]
  typedef struct packed {
    logic                 active;
    logic                 rl;
    logic                 invert;
    logic [MapWidthW-1:0] width;
    logic [MapLenW-1:0]   len_words;
    logic [RelBitW-1:0]   bit0;
    logic [PosW-1:0]      lo;
    logic [PosW-1:0]      hi;
    logic [LineBitW-1:0]  lo_bit;
    logic [LineBitW-1:0]  hi_bit;
    logic [RelLineW-1:0]  first_line;
    logic [LineIdxW-1:0]  num_lines;
    logic [LineIdxW-1:0]  lines_seen;
    logic                 first_kept;
    logic [ScanIdxW-1:0]  first_place;
    logic [LineIdxW-1:0]  first_idx;
    logic                 queued;
    logic                 done;
    logic [CountW-1:0]    count;
    logic                 found;
    logic [PosW-1:0]      last;
    logic                 err;
  } thb_lookup_scan_t;

  typedef struct packed {
    logic                active;
    logic [RelLineW-1:0] first_line;
    logic [LineIdxW-1:0] num_lines;
    logic [LineBitW-1:0] bit_off;
    logic [LineIdxW-1:0] lines_seen;
    logic                done;
    thb_ppa_entry_t      entry;
  } thb_lookup_ppa_t;

  typedef struct packed {
    thb_lookup_state_e               state;
    thb_lookup_phase_e               phase;
    logic [NumSlots-1:0]             pending;
    logic [NumSlots-1:0]             spec;
    logic [NumSlots-1:0]             outstanding;
    logic                            err_mem;
    thb_lookup_class_e               cls;
    logic [TagW-1:0]                 id;
    logic [LpnW-1:0]                 lpn;
    logic [AddrW-1:0]                addr;
    logic [DirEntryW-1:0]            entry;
    logic                            flag_bp1;
    logic                            flag_am;
    logic                            flag_cm;
    logic                            flag_sm;
    logic [SizeClassW-1:0]           size_class;
    logic [LbnW-1:0]                 lbn;
    logic [CountW-1:0]               num_ppa;
    logic [PuaW-1:0]                 bp0;
    logic [PuaW-1:0]                 bp1;
    thb_map_hdr_word_t               map_hdr;
    logic                            ext_read;
    logic [RelBitW-1:0]              cm1_bit0;
    logic [RelBitW-1:0]              ppa_bit0;
    logic                            am_bit;
    logic [PosW-1:0]                 pbase;
    thb_lookup_scan_t [NumScans-1:0] scan;
    thb_lookup_ppa_t                 ppa;
    thb_rsp_status_e                 status;
    logic [SlotW-1:0]                slot;
    logic [PuaW-1:0]                 pua;
    logic                            unlock_sent;
    logic                            unlock_done;
  } thb_lookup_ctx_t;

  // am[p] from a finished scan A: am over [p, p] with SM, else inverted am
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic am_bit_of(thb_lookup_ctx_t ctx);
    if (ctx.flag_sm) begin
      return ctx.scan[ScanA].found;
    end
    return !(ctx.scan[ScanA].found && (ctx.scan[ScanA].last == ctx.lpn[PosW-1:0]));
  endfunction

  // Map A reads sm and cm0 before am[p] is known, but decodes only the one
  // that am[p] selects
  function automatic logic scan_needed(thb_lookup_ctx_t ctx, logic [ScanIdxW-1:0] scan);
    if ((ctx.phase != PhMapA) || (scan == ScanA)) begin
      return 1'b1;
    end
    if (!ctx.scan[ScanA].done) begin
      return 1'b0;
    end
    return (scan == ScanB) ? !am_bit_of(ctx) : am_bit_of(ctx);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Request slots of a scan
  function automatic logic [NumSlots-1:0] scan_slots(logic [ScanIdxW-1:0] scan);
    case (scan)
      ScanA:   return NumSlots'(7) << SlotScanA;
      ScanB:   return NumSlots'(7) << SlotScanB;
      default: return NumSlots'(7) << SlotScanC;
    endcase
  endfunction

  // Plain map line into the rank pipeline
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [ScanIdxW-1:0] scan;
    logic                invert;
    logic [LineBitW-1:0] lo_bit;
    logic [LineBitW-1:0] hi_bit;
    logic [RelBitW-1:0]  line_bit0;
    logic [RelBitW-1:0]  map_bit0;
  } thb_lookup_rank_tag_t;

  // Scan result written back into a context
  typedef struct packed {
    logic                valid;
    logic [CtxW-1:0]     ctx;
    logic [ScanIdxW-1:0] scan;
    logic [CountW-1:0]   count;
    logic                found;
    logic [PosW-1:0]     last;
    logic                err;
  } thb_lookup_scan_upd_t;

  // Run-length scan picked for decoding
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [ScanIdxW-1:0] scan;
  } thb_lookup_rl_id_t;

  // The same scan with what the decoder needs from its context
  typedef struct packed {
    logic [CtxW-1:0]      ctx;
    logic [ScanIdxW-1:0]  scan;
    logic [MapWidthW-1:0] width;
    logic [MapLenW-1:0]   len_words;
    logic [LineWordW-1:0] word0;
    logic [LineIdxW-1:0]  num_lines;
    logic                 first_kept;
    logic [ScanIdxW-1:0]  first_place;
    logic [LineIdxW-1:0]  first_idx;
    logic                 invert;
    logic [PosW-1:0]      lo;
    logic [PosW-1:0]      hi;
  } thb_lookup_rl_job_t;

  // A returned line, steered by its slot
  typedef struct packed {
    logic                 valid;
    logic [CtxW-1:0]      ctx;
    logic [SlotIdW-1:0]   slot;
    logic                 err;
    logic                 dir;
    logic [DirEntryW-1:0] entry;
    logic                 header;
    thb_desc_hdr_t        hdr;
    logic                 tail;
    logic [PuaW-1:0]      bp1;
    thb_map_hdr_word_t    map_hdr;
    logic                 need_ext;
    logic                 kept;
    logic                 rl_line;
    logic [ScanIdxW-1:0]  scan;
    logic                 ppa_line;
    logic [PpaEntryW-1:0] ppa_bits;
  } thb_lookup_line_upd_t;

endpackage
