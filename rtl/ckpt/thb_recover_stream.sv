// Recovery, one stream's cursor
//
// The cursor reads the stream's part of the placement array one cache line at
// a time and takes its PBs in index order. During replay it reads the OOB of
// each PB's units ahead of the merge, up to eight in flight, and hands the
// merge the oldest unit that must be replayed. Reads of a PB end 31 units
// past its first erased unit, and units that read anything but OK are stepped
// over. During the close walk it only offers the PBs.
module thb_recover_stream
  import thb_pkg::*;
#(
    parameter int unsigned RingDepth = 8,

    localparam int unsigned RingW = $clog2(RingDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 begin_i,
    input logic                 close_mode_i,
    input logic                 empty_i,
    input logic [LineAddrW-1:0] first_line_i,
    input logic [LineWordW-1:0] first_word_i,
    input logic [LineAddrW-1:0] last_line_i,
    input logic [LineWordW-1:0] last_word_i,
    input logic [     SeqW-1:0] start_seq_i,
    input logic [    SlotW-1:0] start_slot_i,
    input logic [     SeqW-1:0] seq_next_i,

    // Array line reads
    output logic                 line_req_valid_o,
    output logic [LineAddrW-1:0] line_req_line_o,
    input  logic                 line_req_take_i,
    input  logic                 line_rsp_valid_i,
    input  logic [    LineW-1:0] line_rsp_data_i,

    // OOB reads
    output logic                 flash_req_valid_o,
    output logic [     PuaW-1:0] flash_req_pua_o,
    output logic [    RingW-1:0] flash_req_entry_o,
    input  logic                 flash_req_take_i,
    input  logic                 cpl_valid_i,
    input  logic [    RingW-1:0] cpl_entry_i,
    input  logic                 cpl_ok_i,
    input  logic                 cpl_erased_i,
    input  logic [     SeqW-1:0] cpl_seq_i,
    input  logic [     SeqW-1:0] cpl_first_seq_i,
    input  logic [OobCountW-1:0] cpl_count_i,
    input  logic [  SerialW-1:0] cpl_serial_i,
    input  logic [     LpnW-1:0] cpl_lpn0_i,
    input  logic [     LpnW-1:0] cpl_lpn_start_i,
    input  logic [  OobEndW-1:0] cpl_size0_i,
    input  logic [  OobEndW-1:0] cpl_end_i,

    // Close walk
    output logic            pb_valid_o,
    output logic [PbnW-1:0] pb_o,
    input  logic            pb_pop_i,

    // Oldest unit to replay
    output logic                 head_valid_o,
    output logic [    RingW-1:0] head_entry_o,
    output logic [     SeqW-1:0] head_seq_o,
    output logic [     PuaW-1:0] head_pua_o,
    output logic [OobCountW-1:0] head_count_o,
    output logic [  SerialW-1:0] head_serial_o,
    output logic [    SlotW-1:0] head_first_slot_o,
    output logic                 head_post_o,
    output logic                 head_first_ok_o,
    output logic                 head_has_lus_o,
    output logic [     LpnW-1:0] head_first_lpn_o,
    output logic [  OobEndW-1:0] head_size0_o,
    output logic [  OobEndW-1:0] head_end_o,
    input  logic                 head_pop_i,

    // Newest unit the walk read, and units stepped over
    output logic            seq_valid_o,
    output logic [SeqW-1:0] seq_high_o,
    output logic            unreadable_o,

    output logic finished_o,
    output logic work_o
);

  `include "thb_assert.svh"

  localparam int unsigned PbIdW = 4;

  typedef struct packed {
    logic [PbnW-1:0]      pbn;
    logic [PosW-1:0]      unit;
    logic [PbIdW-1:0]     pb_id;
    logic                 ok;
    logic                 erased;
    logic                 below_start;
    logic                 at_start;
    logic                 post;
    logic [SeqW-1:0]      seq;
    logic [OobCountW-1:0] count;
    logic [SerialW-1:0]   serial;
    logic [LpnW-1:0]      first_lpn;
    logic [OobEndW-1:0]   size0;
    logic [OobEndW-1:0]   end_offset;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Array walk
  // ---------------------------------------------------------------------------
  logic                 walk_active_q;
  logic                 walk_first_q;
  logic                 rsp_pending_q;
  logic [LineAddrW-1:0] walk_line_q;
  logic [LineWords-1:0] pb_mask_q;
  logic [LineWords-1:0] pb_mask_d;
  logic [     PbnW-1:0] pb_q           [LineWords];
  logic [LineWords-1:0] rsp_mask;
  logic [LineWordW-1:0] pb_pick;
  logic                 walk_last_line;
  logic                 walk_done;
  logic                 pb_take;

  assign walk_last_line = walk_line_q == last_line_i;
  assign line_req_valid_o = walk_active_q && !rsp_pending_q && pb_mask_q == '0;
  assign line_req_line_o = walk_line_q;
  assign walk_done = !walk_active_q && !rsp_pending_q && pb_mask_q == '0;

  // Words of the line inside this stream's range, with the placed flag set
  always_comb begin
    for (int word = 0; word < LineWords; word++) begin
      rsp_mask[word] = line_rsp_data_i[32*word+31] &&
          (!walk_first_q || LineWordW'(word) >= first_word_i) &&
          (!(walk_line_q == last_line_i) || LineWordW'(word) <= last_word_i);
    end
  end

  // Lowest placed word
  always_comb begin
    pb_pick = '0;
    for (int word = LineWords - 1; word >= 0; word--) begin
      if (pb_mask_q[word]) begin
        pb_pick = LineWordW'(word);
      end
    end
  end

  assign pb_valid_o = pb_mask_q != '0;
  assign pb_o = pb_q[pb_pick];

  always_comb begin
    pb_mask_d = pb_mask_q;
    if (pb_pop_i || pb_take) begin
      pb_mask_d[pb_pick] = 1'b0;
    end
    if (line_rsp_valid_i && rsp_pending_q) begin
      pb_mask_d = rsp_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_first_q  <= 1'b0;
      rsp_pending_q <= 1'b0;
      walk_line_q   <= '0;
      pb_mask_q     <= '0;
    end else begin
      pb_mask_q <= pb_mask_d;
      if (begin_i) begin
        walk_active_q <= !empty_i;
        walk_first_q  <= 1'b1;
        walk_line_q   <= first_line_i;
      end else if (line_req_take_i) begin
        rsp_pending_q <= 1'b1;
        if (walk_last_line) begin
          walk_active_q <= 1'b0;
        end
      end else if (line_rsp_valid_i && rsp_pending_q) begin
        rsp_pending_q <= 1'b0;
        walk_first_q  <= 1'b0;
        walk_line_q   <= walk_line_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_rsp_valid_i && rsp_pending_q) begin
      for (int word = 0; word < LineWords; word++) begin
        pb_q[word] <= line_rsp_data_i[32*word+:PbnW];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OOB prefetch
  // ---------------------------------------------------------------------------
  localparam logic [PosW-1:0] LastUnit = '1;

  // A stream has at most 32 programs in flight, so a program cut by a reset
  // can be followed by up to 31 units of its PB that did complete. We read
  // and replay those too, so that the packer continues above their sequence
  // numbers and the block table counts their LUs.
  localparam int unsigned TailUnits = 31;

  logic                   cur_valid_q;
  logic   [     PbnW-1:0] cur_pbn_q;
  logic   [     PosW-1:0] cur_unit_q;
  logic   [    PbIdW-1:0] cur_id_q;
  logic                   cut_q;
  logic   [     PosW-1:0] cut_end_q;
  logic   [       PosW:0] cut_end;
  logic   [    RingW-1:0] tail_q;
  logic   [    RingW-1:0] head_q;
  logic   [      RingW:0] used_q;
  logic   [RingDepth-1:0] done_q;
  entry_t                 ring_q             [RingDepth];
  entry_t                 head;
  logic                   issue;
  logic                   pop;
  logic                   discard;
  logic                   head_done;
  logic                   head_ready;
  logic                   offer_q;
  logic   [     SeqW-1:0] offer_seq_q;
  logic   [     PuaW-1:0] offer_pua_q;
  logic   [OobCountW-1:0] offer_count_q;
  logic   [  SerialW-1:0] offer_serial_q;
  logic   [    SlotW-1:0] offer_first_slot_q;
  logic                   offer_post_q;
  logic                   offer_first_ok_q;
  logic                   offer_has_lus_q;
  logic   [     LpnW-1:0] offer_first_lpn_q;
  logic   [  OobEndW-1:0] offer_size0_q;
  logic   [  OobEndW-1:0] offer_end_q;
  logic   [    SlotW-1:0] head_first_slot;
  logic                   cpl_stops;
  logic                   last_valid_q;
  logic   [    PbIdW-1:0] last_id_q;
  logic                   ok_seen_q;
  logic                   same_pb;
  logic                   head_first_ok;
  logic                   seq_valid_q;
  logic   [     SeqW-1:0] seq_high_q;
  logic                   unreadable_q;

  assign pb_take = !close_mode_i && !cur_valid_q && pb_valid_o;
  assign flash_req_valid_o = cur_valid_q && used_q != (RingW + 1)'(RingDepth);
  assign flash_req_pua_o = {cur_pbn_q, cur_unit_q};
  assign flash_req_entry_o = tail_q;
  assign issue = flash_req_valid_o && flash_req_take_i;

  // Reads go on up to TailUnits past the erased unit that completed first,
  // which is at or above the first one. Erased units are dropped like
  // unreadable ones, without the event.
  assign cpl_stops = cpl_valid_i && cpl_erased_i && cur_valid_q && ring_q[cpl_entry_i].pb_id == cur_id_q &&
      !cut_q;
  assign cut_end = (PosW + 1)'(ring_q[cpl_entry_i].unit) + (PosW + 1)'(TailUnits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_pbn_q   <= '0;
      cur_unit_q  <= '0;
      cur_id_q    <= '0;
      cut_q       <= 1'b0;
      cut_end_q   <= '0;
    end else begin
      if (begin_i) begin
        cur_valid_q <= 1'b0;
        cut_q       <= 1'b0;
      end else if (pb_take) begin
        cur_valid_q <= 1'b1;
        cur_pbn_q   <= pb_o;
        cur_unit_q  <= '0;
        cur_id_q    <= cur_id_q + 1'b1;
        cut_q       <= 1'b0;
      end else begin
        if (cpl_stops) begin
          cut_q     <= 1'b1;
          cut_end_q <= cut_end[PosW] ? LastUnit : cut_end[PosW-1:0];
        end
        if (issue && (cur_unit_q == LastUnit || (cut_q && cur_unit_q == cut_end_q))) begin
          cur_valid_q <= 1'b0;
        end else if (issue) begin
          cur_unit_q <= cur_unit_q + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring of units in unit order
  // ---------------------------------------------------------------------------
  assign head = ring_q[head_q];
  assign head_done = used_q != '0 && done_q[head_q];
  assign discard = head_done && (!head.ok || head.below_start);

  // The first unit of a PB that reads OK carries its BlkRecover, whether or
  // not it is replayed. Units are consecutive per PB, so the PB of the last
  // unit popped tells whether this one starts a new PB.
  assign same_pb = last_valid_q && head.pb_id == last_id_q;
  assign head_first_ok = head.ok && !(same_pb && ok_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_id_q    <= '0;
      ok_seen_q    <= 1'b0;
      seq_valid_q  <= 1'b0;
      seq_high_q   <= '0;
      unreadable_q <= 1'b0;
    end else begin
      unreadable_q <= pop && !head.ok && !head.erased;
      if (begin_i && !close_mode_i) begin
        last_valid_q <= 1'b0;
        ok_seen_q    <= 1'b0;
        seq_valid_q  <= 1'b0;
      end else begin
        if (pop) begin
          last_valid_q <= 1'b1;
          last_id_q    <= head.pb_id;
          ok_seen_q    <= (same_pb && ok_seen_q) || head.ok;
        end
        if (pop && head.ok && (!seq_valid_q || head.seq > seq_high_q)) begin
          seq_valid_q <= 1'b1;
          seq_high_q  <= head.seq;
        end
      end
    end
  end

  assign seq_valid_o = seq_valid_q;
  assign seq_high_o = seq_high_q;
  assign unreadable_o = unreadable_q;
  assign head_ready = head_done && !discard;
  assign pop = discard || head_pop_i;

  // The merge sees a registered copy of the ring head. The copy lags by one
  // cycle, and the entry stays in the ring until the merge takes it, so its
  // slots cannot be overwritten while the copy is offered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
    end else begin
      offer_q <= head_ready && !head_pop_i && !begin_i;
    end
  end

  assign head_first_slot = head.at_start ? start_slot_i : '0;

  always_ff @(posedge clk_i) begin
    if (head_ready) begin
      offer_seq_q        <= head.seq;
      offer_pua_q        <= {head.pbn, head.unit};
      offer_count_q      <= head.count;
      offer_serial_q     <= head.serial;
      offer_first_slot_q <= head_first_slot;
      offer_post_q       <= head.post;
      offer_first_ok_q   <= head_first_ok;
      offer_has_lus_q    <= OobCountW'(head_first_slot) < head.count;
      offer_first_lpn_q  <= head.first_lpn;
      offer_size0_q      <= head.size0;
      offer_end_q        <= head.end_offset;
    end
  end

  assign head_valid_o = offer_q;
  assign head_entry_o = head_q;
  assign head_seq_o = offer_seq_q;
  assign head_pua_o = offer_pua_q;
  assign head_count_o = offer_count_q;
  assign head_serial_o = offer_serial_q;
  assign head_first_slot_o = offer_first_slot_q;
  assign head_post_o = offer_post_q;
  assign head_first_ok_o = offer_first_ok_q;
  assign head_has_lus_o = offer_has_lus_q;
  assign head_first_lpn_o = offer_first_lpn_q;
  assign head_size0_o = offer_size0_q;
  assign head_end_o = offer_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      head_q <= '0;
      used_q <= '0;
      done_q <= '0;
    end else begin
      if (issue) begin
        tail_q         <= tail_q + 1'b1;
        done_q[tail_q] <= 1'b0;
      end
      if (cpl_valid_i) begin
        done_q[cpl_entry_i] <= 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      used_q <= used_q + (RingW + 1)'(issue) - (RingW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ring_q[tail_q].pbn   <= cur_pbn_q;
      ring_q[tail_q].unit  <= cur_unit_q;
      ring_q[tail_q].pb_id <= cur_id_q;
    end
    if (cpl_valid_i) begin
      ring_q[cpl_entry_i].ok <= cpl_ok_i;
      ring_q[cpl_entry_i].erased <= cpl_erased_i;
      ring_q[cpl_entry_i].below_start <= cpl_first_seq_i < start_seq_i;
      ring_q[cpl_entry_i].at_start <= cpl_first_seq_i == start_seq_i;
      ring_q[cpl_entry_i].post <= cpl_seq_i >= seq_next_i;
      ring_q[cpl_entry_i].seq <= cpl_seq_i;
      ring_q[cpl_entry_i].count <= cpl_count_i;
      ring_q[cpl_entry_i].serial <= cpl_serial_i;
      ring_q[cpl_entry_i].first_lpn   <= cpl_first_seq_i == start_seq_i ? cpl_lpn_start_i :
          cpl_lpn0_i;
      ring_q[cpl_entry_i].size0 <= cpl_size0_i;
      ring_q[cpl_entry_i].end_offset <= cpl_end_i;
    end
  end

  assign finished_o = walk_done && !cur_valid_q && used_q == '0;

  // A head waiting for the merge holds still and needs no clock
  assign work_o = begin_i || pb_take || pop || cpl_valid_i || (line_rsp_valid_i && rsp_pending_q) ||
      line_req_take_i || issue || offer_q != (head_ready && !head_pop_i) || unreadable_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT(ring_bounded, used_q <= (RingW + 1)'(RingDepth))
  logic [RingW-1:0] cpl_distance;

  assign cpl_distance = cpl_entry_i - head_q;

  `THB_ASSERT(cpl_outstanding,
              cpl_valid_i |-> !done_q[cpl_entry_i] && (RingW + 1)'(cpl_distance) < used_q)
  `THB_ASSERT(rsp_expected, line_rsp_valid_i |-> rsp_pending_q)
  `THB_ASSERT(one_pb_user, !(pb_pop_i && pb_take))
  `THB_ASSERT(pop_only_ready, head_pop_i |-> head_valid_o && head_ready)
  `THB_ASSERT(no_prefetch_closing, close_mode_i |-> !cur_valid_q && used_q == '0)
  `THB_COVER(ring_full, used_q == (RingW + 1)'(RingDepth))
  `THB_COVER(pb_ended_early, cpl_stops)
  `THB_COVER(unit_stepped_over, unreadable_q)

endmodule
