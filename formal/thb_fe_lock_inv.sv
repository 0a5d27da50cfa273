// Proof lemmas of the lock table: its own state, and how it matches the model
// that thb_fe_lock_props keeps from the ports
`include "thb_assert.svh"

module thb_fe_lock_inv
  import thb_pkg::*;
  import thb_fe_pkg::*;
#(
    parameter int unsigned HostIds = 2,
    parameter int unsigned BgIds   = 2,
    parameter int unsigned KeyW    = 1,
    parameter int unsigned AgeW    = 4,

    localparam int unsigned Entries  = HostIds + BgIds + ExclMax,
    localparam int unsigned EntryW   = $clog2(Entries),
    localparam int unsigned HostIdxW = $clog2(HostIds),
    localparam int unsigned BgIdxW   = $clog2(BgIds),
    localparam int unsigned ReaderW  = $clog2(HostIds + BgIds + 1),
    localparam int unsigned ParkW    = $clog2(BgIds + 1)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    // Stage A
    input logic                                   op_valid_q,
    input thb_lock_op_t                           op_q,
    input logic         [$clog2(ExclMax + 1)-1:0] excl_count_q,
    input logic         [    HostIds + BgIds-1:0] granting_q,

    // Stage B
    input logic [Entries-1:0]               ent_valid_q,
    input logic [Entries-1:0][    KeyW-1:0] ent_lbn_q,
    input logic [Entries-1:0][ ReaderW-1:0] readers_q,
    input logic [Entries-1:0][   ParkW-1:0] parked_q,
    input logic [Entries-1:0]               excl_held_q,
    input logic [Entries-1:0]               list_busy_q,
    input logic [Entries-1:0][HostIdxW-1:0] tail_q,
    input logic                             excl_wait_valid_q,
    input logic [ EntryW-1:0]               excl_wait_entry_q,
    input logic [HostIds-1:0][  EntryW-1:0] entry_of_q,
    input logic [HostIds-1:0][HostIdxW-1:0] next_q,
    input logic [HostIds-1:0][HostIdxW-1:0] prev_q,
    input logic [HostIds-1:0]               has_next_q,
    input logic [HostIds-1:0]               has_prev_q,
    input logic [HostIds-1:0]               in_list_q,
    input logic [HostIds-1:0]               is_marker_q,
    input logic [HostIds-1:0]               waiting_q,
    input logic [HostIds-1:0]               blocked_q,
    input logic [HostIds-1:0]               lock_held_q,
    input logic [  BgIds-1:0][  EntryW-1:0] bg_entry_q,
    input logic [  BgIds-1:0]               bg_parked_q,
    input logic [  BgIds-1:0]               bg_wake_q,
    input logic [  BgIds-1:0]               bg_locked_q,

    // Model
    input logic [HostIds-1:0]              m_waiting_q,
    input logic [HostIds-1:0]              m_reading_q,
    input logic [HostIds-1:0]              m_marker_q,
    input logic [HostIds-1:0][   KeyW-1:0] m_key_q,
    input logic [HostIds-1:0][HostIds-1:0] m_markers_ahead_q,
    input logic [HostIds-1:0]              m_after_excl_q,
    input logic [  BgIds-1:0]              m_bg_after_excl_q,
    input logic [  BgIds-1:0]              m_bg_waiting_q,
    input logic [  BgIds-1:0]              m_bg_reading_q,
    input logic [  BgIds-1:0][   KeyW-1:0] m_bg_key_q,
    input logic [        1:0][   KeyW-1:0] m_excl_queue_q,
    input logic [        1:0]              m_excl_count_q,
    input logic [        1:0]              m_held_q,
    input logic [        1:0][   KeyW-1:0] m_held_key_q,
    input logic [HostIds-1:0]              m_fresh_q,
    input logic [  BgIds-1:0]              m_bg_fresh_q,
    input logic [HostIds-1:0][   AgeW-1:0] m_fresh_age_q,
    input logic [  BgIds-1:0][   AgeW-1:0] m_bg_fresh_age_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Operation in stage B
  logic [  EntryW-1:0] op_entry;
  logic [    KeyW-1:0] op_key;
  logic [HostIdxW-1:0] op_tag;
  logic [  BgIdxW-1:0] op_bg;
  logic                op_cam;
  logic                op_excl_req;
  logic                op_excl_rel;

  assign op_entry = op_q.entry[EntryW-1:0];
  assign op_key = op_q.lbn[KeyW-1:0];
  assign op_tag = op_q.id[HostIdxW-1:0];
  assign op_bg = op_q.id[BgIdxW-1:0];
  assign op_excl_req = op_valid_q && op_q.op == OpExclReq;
  assign op_excl_rel = op_valid_q && op_q.op == OpExclRel;
  assign op_cam      = op_valid_q && (op_q.op == OpArrival || op_q.op == OpBgReq || op_excl_req || op_excl_rel);

  function automatic logic host_op(thb_lock_op_e kind, int unsigned t);
    return op_valid_q && op_q.op == kind && !op_q.bg && 32'(op_q.id) == t;
  endfunction

  function automatic logic bg_op(thb_lock_op_e kind, int unsigned b);
    return op_valid_q && op_q.op == kind && op_q.bg && 32'(op_q.id) == b;
  endfunction

  // Lemmas on the table alone
  logic [Entries-1:0] entry_ok;
  logic [HostIds-1:0] tag_ok;
  logic [  BgIds-1:0] bg_ok;
  logic               op_ok;
  logic               excl_ok;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      int unsigned readers;
      int unsigned parked;
      int unsigned members;
      int unsigned heads;
      int unsigned tails;
      readers = 0;
      parked  = 0;
      members = 0;
      heads   = 0;
      tails   = 0;
      for (int unsigned t = 0; t < HostIds; t++) begin
        if (lock_held_q[t] && 32'(entry_of_q[t]) == e) readers++;
        if (in_list_q[t] && 32'(entry_of_q[t]) == e) begin
          members++;
          if (!has_prev_q[t]) heads++;
          if (!has_next_q[t]) tails++;
        end
      end
      for (int unsigned b = 0; b < BgIds; b++) begin
        if (bg_locked_q[b] && 32'(bg_entry_q[b]) == e) readers++;
        if (bg_parked_q[b] && 32'(bg_entry_q[b]) == e) parked++;
      end
      entry_ok[e] = 32'(readers_q[e]) == readers && 32'(parked_q[e]) == parked &&
                    (!excl_held_q[e] || readers_q[e] == '0) &&
                    (list_busy_q[e] == (members != 0)) &&
                    (heads == (list_busy_q[e] ? 1 : 0)) && (tails == (list_busy_q[e] ? 1 : 0));
      if (!ent_valid_q[e]) begin
        entry_ok[e] &= readers_q[e] == '0 && parked_q[e] == '0 && !excl_held_q[e] &&
                       !list_busy_q[e] && !(excl_wait_valid_q && 32'(excl_wait_entry_q) == e);
      end
      if (list_busy_q[e]) begin
        entry_ok[e] &= in_list_q[tail_q[e]] && 32'(entry_of_q[tail_q[e]]) == e &&
                       !has_next_q[tail_q[e]];
      end
      for (int unsigned f = 0; f < Entries; f++) begin
        if (f != e && ent_valid_q[e] && ent_valid_q[f] && ent_lbn_q[e] == ent_lbn_q[f]) begin
          entry_ok[e] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < HostIds; t++) begin
      tag_ok[t] = (!waiting_q[t] || in_list_q[t]) && (!is_marker_q[t] || in_list_q[t]) &&
                  !(is_marker_q[t] && waiting_q[t]) &&
                  (!in_list_q[t] || is_marker_q[t] || waiting_q[t]) &&
                  !(in_list_q[t] && lock_held_q[t]) && 32'(entry_of_q[t]) < Entries &&
                  (!(waiting_q[t] && excl_held_q[entry_of_q[t]]) || blocked_q[t]);
      if (in_list_q[t] && has_next_q[t]) begin
        tag_ok[t] &= 32'(next_q[t]) != t && in_list_q[next_q[t]] &&
                     entry_of_q[next_q[t]] == entry_of_q[t] && has_prev_q[next_q[t]] &&
                     32'(prev_q[next_q[t]]) == t;
      end
      if (in_list_q[t] && has_prev_q[t]) begin
        tag_ok[t] &= 32'(prev_q[t]) != t && in_list_q[prev_q[t]] &&
                     entry_of_q[prev_q[t]] == entry_of_q[t] && has_next_q[prev_q[t]] &&
                     32'(next_q[prev_q[t]]) == t;
      end
      if (lock_held_q[t] || in_list_q[t]) begin
        tag_ok[t] &= ent_valid_q[entry_of_q[t]] && ent_lbn_q[entry_of_q[t]] == m_key_q[t];
      end
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      bg_ok[b] = (!bg_wake_q[b] || bg_parked_q[b]) && !(bg_parked_q[b] && bg_locked_q[b]) &&
                 32'(bg_entry_q[b]) < Entries;
      if (bg_locked_q[b] || bg_parked_q[b]) begin
        bg_ok[b] &= ent_valid_q[bg_entry_q[b]] && ent_lbn_q[bg_entry_q[b]] == m_bg_key_q[b];
      end
    end
  end

  // The operation in stage B still fits the state it was searched against
  always_comb begin
    int unsigned held;
    op_ok = !op_valid_q || (32'(op_entry) < Entries && 32'(op_q.entry) < Entries);
    if (op_cam) begin
      op_ok &= (op_q.hit || !ent_valid_q[op_entry]) &&
               (!ent_valid_q[op_entry] || ent_lbn_q[op_entry] == op_key);
      for (int unsigned f = 0; f < Entries; f++) begin
        if (32'(op_entry) != f && ent_valid_q[f] && ent_lbn_q[f] == op_key) op_ok = 1'b0;
      end
    end
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (host_op(OpUnlock, t)) op_ok &= lock_held_q[t] && op_entry == entry_of_q[t];
      if (host_op(OpCommit, t))
        op_ok &= in_list_q[t] && is_marker_q[t] && op_entry == entry_of_q[t];
      if (host_op(OpArrival, t)) op_ok &= !in_list_q[t] && !lock_held_q[t] && op_key == m_key_q[t];
      if (host_op(OpGrant, t)) op_ok &= waiting_q[t] && op_entry == entry_of_q[t];
      op_ok &= granting_q[t] == host_op(OpGrant, t);
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      if (bg_op(OpUnlock, b)) op_ok &= bg_locked_q[b] && op_entry == bg_entry_q[b];
      if (bg_op(OpBgReq, b)) op_ok &= !bg_locked_q[b] && !bg_parked_q[b] && op_key == m_bg_key_q[b];
      if (bg_op(OpGrant, b)) op_ok &= bg_wake_q[b] && op_entry == bg_entry_q[b];
      op_ok &= granting_q[HostIds+b] == bg_op(OpGrant, b);
    end
    if (op_valid_q && op_q.bg) begin
      op_ok &= 32'(op_q.id) < BgIds &&
               (op_q.op == OpUnlock || op_q.op == OpBgReq || op_q.op == OpGrant);
    end
    if (op_valid_q && op_q.op == OpBgReq) op_ok &= op_q.bg;
    if (op_valid_q && op_q.marker) op_ok &= op_q.op == OpArrival;
    if (op_valid_q && !op_q.bg) op_ok &= 32'(op_q.id) < HostIds;
    if (op_valid_q) op_ok &= 3'(op_q.op) != 3'd7;
    op_ok &= 32'(excl_count_q) <= ExclMax;
    if (op_excl_req) op_ok &= !excl_wait_valid_q;
    if (op_excl_rel) op_ok &= op_q.hit && ent_valid_q[op_entry] && excl_held_q[op_entry];

    held = 0;
    for (int unsigned e = 0; e < Entries; e++) held += excl_held_q[e] ? 1 : 0;
    op_ok &= 32'(excl_count_q) == held + (excl_wait_valid_q ? 1 : 0) + (op_excl_req ? 1 : 0);
  end

  // Exclusive locks against the model's queue and holders
  always_comb begin
    excl_ok = 32'(m_excl_count_q) == (excl_wait_valid_q ? 1 : 0) + (op_excl_req ? 1 : 0);
    if (excl_wait_valid_q) begin
      excl_ok &= 32'(excl_wait_entry_q) < Entries && ent_valid_q[excl_wait_entry_q] &&
                 m_excl_queue_q[0] == ent_lbn_q[excl_wait_entry_q] &&
                 (readers_q[excl_wait_entry_q] != '0 || excl_held_q[excl_wait_entry_q]);
    end
    if (op_excl_req) excl_ok &= m_excl_queue_q[0] == op_key;
    excl_ok &= !(m_held_q[0] && m_held_q[1] && m_held_key_q[0] == m_held_key_q[1]);
    for (int unsigned s = 0; s < 2; s++) begin
      logic found;
      found = 1'b0;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (excl_held_q[e] && ent_valid_q[e] && ent_lbn_q[e] == m_held_key_q[s]) found = 1'b1;
      end
      if (m_held_q[s]) excl_ok &= found && !(op_excl_rel && op_key == m_held_key_q[s]);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      logic found;
      found = op_excl_rel && 32'(op_entry) == e;
      for (int unsigned s = 0; s < 2; s++) begin
        if (m_held_q[s] && m_held_key_q[s] == ent_lbn_q[e]) found = 1'b1;
      end
      if (excl_held_q[e]) excl_ok &= found;
    end
  end

  // Lookups and markers against the model. A lookup with nothing ahead of it
  // is granted by its own arrival.
  logic [HostIds-1:0] model_ok;
  logic [BgIds-1:0] bg_model_ok;

  logic op_entry_excl;

  assign op_entry_excl = excl_held_q[op_entry] || (excl_wait_valid_q && excl_wait_entry_q == op_entry);

  always_comb begin
    for (int unsigned t = 0; t < HostIds; t++) begin
      model_ok[t] = m_reading_q[t] == (lock_held_q[t] && !host_op(OpUnlock, t)) && m_waiting_q[t] ==
          (waiting_q[t] || (host_op(OpArrival, t) && !op_q.marker)) && m_marker_q[t] ==
          ((is_marker_q[t] && !host_op(OpCommit, t)) || (host_op(OpArrival, t) && op_q.marker)) &&
          (!m_fresh_q[t] || (host_op(OpArrival, t) && !op_q.marker && m_fresh_age_q[t] == '0 &&
                             !list_busy_q[op_entry] && !op_entry_excl));
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      bg_model_ok[b] = m_bg_reading_q[b] == (bg_locked_q[b] && !bg_op(OpUnlock, b)) &&
          m_bg_waiting_q[b] == (bg_parked_q[b] || bg_op(OpBgReq, b)) &&
          (!m_bg_fresh_q[b] || (bg_op(OpBgReq, b) && m_bg_fresh_age_q[b] == '0 && !op_entry_excl));
    end
  end

  // Order: markers ahead of a waiting lookup are ahead of it in its list, and
  // a lookup that arrived behind an exclusive is blocked or parked
  logic [HostIds-1:0] order_ok;
  logic [  BgIds-1:0] bg_order_ok;

  // The model clears a lookup's mark once no exclusive is left on its LB
  function automatic logic model_key_excl(logic [KeyW-1:0] key);
    logic result;
    result = 1'b0;
    for (int unsigned s = 0; s < 2; s++) begin
      if (m_held_q[s] && m_held_key_q[s] == key) result = 1'b1;
      if (s < 32'(m_excl_count_q) && m_excl_queue_q[s] == key) result = 1'b1;
    end
    return result;
  endfunction

  function automatic logic key_has_excl(logic [KeyW-1:0] key);
    logic result;
    result = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (ent_valid_q[e] && ent_lbn_q[e] == key &&
          (excl_held_q[e] || (excl_wait_valid_q && 32'(excl_wait_entry_q) == e))) begin
        result = 1'b1;
      end
    end
    if (op_excl_req && op_key == key) result = 1'b1;
    return result;
  endfunction

  always_comb begin
    for (int unsigned t = 0; t < HostIds; t++) begin
      logic [HostIds-1:0] ahead;
      logic [HostIdxW-1:0] walk;
      logic walking;
      ahead = '0;
      walk = HostIdxW'(t);
      walking = in_list_q[t];
      for (int unsigned step = 0; step < HostIds; step++) begin
        if (walking && has_prev_q[walk]) begin
          walk = prev_q[walk];
          ahead[walk] = 1'b1;
        end else begin
          walking = 1'b0;
        end
      end
      // Walking back from a list member reaches its head, so no list holds a loop
      order_ok[t] = !in_list_q[t] || !walking;
      for (int unsigned w = 0; w < HostIds; w++) begin
        if (m_waiting_q[t] && m_markers_ahead_q[t][w]) begin
          order_ok[t] &= m_marker_q[w] && m_key_q[w] == m_key_q[t] && in_list_q[w] && is_marker_q[w] &&
                         !host_op(OpCommit, w) && (host_op(OpArrival, t) || ahead[w]);
        end
      end
      if (m_after_excl_q[t]) order_ok[t] &= model_key_excl(m_key_q[t]);
      if (m_waiting_q[t] && m_after_excl_q[t]) begin
        order_ok[t] &= host_op(OpArrival, t) ? key_has_excl(m_key_q[t]) : blocked_q[t];
      end
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      bg_order_ok[b] = !m_bg_after_excl_q[b] || model_key_excl(m_bg_key_q[b]);
      if (m_bg_waiting_q[b] && m_bg_after_excl_q[b]) begin
        bg_order_ok[b] &= bg_op(OpBgReq, b) ? key_has_excl(m_bg_key_q[b]) :
            bg_parked_q[b] && !bg_wake_q[b];
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      lemma_entry : assert (&entry_ok);
      lemma_tag : assert (&tag_ok);
      lemma_bg : assert (&bg_ok);
      lemma_op : assert (op_ok);
      lemma_excl : assert (excl_ok);
      lemma_model : assert (&model_ok);
      lemma_bg_model : assert (&bg_model_ok);
      lemma_order : assert (&order_ok);
      lemma_bg_order : assert (&bg_order_ok);
    end
  end
`else
  `THB_ASSERT(lemma_entry, &entry_ok)
  `THB_ASSERT(lemma_tag, &tag_ok)
  `THB_ASSERT(lemma_bg, &bg_ok)
  `THB_ASSERT(lemma_op, op_ok)
  `THB_ASSERT(lemma_excl, excl_ok)
  `THB_ASSERT(lemma_model, &model_ok)
  `THB_ASSERT(lemma_bg_model, &bg_model_ok)
  `THB_ASSERT(lemma_order, &order_ok)
  `THB_ASSERT(lemma_bg_order, &bg_order_ok)
`endif

endmodule
