// Write-back buffer
//
// A slot is reserved in S2 with the victim's line, filled with its data in S5
// and sent to the AXI master, and released by the write response. A slot whose
// line was installed again records that way, which then must not be evicted or
// flushed until the slot is released.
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
    output logic                all_free_o,

    // S2 commands
    input logic                        alloc_i,
    input logic        [LineAddrW-1:0] alloc_line_i,
    input logic                        reinstall_i,
    input logic        [    WbIdW-1:0] reinstall_idx_i,
    input thb_dc_way_t                 reinstall_way_i,

    // S5 data or drop
    input logic             fill_i,
    input logic [WbIdW-1:0] fill_idx_i,
    input logic [LineW-1:0] fill_data_i,
    input logic             drop_i,
    input logic [WbIdW-1:0] drop_idx_i,

    input logic inval_all_i,

    // AXI master
    output logic        wb_req_valid_o,
    input  logic        wb_req_ready_i,
    output thb_wb_req_t wb_req_o,
    input  logic        wb_rsp_valid_i,
    input  thb_wb_rsp_t wb_rsp_i,

    // Release and errors
    output logic release_o,
    output logic error_o,
    output logic loss_o,
    output logic pending_o
);

  `include "thb_assert.svh"

  typedef enum logic [1:0] {
    SlotFree    = 2'd0,
    SlotFilling = 2'd1,
    SlotReady   = 2'd2
  } slot_state_e;

  slot_state_e [NumWbSlots-1:0]                state_q;
  logic        [NumWbSlots-1:0]                sent_q;
  logic        [NumWbSlots-1:0][LineAddrW-1:0] line_q;
  logic        [NumWbSlots-1:0][    LineW-1:0] data_q;
  logic        [NumWbSlots-1:0]                held_q;
  thb_dc_way_t [NumWbSlots-1:0]                held_way_q;
  logic        [  WbCountW-1:0]                free_count_q;
  logic                                        select_valid_q;
  logic        [     WbIdW-1:0]                select_idx_q;

  logic        [NumWbSlots-1:0]                match;
  logic        [NumWbSlots-1:0]                free;
  logic        [NumWbSlots-1:0]                sendable;
  logic        [     WbIdW-1:0]                send_idx;
  logic                                        response;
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

  assign lookup_hit_o   = |match;
  assign lookup_ready_o = state_q[lookup_idx_o] == SlotReady;
  assign lookup_data_o  = data_q[lookup_idx_o];

  // Free slots
  always_comb begin
    alloc_idx_o = '0;
    sendable    = '0;
    send_idx    = '0;
    for (int slot = NumWbSlots - 1; slot >= 0; slot--) begin
      free[slot] = state_q[slot] == SlotFree;
      if (free[slot]) begin
        alloc_idx_o = WbIdW'(slot);
      end
      sendable[slot] = (state_q[slot] == SlotReady) && !sent_q[slot];
      if (sendable[slot]) begin
        send_idx = WbIdW'(slot);
      end
    end
  end

  assign free_count_o   = free_count_q;
  assign all_free_o     = free_count_q == WbCountW'(NumWbSlots);
  assign pending_o      = (sendable != '0) || select_valid_q;

  assign response       = wb_rsp_valid_i;
  assign released_count = free_count_q + WbCountW'(drop_i) + WbCountW'(response);
  assign send           = select_valid_q && wb_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= {NumWbSlots{SlotFree}};
      sent_q         <= '0;
      held_q         <= '0;
      held_way_q     <= '0;
      line_q         <= '0;
      free_count_q   <= WbCountW'(NumWbSlots);
      select_valid_q <= 1'b0;
      select_idx_q   <= '0;
    end else begin
      if (alloc_i) begin
        state_q[alloc_idx_o] <= SlotFilling;
        sent_q[alloc_idx_o]  <= 1'b0;
        held_q[alloc_idx_o]  <= 1'b0;
        line_q[alloc_idx_o]  <= alloc_line_i;
      end

      if (reinstall_i) begin
        held_q[reinstall_idx_i]     <= 1'b1;
        held_way_q[reinstall_idx_i] <= reinstall_way_i;
      end

      if (inval_all_i) begin
        held_q <= '0;
      end

      if (fill_i) begin
        state_q[fill_idx_i] <= SlotReady;
      end

      if (drop_i) begin
        state_q[drop_idx_i] <= SlotFree;
      end

      if (response) begin
        state_q[wb_rsp_i.slot] <= SlotFree;
        held_q[wb_rsp_i.slot]  <= 1'b0;
      end

      // Selection holds until the AXI master takes it
      if (send) begin
        sent_q[select_idx_q] <= 1'b1;
        select_valid_q       <= 1'b0;
      end else if (!select_valid_q && (sendable != '0)) begin
        select_valid_q <= 1'b1;
        select_idx_q   <= send_idx;
      end

      // The late allocation only selects between two precomputed counts
      free_count_q <= alloc_i ? released_count - WbCountW'(1) : released_count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      data_q[fill_idx_i] <= fill_data_i;
    end
  end

  assign wb_req_valid_o = select_valid_q;
  assign wb_req_o.slot  = select_idx_q;
  assign wb_req_o.line  = line_q[select_idx_q];
  assign wb_req_o.data  = data_q[select_idx_q];

  assign release_o = response || drop_i;
  assign error_o   = response && wb_rsp_i.err;
  assign loss_o    = response && wb_rsp_i.err && !held_q[wb_rsp_i.slot];

  // Assertions
  `THB_ASSERT(lookup_onehot, $onehot0(match))
  `THB_ASSERT(alloc_has_free_slot, alloc_i |-> state_q[alloc_idx_o] == SlotFree)
  `THB_ASSERT(fill_into_filling, fill_i |-> state_q[fill_idx_i] == SlotFilling)
  `THB_ASSERT(drop_from_filling, drop_i |-> state_q[drop_idx_i] == SlotFilling)
  `THB_ASSERT(response_for_sent_slot,
              response |-> (state_q[wb_rsp_i.slot] == SlotReady) && sent_q[wb_rsp_i.slot])
  `THB_ASSERT(reinstall_of_ready_slot, reinstall_i |-> state_q[reinstall_idx_i] == SlotReady)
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
