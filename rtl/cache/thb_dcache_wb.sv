// Write-back buffer
//
// A slot is reserved in S2 with the victim's line, filled with its data in S5
// and sent to the AXI master, and released by the write response. A slot whose
// line is also in the cache (installed again, or flushed in place) records
// that way, which then must not be evicted or flushed until the slot is
// released. A failed write of a flushed slot marks its way dirty again through
// the state update port, and a failed write of an evicted line keeps the data
// in the slot until a miss takes it back or a flush sends it again.
module thb_dcache_wb
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // S2 lookup
    input  logic         [LineAddrW-1:0] lookup_line_i,
    output logic                         lookup_hit_o,
    output logic         [    WbIdW-1:0] lookup_idx_o,
    output logic                         lookup_ready_o,
    output logic         [    LineW-1:0] lookup_data_o,
    input  thb_dc_set_t                  held_set_i,
    output thb_dc_ways_t                 held_o,

    // Free slots
    output logic [   WbIdW-1:0] alloc_idx_o,
    output logic [WbCountW-1:0] free_count_o,
    output logic                idle_o,

    // S2 commands; way_i is the way of the S2 operation
    input logic                        alloc_i,
    input logic        [LineAddrW-1:0] alloc_line_i,
    input logic                        alloc_held_i,
    input logic                        reinstall_i,
    input logic        [    WbIdW-1:0] reinstall_idx_i,
    input thb_dc_way_t                 way_i,

    // S5 data or drop
    input logic             fill_i,
    input logic [WbIdW-1:0] fill_idx_i,
    input logic [LineW-1:0] fill_data_i,
    input logic             drop_i,
    input logic [WbIdW-1:0] drop_idx_i,

    input logic inval_all_i,
    input logic resend_i,
    input logic redirty_ready_i,

    // AXI master
    output logic        wb_req_valid_o,
    input  logic        wb_req_ready_i,
    output thb_wb_req_t wb_req_o,
    input  logic        wb_rsp_valid_i,
    input  thb_wb_rsp_t wb_rsp_i,

    // Release and errors
    output logic        release_o,
    output logic        error_o,
    output logic        redirty_o,
    output thb_dc_set_t redirty_set_o,
    output thb_dc_way_t redirty_way_o,
    output logic        pending_o,
    output logic        stall_o
);

  `include "thb_assert.svh"

  typedef enum logic [1:0] {
    SlotFree    = 2'd0,
    SlotFilling = 2'd1,
    SlotReady   = 2'd2,
    SlotFailed  = 2'd3
  } slot_state_e;

  slot_state_e [NumWbSlots-1:0]                state_q;
  logic        [NumWbSlots-1:0]                sent_q;
  logic        [NumWbSlots-1:0][LineAddrW-1:0] line_q;
  logic        [NumWbSlots-1:0][    LineW-1:0] data_q;
  logic        [NumWbSlots-1:0]                held_q;
  thb_dc_way_t [NumWbSlots-1:0]                held_way_q;
  logic        [NumWbSlots-1:0]                keep_q;
  logic        [NumWbSlots-1:0]                clean_q;
  logic        [NumWbSlots-1:0]                redirty_q;
  logic        [NumWbSlots-1:0]                refused_q;
  logic                                        head_valid_q;
  logic        [     WbIdW-1:0]                head_idx_q;
  thb_dc_set_t                                 head_set_q;
  thb_dc_way_t                                 head_way_q;
  logic        [  WbCountW-1:0]                free_count_q;
  logic                                        select_valid_q;
  logic        [     WbIdW-1:0]                select_idx_q;

  logic        [NumWbSlots-1:0]                match;
  logic        [NumWbSlots-1:0]                free;
  logic        [NumWbSlots-1:0]                failed;
  logic        [NumWbSlots-1:0]                in_flight;
  logic        [NumWbSlots-1:0]                sendable;
  logic        [     WbIdW-1:0]                send_idx;
  logic                                        response;
  logic                                        response_held;
  logic                                        response_fails;
  logic                                        reinstall_failed;
  logic                                        response_redirty;
  logic        [     WbIdW-1:0]                redirty_idx;
  logic        [  WbCountW-1:0]                failed_count;
  logic                                        resend;
  logic        [  WbCountW-1:0]                released_count;
  logic                                        send;

  // Lookup and held ways
  always_comb begin
    lookup_idx_o = '0;
    held_o       = '0;
    for (int slot = 0; slot < NumWbSlots; slot++) begin
      match[slot] = (state_q[slot] != SlotFree) && (line_q[slot] == lookup_line_i);
      if (match[slot]) begin
        lookup_idx_o = lookup_idx_o | WbIdW'(slot);
      end
      if (held_q[slot] && (line_q[slot][SetW-1:0] == held_set_i)) begin
        held_o[held_way_q[slot]] = 1'b1;
      end
    end
  end

  assign lookup_hit_o = |match;
  assign lookup_ready_o = state_q[lookup_idx_o] == SlotReady || state_q[lookup_idx_o] == SlotFailed;
  assign lookup_data_o = data_q[lookup_idx_o];

  // Free slots
  always_comb begin
    alloc_idx_o = '0;
    sendable    = '0;
    send_idx    = '0;
    for (int slot = NumWbSlots - 1; slot >= 0; slot--) begin
      free[slot]      = state_q[slot] == SlotFree;
      failed[slot]    = state_q[slot] == SlotFailed;
      in_flight[slot] = state_q[slot] == SlotFilling || state_q[slot] == SlotReady;
      if (free[slot]) begin
        alloc_idx_o = WbIdW'(slot);
      end
      sendable[slot] = (state_q[slot] == SlotReady) && !sent_q[slot];
      if (sendable[slot]) begin
        send_idx = WbIdW'(slot);
      end
    end
  end

  // Failed slots go out again when a flush starts, and when no slot is free,
  // so the buffer cannot fill up with them
  assign resend = (resend_i || free_count_q == '0) && (failed != '0) && !inval_all_i;

  assign free_count_o = free_count_q;

  // A slot stays refused through its resends, so a stall is every slot holding
  // a line that DRAM has turned away at least once
  assign stall_o = (refused_q & ~free) == '1;
  assign idle_o = in_flight == '0;
  // A selected slot waits for the AXI master's ready with the clock off. The
  // resend at the start of a flush has the clock from the barrier already.
  assign pending_o = ((sendable != '0) && !select_valid_q) || send ||
      ((free_count_q == '0) && (failed != '0)) || (redirty_q != '0);

  // A slot installed again in the cycle of its response counts as held, and
  // its way is being written dirty by that install
  assign response = wb_rsp_valid_i;
  assign response_held = held_q[wb_rsp_i.slot] || (reinstall_i && reinstall_idx_i == wb_rsp_i.slot);
  assign response_fails = response && wb_rsp_i.err && !response_held && keep_q[wb_rsp_i.slot];
  assign reinstall_failed = reinstall_i && failed[reinstall_idx_i];

  // A flushed line is clean in its way, so a failed write must mark it dirty
  // again. The slot stays in flight until the state port is free for that.
  assign response_redirty = response && wb_rsp_i.err && held_q[wb_rsp_i.slot] &&
      clean_q[wb_rsp_i.slot];

  // Only alloc_i and reinstall_i are late, and they only add or take one
  assign failed_count = WbCountW'($countones(failed));
  assign released_count = free_count_q + WbCountW'(drop_i) + WbCountW'(redirty_o) +
      WbCountW'(response && !response_fails && !response_redirty) +
      (inval_all_i ? failed_count : '0);
  assign send = select_valid_q && wb_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {NumWbSlots{SlotFree}};
      sent_q         <= '0;
      held_q         <= '0;
      held_way_q     <= '0;
      keep_q         <= '0;
      clean_q        <= '0;
      redirty_q      <= '0;
      refused_q      <= '0;
      head_valid_q   <= 1'b0;
      head_idx_q     <= '0;
      head_set_q     <= '0;
      head_way_q     <= '0;
      line_q         <= '0;
      free_count_q   <= WbCountW'(NumWbSlots);
      select_valid_q <= 1'b0;
      select_idx_q   <= '0;
    end else begin
      if (alloc_i) begin
        state_q[alloc_idx_o]    <= SlotFilling;
        sent_q[alloc_idx_o]     <= 1'b0;
        held_q[alloc_idx_o]     <= alloc_held_i;
        clean_q[alloc_idx_o]    <= alloc_held_i;
        held_way_q[alloc_idx_o] <= way_i;
        keep_q[alloc_idx_o]     <= 1'b1;
        refused_q[alloc_idx_o]  <= 1'b0;
        line_q[alloc_idx_o]     <= alloc_line_i;
      end

      // The install took the data of a failed slot, so the cache copy is the
      // only one left
      if (reinstall_failed) begin
        state_q[reinstall_idx_i] <= SlotFree;
      end else if (reinstall_i) begin
        held_q[reinstall_idx_i]     <= 1'b1;
        clean_q[reinstall_idx_i]    <= 1'b0;
        held_way_q[reinstall_idx_i] <= way_i;
      end

      // Writes already on their way finish, but a failed one is dropped
      if (inval_all_i) begin
        held_q <= '0;
        keep_q <= '0;
        for (int slot = 0; slot < NumWbSlots; slot++) begin
          if (failed[slot]) begin
            state_q[slot] <= SlotFree;
          end
        end
      end

      if (resend) begin
        for (int slot = 0; slot < NumWbSlots; slot++) begin
          if (failed[slot] && !(reinstall_failed && reinstall_idx_i == WbIdW'(slot))) begin
            state_q[slot] <= SlotReady;
            sent_q[slot]  <= 1'b0;
          end
        end
      end

      if (fill_i) begin
        state_q[fill_idx_i] <= SlotReady;
      end

      if (drop_i) begin
        state_q[drop_idx_i] <= SlotFree;
        held_q[drop_idx_i]  <= 1'b0;
      end

      if (response_redirty) begin
        redirty_q[wb_rsp_i.slot] <= 1'b1;
      end else if (response) begin
        state_q[wb_rsp_i.slot] <= response_fails ? SlotFailed : SlotFree;
        held_q[wb_rsp_i.slot]  <= 1'b0;
        if (response_fails) begin
          refused_q[wb_rsp_i.slot] <= 1'b1;
        end
      end

      // The head of the re-dirty queue is registered, so the state port sees
      // flops only, and it is loaded again the cycle after it is taken
      if (redirty_o) begin
        state_q[head_idx_q]   <= SlotFree;
        held_q[head_idx_q]    <= 1'b0;
        redirty_q[head_idx_q] <= 1'b0;
        head_valid_q          <= 1'b0;
      end else if (!head_valid_q && (redirty_q != '0)) begin
        head_valid_q <= 1'b1;
        head_idx_q   <= redirty_idx;
        head_set_q   <= line_q[redirty_idx][SetW-1:0];
        head_way_q   <= held_way_q[redirty_idx];
      end

      // Selection holds until the AXI master takes it
      if (send) begin
        sent_q[select_idx_q] <= 1'b1;
        select_valid_q       <= 1'b0;
      end else if (!select_valid_q && (sendable != '0)) begin
        select_valid_q <= 1'b1;
        select_idx_q   <= send_idx;
      end

      free_count_q <= released_count + WbCountW'(reinstall_failed) - WbCountW'(alloc_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      data_q[fill_idx_i] <= fill_data_i;
    end
  end

  assign wb_req_valid_o = select_valid_q;
  assign wb_req_o.slot = select_idx_q;
  assign wb_req_o.line = line_q[select_idx_q];
  assign wb_req_o.data = data_q[select_idx_q];

  assign release_o = (response && !response_fails && !response_redirty) || drop_i ||
      reinstall_failed || redirty_o;
  assign error_o = response && wb_rsp_i.err;

  // Lowest slot first
  always_comb begin
    redirty_idx = '0;
    for (int slot = NumWbSlots - 1; slot >= 0; slot--) begin
      if (redirty_q[slot]) begin
        redirty_idx = WbIdW'(slot);
      end
    end
  end

  assign redirty_o = redirty_ready_i && head_valid_q;
  assign redirty_set_o = head_set_q;
  assign redirty_way_o = head_way_q;

  // Assertions
  `THB_ASSERT(lookup_onehot, $onehot0(match))
  `THB_ASSERT(alloc_has_free_slot, alloc_i |-> state_q[alloc_idx_o] == SlotFree)
  `THB_ASSERT(fill_into_filling, fill_i |-> state_q[fill_idx_i] == SlotFilling)
  `THB_ASSERT(drop_from_filling, drop_i |-> state_q[drop_idx_i] == SlotFilling)
  `THB_ASSERT(response_for_sent_slot,
              response |-> (state_q[wb_rsp_i.slot] == SlotReady) && sent_q[wb_rsp_i.slot])
  `THB_ASSERT(
      reinstall_of_ready_slot,
      reinstall_i |-> state_q[reinstall_idx_i] == SlotReady || state_q[reinstall_idx_i] == SlotFailed)
  `THB_ASSERT(failed_slot_not_held, (failed & held_q) == '0)
  `THB_ASSERT(redirty_of_held_slot, (redirty_q & ~held_q) == '0)
  `THB_ASSERT(redirty_slot_in_flight, (redirty_q & ~in_flight) == '0)
  `THB_ASSERT(redirty_head_pending, head_valid_q |-> redirty_q[head_idx_q])
  `THB_ASSERT(no_resend_during_inval, !(inval_all_i && resend))
  `THB_COVER(failed_slot_installed, reinstall_failed)
  `THB_COVER(failed_slot_resent, resend)
  `THB_COVER(flushed_slot_failed, response_redirty)
  `THB_COVER(redirty_waits, (redirty_q != '0) && !redirty_ready_i)
  `THB_COVER(write_back_stall, stall_o)
  `THB_ASSERT(stall_without_free_slot, stall_o |-> free_count_q == '0)
  `THB_ASSERT(free_count_matches, free_count_q == WbCountW'($countones(free)))
  `THB_ASSERT(selected_slot_ready, select_valid_q |-> sendable[select_idx_q])
  `THB_ASSERT_HANDSHAKE(wb_req_stable, wb_req_valid_o, wb_req_ready_i, wb_req_o)

  for (genvar slot = 0; slot < NumWbSlots; slot++) begin : g_slot_checks
    for (genvar other = slot + 1; other < NumWbSlots; other++) begin : g_pair
      `THB_ASSERT(one_slot_per_line,
                  !((state_q[slot] != SlotFree) && (state_q[other] != SlotFree) &&
                    (line_q[slot] == line_q[other])))
    end
  end

endmodule
