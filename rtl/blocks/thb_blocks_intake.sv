// Block table intake: one FIFO per source and a round-robin pick
//
// The head of each source FIFO is checked against the slot table and the PB
// claimed by the list sequencer. A count operation on a PB whose slot still
// waits for its read merges into that slot, any other operation on a PB in
// flight waits at its head, and an operation beyond PB_COUNT is dropped, as is
// every operation but format's once the counts are lost. One
// operation is admitted per cycle, with its entry address already formed.
module thb_blocks_intake
  import thb_pkg::*;
  import thb_blocks_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       alive_i,
    input logic [           PbnW-1:0] pb_count_i,
    input logic [AddrW-EntryOffW-1:0] entry_base_i,

    // Operations
    input  logic        [NumBlkSources-1:0] op_valid_i,
    output logic        [NumBlkSources-1:0] op_ready_o,
    input  thb_blk_op_t [NumBlkSources-1:0] op_i,

    // Slot table and claims
    input logic [NumSlots-1:0]           slot_valid_i,
    input logic [NumSlots-1:0][PbnW-1:0] slot_pbn_i,
    input logic [NumSlots-1:0]           slot_mergeable_i,
    input logic                          probe_valid_i,
    input logic [    PbnW-1:0]           probe_pbn_i,
    input logic                          claim_valid_i,
    input logic [    PbnW-1:0]           claim_pbn_i,
    input logic                          format_hold_i,
    input logic                          hold_i,
    input logic                          lost_i,

    // Admitted operation
    output logic                        admit_new_o,
    output logic                        admit_merge_o,
    output logic                        admit_format_o,
    output logic        [  SlotIdW-1:0] merge_slot_o,
    output thb_blk_op_t                 admit_op_o,
    output logic        [LineAddrW-1:0] admit_line_o,
    output logic                        admit_half_o,
    output logic                        format_bad_o,
    output logic                        busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned SrcW = $clog2(NumBlkSources);
  localparam int unsigned FifoLevelW = $clog2(SourceFifoDepth + 1);
  localparam int unsigned EntryAddrW = AddrW - EntryOffW;

  typedef logic [SlotIdW-1:0] slot_id_t;

  logic        [NumBlkSources-1:0] fifo_push_ready;
  logic        [NumBlkSources-1:0] fifo_valid;
  logic        [NumBlkSources-1:0] fifo_pop;
  thb_blk_op_t [NumBlkSources-1:0] fifo_op;

  // Ready comes from the level alone, which keeps the pick out of the port's
  // path, and a full FIFO takes nothing even in a cycle that pops
  for (genvar src = 0; src < NumBlkSources; src++) begin : g_source
    logic [FifoLevelW-1:0] level;

    thb_fifo #(
        .T    (thb_blk_op_t),
        .Depth(SourceFifoDepth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(op_valid_i[src] && op_ready_o[src]),
        .push_ready_o(fifo_push_ready[src]),
        .push_i      (op_i[src]),
        .pop_valid_o (fifo_valid[src]),
        .pop_ready_i (fifo_pop[src]),
        .pop_o       (fifo_op[src]),
        .level_o     (level)
    );

    assign op_ready_o[src] = alive_i && !hold_i && (level != FifoLevelW'(SourceFifoDepth));
  end

  // Per source: range, hazards and entry address
  logic     [NumBlkSources-1:0] src_req;
  logic     [NumBlkSources-1:0] src_applies;
  logic     [NumBlkSources-1:0] src_merge;
  slot_id_t                     src_merge_slot [NumBlkSources];
  logic     [   EntryAddrW-1:0] src_entry_addr [NumBlkSources];
  logic                         slot_available;

  assign slot_available = ~slot_valid_i != '0;

  for (genvar src = 0; src < NumBlkSources; src++) begin : g_hazard
    logic [NumSlots-1:0] match;
    logic                count_op;
    logic                format_op;
    logic                held;

    for (genvar slot = 0; slot < NumSlots; slot++) begin : g_match
      assign match[slot] = slot_valid_i[slot] && (slot_pbn_i[slot] == fifo_op[src].pbn);
    end

    assign count_op = fifo_op[src].op inside {BlkProgrammed, BlkCommitted, BlkInvalidate};
    assign format_op = fifo_op[src].op inside {BlkFormat, BlkFormatBad};
    assign held      = (claim_valid_i && claim_pbn_i == fifo_op[src].pbn) ||
        (probe_valid_i && probe_pbn_i == fifo_op[src].pbn);

    assign src_applies[src] = fifo_op[src].pbn < pb_count_i && (format_op || !lost_i);
    assign src_merge[src] = count_op && ((match & slot_mergeable_i) != '0);

    always_comb begin
      src_merge_slot[src] = '0;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (match[slot]) src_merge_slot[src] = src_merge_slot[src] | slot_id_t'(slot);
      end
    end

    // Format actions share the list queue with the decide stage, so they wait
    // for a cycle in which the divider has nothing to hand over
    assign src_req[src] = fifo_valid[src] && (!src_applies[src] || (!held &&
        (match != '0 ? src_merge[src] : (slot_available && !(format_op && format_hold_i)))));

    assign src_entry_addr[src] = entry_base_i + EntryAddrW'(fifo_op[src].pbn);
  end

  // Pick
  logic [NumBlkSources-1:0] arb_grant;
  logic [         SrcW-1:0] arb_index;
  logic                     admit;
  logic                     admit_applies;
  logic [   EntryAddrW-1:0] admit_addr;

  thb_rr_arb #(
      .N(NumBlkSources)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_req),
      .grant_o    (arb_grant),
      .grant_idx_o(arb_index),
      .advance_i  (admit)
  );

  assign admit          = src_req != '0;
  assign fifo_pop       = arb_grant;
  assign admit_applies  = admit && src_applies[arb_index];
  assign admit_addr     = src_entry_addr[arb_index];

  assign admit_op_o     = fifo_op[arb_index];
  assign admit_line_o   = admit_addr[EntryAddrW-1:1];
  assign admit_half_o   = admit_addr[0];
  assign merge_slot_o   = src_merge_slot[arb_index];
  assign admit_merge_o  = admit_applies && src_merge[arb_index];
  assign admit_new_o    = admit_applies && !src_merge[arb_index];
  assign admit_format_o = admit_new_o && (admit_op_o.op inside {BlkFormat, BlkFormatBad});
  assign format_bad_o   = admit_applies && admit_op_o.op == BlkFormatBad;
  assign busy_o         = fifo_valid != '0;

  // Assertions
  for (genvar src = 0; src < NumBlkSources; src++) begin : g_src_assert
    `THB_ASSERT_HANDSHAKE(op_held, op_valid_i[src], op_ready_o[src], op_i[src])
  end
  `THB_ASSERT_KNOWN(op_valid_known, op_valid_i)
  `THB_ASSERT(fifo_push_taken, (op_valid_i & op_ready_o & ~fifo_push_ready) == '0)
  `THB_ASSERT(no_ready_before_alive, !alive_i |-> op_ready_o == '0)
  `THB_ASSERT(no_ready_in_hold, hold_i |-> op_ready_o == '0)
  `THB_ASSERT(merge_into_waiting_slot, admit_merge_o |-> slot_mergeable_i[merge_slot_o])
  `THB_ASSERT(new_slot_available, admit_new_o |-> slot_available)
  `THB_COVER(out_of_range_dropped, admit && !admit_applies && !lost_i)
  `THB_COVER(dropped_while_lost, admit && !admit_applies && lost_i)
  `THB_COVER(merged, admit_merge_o)

endmodule
