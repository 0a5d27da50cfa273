// Line read issue
//
// Contexts with lines to read take turns, one line a cycle. The arbiter picks a
// context and its lowest pending slot, and the descriptor's line address plus
// the line's offset from the header line go straight into the request register,
// which holds until the cache takes it. Reads that Map A may not need wait
// behind every other read, and for a while after the cache kept one waiting.
module thb_lookup_issue
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input thb_lookup_ctx_t [NumCtx-1:0] ctx_i,

    output logic               grant_valid_o,
    output logic [   CtxW-1:0] grant_ctx_o,
    output logic [SlotIdW-1:0] grant_slot_o,

    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,

    output logic busy_o
);

  `include "thb_assert.svh"

  // Pick a context and slot
  logic            [  NumCtx-1:0] issue_req;
  logic            [  NumCtx-1:0] grant;
  logic            [    CtxW-1:0] grant_idx;

  // Only the fields that place a line are read from the chosen context
  /* verilator lint_off UNUSEDSIGNAL */
  thb_lookup_ctx_t                ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [ SlotIdW-1:0] slot;
  logic            [RelLineW-1:0] rel_line;
  logic            [LineIdxW-1:0] line_idx;

  logic            [  NumCtx-1:0] sure_req;
  logic            [  NumCtx-1:0] spec_req;
  logic                           any_sure;

  for (genvar c = 0; c < NumCtx; c++) begin : g_req
    assign sure_req[c] = ((ctx_i[c].pending & ~ctx_i[c].spec) != '0);
    assign spec_req[c] = ((ctx_i[c].pending & ctx_i[c].spec) != '0);
  end

  // A held-back read would take a cache slot from another client whenever the
  // cache is busy with one, so it goes only after the cache has taken our reads
  // without delay for the last HoldCycles enabled cycles.
  localparam int unsigned HoldW = 4;
  localparam logic [HoldW-1:0] HoldCycles = '1;

  logic             held;
  logic [HoldW-1:0] hold_q;
  logic             spec_ok;

  assign spec_ok   = (hold_q == '0);
  assign any_sure  = (sure_req != '0);
  assign issue_req = any_sure ? sure_req : (spec_ok ? spec_req : '0);

  thb_rr_arb #(
      .N(NumCtx)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (issue_req),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (grant_valid_o)
  );

  assign ctx = ctx_i[grant_idx];

  logic [NumSlots-1:0] slots;

  assign slots = any_sure ? (ctx.pending & ~ctx.spec) : (ctx.pending & ctx.spec);

  always_comb begin
    slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (slots[s]) begin
        slot = SlotIdW'(s);
      end
    end
  end

  // First line of the slot's scan and the line's index in it
  always_comb begin
    rel_line = '0;
    line_idx = '0;
    if (slot == SlotExt) begin
      line_idx = LineIdxW'(1);
    end else if ((slot >= SlotScanA) && (slot < SlotScanB)) begin
      rel_line = ctx.scan[ScanA].first_line;
      line_idx = LineIdxW'(slot - SlotScanA);
    end else if ((slot >= SlotScanB) && (slot < SlotScanC)) begin
      rel_line = ctx.scan[ScanB].first_line;
      line_idx = LineIdxW'(slot - SlotScanB);
    end else if ((slot >= SlotScanC) && (slot < SlotPpa)) begin
      rel_line = ctx.scan[ScanC].first_line;
      line_idx = LineIdxW'(slot - SlotScanC);
    end else if (slot >= SlotPpa) begin
      rel_line = ctx.ppa.first_line;
      line_idx = LineIdxW'(slot - SlotPpa);
    end
  end

  // Request register, which holds until the cache takes it
  logic           out_valid_q;
  thb_cache_req_t out_req_q;
  logic           out_ready;

  assign grant_valid_o = (issue_req != '0) && out_ready;
  assign grant_ctx_o = grant_idx;
  assign grant_slot_o = slot;

  assign out_ready = !out_valid_q || cache_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_req_q   <= '0;
    end else if (out_ready) begin
      out_valid_q <= grant_valid_o;
      if (grant_valid_o) begin
        out_req_q.op   <= CacheRead;
        out_req_q.id   <= {grant_idx, slot};
        out_req_q.line <= ctx.addr[AddrW-1:LineOffW] + LineAddrW'(rel_line) + LineAddrW'(line_idx);
      end
    end
  end

  // A read that waits for the cache restarts the hold
  assign held = out_valid_q && !cache_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (held) begin
      hold_q <= HoldCycles;
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign cache_req_valid_o = out_valid_q;
  assign cache_req_o       = out_req_q;
  assign busy_o            = (issue_req != '0) || out_valid_q;

  // Assertions
  `THB_ASSERT_HANDSHAKE(cache_req_stable, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT(grant_not_outstanding, grant_valid_o |-> !ctx.outstanding[slot])
  `THB_ASSERT(grant_waits, grant_valid_o |-> ctx.state == CtxWait)
  `THB_ASSERT(grant_matches_index, grant_valid_o |-> grant[grant_idx])
  `THB_ASSERT(request_is_read, cache_req_valid_o |-> cache_req_o.op == CacheRead)

endmodule
