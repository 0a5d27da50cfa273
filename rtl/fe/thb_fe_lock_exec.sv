// Lock table, stage B
//
// We execute the operation that stage A picked and searched against the entry
// and per-id state, which is kept here. An operation grants or queues a
// lookup, counts readers and parked background lookups, grants or releases an
// exclusive lock, and links or unlinks a tag in its entry's waiting list. Empty
// entries are swept one cycle later and the operation's own entry is written
// back as valid, so stage A never needs the outcome of the operation in front.
module thb_fe_lock_exec
  import thb_pkg::*;
  import thb_fe_pkg::*;
#(
    parameter int unsigned HostIds = NumTags,
    parameter int unsigned BgIds = NumBgIds,
    parameter int unsigned KeyW = LbnW,

    localparam int unsigned Entries  = HostIds + BgIds + ExclMax,
    localparam int unsigned EntryW   = $clog2(Entries),
    localparam int unsigned HostIdxW = $clog2(HostIds),
    localparam int unsigned BgIdxW   = $clog2(BgIds)
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation from stage A
    input  logic         op_valid_i,
    input  thb_lock_op_t op_i,
    output logic         revalidate_o,

    // State read by stage A
    output logic [Entries-1:0]             ent_valid_o,
    output logic [Entries-1:0][  KeyW-1:0] ent_lbn_o,
    output logic [HostIds-1:0][EntryW-1:0] entry_of_o,
    output logic [  BgIds-1:0][EntryW-1:0] bg_entry_o,
    output logic [HostIds-1:0]             host_ready_o,
    output logic [  BgIds-1:0]             bg_wake_o,
    output logic                           excl_wait_valid_o,
    output logic                           excl_released_o,

    // Progress
    output logic                         granted_valid_o,
    output thb_lookup_class_e            granted_cls_o,
    output logic              [TagW-1:0] granted_id_o,
    output logic                         unlocked_valid_o,
    output logic              [TagW-1:0] unlocked_tag_o,
    output logic                         committed_valid_o,
    output logic              [TagW-1:0] committed_tag_o,
    output logic                         excl_gnt_o,

    // Per-id views
    output logic [  BgIds-1:0] bg_locked_o,
    output logic [  BgIds-1:0] bg_parked_o,
    output logic [HostIds-1:0] lock_held_o,
    output logic [HostIds-1:0] waiting_o,
    output logic [HostIds-1:0] marker_o,
    output logic [HostIds-1:0] lookup_behind_o
);

  `include "thb_assert.svh"

  localparam int unsigned EntrySpace = 2 ** EntryW;
  localparam int unsigned ReaderW = $clog2(HostIds + BgIds + 1);
  localparam int unsigned ParkW = $clog2(BgIds + 1);

  // Entries
  logic [   Entries-1:0]               ent_valid_q;
  logic [   Entries-1:0]               ent_valid_d;
  logic [   Entries-1:0][    KeyW-1:0] ent_lbn_q;
  logic [   Entries-1:0][    KeyW-1:0] ent_lbn_d;
  logic [   Entries-1:0][ ReaderW-1:0] readers_q;
  logic [   Entries-1:0][ ReaderW-1:0] readers_d;
  logic [   Entries-1:0][   ParkW-1:0] parked_q;
  logic [   Entries-1:0][   ParkW-1:0] parked_d;
  logic [   Entries-1:0]               excl_held_q;
  logic [   Entries-1:0]               excl_held_d;
  logic [   Entries-1:0]               list_busy_q;
  logic [   Entries-1:0]               list_busy_d;
  logic [   Entries-1:0][HostIdxW-1:0] tail_q;
  logic [   Entries-1:0][HostIdxW-1:0] tail_d;
  logic [   Entries-1:0]               ent_empty;

  // Waiting exclusive
  logic                                excl_wait_valid_q;
  logic                                excl_wait_valid_d;
  logic [    EntryW-1:0]               excl_wait_entry_q;
  logic [    EntryW-1:0]               excl_wait_entry_d;

  // Per host tag
  logic [   HostIds-1:0][  EntryW-1:0] entry_of_q;
  logic [   HostIds-1:0][  EntryW-1:0] entry_of_d;
  logic [   HostIds-1:0][HostIdxW-1:0] next_q;
  logic [   HostIds-1:0][HostIdxW-1:0] next_d;
  logic [   HostIds-1:0][HostIdxW-1:0] prev_q;
  logic [   HostIds-1:0][HostIdxW-1:0] prev_d;
  logic [   HostIds-1:0]               has_next_q;
  logic [   HostIds-1:0]               has_next_d;
  logic [   HostIds-1:0]               has_prev_q;
  logic [   HostIds-1:0]               has_prev_d;
  logic [   HostIds-1:0]               in_list_q;
  logic [   HostIds-1:0]               in_list_d;
  logic [   HostIds-1:0]               is_marker_q;
  logic [   HostIds-1:0]               is_marker_d;
  logic [   HostIds-1:0]               waiting_q;
  logic [   HostIds-1:0]               waiting_d;
  logic [   HostIds-1:0]               blocked_q;
  logic [   HostIds-1:0]               blocked_d;
  logic [   HostIds-1:0]               behind_q;
  logic [   HostIds-1:0]               behind_d;
  logic [   HostIds-1:0]               lock_held_q;
  logic [   HostIds-1:0]               lock_held_d;

  // Per background id
  logic [     BgIds-1:0][  EntryW-1:0] bg_entry_q;
  logic [     BgIds-1:0][  EntryW-1:0] bg_entry_d;
  logic [     BgIds-1:0]               bg_parked_q;
  logic [     BgIds-1:0]               bg_parked_d;
  logic [     BgIds-1:0]               bg_wake_q;
  logic [     BgIds-1:0]               bg_wake_d;
  logic [     BgIds-1:0]               bg_locked_q;
  logic [     BgIds-1:0]               bg_locked_d;

  // Operation
  logic                                revalidate;
  logic [    EntryW-1:0]               b_entry;
  logic                                b_excl_held;
  logic                                b_list_busy;
  logic [   ReaderW-1:0]               b_readers;
  logic [     ParkW-1:0]               b_parked;
  logic [  HostIdxW-1:0]               b_tail;
  logic [EntrySpace-1:0]               excl_held_view;
  logic [EntrySpace-1:0]               list_busy_view;
  logic [EntrySpace-1:0][ ReaderW-1:0] readers_view;
  logic [EntrySpace-1:0][   ParkW-1:0] parked_view;
  logic [EntrySpace-1:0][HostIdxW-1:0] tail_view;
  logic [    BgIdxW-1:0]               b_bg;
  logic                                b_wait_here;
  logic                                b_grant_ok;
  logic                                b_excl_bad_rel;
  logic                                do_append;
  logic                                do_remove;
  logic                                readers_up;
  logic                                readers_down;
  logic                                parked_up;
  logic                                parked_down;
  logic                                excl_grant;
  logic                                excl_free;
  logic                                excl_released;
  logic [  HostIdxW-1:0]               tag;
  logic [  HostIdxW-1:0]               rm_prev;
  logic [  HostIdxW-1:0]               rm_next;

  assign b_bg = op_i.id[BgIdxW-1:0];
  assign b_entry = op_i.entry[EntryW-1:0];
  assign tag = op_i.id[HostIdxW-1:0];

  // Entry written back as valid
  assign revalidate = op_valid_i && ((op_i.op == OpArrival) || (op_i.op == OpBgReq) ||
                                     (op_i.op == OpExclReq) || ((op_i.op == OpExclRel) && op_i.hit));

  // Entry fields of the operation. The index reaches past the last entry, so
  // the reads go through views padded with zeros to the whole index range.
  assign excl_held_view = {{(EntrySpace - Entries) {1'b0}}, excl_held_q};
  assign list_busy_view = {{(EntrySpace - Entries) {1'b0}}, list_busy_q};
  assign readers_view = {{((EntrySpace - Entries) * ReaderW) {1'b0}}, readers_q};
  assign parked_view = {{((EntrySpace - Entries) * ParkW) {1'b0}}, parked_q};
  assign tail_view = {{((EntrySpace - Entries) * HostIdxW) {1'b0}}, tail_q};
  assign b_excl_held = excl_held_view[b_entry];
  assign b_list_busy = list_busy_view[b_entry];
  assign b_readers = readers_view[b_entry];
  assign b_parked = parked_view[b_entry];
  assign b_tail = tail_view[b_entry];

  assign b_wait_here = excl_wait_valid_q && (excl_wait_entry_q == b_entry);
  assign b_grant_ok = waiting_q[tag] && !has_prev_q[tag] && !blocked_q[tag];
  assign b_excl_bad_rel = !op_i.hit || !b_excl_held;

  for (genvar e = 0; e < Entries; e++) begin : g_empty
    assign ent_empty[e] = (readers_q[e] == '0) && (parked_q[e] == '0) && !excl_held_q[e] &&
                          !list_busy_q[e] &&
                          !(excl_wait_valid_q && (excl_wait_entry_q == EntryW'(unsigned'(e))));
  end

  // Execute
  always_comb begin
    ent_valid_d       = ent_valid_q;
    ent_lbn_d         = ent_lbn_q;
    readers_d         = readers_q;
    parked_d          = parked_q;
    excl_held_d       = excl_held_q;
    list_busy_d       = list_busy_q;
    tail_d            = tail_q;
    excl_wait_valid_d = excl_wait_valid_q;
    excl_wait_entry_d = excl_wait_entry_q;
    entry_of_d        = entry_of_q;
    next_d            = next_q;
    prev_d            = prev_q;
    has_next_d        = has_next_q;
    has_prev_d        = has_prev_q;
    in_list_d         = in_list_q;
    is_marker_d       = is_marker_q;
    waiting_d         = waiting_q;
    blocked_d         = blocked_q;
    behind_d          = behind_q;
    lock_held_d       = lock_held_q;
    bg_entry_d        = bg_entry_q;
    bg_parked_d       = bg_parked_q;
    bg_wake_d         = bg_wake_q;
    bg_locked_d       = bg_locked_q;

    granted_valid_o   = 1'b0;
    granted_cls_o     = op_i.bg ? LookupBg : LookupHost;
    granted_id_o      = op_i.id;
    unlocked_valid_o  = 1'b0;
    unlocked_tag_o    = op_i.id;
    committed_valid_o = 1'b0;
    committed_tag_o   = op_i.id;
    excl_gnt_o        = 1'b0;

    do_append         = 1'b0;
    do_remove         = 1'b0;
    readers_up        = 1'b0;
    readers_down      = 1'b0;
    parked_up         = 1'b0;
    parked_down       = 1'b0;
    excl_grant        = 1'b0;
    excl_free         = 1'b0;
    excl_released     = 1'b0;
    rm_prev           = prev_q[tag];
    rm_next           = next_q[tag];

    // Sweep of empty entries
    for (int unsigned e = 0; e < Entries; e++) begin
      if (ent_valid_q[e] && ent_empty[e]) begin
        ent_valid_d[e] = 1'b0;
      end
    end

    if (op_valid_i) begin
      if (revalidate) begin
        ent_valid_d[b_entry] = 1'b1;
        ent_lbn_d[b_entry]   = op_i.lbn[KeyW-1:0];
      end

      unique case (op_i.op)
        OpArrival: begin
          entry_of_d[tag] = b_entry;
          if (op_i.marker) begin
            do_append        = 1'b1;
            is_marker_d[tag] = 1'b1;
            behind_d[tag]    = 1'b0;
          end else if (!b_list_busy && !b_excl_held && !b_wait_here) begin
            readers_up       = 1'b1;
            lock_held_d[tag] = 1'b1;
            granted_valid_o  = 1'b1;
          end else begin
            do_append      = 1'b1;
            waiting_d[tag] = 1'b1;
            blocked_d[tag] = b_excl_held || b_wait_here;
            for (int unsigned t = 0; t < HostIds; t++) begin
              if (is_marker_q[t] && (entry_of_q[t] == b_entry)) begin
                behind_d[t] = 1'b1;
              end
            end
          end
        end

        // A waiting exclusive parks new background lookups too, so that a
        // steady stream of them cannot keep it from its grant
        OpBgReq: begin
          bg_entry_d[b_bg] = b_entry;
          if (!b_excl_held && !b_wait_here) begin
            readers_up        = 1'b1;
            bg_locked_d[b_bg] = 1'b1;
            granted_valid_o   = 1'b1;
          end else begin
            parked_up         = 1'b1;
            bg_parked_d[b_bg] = 1'b1;
            bg_wake_d[b_bg]   = 1'b0;
          end
        end

        OpUnlock: begin
          readers_down = 1'b1;
          if (op_i.bg) begin
            bg_locked_d[b_bg] = 1'b0;
          end else begin
            lock_held_d[tag] = 1'b0;
            unlocked_valid_o = 1'b1;
          end
          if ((b_readers == ReaderW'(1'b1)) && b_wait_here && !b_excl_held) begin
            excl_grant = 1'b1;
          end
        end

        OpCommit: begin
          do_remove         = 1'b1;
          is_marker_d[tag]  = 1'b0;
          behind_d[tag]     = 1'b0;
          committed_valid_o = 1'b1;
        end

        OpExclReq: begin
          if ((b_readers == '0) && !b_excl_held) begin
            excl_grant = 1'b1;
          end else begin
            excl_wait_valid_d = 1'b1;
            excl_wait_entry_d = b_entry;
          end
        end

        OpExclRel: begin
          if (!b_excl_bad_rel) begin
            excl_released = 1'b1;
            if (b_wait_here) begin
              // Handover keeps the flag and every waiter's block
              excl_wait_valid_d = 1'b0;
              excl_gnt_o        = 1'b1;
            end else begin
              excl_free = 1'b1;
            end
          end
        end

        OpGrant: begin
          if (op_i.bg) begin
            if (bg_wake_q[b_bg]) begin
              bg_wake_d[b_bg] = 1'b0;
              if (!b_excl_held) begin
                readers_up        = 1'b1;
                parked_down       = 1'b1;
                bg_parked_d[b_bg] = 1'b0;
                bg_locked_d[b_bg] = 1'b1;
                granted_valid_o   = 1'b1;
              end
            end
          end else if (b_grant_ok) begin
            readers_up       = 1'b1;
            do_remove        = 1'b1;
            waiting_d[tag]   = 1'b0;
            blocked_d[tag]   = 1'b0;
            lock_held_d[tag] = 1'b1;
            granted_valid_o  = 1'b1;
          end
        end

      endcase
    end

    // Counts
    if (readers_up) begin
      readers_d[b_entry] = b_readers + 1'b1;
    end
    if (readers_down) begin
      readers_d[b_entry] = b_readers - 1'b1;
    end
    if (parked_up) begin
      parked_d[b_entry] = b_parked + 1'b1;
    end
    if (parked_down) begin
      parked_d[b_entry] = b_parked - 1'b1;
    end

    // Exclusive grant blocks every lookup already waiting on the entry
    if (excl_grant) begin
      excl_held_d[b_entry] = 1'b1;
      excl_gnt_o           = 1'b1;
      if (b_wait_here) begin
        excl_wait_valid_d = 1'b0;
      end
      for (int unsigned t = 0; t < HostIds; t++) begin
        if (waiting_q[t] && (entry_of_q[t] == b_entry)) begin
          blocked_d[t] = 1'b1;
        end
      end
    end

    // Exclusive release unblocks waiters and wakes parked background lookups
    if (excl_free) begin
      excl_held_d[b_entry] = 1'b0;
      for (int unsigned t = 0; t < HostIds; t++) begin
        if (waiting_q[t] && (entry_of_q[t] == b_entry)) begin
          blocked_d[t] = 1'b0;
        end
      end
      for (int unsigned b = 0; b < BgIds; b++) begin
        if (bg_parked_q[b] && (bg_entry_q[b] == b_entry)) begin
          bg_wake_d[b] = 1'b1;
        end
      end
    end

    // Append at the tail
    if (do_append) begin
      if (b_list_busy) begin
        next_d[b_tail]     = tag;
        has_next_d[b_tail] = 1'b1;
        prev_d[tag]        = b_tail;
        has_prev_d[tag]    = 1'b1;
      end else begin
        has_prev_d[tag] = 1'b0;
      end
      list_busy_d[b_entry] = 1'b1;
      tail_d[b_entry]      = tag;
      has_next_d[tag]      = 1'b0;
      in_list_d[tag]       = 1'b1;
    end

    // Unlink from any position
    if (do_remove) begin
      if (has_prev_q[tag]) begin
        next_d[rm_prev]     = rm_next;
        has_next_d[rm_prev] = has_next_q[tag];
      end
      if (has_next_q[tag]) begin
        prev_d[rm_next]     = rm_prev;
        has_prev_d[rm_next] = has_prev_q[tag];
      end else begin
        tail_d[b_entry] = rm_prev;
        if (!has_prev_q[tag]) begin
          list_busy_d[b_entry] = 1'b0;
        end
      end
      in_list_d[tag]  = 1'b0;
      has_prev_d[tag] = 1'b0;
      has_next_d[tag] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q       <= '0;
      readers_q         <= '0;
      parked_q          <= '0;
      excl_held_q       <= '0;
      list_busy_q       <= '0;
      tail_q            <= '0;
      excl_wait_valid_q <= 1'b0;
      excl_wait_entry_q <= '0;
      entry_of_q        <= '0;
      next_q            <= '0;
      prev_q            <= '0;
      has_next_q        <= '0;
      has_prev_q        <= '0;
      in_list_q         <= '0;
      is_marker_q       <= '0;
      waiting_q         <= '0;
      blocked_q         <= '0;
      behind_q          <= '0;
      lock_held_q       <= '0;
      bg_entry_q        <= '0;
      bg_parked_q       <= '0;
      bg_wake_q         <= '0;
      bg_locked_q       <= '0;
    end else begin
      ent_valid_q       <= ent_valid_d;
      readers_q         <= readers_d;
      parked_q          <= parked_d;
      excl_held_q       <= excl_held_d;
      list_busy_q       <= list_busy_d;
      tail_q            <= tail_d;
      excl_wait_valid_q <= excl_wait_valid_d;
      excl_wait_entry_q <= excl_wait_entry_d;
      entry_of_q        <= entry_of_d;
      next_q            <= next_d;
      prev_q            <= prev_d;
      has_next_q        <= has_next_d;
      has_prev_q        <= has_prev_d;
      in_list_q         <= in_list_d;
      is_marker_q       <= is_marker_d;
      waiting_q         <= waiting_d;
      blocked_q         <= blocked_d;
      behind_q          <= behind_d;
      lock_held_q       <= lock_held_d;
      bg_entry_q        <= bg_entry_d;
      bg_parked_q       <= bg_parked_d;
      bg_wake_q         <= bg_wake_d;
      bg_locked_q       <= bg_locked_d;
    end
  end

  always_ff @(posedge clk_i) begin
    ent_lbn_q <= ent_lbn_d;
  end

  for (genvar t = 0; t < HostIds; t++) begin : g_host_ready
    assign host_ready_o[t] = waiting_q[t] && !has_prev_q[t] && !blocked_q[t];
  end

  assign revalidate_o = revalidate;
  assign ent_valid_o = ent_valid_q;
  assign ent_lbn_o = ent_lbn_q;
  assign entry_of_o = entry_of_q;
  assign bg_entry_o = bg_entry_q;
  assign bg_wake_o = bg_wake_q;
  assign excl_wait_valid_o = excl_wait_valid_q;
  assign excl_released_o = excl_released;
  assign bg_locked_o = bg_locked_q;
  assign bg_parked_o = bg_parked_q;
  assign lock_held_o = lock_held_q;
  assign waiting_o = waiting_q;
  assign marker_o = is_marker_q;
  assign lookup_behind_o = behind_q;

  // Assertions
  `THB_ASSERT_KNOWN(excl_gnt_known, excl_gnt_o)
  `THB_ASSERT(
      unlock_held,
      op_valid_i && (op_i.op == OpUnlock) |-> (op_i.bg ? bg_locked_q[b_bg] : lock_held_q[tag]))
  `THB_ASSERT(commit_marker,
              op_valid_i && (op_i.op == OpCommit) |-> in_list_q[tag] && is_marker_q[tag])
  `THB_ASSERT(arrival_tag_idle,
              op_valid_i && (op_i.op == OpArrival) |-> !in_list_q[tag] && !lock_held_q[tag])
  `THB_ASSERT(
      entry_still_held,
      op_valid_i && ((op_i.op == OpUnlock) || (op_i.op == OpCommit) || (op_i.op == OpGrant)) |-> (b_entry == (op_i.bg ? bg_entry_q[b_bg] : entry_of_q[tag])))
  `THB_ASSERT(excl_rel_held, op_valid_i && (op_i.op == OpExclRel) |-> !b_excl_bad_rel)
  `THB_ASSERT(readers_no_wrap, readers_down |-> b_readers != '0)
  `THB_ASSERT(waiting_in_list, (waiting_q & ~in_list_q) == '0)
  `THB_ASSERT(marker_in_list, (is_marker_q & ~in_list_q) == '0)
  `THB_ASSERT(marker_not_waiting, (is_marker_q & waiting_q) == '0)
  `THB_ASSERT(list_members_known, (in_list_q & ~(is_marker_q | waiting_q)) == '0)
  `THB_ASSERT(waiter_not_reader, (waiting_q & lock_held_q) == '0)
  `THB_ASSERT(wake_only_parked, (bg_wake_q & ~bg_parked_q) == '0)
  `THB_ASSERT(parked_not_reader, (bg_parked_q & bg_locked_q) == '0)

  for (genvar e = 0; e < Entries; e++) begin : g_entry_check
    `THB_ASSERT(excl_alone, excl_held_q[e] |-> readers_q[e] == '0)
    `THB_ASSERT(fields_only_valid, !ent_valid_q[e] |-> ent_empty[e])
    `THB_ASSERT(tail_is_last,
                ent_valid_q[e] && list_busy_q[e] |->
                              in_list_q[tail_q[e]] && !has_next_q[tail_q[e]] &&
                              (entry_of_q[tail_q[e]] == EntryW'(unsigned'(e))))
  end

  for (genvar t = 0; t < HostIds; t++) begin : g_tag_check
    `THB_ASSERT(held_excl_blocks, waiting_q[t] && excl_held_q[entry_of_q[t]] |-> blocked_q[t])
    `THB_ASSERT(link_back,
                in_list_q[t] && has_next_q[t] |->
                           has_prev_q[next_q[t]] && (prev_q[next_q[t]] == HostIdxW'(unsigned'(t))))
  end

  `THB_COVER(excl_handover, op_valid_i && (op_i.op == OpExclRel) && b_wait_here && !b_excl_bad_rel)
  `THB_COVER(marker_mid_removed,
             op_valid_i && (op_i.op == OpCommit) && has_prev_q[tag] && has_next_q[tag])
  `THB_COVER(bg_parked, op_valid_i && (op_i.op == OpBgReq) && b_excl_held)

endmodule
