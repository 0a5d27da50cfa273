// Lock-table properties at its ports: exclusivity, grant order, progress
`include "thb_assert.svh"

module thb_fe_lock_props
  import thb_pkg::*;
#(
    parameter int unsigned HostIds       = NumTags,
    parameter int unsigned BgIds         = NumBgIds,
    parameter int unsigned KeyW          = LbnW,
    parameter int unsigned ProgressBound = 6 * (HostIds + BgIds) + 8,
    parameter int unsigned GrantBound    = 10,
    parameter int unsigned ExclBound     = 2
) (
    // The properties read only some payload fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic            arrival_valid_i,
    input logic            arrival_ready_o,
    input logic            arrival_marker_i,
    input logic [TagW-1:0] arrival_tag_i,
    input logic [LbnW-1:0] arrival_lbn_i,

    input logic        unlock_valid_i,
    input logic        unlock_ready_o,
    input thb_unlock_t unlock_i,

    input logic            commit_valid_i,
    input logic            commit_ready_o,
    input logic [TagW-1:0] commit_tag_i,

    input logic        bg_req_valid_i,
    input logic        bg_req_ready_o,
    input thb_bg_req_t bg_req_i,

    input logic            excl_req_valid_i,
    input logic            excl_req_ready_o,
    input logic [LbnW-1:0] excl_req_lbn_i,
    input logic            excl_gnt_o,
    input logic            excl_rel_valid_i,
    input logic [LbnW-1:0] excl_rel_lbn_i,

    input logic                            granted_valid_o,
    input thb_lookup_class_e               granted_cls_o,
    input logic              [   TagW-1:0] granted_id_o,
    input logic              [HostIds-1:0] marker_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HostIdxW = $clog2(HostIds);
  localparam int unsigned BgIdxW = $clog2(BgIds);
  localparam int unsigned ExclSlots = 2;
  localparam int unsigned ExclCountW = 2;
  localparam int unsigned StallW = $clog2(ProgressBound + 1);
  localparam int unsigned AgeW = $clog2(GrantBound + 1);
  localparam int unsigned ExclAgeW = $clog2(ExclBound + 1);

  typedef logic [KeyW-1:0] key_t;

  `THB_ASSERT_INIT(id_counts, HostIds >= 2 && HostIds <= NumTags && BgIds >= 2 && BgIds <= NumBgIds)

  function automatic logic host_id_ok(logic [TagW-1:0] id);
    return 32'(id) < HostIds;
  endfunction

  function automatic logic bg_id_ok(logic [TagW-1:0] id);
    return 32'(id) < BgIds;
  endfunction

  // Transfers
  logic arrival_fire;
  logic unlock_fire;
  logic commit_fire;
  logic bg_req_fire;
  logic excl_req_fire;

  assign arrival_fire  = arrival_valid_i && arrival_ready_o;
  assign unlock_fire   = unlock_valid_i && unlock_ready_o;
  assign commit_fire   = commit_valid_i && commit_ready_o;
  assign bg_req_fire   = bg_req_valid_i && bg_req_ready_o;
  assign excl_req_fire = excl_req_valid_i && excl_req_ready_o;

  logic [HostIdxW-1:0] arrival_tag;
  logic [HostIdxW-1:0] unlock_tag;
  logic [HostIdxW-1:0] commit_tag;
  logic [HostIdxW-1:0] granted_tag;
  logic [  BgIdxW-1:0] unlock_bg;
  logic [  BgIdxW-1:0] bg_req_id;
  logic [  BgIdxW-1:0] granted_bg;
  key_t                arrival_key;
  key_t                bg_req_key;
  key_t                excl_req_key;
  key_t                excl_rel_key;

  assign arrival_tag  = arrival_tag_i[HostIdxW-1:0];
  assign unlock_tag   = unlock_i.id[HostIdxW-1:0];
  assign commit_tag   = commit_tag_i[HostIdxW-1:0];
  assign granted_tag  = granted_id_o[HostIdxW-1:0];
  assign unlock_bg    = unlock_i.id[BgIdxW-1:0];
  assign bg_req_id    = bg_req_i.id[BgIdxW-1:0];
  assign granted_bg   = granted_id_o[BgIdxW-1:0];
  assign arrival_key  = arrival_lbn_i[KeyW-1:0];
  assign bg_req_key   = bg_req_i.lpn[PosW+:KeyW];
  assign excl_req_key = excl_req_lbn_i[KeyW-1:0];
  assign excl_rel_key = excl_rel_lbn_i[KeyW-1:0];

  logic unlock_is_host;
  logic unlock_is_bg;
  logic granted_is_host;
  logic granted_is_bg;

  assign unlock_is_host  = unlock_i.cls == LookupHost && host_id_ok(unlock_i.id);
  assign unlock_is_bg    = unlock_i.cls == LookupBg && bg_id_ok(unlock_i.id);
  assign granted_is_host = granted_cls_o == LookupHost && host_id_ok(granted_id_o);
  assign granted_is_bg   = granted_cls_o == LookupBg && bg_id_ok(granted_id_o);

  // Model state
  // Host tags: lookup waiting for its lock, lookup holding it, marker placed
  logic [HostIds-1:0] waiting_q, waiting_d;
  logic [HostIds-1:0] reading_q, reading_d;
  logic [HostIds-1:0] marker_q, marker_d;
  key_t [HostIds-1:0] key_q, key_d;

  // Markers on the lookup's LB when it arrived
  logic [HostIds-1:0][HostIds-1:0] markers_ahead_q, markers_ahead_d;

  // Lookups that arrived behind an exclusive on their LB, until no exclusive
  // is queued or held there
  logic [HostIds-1:0] after_excl_q, after_excl_d;
  logic [BgIds-1:0] bg_after_excl_q, bg_after_excl_d;

  // Lookups that found nothing ahead of them, and their age
  logic [HostIds-1:0] fresh_q, fresh_d;
  logic [HostIds-1:0][AgeW-1:0] fresh_age_q, fresh_age_d;
  logic [HostIds-1:0][StallW-1:0] host_stall_q, host_stall_d;

  // Lookups that waited behind a marker, or for an exclusive, for the covers
  logic [HostIds-1:0] behind_marker_q, behind_marker_d;
  logic [HostIds-1:0] behind_excl_q, behind_excl_d;

  // Background ids
  logic [BgIds-1:0] bg_waiting_q, bg_waiting_d;
  logic [BgIds-1:0] bg_reading_q, bg_reading_d;
  key_t [BgIds-1:0] bg_key_q, bg_key_d;
  logic [BgIds-1:0][StallW-1:0] bg_stall_q, bg_stall_d;
  logic [BgIds-1:0] bg_fresh_q, bg_fresh_d;
  logic [BgIds-1:0][AgeW-1:0] bg_fresh_age_q, bg_fresh_age_d;

  // Exclusive requests taken and not yet granted (at most two), and holders
  key_t [ExclSlots-1:0] excl_queue_q, excl_queue_d;
  logic [ExclCountW-1:0] excl_count_q, excl_count_d;
  logic [ExclSlots-1:0] held_q, held_d;
  key_t [ExclSlots-1:0] held_key_q, held_key_d;
  logic [ExclAgeW-1:0] excl_age_q, excl_age_d;

  // Views
  key_t               excl_head;
  key_t               granted_key;
  logic [HostIds-1:0] host_excl;
  logic [  BgIds-1:0] bg_excl;
  logic [HostIds-1:0] host_excl_next;
  logic [  BgIds-1:0] bg_excl_next;
  logic               granted_under_excl;
  logic               head_held;
  logic               head_read;
  logic               head_free;
  logic [        1:0] held_count;
  logic               arrival_lbn_busy;
  logic               arrival_lbn_excl;
  logic               bg_req_lbn_excl;

  assign excl_head = excl_queue_q[0];

  always_comb begin
    granted_key = '0;
    if (granted_is_host) granted_key = key_q[granted_tag];
    if (granted_is_bg) granted_key = bg_key_q[granted_bg];
  end

  // An LB is under an exclusive while one is queued or held on it
  function automatic logic key_excl(key_t key, logic [ExclSlots-1:0] held,
                                    key_t [ExclSlots-1:0] held_key, logic [ExclCountW-1:0] count,
                                    key_t [ExclSlots-1:0] queue);
    logic result;
    result = 1'b0;
    for (int unsigned s = 0; s < ExclSlots; s++) begin
      if (held[s] && held_key[s] == key) result = 1'b1;
      if (s < 32'(count) && queue[s] == key) result = 1'b1;
    end
    return result;
  endfunction

  always_comb begin
    granted_under_excl = 1'b0;
    head_held = 1'b0;
    held_count = '0;
    for (int unsigned s = 0; s < ExclSlots; s++) begin
      if (held_q[s]) begin
        held_count = held_count + 2'd1;
        if (held_key_q[s] == granted_key) granted_under_excl = 1'b1;
        if (held_key_q[s] == excl_head) head_held = 1'b1;
      end
    end

    for (int unsigned t = 0; t < HostIds; t++) begin
      host_excl[t] = key_excl(key_q[t], held_q, held_key_q, excl_count_q, excl_queue_q);
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      bg_excl[b] = key_excl(bg_key_q[b], held_q, held_key_q, excl_count_q, excl_queue_q);
    end
    arrival_lbn_excl = key_excl(arrival_key, held_q, held_key_q, excl_count_q, excl_queue_q);
    bg_req_lbn_excl = key_excl(bg_req_key, held_q, held_key_q, excl_count_q, excl_queue_q);

    // Readers of the head's LB, a grant on it now, and lookups that may still
    // be granted ahead of it
    head_read = granted_valid_o && granted_key == excl_head;
    head_free = excl_count_q != '0 && !head_held;
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (reading_q[t] && key_q[t] == excl_head) head_read = 1'b1;
      if (waiting_q[t] && !after_excl_q[t] && key_q[t] == excl_head) head_free = 1'b0;
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      if (bg_reading_q[b] && bg_key_q[b] == excl_head) head_read = 1'b1;
      if (bg_waiting_q[b] && !bg_after_excl_q[b] && bg_key_q[b] == excl_head) head_free = 1'b0;
    end
    if (head_read) head_free = 1'b0;

    // Exclusives or waiting lookups on the LB of a new arrival
    arrival_lbn_busy = arrival_lbn_excl;
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (waiting_q[t] && key_q[t] == arrival_key) arrival_lbn_busy = 1'b1;
    end
  end

  // Model update
  logic excl_rel_taken;

  always_comb begin
    waiting_d       = waiting_q;
    reading_d       = reading_q;
    marker_d        = marker_q;
    key_d           = key_q;
    markers_ahead_d = markers_ahead_q;
    after_excl_d    = after_excl_q;
    bg_after_excl_d = bg_after_excl_q;
    behind_marker_d = behind_marker_q;
    behind_excl_d   = behind_excl_q;
    bg_waiting_d    = bg_waiting_q;
    bg_reading_d    = bg_reading_q;
    bg_key_d        = bg_key_q;
    excl_queue_d    = excl_queue_q;
    excl_count_d    = excl_count_q;
    held_d          = held_q;
    held_key_d      = held_key_q;
    excl_rel_taken  = 1'b0;

    // An exclusive on the LB lifts the grant bound
    fresh_d         = fresh_q & ~host_excl;
    bg_fresh_d      = bg_fresh_q & ~bg_excl;

    // Arrivals in order, each lookup behind the markers already on its LB
    if (arrival_fire && host_id_ok(arrival_tag_i)) begin
      key_d[arrival_tag] = arrival_key;
      markers_ahead_d[arrival_tag] = '0;
      behind_marker_d[arrival_tag] = 1'b0;
      fresh_d[arrival_tag] = 1'b0;
      behind_excl_d[arrival_tag] = 1'b0;
      after_excl_d[arrival_tag] = 1'b0;
      if (arrival_marker_i) begin
        marker_d[arrival_tag] = 1'b1;
      end else begin
        waiting_d[arrival_tag] = 1'b1;
        after_excl_d[arrival_tag] = arrival_lbn_excl;
        for (int unsigned w = 0; w < HostIds; w++) begin
          markers_ahead_d[arrival_tag][w] = marker_q[w] && key_q[w] == arrival_key;
        end
        fresh_d[arrival_tag] = markers_ahead_d[arrival_tag] == '0 && !arrival_lbn_busy;
      end
    end
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (waiting_q[t] && markers_ahead_q[t] != '0) behind_marker_d[t] = 1'b1;
      if (waiting_q[t] && host_excl[t]) behind_excl_d[t] = 1'b1;
    end
    if (bg_req_fire && bg_id_ok(bg_req_i.id)) begin
      bg_fresh_d[bg_req_id]      = !bg_req_lbn_excl;
      bg_after_excl_d[bg_req_id] = bg_req_lbn_excl;
      bg_waiting_d[bg_req_id]    = 1'b1;
      bg_key_d[bg_req_id]        = bg_req_key;
    end

    // Grants, unlocks and commits
    if (granted_valid_o && granted_is_host) begin
      fresh_d[granted_tag]   = 1'b0;
      waiting_d[granted_tag] = 1'b0;
      reading_d[granted_tag] = 1'b1;
    end
    if (granted_valid_o && granted_is_bg) begin
      bg_fresh_d[granted_bg]   = 1'b0;
      bg_waiting_d[granted_bg] = 1'b0;
      bg_reading_d[granted_bg] = 1'b1;
    end
    if (unlock_fire && unlock_is_host) reading_d[unlock_tag] = 1'b0;
    if (unlock_fire && unlock_is_bg) bg_reading_d[unlock_bg] = 1'b0;
    if (commit_fire && host_id_ok(commit_tag_i)) begin
      marker_d[commit_tag] = 1'b0;
      for (int unsigned t = 0; t < HostIds; t++) markers_ahead_d[t][commit_tag] = 1'b0;
    end

    // Exclusive releases, then grants, then new requests
    if (excl_rel_valid_i) begin
      for (int unsigned s = 0; s < ExclSlots; s++) begin
        if (!excl_rel_taken && held_q[s] && held_key_q[s] == excl_rel_key) begin
          held_d[s] = 1'b0;
          excl_rel_taken = 1'b1;
        end
      end
    end
    if (excl_gnt_o && excl_count_q != '0) begin
      // A release in the grant cycle may name the lock being granted
      if (!(excl_rel_valid_i && !excl_rel_taken && excl_rel_key == excl_head)) begin
        if (!held_q[0]) begin
          held_d[0]     = 1'b1;
          held_key_d[0] = excl_head;
        end else begin
          held_d[1]     = 1'b1;
          held_key_d[1] = excl_head;
        end
      end
      excl_queue_d[0] = excl_queue_q[1];
      excl_count_d = excl_count_q - ExclCountW'(1);
    end
    if (excl_req_fire && 32'(excl_count_d) < ExclSlots) begin
      excl_queue_d[excl_count_d[0]] = excl_req_key;
      excl_count_d = excl_count_d + ExclCountW'(1);
    end

    // Lookups behind an exclusive wait until none is left on their LB
    for (int unsigned t = 0; t < HostIds; t++) begin
      host_excl_next[t] = key_excl(key_d[t], held_d, held_key_d, excl_count_d, excl_queue_d);
      if (!host_excl_next[t]) after_excl_d[t] = 1'b0;
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      bg_excl_next[b] = key_excl(bg_key_d[b], held_d, held_key_d, excl_count_d, excl_queue_d);
      if (!bg_excl_next[b]) bg_after_excl_d[b] = 1'b0;
    end
  end

  // Progress: cycles a lookup, or the waiting exclusive, has been free to go
  // without its grant
  always_comb begin
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (!fresh_d[t] || !fresh_q[t]) fresh_age_d[t] = '0;
      else if (32'(fresh_age_q[t]) < GrantBound) fresh_age_d[t] = fresh_age_q[t] + AgeW'(1);
      else fresh_age_d[t] = fresh_age_q[t];
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      if (!bg_fresh_d[b] || !bg_fresh_q[b]) bg_fresh_age_d[b] = '0;
      else if (32'(bg_fresh_age_q[b]) < GrantBound)
        bg_fresh_age_d[b] = bg_fresh_age_q[b] + AgeW'(1);
      else bg_fresh_age_d[b] = bg_fresh_age_q[b];
    end
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (!(waiting_q[t] && markers_ahead_q[t] == '0 && !host_excl[t])) host_stall_d[t] = '0;
      else if (32'(host_stall_q[t]) < ProgressBound) host_stall_d[t] = host_stall_q[t] + StallW'(1);
      else host_stall_d[t] = host_stall_q[t];
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      if (!(bg_waiting_q[b] && !bg_excl[b])) bg_stall_d[b] = '0;
      else if (32'(bg_stall_q[b]) < ProgressBound) bg_stall_d[b] = bg_stall_q[b] + StallW'(1);
      else bg_stall_d[b] = bg_stall_q[b];
    end
    if (!head_free || excl_gnt_o) excl_age_d = '0;
    else if (32'(excl_age_q) < ExclBound) excl_age_d = excl_age_q + ExclAgeW'(1);
    else excl_age_d = excl_age_q;
  end

  // Registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q       <= '0;
      reading_q       <= '0;
      marker_q        <= '0;
      key_q           <= '0;
      markers_ahead_q <= '0;
      after_excl_q    <= '0;
      bg_after_excl_q <= '0;
      fresh_q         <= '0;
      fresh_age_q     <= '0;
      behind_marker_q <= '0;
      behind_excl_q   <= '0;
      host_stall_q    <= '0;
      bg_waiting_q    <= '0;
      bg_reading_q    <= '0;
      bg_key_q        <= '0;
      bg_stall_q      <= '0;
      bg_fresh_q      <= '0;
      bg_fresh_age_q  <= '0;
      excl_queue_q    <= '0;
      excl_count_q    <= '0;
      held_q          <= '0;
      held_key_q      <= '0;
      excl_age_q      <= '0;
    end else begin
      waiting_q       <= waiting_d;
      reading_q       <= reading_d;
      marker_q        <= marker_d;
      key_q           <= key_d;
      markers_ahead_q <= markers_ahead_d;
      after_excl_q    <= after_excl_d;
      bg_after_excl_q <= bg_after_excl_d;
      fresh_q         <= fresh_d;
      fresh_age_q     <= fresh_age_d;
      behind_marker_q <= behind_marker_d;
      behind_excl_q   <= behind_excl_d;
      host_stall_q    <= host_stall_d;
      bg_waiting_q    <= bg_waiting_d;
      bg_reading_q    <= bg_reading_d;
      bg_key_q        <= bg_key_d;
      bg_stall_q      <= bg_stall_d;
      bg_fresh_q      <= bg_fresh_d;
      bg_fresh_age_q  <= bg_fresh_age_d;
      excl_queue_q    <= excl_queue_d;
      excl_count_q    <= excl_count_d;
      held_q          <= held_d;
      held_key_q      <= held_key_d;
      excl_age_q      <= excl_age_d;
    end
  end

  // What the rest of the front end guarantees
  logic env_arrival_ok;
  logic env_unlock_ok;
  logic env_commit_ok;
  logic env_bg_req_ok;
  logic env_excl_rel_ok;

  // A tag arrives only while the lock table holds nothing for it
  assign env_arrival_ok = !arrival_fire || (host_id_ok(
      arrival_tag_i
  ) && !waiting_q[arrival_tag] && !reading_q[arrival_tag] && !marker_q[arrival_tag]);

  // An unlock only for a lock that is held
  assign env_unlock_ok = !unlock_fire ||
      (unlock_is_host ? reading_q[unlock_tag] : unlock_is_bg && bg_reading_q[unlock_bg]);

  // A commit only for a marker in the table. The tag table sends a write's LU
  // to the packer only once the table shows its marker (marker_o), so the
  // commit never meets a marker still in the table's pipeline.
  assign env_commit_ok = !commit_fire || (host_id_ok(
      commit_tag_i
  ) && marker_q[commit_tag] && marker_o[commit_tag]);

  // A background lookup only for an idle id
  assign env_bg_req_ok = !bg_req_fire || (bg_id_ok(
      bg_req_i.id
  ) && !bg_waiting_q[bg_req_id] && !bg_reading_q[bg_req_id]);

  // A release only for an exclusive that is held
  always_comb begin
    env_excl_rel_ok = !excl_rel_valid_i ||
        (excl_gnt_o && excl_count_q != '0 && excl_rel_key == excl_head);
    for (int unsigned s = 0; s < ExclSlots; s++) begin
      if (excl_rel_valid_i && held_q[s] && held_key_q[s] == excl_rel_key) env_excl_rel_ok = 1'b1;
    end
  end

  // Properties
  logic excl_grant_asked;
  logic excl_no_reader;
  logic excl_one_holder;
  logic excl_limit;
  logic excl_prompt;
  logic grant_not_excl;
  logic grant_after_excl;
  logic grant_once;
  logic grant_after_markers;
  logic grant_progress;
  logic grant_prompt;

  assign excl_grant_asked = !excl_gnt_o || excl_count_q != '0;
  assign excl_no_reader = !excl_gnt_o || !head_read;
  assign excl_one_holder = !excl_gnt_o || !head_held;
  assign excl_limit = 32'(excl_count_q) + 32'(held_count) <= ExclSlots;
  assign grant_not_excl = !granted_valid_o || !granted_under_excl;
  assign grant_once = !granted_valid_o ||
      (granted_is_host ? waiting_q[granted_tag] : granted_is_bg && bg_waiting_q[granted_bg]);
  assign grant_after_markers = !granted_valid_o || !granted_is_host ||
      markers_ahead_q[granted_tag] == '0;

  // A lookup that arrived behind a queued or held exclusive on its LB, host or
  // background, waits until no exclusive is left there
  assign grant_after_excl = !granted_valid_o ||
      !(granted_is_host ? after_excl_q[granted_tag] : granted_is_bg && bg_after_excl_q[granted_bg]);

  // The waiting exclusive is granted within ExclBound cycles once its LB has
  // no reader, no holder and no lookup that arrived ahead of it still waiting
  assign excl_prompt = 32'(excl_age_q) < ExclBound;

  // A lookup with nothing ahead of it on arrival is granted within GrantBound
  // cycles: the table runs one operation per cycle, serves six sources round
  // robin after the exclusive releases (at most two held), and its two stages
  // and the grant register add the rest.
  always_comb begin
    grant_prompt = 1'b1;
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (32'(fresh_age_q[t]) >= GrantBound) grant_prompt = 1'b0;
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      if (32'(bg_fresh_age_q[b]) >= GrantBound) grant_prompt = 1'b0;
    end
  end

  always_comb begin
    grant_progress = 1'b1;
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (32'(host_stall_q[t]) >= ProgressBound) grant_progress = 1'b0;
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      if (32'(bg_stall_q[b]) >= ProgressBound) grant_progress = 1'b0;
    end
  end

  // Covers: an exclusive granted with a lookup waiting on its LB, two
  // exclusives held, lookups granted after an exclusive or a marker held them
  // back, a background lookup granted past a waiting lookup's marker, and one
  // granted after an exclusive parked it
  logic head_blocks;
  logic cover_excl_blocks;
  logic cover_two_held;
  logic cover_excl_wait_granted;
  logic cover_marker_wait_granted;
  logic cover_bg_past_marker;
  logic cover_bg_parked_granted;

  always_comb begin
    head_blocks = 1'b0;
    cover_bg_past_marker = 1'b0;
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (waiting_q[t] && key_q[t] == excl_head) head_blocks = 1'b1;
      if (waiting_q[t] && markers_ahead_q[t] != '0 && granted_valid_o && granted_is_bg &&
          bg_key_q[granted_bg] == key_q[t]) begin
        cover_bg_past_marker = 1'b1;
      end
    end
  end

  logic [BgIds-1:0] bg_parked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_parked_q <= '0;
    end else begin
      bg_parked_q <= (bg_parked_q | (bg_waiting_q & bg_excl)) & bg_waiting_d;
    end
  end

  assign cover_excl_blocks = excl_gnt_o && excl_count_q != '0 && head_blocks;
  assign cover_two_held = held_count == 2'd2;
  assign cover_excl_wait_granted = granted_valid_o && granted_is_host && behind_excl_q[granted_tag];
  assign cover_marker_wait_granted = granted_valid_o && granted_is_host &&
      behind_marker_q[granted_tag];
  assign cover_bg_parked_granted = granted_valid_o && granted_is_bg && bg_parked_q[granted_bg];

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      cover_excl_blocks_c : cover (cover_excl_blocks);
      cover_two_held_c : cover (cover_two_held);
      cover_excl_wait_granted_c : cover (cover_excl_wait_granted);
      cover_marker_wait_granted_c : cover (cover_marker_wait_granted);
      cover_bg_past_marker_c : cover (cover_bg_past_marker);
      cover_bg_parked_granted_c : cover (cover_bg_parked_granted);

      env_arrival : assume (env_arrival_ok);
      env_unlock : assume (env_unlock_ok);
      env_commit : assume (env_commit_ok);
      env_bg_req : assume (env_bg_req_ok);
      env_excl_rel : assume (env_excl_rel_ok);

      excl_grant_asked_a : assert (excl_grant_asked);
      excl_no_reader_a : assert (excl_no_reader);
      excl_one_holder_a : assert (excl_one_holder);
      excl_limit_a : assert (excl_limit);
      excl_prompt_a : assert (excl_prompt);
      grant_not_excl_a : assert (grant_not_excl);
      grant_after_excl_a : assert (grant_after_excl);
      grant_once_a : assert (grant_once);
      grant_after_markers_a : assert (grant_after_markers);
      grant_progress_a : assert (grant_progress);
      grant_prompt_a : assert (grant_prompt);
    end
  end
`else
  `THB_COVER(cover_excl_blocks_c, cover_excl_blocks)
  `THB_COVER(cover_two_held_c, cover_two_held)
  `THB_COVER(cover_excl_wait_granted_c, cover_excl_wait_granted)
  `THB_COVER(cover_marker_wait_granted_c, cover_marker_wait_granted)
  `THB_COVER(cover_bg_past_marker_c, cover_bg_past_marker)
  `THB_COVER(cover_bg_parked_granted_c, cover_bg_parked_granted)

  `THB_ASSUME(env_arrival, env_arrival_ok)
  `THB_ASSUME(env_unlock, env_unlock_ok)
  `THB_ASSUME(env_commit, env_commit_ok)
  `THB_ASSUME(env_bg_req, env_bg_req_ok)
  `THB_ASSUME(env_excl_rel, env_excl_rel_ok)

  `THB_ASSERT(excl_grant_asked_a, excl_grant_asked)
  `THB_ASSERT(excl_no_reader_a, excl_no_reader)
  `THB_ASSERT(excl_one_holder_a, excl_one_holder)
  `THB_ASSERT(excl_limit_a, excl_limit)
  `THB_ASSERT(excl_prompt_a, excl_prompt)
  `THB_ASSERT(grant_not_excl_a, grant_not_excl)
  `THB_ASSERT(grant_after_excl_a, grant_after_excl)
  `THB_ASSERT(grant_once_a, grant_once)
  `THB_ASSERT(grant_after_markers_a, grant_after_markers)
  `THB_ASSERT(grant_progress_a, grant_progress)
  `THB_ASSERT(grant_prompt_a, grant_prompt)
`endif

endmodule
