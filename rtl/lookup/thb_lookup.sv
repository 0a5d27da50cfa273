// Lookup engine
//
// Sixteen contexts each translate one LPN, reading the directory entry, the
// descriptor header and then only the map and ppa lines that the position needs.
// They share one cache port, a rank pipeline for plain map lines, a four-lane
// run-length decoder and a step pipeline for the arithmetic between phases.
module thb_lookup
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Only the directory and heap placement are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input thb_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic            req_valid_i,
    output logic            req_ready_o,
    input  thb_lookup_req_t req_i,

    output logic            rsp_valid_o,
    input  logic            rsp_ready_i,
    output thb_lookup_rsp_t rsp_o,

    output logic        unlock_valid_o,
    input  logic        unlock_ready_i,
    output thb_unlock_t unlock_o,

    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    input  thb_cache_rsp_t cache_rsp_i,

    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  // -------------------------------------------------------------------------
  // Clock gate
  // -------------------------------------------------------------------------

  // The cache gives no warning before a response, so its valid goes into the
  // enable directly. The gate latches the enable while the clock is low, so a
  // glitch on it before the rising edge never reaches the gated clock.
  logic clk_gated;
  logic busy;
  logic clk_en;
  logic clk_en_q;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  assign clk_en = busy || cache_rsp_valid_i || (req_valid_i && req_ready_o);

  // The activity counter takes the enable a cycle late from a flop on the free
  // clock, which keeps the ports out of a path straight through the engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  // -------------------------------------------------------------------------
  // Units
  // -------------------------------------------------------------------------

  thb_lookup_ctx_t [ NumCtx-1:0] ctx_q;
  thb_lookup_ctx_t [ NumCtx-1:0] ctx_d;
  logic            [ NumCtx-1:0] ctx_idle;
  logic            [ NumCtx-1:0] ctx_ready_to_step;
  logic            [ NumCtx-1:0] ctx_resolve;

  // Issue
  logic                          grant_valid;
  logic            [   CtxW-1:0] grant_ctx;
  logic            [SlotIdW-1:0] grant_slot;
  logic                          issue_busy;

  thb_lookup_issue u_issue (
      .clk_i        (clk_gated),
      .rst_ni,
      .ctx_i        (ctx_q),
      .grant_valid_o(grant_valid),
      .grant_ctx_o  (grant_ctx),
      .grant_slot_o (grant_slot),
      .cache_req_valid_o,
      .cache_req_ready_i,
      .cache_req_o,
      .busy_o       (issue_busy)
  );

  // Returned lines
  thb_lookup_line_upd_t                  line_upd;
  logic                                  rank_valid;
  thb_lookup_rank_tag_t                  rank_tag;
  logic                 [     LineW-1:0] rank_data;
  logic                                  buf_we;
  logic                 [RlBufAddrW-1:0] buf_waddr;
  logic                 [     LineW-1:0] buf_wdata;
  logic                                  buf_re;
  logic                 [RlBufAddrW-1:0] buf_raddr;
  logic                 [     LineW-1:0] buf_rdata;
  logic                                  line_busy;

  thb_lookup_line u_line (
      .clk_i       (clk_gated),
      .rst_ni,
      .cache_rsp_valid_i,
      .cache_rsp_i,
      .ctx_i       (ctx_q),
      .upd_o       (line_upd),
      .rank_valid_o(rank_valid),
      .rank_tag_o  (rank_tag),
      .rank_data_o (rank_data),
      .buf_we_o    (buf_we),
      .buf_waddr_o (buf_waddr),
      .buf_wdata_o (buf_wdata),
      .busy_o      (line_busy)
  );

  // Plain map lines
  thb_lookup_scan_upd_t rank_upd;
  logic                 rank_busy;

  thb_lookup_rank u_rank (
      .clk_i     (clk_gated),
      .rst_ni,
      .in_valid_i(rank_valid),
      .in_tag_i  (rank_tag),
      .in_data_i (rank_data),
      .upd_o     (rank_upd),
      .busy_o    (rank_busy)
  );

  // Run-length map lines wait here until their scan is complete
  thb_ram_1r1w #(
      .Depth(RlBufDepth),
      .Width(LineW)
  ) u_line_buf (
      .clk_i  (clk_gated),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata),
      .we_i   (buf_we),
      .waddr_i(buf_waddr),
      .wdata_i(buf_wdata)
  );

  logic                               rl_pick;
  thb_lookup_rl_id_t                  rl_pick_id;
  thb_lookup_scan_upd_t [RlLanes-1:0] rl_upd;
  logic                               rl_busy;

  thb_lookup_rl u_rl (
      .clk_i      (clk_gated),
      .rst_ni,
      .ctx_i      (ctx_q),
      .pick_o     (rl_pick),
      .pick_id_o  (rl_pick_id),
      .buf_re_o   (buf_re),
      .buf_raddr_o(buf_raddr),
      .buf_rdata_i(buf_rdata),
      .upd_o      (rl_upd),
      .busy_o     (rl_busy)
  );

  // Steps between phases
  logic            [NumCtx-1:0] step_grant;
  logic                         step_wb_valid;
  logic            [  CtxW-1:0] step_wb_ctx;
  thb_lookup_ctx_t              step_wb;
  logic                         step_busy;

  thb_lookup_step u_step (
      .clk_i     (clk_gated),
      .rst_ni,
      .ctx_i     (ctx_q),
      .ready_i   (ctx_ready_to_step),
      .grant_o   (step_grant),
      .wb_valid_o(step_wb_valid),
      .wb_ctx_o  (step_wb_ctx),
      .wb_o      (step_wb),
      .busy_o    (step_busy)
  );

  // Unlock and response
  logic            unlock_load;
  logic [CtxW-1:0] unlock_load_ctx;
  logic            unlock_ack;
  logic [CtxW-1:0] unlock_ack_ctx;
  logic            rsp_load;
  logic [CtxW-1:0] rsp_load_ctx;
  logic            reply_busy;

  thb_lookup_reply u_reply (
      .clk_i            (clk_gated),
      .rst_ni,
      .ctx_i            (ctx_q),
      .unlock_load_o    (unlock_load),
      .unlock_load_ctx_o(unlock_load_ctx),
      .unlock_ack_o     (unlock_ack),
      .unlock_ack_ctx_o (unlock_ack_ctx),
      .rsp_load_o       (rsp_load),
      .rsp_load_ctx_o   (rsp_load_ctx),
      .unlock_valid_o,
      .unlock_ready_i,
      .unlock_o,
      .rsp_valid_o,
      .rsp_ready_i,
      .rsp_o,
      .busy_o           (reply_busy)
  );

  // -------------------------------------------------------------------------
  // Contexts
  // -------------------------------------------------------------------------

  logic [CtxW-1:0] free_idx;
  logic            accept;
  logic            ready_q;
  logic            ready_d;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_flags
    logic drop_sm;
    logic drop_cm0;
    assign ctx_idle[c] = (ctx_q[c].state == CtxIdle);
    assign drop_sm = ctx_q[c].scan[ScanB].active && !scan_needed(ctx_q[c], ScanB);
    assign drop_cm0 = ctx_q[c].scan[ScanC].active && !scan_needed(ctx_q[c], ScanC);
    assign ctx_resolve[c] = (ctx_q[c].state == CtxWait) && (ctx_q[c].phase == PhMapA) &&
        ctx_q[c].scan[ScanA].done && ((ctx_q[c].spec != '0) || drop_sm || drop_cm0);
    assign ctx_ready_to_step[c] = (ctx_q[c].state == CtxWait) && (ctx_q[c].phase != PhDir) &&
        (ctx_q[c].pending == '0) &&
        (ctx_q[c].outstanding == '0) && (!ctx_q[c].scan[ScanA].active || ctx_q[c].scan[ScanA].done) &&
        (!ctx_q[c].scan[ScanB].active || ctx_q[c].scan[ScanB].done) &&
        (!ctx_q[c].scan[ScanC].active || ctx_q[c].scan[ScanC].done) &&
        (!ctx_q[c].ppa.active || ctx_q[c].ppa.done);
  end

  always_comb begin
    free_idx = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (ctx_idle[c]) begin
        free_idx = CtxW'(c);
      end
    end
  end

  assign req_ready_o = ready_q;
  assign accept      = req_valid_i && ready_q;

  // Directory entry, the cycle after it is captured: the descriptor start and
  // the checks that need no header, without a pass through the step pipeline
  logic                            dir_valid_q;
  logic            [     CtxW-1:0] dir_ctx_q;
  logic                            dir_err_q;
  logic            [DirEntryW-1:0] dir_entry_q;
  logic            [    AddrW-1:0] dir_start;
  logic                            dir_bound_bad;
  thb_rsp_status_e                 dir_status;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_valid_q <= 1'b0;
    end else begin
      dir_valid_q <= line_upd.dir;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (line_upd.dir) begin
      dir_ctx_q   <= line_upd.ctx;
      dir_err_q   <= line_upd.err;
      dir_entry_q <= line_upd.entry;
    end
  end

  assign dir_start = cfg_i.heap_base + {4'd0, dir_entry_q, GranuleOffW'(0)};
  assign dir_bound_bad = (AddrW + 1)'({{1'b0, dir_entry_q} + 1'b1, GranuleOffW'(0)}) >
      (AddrW + 1)'(cfg_i.heap_size);

  always_comb begin
    if (dir_err_q) begin
      dir_status = RspErrMem;
    end else if (dir_entry_q == '0) begin
      dir_status = RspUnmapped;
    end else if (dir_bound_bad) begin
      dir_status = RspErrDesc;
    end else begin
      dir_status = RspOk;
    end
  end

  // Scan results
  function automatic thb_lookup_scan_t add_line(thb_lookup_scan_t scan, logic [CountW-1:0] count,
                                                logic found, logic [PosW-1:0] last, logic err);
    thb_lookup_scan_t result;
    result            = scan;
    result.err        = scan.err || err;
    result.count      = scan.count + count;
    result.lines_seen = scan.lines_seen + 1'b1;
    result.done       = (scan.lines_seen + 1'b1 == scan.num_lines);
    if (found) begin
      result.found = 1'b1;
      if (!scan.found || (last > scan.last)) begin
        result.last = last;
      end
    end
    return result;
  endfunction

  always_comb begin
    ctx_d = ctx_q;

    for (int c = 0; c < NumCtx; c++) begin
      // Step write-back replaces the context; nothing else touches a stepping one
      if (step_wb_valid && (step_wb_ctx == CtxW'(c))) begin
        ctx_d[c] = step_wb;
      end

      if (ctx_ready_to_step[c]) begin
        ctx_d[c].state = CtxStepReq;
      end

      if (step_grant[c]) begin
        ctx_d[c].state = CtxStep;
      end

      // Issue
      if (grant_valid && (grant_ctx == CtxW'(c))) begin
        ctx_d[c].pending[grant_slot]     = 1'b0;
        ctx_d[c].outstanding[grant_slot] = 1'b1;
      end

      // Returned line
      if (line_upd.valid && (line_upd.ctx == CtxW'(c))) begin
        ctx_d[c].outstanding[line_upd.slot] = 1'b0;
        if (line_upd.err) begin
          ctx_d[c].err_mem = 1'b1;
        end
        if (line_upd.dir) begin
          ctx_d[c].entry = line_upd.entry;
        end
        if (line_upd.header) begin
          ctx_d[c].flag_bp1   = line_upd.hdr.flag_bp1;
          ctx_d[c].flag_am    = line_upd.hdr.flag_am;
          ctx_d[c].flag_cm    = line_upd.hdr.flag_cm;
          ctx_d[c].flag_sm    = line_upd.hdr.flag_sm;
          ctx_d[c].size_class = line_upd.hdr.size_class;
          ctx_d[c].lbn        = line_upd.hdr.lbn;
          ctx_d[c].num_ppa    = line_upd.hdr.num_ppa;
          ctx_d[c].bp0        = line_upd.hdr.bp0;
        end
        if (line_upd.tail) begin
          ctx_d[c].bp1     = line_upd.bp1;
          ctx_d[c].map_hdr = line_upd.map_hdr;
        end
        if (line_upd.need_ext) begin
          ctx_d[c].pending[SlotExt] = 1'b1;
        end
        if (line_upd.kept && (line_upd.slot == SlotExt)) begin
          ctx_d[c].ext_read = 1'b1;
        end
        if (line_upd.rl_line) begin
          ctx_d[c].scan[line_upd.scan].lines_seen = ctx_q[c].scan[line_upd.scan].lines_seen + 1'b1;
        end
        if (line_upd.ppa_line) begin
          ctx_d[c].ppa.entry      = ctx_q[c].ppa.entry | line_upd.ppa_bits;
          ctx_d[c].ppa.lines_seen = ctx_q[c].ppa.lines_seen + 1'b1;
          ctx_d[c].ppa.done       = (ctx_q[c].ppa.lines_seen + 1'b1 == ctx_q[c].ppa.num_lines);
        end
      end

      // Plain scan line counted
      if (rank_upd.valid && (rank_upd.ctx == CtxW'(c))) begin
        ctx_d[c].scan[rank_upd.scan] = add_line(ctx_q[c].scan[rank_upd.scan], rank_upd.count,
                                                rank_upd.found, rank_upd.last, rank_upd.err);
      end

      // Run-length scan picked, and decoded by one of the lanes
      if (rl_pick && (rl_pick_id.ctx == CtxW'(c))) begin
        ctx_d[c].scan[rl_pick_id.scan].queued = 1'b1;
      end
      for (int l = 0; l < RlLanes; l++) begin
        if (rl_upd[l].valid && (rl_upd[l].ctx == CtxW'(c))) begin
          ctx_d[c].scan[rl_upd[l].scan].count = rl_upd[l].count;
          ctx_d[c].scan[rl_upd[l].scan].found = rl_upd[l].found;
          ctx_d[c].scan[rl_upd[l].scan].last  = rl_upd[l].last;
          ctx_d[c].scan[rl_upd[l].scan].err   = rl_upd[l].err;
          ctx_d[c].scan[rl_upd[l].scan].done  = 1'b1;
        end
      end

      // Once am[p] is known, Map A drops the one of sm and cm0 it does not
      // use, with whatever of its lines are not yet read, and reads the other
      // at full priority
      if (ctx_resolve[c]) begin
        for (int s = 1; s < NumScans; s++) begin
          if (!scan_needed(ctx_q[c], ScanIdxW'(s))) begin
            ctx_d[c].scan[s].active = 1'b0;
            ctx_d[c].pending = ctx_d[c].pending & ~scan_slots(ScanIdxW'(s));
          end
        end
        ctx_d[c].spec = '0;
      end

      // Header read, or the answer without one
      if (dir_valid_q && (dir_ctx_q == CtxW'(c))) begin
        if (dir_status == RspOk) begin
          ctx_d[c].phase   = PhHdr;
          ctx_d[c].addr    = dir_start;
          ctx_d[c].pending = NumSlots'(1) << SlotHdr;
        end else begin
          ctx_d[c].state  = CtxReply;
          ctx_d[c].phase  = PhFinal;
          ctx_d[c].status = dir_status;
          ctx_d[c].pua    = PuaNull;
          ctx_d[c].slot   = '0;
        end
      end

      // Unlock and response
      if (unlock_load && (unlock_load_ctx == CtxW'(c))) begin
        ctx_d[c].unlock_sent = 1'b1;
      end
      if (unlock_ack && (unlock_ack_ctx == CtxW'(c))) begin
        ctx_d[c].unlock_done = 1'b1;
      end
      if (rsp_load && (rsp_load_ctx == CtxW'(c))) begin
        ctx_d[c].state = CtxIdle;
      end

      // New lookup
      if (accept && (free_idx == CtxW'(c))) begin
        ctx_d[c]         = '0;
        ctx_d[c].state   = CtxWait;
        ctx_d[c].phase   = PhDir;
        ctx_d[c].pending = NumSlots'(1) << SlotDir;
        ctx_d[c].cls     = req_i.cls;
        ctx_d[c].id      = req_i.id;
        ctx_d[c].lpn     = req_i.lpn;
        ctx_d[c].addr    = cfg_i.dir_base + AddrW'({req_i.lpn[LpnW-1:PosW], 2'b00});
        ctx_d[c].status  = RspOk;
      end
    end
  end

  // Contexts leave idle only by accept and return only by a response load
  always_comb begin
    logic [NumCtx-1:0] still_idle;
    still_idle = ctx_idle;
    if (accept) begin
      still_idle[free_idx] = 1'b0;
    end
    ready_d = (still_idle != '0) || rsp_load;
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) begin
        ctx_q[c] <= '0;
      end
      ready_q <= 1'b0;
    end else begin
      ctx_q   <= ctx_d;
      ready_q <= ready_d;
    end
  end

  // -------------------------------------------------------------------------
  // Enable and events
  // -------------------------------------------------------------------------

  assign busy = issue_busy || line_busy || dir_valid_q || rank_busy || rl_busy || step_busy ||
      reply_busy || (|ctx_resolve) || (|step_grant) || (|ctx_ready_to_step) ||
      (ready_q != (|ctx_idle));

  // Event pulses leave a cycle after the response is taken, from flops on the
  // free clock, for the same reason as the enable
  thb_event_t events_d;
  thb_event_t events_q;

  always_comb begin
    events_d = '0;
    events_d.desc_err = rsp_valid_o && rsp_ready_i && (rsp_o.status == RspErrDesc);
    events_d.lookup_err_rsp = rsp_valid_o && rsp_ready_i &&
        ((rsp_o.status == RspErrDesc) || (rsp_o.status == RspErrMem));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign events_o = events_q;

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------

  `THB_ASSERT_HANDSHAKE(req_stable, req_valid_i, req_ready_o, req_i)
  `THB_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `THB_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o)
  `THB_ASSERT_KNOWN(unlock_valid_known, unlock_valid_o)
  `THB_ASSERT_KNOWN(cache_req_valid_known, cache_req_valid_o)
  `THB_ASSERT_KNOWN(cache_rsp_valid_known, cache_rsp_valid_i)
  `THB_ASSERT_KNOWN(clk_en_known, clk_en_o)
  // Nothing that changes a context may happen while the clock is off
  `THB_ASSERT(gated_contexts_hold, !clk_en |-> ctx_d == ctx_q && ready_d == ready_q)
  `THB_ASSERT(accept_into_idle, accept |-> ctx_idle[free_idx])
  `THB_ASSERT(line_scan_in_range,
              line_upd.valid && line_upd.rl_line |-> 32'(line_upd.scan) < NumScans)
  `THB_ASSERT(rank_scan_in_range, rank_upd.valid |-> 32'(rank_upd.scan) < NumScans)
  for (genvar l = 0; l < RlLanes; l++) begin : g_lane_assert
    `THB_ASSERT(rl_scan_in_range, rl_upd[l].valid |-> 32'(rl_upd[l].scan) < NumScans)
  end
  `THB_ASSERT(rl_pick_in_range, rl_pick |-> 32'(rl_pick_id.scan) < NumScans)
  `THB_ASSERT(
      dir_after_read,
      dir_valid_q |-> ctx_q[dir_ctx_q].phase == PhDir && ctx_q[dir_ctx_q].state == CtxWait && ctx_q[dir_ctx_q].pending == '0 && ctx_q[dir_ctx_q].outstanding == '0)
  `THB_ASSERT(response_needs_request,
              cache_rsp_valid_i |-> ctx_q[cache_rsp_i.id[CacheReqIdW-1:SlotIdW]].state != CtxIdle)

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_assert
    `THB_ASSERT(idle_is_empty,
                ctx_q[c].state == CtxIdle |-> ctx_q[c].pending == '0 && ctx_q[c].outstanding == '0)
    `THB_ASSERT(step_has_no_reads,
                ctx_q[c].state inside {CtxStepReq, CtxStep, CtxReply} |->
                ctx_q[c].pending == '0 && ctx_q[c].outstanding == '0)
    `THB_ASSERT(pending_not_outstanding, (ctx_q[c].pending & ctx_q[c].outstanding) == '0)
    `THB_ASSERT(one_unlock_per_lookup,
                unlock_load && unlock_load_ctx == CtxW'(c) |-> !ctx_q[c].unlock_sent)
    `THB_ASSERT(one_response_per_lookup,
                rsp_load && rsp_load_ctx == CtxW'(c) |-> ctx_q[c].state == CtxReply)
    `THB_ASSERT(response_after_unlock,
                rsp_load && rsp_load_ctx == CtxW'(c) |-> ctx_q[c].unlock_done)
    for (genvar s = 0; s < NumScans; s++) begin : g_scan_assert
      `THB_ASSERT(
          scan_done_after_lines,
          ctx_q[c].scan[s].done |-> ctx_q[c].scan[s].lines_seen == ctx_q[c].scan[s].num_lines)
    end
    `THB_ASSERT(ppa_done_after_lines,
                ctx_q[c].ppa.done |-> ctx_q[c].ppa.lines_seen == ctx_q[c].ppa.num_lines)
  end

endmodule
