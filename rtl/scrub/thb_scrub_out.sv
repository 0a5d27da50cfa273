// Scrub hand-off to the packer's scrub stream
//
// Each checked LU waits in a hold register until the next one arrives or the LB
// has no more, so lb_last can go on the last LU actually handed. A held LU of
// the PB under GC's erase fence is handed at once with lb_last, because the
// rest of its LB may never come, and the next LB must start a new PU.
module thb_scrub_out
  import thb_pkg::*;
  import thb_scrub_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic            start_i,
    input logic            fence_i,
    input logic [PbnW-1:0] fence_pbn_i,

    input  logic          item_valid_i,
    output logic          item_ready_o,
    input  logic          item_lu_i,
    input  logic          item_dropped_i,
    input  thb_reloc_lu_t item_i,
    input  logic          drained_i,

    output logic          scrub_lu_valid_o,
    input  logic          scrub_lu_ready_i,
    output thb_reloc_lu_t scrub_lu_o,

    output logic lb_done_o,
    output logic handed_o,
    output logic lb_done_event_o,
    output logic dropped_event_o,
    output logic quiet_o,
    output logic work_o
);

  `include "thb_assert.svh"

  logic hold_valid_q;
  thb_reloc_lu_t hold_q;
  logic hold_fenced;
  logic flush;
  logic advance_ok;
  logic out_valid_q;
  thb_reloc_lu_t out_q;
  logic out_free;
  logic out_take;
  logic item_take;
  logic new_lu;
  logic new_drop;
  logic hold_next;
  logic hold_last;
  logic handed_q;
  logic last_sent_q;
  logic ended_q;
  logic [DropCountW-1:0] drops_q;
  logic lb_done_event_q;

  function automatic logic in_fence(input logic [PbnW-1:0] src_pbn, input logic fence,
                                    input logic [PbnW-1:0] pbn);
    return fence && (src_pbn == pbn);
  endfunction

  assign hold_fenced = hold_valid_q && in_fence(hold_q.src_pua[PuaW-1:UnitW], fence_i, fence_pbn_i);
  assign out_take = out_valid_q && scrub_lu_ready_i;
  assign out_free = !out_valid_q || scrub_lu_ready_i;

  // Nothing new is offered under a fence. GC closes the scrub batch once we
  // acknowledge, and an LU offered after that close would open a batch that
  // only its timeout closes, with GC's erase waiting for it.
  assign advance_ok = out_free && !fence_i;

  // The held LU of the victim goes out before the acknowledgement, so GC's
  // close still covers its copy
  assign flush = hold_fenced && out_free;

  // Ready does not look at the item, which keeps the record RAM off this path
  assign item_ready_o = !hold_valid_q || flush || advance_ok;
  assign item_take = item_valid_i && item_ready_o;
  assign new_lu = item_take && item_lu_i && !item_dropped_i;
  assign new_drop = item_take && item_dropped_i;

  // The held LU moves on when its successor arrives, or as the LB's last
  assign hold_next = new_lu && hold_valid_q && !hold_fenced;
  assign hold_last = drained_i && hold_valid_q && !hold_fenced && advance_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_q       <= '0;
      out_valid_q  <= 1'b0;
      out_q        <= '0;
    end else begin
      if (new_lu) begin
        hold_valid_q <= 1'b1;
        hold_q       <= item_i;
      end else if (flush || hold_last) begin
        hold_valid_q <= 1'b0;
      end

      if (hold_next || hold_last || flush) begin
        out_valid_q     <= 1'b1;
        out_q           <= hold_q;
        out_q.lb_last   <= hold_last || flush;
        out_q.scrub_dir <= '0;
      end else if (scrub_lu_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign scrub_lu_valid_o = out_valid_q;
  assign scrub_lu_o = out_q;

  // ---------------------------------------------------------------------------
  // End of the LB and events
  // ---------------------------------------------------------------------------
  assign lb_done_o = drained_i && !hold_valid_q && !out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q        <= 1'b0;
      last_sent_q     <= 1'b0;
      ended_q         <= 1'b0;
      drops_q         <= '0;
      lb_done_event_q <= 1'b0;
    end else begin
      if (start_i) begin
        handed_q    <= 1'b0;
        last_sent_q <= 1'b0;
      end else if (out_take) begin
        handed_q    <= 1'b1;
        last_sent_q <= out_q.lb_last;
      end

      // A fence flush puts lb_last inside the LB, so the event waits for its end
      if (start_i) begin
        ended_q <= 1'b0;
      end else if (lb_done_o && handed_q) begin
        ended_q <= 1'b1;
      end
      lb_done_event_q <= !start_i && lb_done_o && handed_q && !ended_q;
      drops_q <= drops_q + DropCountW'(new_drop) - DropCountW'(drops_q != '0);
    end
  end

  assign lb_done_event_o = lb_done_event_q;
  assign handed_o = handed_q;
  assign dropped_event_o = (drops_q != '0);

  // An LU offered before the fence cannot be taken back, so the fence waits for
  // its transfer, which GC's close then covers
  assign quiet_o = !out_valid_q && !hold_fenced;

  assign work_o = item_take || out_take || flush || hold_last || lb_done_event_q ||
      (drops_q != '0) || (lb_done_o && handed_q && !ended_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(scrub_lu_ready_known, scrub_lu_ready_i)
  `THB_ASSERT_HANDSHAKE(scrub_lu_stable, scrub_lu_valid_o, scrub_lu_ready_i, scrub_lu_o)
  `THB_ASSERT(drops_no_overflow, drops_q != '1)
  `THB_ASSERT(lpn_order, hold_next |-> item_i.lpn > hold_q.lpn)
  `THB_ASSERT(no_scrub_dir, scrub_lu_valid_o |-> scrub_lu_o.scrub_dir == '0)
  `THB_ASSERT(start_when_empty, start_i |-> !hold_valid_q && !out_valid_q)
  `THB_ASSERT(flush_in_fence, flush |-> fence_i)
  `THB_ASSERT(lb_ends_with_last, lb_done_o && handed_q |-> last_sent_q)

endmodule
