// Front-end properties at its ports: exclusivity, nothing lost or duplicated, progress
`include "thb_assert.svh"

module thb_fe_props
  import thb_pkg::*;
#(
    parameter int unsigned HostIds       = NumTags,
    parameter int unsigned BgIds         = NumBgIds,
    parameter int unsigned ProgressBound = 6 * (NumTags + NumBgIds) + 16
) (
    // The properties read only some payload fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input thb_cfg_t cfg_i,
    input logic     drive_full_i,

    input logic                    xlt_req_valid_i,
    input logic                    xlt_req_ready_o,
    input thb_xlt_req_t            xlt_req_i,
    input logic                    xlt_rsp_valid_o,
    input logic                    xlt_rsp_ready_i,
    input thb_xlt_rsp_t            xlt_rsp_o,
    input logic                    rel_valid_i,
    input logic                    rel_ready_o,
    input logic         [TagW-1:0] rel_tag_i,

    input logic           csz_valid_i,
    input logic           csz_ready_o,
    input thb_comp_size_t csz_i,

    input logic            lookup_req_valid_o,
    input logic            lookup_req_ready_i,
    input thb_lookup_req_t lookup_req_o,
    input logic            lookup_rsp_valid_i,
    input logic            lookup_rsp_ready_o,
    input thb_lookup_rsp_t lookup_rsp_i,
    input logic            unlock_valid_i,
    input logic            unlock_ready_o,
    input thb_unlock_t     unlock_i,

    input logic            bg_req_valid_i,
    input logic            bg_req_ready_o,
    input thb_bg_req_t     bg_req_i,
    input logic            bg_rsp_valid_o,
    input logic            bg_rsp_ready_i,
    input thb_lookup_rsp_t bg_rsp_o,

    input logic [NumTags-1:0] fence_tags_o,

    input logic         host_lu_valid_o,
    input logic         host_lu_ready_i,
    input thb_host_lu_t host_lu_o,

    input logic                   commit_valid_i,
    input logic                   commit_ready_o,
    input thb_commit_t            commit_i,
    input logic                   excl_req_valid_i,
    input logic                   excl_req_ready_o,
    input logic        [LbnW-1:0] excl_req_lbn_i,
    input logic                   excl_gnt_o,
    input logic                   excl_rel_valid_i,
    input logic        [LbnW-1:0] excl_rel_lbn_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HostIdxW = $clog2(HostIds);
  localparam int unsigned BgIdxW = $clog2(BgIds);
  localparam int unsigned ExclSlots = 2;
  localparam int unsigned ExclQueueDepth = 4;
  localparam int unsigned ExclCountW = $clog2(ExclQueueDepth + 1);
  localparam int unsigned StallW = $clog2(ProgressBound + 1);

  `THB_ASSERT_INIT(id_counts, HostIds >= 2 && HostIds <= NumTags && BgIds >= 2 && BgIds <= NumBgIds)

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LbnW-1:0] lbn_of(logic [LpnW-1:0] lpn);
    return lpn[LpnW-1:PosW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic host_id_ok(logic [TagW-1:0] id);
    return 32'(id) < HostIds;
  endfunction

  function automatic logic bg_id_ok(logic [TagW-1:0] id);
    return 32'(id) < BgIds;
  endfunction

  // ---------------------------------------------------------------------------
  // Transfers
  // ---------------------------------------------------------------------------

  logic req_fire;
  logic rsp_fire;
  logic rel_fire;
  logic csz_fire;
  logic lookup_fire;
  logic result_fire;
  logic unlock_fire;
  logic bg_req_fire;
  logic bg_rsp_fire;
  logic host_lu_fire;
  logic commit_fire;
  logic excl_req_fire;

  assign req_fire      = xlt_req_valid_i && xlt_req_ready_o;
  assign rsp_fire      = xlt_rsp_valid_o && xlt_rsp_ready_i;
  assign rel_fire      = rel_valid_i && rel_ready_o;
  assign csz_fire      = csz_valid_i && csz_ready_o;
  assign lookup_fire   = lookup_req_valid_o && lookup_req_ready_i;
  assign result_fire   = lookup_rsp_valid_i && lookup_rsp_ready_o;
  assign unlock_fire   = unlock_valid_i && unlock_ready_o;
  assign bg_req_fire   = bg_req_valid_i && bg_req_ready_o;
  assign bg_rsp_fire   = bg_rsp_valid_o && bg_rsp_ready_i;
  assign host_lu_fire  = host_lu_valid_o && host_lu_ready_i;
  assign commit_fire   = commit_valid_i && commit_ready_o;
  assign excl_req_fire = excl_req_valid_i && excl_req_ready_o;

  logic [HostIdxW-1:0] req_tag;
  logic [HostIdxW-1:0] rsp_tag;
  logic [HostIdxW-1:0] rel_tag;
  logic [HostIdxW-1:0] csz_tag;
  logic [HostIdxW-1:0] lookup_tag;
  logic [HostIdxW-1:0] result_tag;
  logic [HostIdxW-1:0] unlock_tag;
  logic [HostIdxW-1:0] host_lu_tag;
  logic [HostIdxW-1:0] commit_tag;
  logic [  BgIdxW-1:0] lookup_bg;
  logic [  BgIdxW-1:0] result_bg;
  logic [  BgIdxW-1:0] unlock_bg;
  logic [  BgIdxW-1:0] bg_req_id;
  logic [  BgIdxW-1:0] bg_rsp_id;

  assign req_tag     = xlt_req_i.tag[HostIdxW-1:0];
  assign rsp_tag     = xlt_rsp_o.tag[HostIdxW-1:0];
  assign rel_tag     = rel_tag_i[HostIdxW-1:0];
  assign csz_tag     = csz_i.tag[HostIdxW-1:0];
  assign lookup_tag  = lookup_req_o.id[HostIdxW-1:0];
  assign result_tag  = lookup_rsp_i.id[HostIdxW-1:0];
  assign unlock_tag  = unlock_i.id[HostIdxW-1:0];
  assign host_lu_tag = host_lu_o.tag[HostIdxW-1:0];
  assign commit_tag  = commit_i.tag[HostIdxW-1:0];
  assign lookup_bg   = lookup_req_o.id[BgIdxW-1:0];
  assign result_bg   = lookup_rsp_i.id[BgIdxW-1:0];
  assign unlock_bg   = unlock_i.id[BgIdxW-1:0];
  assign bg_req_id   = bg_req_i.id[BgIdxW-1:0];
  assign bg_rsp_id   = bg_rsp_o.id[BgIdxW-1:0];

  logic lookup_is_host;
  logic lookup_is_bg;
  logic result_is_host;
  logic result_is_bg;
  logic unlock_is_host;
  logic unlock_is_bg;

  assign lookup_is_host = lookup_req_o.cls == LookupHost && host_id_ok(lookup_req_o.id);
  assign lookup_is_bg   = lookup_req_o.cls == LookupBg && bg_id_ok(lookup_req_o.id);
  assign result_is_host = lookup_rsp_i.cls == LookupHost && host_id_ok(lookup_rsp_i.id);
  assign result_is_bg   = lookup_rsp_i.cls == LookupBg && bg_id_ok(lookup_rsp_i.id);
  assign unlock_is_host = unlock_i.cls == LookupHost && host_id_ok(unlock_i.id);
  assign unlock_is_bg   = unlock_i.cls == LookupBg && bg_id_ok(unlock_i.id);

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  // Host tags
  logic [HostIds-1:0] busy_q, busy_d;  // request accepted, release not yet
  logic [HostIds-1:0] done_q, done_d;  // own response transferred
  logic [HostIds-1:0] lookup_q, lookup_d;  // accepted lookup inside the LB range
  logic [HostIds-1:0] write_q, write_d;  // accepted write that placed a marker
  logic [HostIds-1:0] waiting_q, waiting_d;  // lookup not yet on lookup_req
  logic [HostIds-1:0] locked_q, locked_d;  // lookup sent, unlock not yet
  logic [HostIds-1:0] result_due_q, result_due_d;  // lookup sent, result not yet
  logic [HostIds-1:0] result_q, result_d;  // result taken
  logic [HostIds-1:0] marker_q, marker_d;  // marker placed, commit not yet
  logic [HostIds-1:0] sized_q, sized_d;
  logic [HostIds-1:0] packed_q, packed_d;  // LU taken by the packer, commit not yet
  logic [HostIds-1:0] committed_q, committed_d;
  logic [HostIds-1:0][LpnW-1:0] lpn_q, lpn_d;
  // Markers on the lookup's LB, or on the write's LPN, when it arrived
  logic [HostIds-1:0][HostIds-1:0] markers_ahead_q, markers_ahead_d;
  logic [HostIds-1:0][HostIds-1:0] writes_ahead_q, writes_ahead_d;
  logic [HostIds-1:0][StallW-1:0] host_stall_q, host_stall_d;

  // Background ids
  logic [BgIds-1:0] bg_busy_q, bg_busy_d;
  logic [BgIds-1:0] bg_waiting_q, bg_waiting_d;
  logic [BgIds-1:0] bg_locked_q, bg_locked_d;
  logic [BgIds-1:0] bg_result_due_q, bg_result_due_d;
  logic [BgIds-1:0] bg_result_q, bg_result_d;
  logic [BgIds-1:0][LpnW-1:0] bg_lpn_q, bg_lpn_d;
  logic [BgIds-1:0][StallW-1:0] bg_stall_q, bg_stall_d;

  // Exclusive locks: accepted requests in order, and the holders
  logic [ExclQueueDepth-1:0][LbnW-1:0] excl_queue_q, excl_queue_d;
  logic [ExclCountW-1:0] excl_count_q, excl_count_d;
  logic [ExclSlots-1:0] held_q, held_d;
  logic [ExclSlots-1:0][LbnW-1:0] held_lbn_q, held_lbn_d;

  // Tags released in the previous cycle, whose fence bit may still be high,
  // and the fence of the previous cycle
  logic [HostIds-1:0] released_q;
  logic [NumTags-1:0] fence_q;

  // Configuration of the previous cycle
  logic lb_count_seen_q;
  logic [LbnW-1:0] lb_count_q;
  logic drive_full_q;

  // ---------------------------------------------------------------------------
  // Views
  // ---------------------------------------------------------------------------

  logic [LbnW-1:0] req_lbn;
  logic [LbnW-1:0] lookup_lbn;
  logic [LbnW-1:0] excl_head;
  logic own_rsp;
  logic own_rsp_fire;
  logic rel_ok;
  logic req_new;
  logic req_in_range;

  assign req_lbn      = lbn_of(xlt_req_i.lpn);
  assign lookup_lbn   = lbn_of(lookup_req_o.lpn);
  assign excl_head    = excl_queue_q[0];
  assign own_rsp      = xlt_rsp_o.status != RspErrTag;
  assign own_rsp_fire = rsp_fire && own_rsp && host_id_ok(xlt_rsp_o.tag) && busy_q[rsp_tag];
  assign req_in_range = req_lbn < cfg_i.lb_count;
  assign req_new      = req_fire && host_id_ok(xlt_req_i.tag) && !busy_q[req_tag];

  // A release counts once the tag's own response is out, in its cycle or earlier
  assign rel_ok = rel_fire && host_id_ok(rel_tag_i) && busy_q[rel_tag] &&
      (done_q[rel_tag] || (own_rsp_fire && rsp_tag == rel_tag));

  // Exclusive locks held or queued, by LB
  logic [HostIds-1:0] host_excl;
  logic [BgIds-1:0] bg_excl;
  logic lookup_under_excl;
  logic head_held;
  logic head_read;
  logic [1:0] held_count;

  always_comb begin
    host_excl = '0;
    bg_excl = '0;
    lookup_under_excl = 1'b0;
    head_held = 1'b0;
    head_read = lookup_req_valid_o && lookup_lbn == excl_head;
    held_count = '0;

    for (int unsigned s = 0; s < ExclSlots; s++) begin
      if (held_q[s]) begin
        held_count = held_count + 2'd1;
        if (held_lbn_q[s] == lookup_lbn) lookup_under_excl = 1'b1;
        if (held_lbn_q[s] == excl_head) head_held = 1'b1;
        for (int unsigned t = 0; t < HostIds; t++) begin
          if (lbn_of(lpn_q[t]) == held_lbn_q[s]) host_excl[t] = 1'b1;
        end
        for (int unsigned b = 0; b < BgIds; b++) begin
          if (lbn_of(bg_lpn_q[b]) == held_lbn_q[s]) bg_excl[b] = 1'b1;
        end
      end
    end

    for (int unsigned e = 0; e < ExclQueueDepth; e++) begin
      if (e < 32'(excl_count_q)) begin
        for (int unsigned t = 0; t < HostIds; t++) begin
          if (lbn_of(lpn_q[t]) == excl_queue_q[e]) host_excl[t] = 1'b1;
        end
        for (int unsigned b = 0; b < BgIds; b++) begin
          if (lbn_of(bg_lpn_q[b]) == excl_queue_q[e]) bg_excl[b] = 1'b1;
        end
      end
    end

    for (int unsigned t = 0; t < HostIds; t++) begin
      if (locked_q[t] && lbn_of(lpn_q[t]) == excl_head) head_read = 1'b1;
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      if (bg_locked_q[b] && lbn_of(bg_lpn_q[b]) == excl_head) head_read = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Model update
  // ---------------------------------------------------------------------------

  logic excl_rel_taken;

  always_comb begin
    busy_d          = busy_q;
    done_d          = done_q;
    lookup_d        = lookup_q;
    write_d         = write_q;
    waiting_d       = waiting_q;
    locked_d        = locked_q;
    result_due_d    = result_due_q;
    result_d        = result_q;
    marker_d        = marker_q;
    sized_d         = sized_q;
    packed_d        = packed_q;
    committed_d     = committed_q;
    lpn_d           = lpn_q;
    markers_ahead_d = markers_ahead_q;
    writes_ahead_d  = writes_ahead_q;
    bg_busy_d       = bg_busy_q;
    bg_waiting_d    = bg_waiting_q;
    bg_locked_d     = bg_locked_q;
    bg_result_due_d = bg_result_due_q;
    bg_result_d     = bg_result_q;
    bg_lpn_d        = bg_lpn_q;
    excl_queue_d    = excl_queue_q;
    excl_count_d    = excl_count_q;
    held_d          = held_q;
    held_lbn_d      = held_lbn_q;
    excl_rel_taken  = 1'b0;

    // Responses and releases
    if (own_rsp_fire) done_d[rsp_tag] = 1'b1;
    if (rel_ok) begin
      busy_d[rel_tag]      = 1'b0;
      done_d[rel_tag]      = 1'b0;
      lookup_d[rel_tag]    = 1'b0;
      write_d[rel_tag]     = 1'b0;
      result_d[rel_tag]    = 1'b0;
      sized_d[rel_tag]     = 1'b0;
      committed_d[rel_tag] = 1'b0;
    end

    // New requests, judged on the tag state left by earlier cycles
    if (req_new) begin
      busy_d[req_tag] = 1'b1;
      lpn_d[req_tag]  = xlt_req_i.lpn;
      markers_ahead_d[req_tag] = '0;
      writes_ahead_d[req_tag] = '0;
      if (xlt_req_i.op == XltLookup && req_in_range) begin
        lookup_d[req_tag]  = 1'b1;
        waiting_d[req_tag] = 1'b1;
        for (int unsigned w = 0; w < HostIds; w++) begin
          markers_ahead_d[req_tag][w] = marker_q[w] && lbn_of(lpn_q[w]) == req_lbn;
        end
      end
      if (xlt_req_i.op == XltWrite && req_in_range && !drive_full_q) begin
        write_d[req_tag]  = 1'b1;
        marker_d[req_tag] = 1'b1;
        for (int unsigned w = 0; w < HostIds; w++) begin
          writes_ahead_d[req_tag][w] = marker_q[w] && lpn_q[w] == xlt_req_i.lpn;
        end
      end
    end

    // Sizes
    if (csz_fire && host_id_ok(csz_i.tag) && marker_q[csz_tag] && !sized_q[csz_tag]) begin
      sized_d[csz_tag] = 1'b1;
    end

    // Lookup engine
    if (lookup_fire && lookup_is_host) begin
      waiting_d[lookup_tag]    = 1'b0;
      locked_d[lookup_tag]     = 1'b1;
      result_due_d[lookup_tag] = 1'b1;
    end
    if (lookup_fire && lookup_is_bg) begin
      bg_waiting_d[lookup_bg]    = 1'b0;
      bg_locked_d[lookup_bg]     = 1'b1;
      bg_result_due_d[lookup_bg] = 1'b1;
    end
    if (unlock_fire && unlock_is_host) locked_d[unlock_tag] = 1'b0;
    if (unlock_fire && unlock_is_bg) bg_locked_d[unlock_bg] = 1'b0;
    if (result_fire && result_is_host) begin
      result_due_d[result_tag] = 1'b0;
      result_d[result_tag]     = 1'b1;
    end
    if (result_fire && result_is_bg) begin
      bg_result_due_d[result_bg] = 1'b0;
      bg_result_d[result_bg]     = 1'b1;
    end

    // Background lookups
    if (bg_rsp_fire && bg_id_ok(bg_rsp_o.id)) begin
      bg_busy_d[bg_rsp_id]   = 1'b0;
      bg_result_d[bg_rsp_id] = 1'b0;
    end
    if (bg_req_fire && bg_id_ok(bg_req_i.id)) begin
      bg_busy_d[bg_req_id]    = 1'b1;
      bg_waiting_d[bg_req_id] = 1'b1;
      bg_lpn_d[bg_req_id]     = bg_req_i.lpn;
    end

    // Packer and commits
    if (host_lu_fire && host_id_ok(host_lu_o.tag)) packed_d[host_lu_tag] = 1'b1;
    if (commit_fire && host_id_ok(commit_i.tag)) begin
      packed_d[commit_tag]    = 1'b0;
      marker_d[commit_tag]    = 1'b0;
      committed_d[commit_tag] = 1'b1;
      for (int unsigned t = 0; t < HostIds; t++) begin
        markers_ahead_d[t][commit_tag] = 1'b0;
        writes_ahead_d[t][commit_tag]  = 1'b0;
      end
    end

    // Exclusive releases, then grants, then new requests
    if (excl_rel_valid_i) begin
      for (int unsigned s = 0; s < ExclSlots; s++) begin
        if (!excl_rel_taken && held_q[s] && held_lbn_q[s] == excl_rel_lbn_i) begin
          held_d[s] = 1'b0;
          excl_rel_taken = 1'b1;
        end
      end
    end
    if (excl_gnt_o && excl_count_q != '0) begin
      // A release in the grant cycle may name the lock being granted
      if (!(excl_rel_valid_i && !excl_rel_taken && excl_rel_lbn_i == excl_head)) begin
        if (!held_q[0]) begin
          held_d[0]     = 1'b1;
          held_lbn_d[0] = excl_head;
        end else begin
          held_d[1]     = 1'b1;
          held_lbn_d[1] = excl_head;
        end
      end
      for (int unsigned e = 0; e + 1 < ExclQueueDepth; e++) begin
        excl_queue_d[e] = excl_queue_q[e+1];
      end
      excl_count_d = excl_count_q - ExclCountW'(1);
    end
    if (excl_req_fire && 32'(excl_count_d) < ExclQueueDepth) begin
      excl_queue_d[excl_count_d] = excl_req_lbn_i;
      excl_count_d = excl_count_d + ExclCountW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Progress: cycles a lookup is free to go while lookup_req stays idle
  // ---------------------------------------------------------------------------

  logic [HostIds-1:0] host_free;
  logic [BgIds-1:0] bg_free;

  always_comb begin
    for (int unsigned t = 0; t < HostIds; t++) begin
      host_free[t] = waiting_q[t] && markers_ahead_q[t] == '0 && !host_excl[t];
      if (!host_free[t]) host_stall_d[t] = '0;
      else if (!lookup_req_valid_o && 32'(host_stall_q[t]) < ProgressBound) begin
        host_stall_d[t] = host_stall_q[t] + StallW'(1);
      end else host_stall_d[t] = host_stall_q[t];
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      bg_free[b] = bg_waiting_q[b] && !bg_excl[b];
      if (!bg_free[b]) bg_stall_d[b] = '0;
      else if (!lookup_req_valid_o && 32'(bg_stall_q[b]) < ProgressBound) begin
        bg_stall_d[b] = bg_stall_q[b] + StallW'(1);
      end else bg_stall_d[b] = bg_stall_q[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q          <= '0;
      done_q          <= '0;
      lookup_q        <= '0;
      write_q         <= '0;
      waiting_q       <= '0;
      locked_q        <= '0;
      result_due_q    <= '0;
      result_q        <= '0;
      marker_q        <= '0;
      sized_q         <= '0;
      packed_q        <= '0;
      committed_q     <= '0;
      lpn_q           <= '0;
      markers_ahead_q <= '0;
      writes_ahead_q  <= '0;
      host_stall_q    <= '0;
      bg_busy_q       <= '0;
      bg_waiting_q    <= '0;
      bg_locked_q     <= '0;
      bg_result_due_q <= '0;
      bg_result_q     <= '0;
      bg_lpn_q        <= '0;
      bg_stall_q      <= '0;
      excl_queue_q    <= '0;
      excl_count_q    <= '0;
      held_q          <= '0;
      held_lbn_q      <= '0;
      lb_count_seen_q <= 1'b0;
      lb_count_q      <= '0;
      drive_full_q    <= 1'b0;
      released_q      <= '0;
      fence_q         <= '0;
    end else begin
      busy_q          <= busy_d;
      done_q          <= done_d;
      lookup_q        <= lookup_d;
      write_q         <= write_d;
      waiting_q       <= waiting_d;
      locked_q        <= locked_d;
      result_due_q    <= result_due_d;
      result_q        <= result_d;
      marker_q        <= marker_d;
      sized_q         <= sized_d;
      packed_q        <= packed_d;
      committed_q     <= committed_d;
      lpn_q           <= lpn_d;
      markers_ahead_q <= markers_ahead_d;
      writes_ahead_q  <= writes_ahead_d;
      host_stall_q    <= host_stall_d;
      bg_busy_q       <= bg_busy_d;
      bg_waiting_q    <= bg_waiting_d;
      bg_locked_q     <= bg_locked_d;
      bg_result_due_q <= bg_result_due_d;
      bg_result_q     <= bg_result_d;
      bg_lpn_q        <= bg_lpn_d;
      bg_stall_q      <= bg_stall_d;
      excl_queue_q    <= excl_queue_d;
      excl_count_q    <= excl_count_d;
      held_q          <= held_d;
      held_lbn_q      <= held_lbn_d;
      lb_count_seen_q <= 1'b1;
      lb_count_q      <= cfg_i.lb_count;
      drive_full_q    <= drive_full_i;
      released_q      <= '0;
      if (rel_ok) released_q[rel_tag] <= 1'b1;
      fence_q         <= fence_tags_o;
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbour obligations
  // ---------------------------------------------------------------------------

  logic env_unlock_ok;
  logic env_result_ok;
  logic env_commit_ok;
  logic env_bg_req_ok;
  logic env_excl_rel_ok;
  logic env_lb_count_ok;
  logic unlock_same;

  assign unlock_same = unlock_valid_i && unlock_i.cls == lookup_rsp_i.cls &&
      unlock_i.id == lookup_rsp_i.id;

  // An unlock only for a lock that is held
  assign env_unlock_ok = !unlock_fire ||
      (unlock_is_host ? locked_q[unlock_tag] : unlock_is_bg && bg_locked_q[unlock_bg]);

  // A result only for a lookup that was sent, once its unlock is offered, and
  // never with the front end's own tag error code. The front end may take the
  // result in the cycle the unlock is offered and hold it until the unlock.
  assign env_result_ok = !result_fire || (lookup_rsp_i.status != RspErrTag &&
      (result_is_host ? result_due_q[result_tag] && (!locked_q[result_tag] || unlock_same)
                      : result_is_bg && bg_result_due_q[result_bg] &&
                        (!bg_locked_q[result_bg] || unlock_same)));

  // A commit only for an LU the packer has taken
  assign env_commit_ok = !commit_fire ||
      (host_id_ok(commit_i.tag) && packed_q[commit_tag] && commit_i.status != RspErrTag);

  // A background lookup only for an idle id below 16
  assign env_bg_req_ok = !bg_req_fire || (bg_id_ok(bg_req_i.id) && !bg_busy_q[bg_req_id]);

  // A release only for an exclusive that is held
  always_comb begin
    env_excl_rel_ok = !excl_rel_valid_i ||
        (excl_gnt_o && excl_count_q != '0 && excl_rel_lbn_i == excl_head);
    for (int unsigned s = 0; s < ExclSlots; s++) begin
      if (excl_rel_valid_i && held_q[s] && held_lbn_q[s] == excl_rel_lbn_i) env_excl_rel_ok = 1'b1;
    end
  end

  // The LB count holds while the host channels are enabled
  assign env_lb_count_ok = !cfg_i.enable || !lb_count_seen_q || cfg_i.lb_count == lb_count_q;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic excl_grant_asked;
  logic excl_no_reader;
  logic excl_one_holder;
  logic excl_two_held;
  logic excl_accepted_limit;
  logic lookup_not_excl;
  logic lookup_once;
  logic lookup_lpn;
  logic lookup_after_markers;
  logic host_lu_once;
  logic host_lu_lpn;
  logic host_lu_after_writes;
  logic rsp_once;
  logic rsp_after_result;
  logic bg_rsp_once;
  logic lookup_progress;
  logic fence_covers;
  logic fence_only_lookups;

  // Exclusivity
  assign excl_grant_asked = !excl_gnt_o || excl_count_q != '0;
  assign excl_no_reader = !excl_gnt_o || !head_read;
  assign excl_one_holder = !excl_gnt_o || !head_held;
  assign excl_two_held = !excl_gnt_o || held_count < 2'd2;
  assign excl_accepted_limit = 32'(excl_count_q) + 32'(held_count) <= ExclQueueDepth;
  assign lookup_not_excl = !lookup_req_valid_o || !lookup_under_excl;

  // Lookups: each sent once, with its own LPN, and after the markers ahead of it
  assign lookup_once = !lookup_req_valid_o ||
      (lookup_is_host ? waiting_q[lookup_tag] : lookup_is_bg && bg_waiting_q[lookup_bg]);
  assign lookup_lpn = !lookup_req_valid_o ||
      (lookup_is_host ? lookup_req_o.lpn == lpn_q[lookup_tag]
                      : lookup_is_bg && lookup_req_o.lpn == bg_lpn_q[lookup_bg]);
  assign lookup_after_markers = !lookup_req_valid_o || !lookup_is_host ||
      markers_ahead_q[lookup_tag] == '0;

  // Writes: one LU per write once its size is in, after earlier writes to its LPN
  assign host_lu_once = !host_lu_valid_o || (host_id_ok(host_lu_o.tag) && marker_q[host_lu_tag] &&
      sized_q[host_lu_tag] && !packed_q[host_lu_tag]);
  assign host_lu_lpn = !host_lu_valid_o ||
      (host_id_ok(host_lu_o.tag) && host_lu_o.lpn == lpn_q[host_lu_tag]);
  assign host_lu_after_writes = !host_lu_valid_o ||
      (host_id_ok(host_lu_o.tag) && writes_ahead_q[host_lu_tag] == '0);

  // Responses: one per accepted request, after its result and unlock or commit
  assign rsp_once = !xlt_rsp_valid_o || !own_rsp ||
      (host_id_ok(xlt_rsp_o.tag) && busy_q[rsp_tag] && !done_q[rsp_tag]);
  assign rsp_after_result = !xlt_rsp_valid_o || !own_rsp || !host_id_ok(xlt_rsp_o.tag) ||
      !busy_q[rsp_tag] ||
      ((!lookup_q[rsp_tag] || (result_q[rsp_tag] && !locked_q[rsp_tag])) &&
       (!write_q[rsp_tag] || committed_q[rsp_tag]));
  assign bg_rsp_once = !bg_rsp_valid_o ||
      (bg_rsp_o.cls == LookupBg && bg_id_ok(bg_rsp_o.id) && bg_result_q[bg_rsp_id]);

  // Erase fence: set a cycle before a lookup goes out and until its tag is
  // released, and never for writes, refused requests or unused tags
  always_comb begin
    fence_covers = !lookup_req_valid_o || !lookup_is_host ||
        (fence_q[lookup_req_o.id] && fence_tags_o[lookup_req_o.id]);
    fence_only_lookups = 1'b1;
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (t < HostIds) begin
        if (busy_q[t] && lookup_q[t] && !waiting_q[t] && !fence_tags_o[t]) fence_covers = 1'b0;
        if (fence_tags_o[t] && !(busy_q[t] && lookup_q[t]) && !released_q[t]) begin
          fence_only_lookups = 1'b0;
        end
      end else if (fence_tags_o[t]) fence_only_lookups = 1'b0;
    end
  end

  always_comb begin
    lookup_progress = 1'b1;
    for (int unsigned t = 0; t < HostIds; t++) begin
      if (32'(host_stall_q[t]) >= ProgressBound) lookup_progress = 1'b0;
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      if (32'(bg_stall_q[b]) >= ProgressBound) lookup_progress = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------

  // A lookup sent after an exclusive on its LB, an exclusive granted after a
  // reader of its LB unlocked, a write answered, a background result returned
  logic lookup_after_excl;
  logic excl_after_reader;
  logic write_answered;
  logic bg_answered;
  logic [HostIds-1:0] saw_excl_q;
  logic head_saw_reader_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saw_excl_q        <= '0;
      head_saw_reader_q <= 1'b0;
    end else begin
      saw_excl_q <= waiting_d & (saw_excl_q | (waiting_q & host_excl));
      if (excl_gnt_o || excl_count_q == '0) head_saw_reader_q <= 1'b0;
      else if (head_read) head_saw_reader_q <= 1'b1;
    end
  end

  assign lookup_after_excl = lookup_fire && lookup_is_host && saw_excl_q[lookup_tag];
  assign excl_after_reader = excl_gnt_o && excl_count_q != '0 && head_saw_reader_q;
  assign write_answered = own_rsp_fire && write_q[rsp_tag];
  assign bg_answered = bg_rsp_fire;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      lookup_after_excl_c : cover (lookup_after_excl);
      excl_after_reader_c : cover (excl_after_reader);
      write_answered_c : cover (write_answered);
      bg_answered_c : cover (bg_answered);
    end
  end

  // The proof keeps every input stable through the clock cycle, so these
  // immediate checks see each cycle's values as the edge samples them.
  always_comb begin
    if (rst_ni) begin
      env_unlock : assume (env_unlock_ok);
      env_result : assume (env_result_ok);
      env_commit : assume (env_commit_ok);
      env_bg_req : assume (env_bg_req_ok);
      env_excl_rel : assume (env_excl_rel_ok);
      env_lb_count : assume (env_lb_count_ok);

      excl_grant_asked_a : assert (excl_grant_asked);
      excl_no_reader_a : assert (excl_no_reader);
      excl_one_holder_a : assert (excl_one_holder);
      excl_two_held_a : assert (excl_two_held);
      excl_accepted_limit_a : assert (excl_accepted_limit);
      lookup_not_excl_a : assert (lookup_not_excl);
      lookup_once_a : assert (lookup_once);
      lookup_lpn_a : assert (lookup_lpn);
      lookup_after_markers_a : assert (lookup_after_markers);
      host_lu_once_a : assert (host_lu_once);
      host_lu_lpn_a : assert (host_lu_lpn);
      host_lu_after_writes_a : assert (host_lu_after_writes);
      rsp_once_a : assert (rsp_once);
      rsp_after_result_a : assert (rsp_after_result);
      bg_rsp_once_a : assert (bg_rsp_once);
      lookup_progress_a : assert (lookup_progress);
      fence_covers_a : assert (fence_covers);
      fence_only_lookups_a : assert (fence_only_lookups);
    end
  end
`else
  `THB_COVER(lookup_after_excl_c, lookup_after_excl)
  `THB_COVER(excl_after_reader_c, excl_after_reader)
  `THB_COVER(write_answered_c, write_answered)
  `THB_COVER(bg_answered_c, bg_answered)

  `THB_ASSUME(env_unlock, env_unlock_ok)
  `THB_ASSUME(env_result, env_result_ok)
  `THB_ASSUME(env_commit, env_commit_ok)
  `THB_ASSUME(env_bg_req, env_bg_req_ok)
  `THB_ASSUME(env_excl_rel, env_excl_rel_ok)
  `THB_ASSUME(env_lb_count, env_lb_count_ok)

  `THB_ASSERT(excl_grant_asked_a, excl_grant_asked)
  `THB_ASSERT(excl_no_reader_a, excl_no_reader)
  `THB_ASSERT(excl_one_holder_a, excl_one_holder)
  `THB_ASSERT(excl_two_held_a, excl_two_held)
  `THB_ASSERT(excl_accepted_limit_a, excl_accepted_limit)
  `THB_ASSERT(lookup_not_excl_a, lookup_not_excl)
  `THB_ASSERT(lookup_once_a, lookup_once)
  `THB_ASSERT(lookup_lpn_a, lookup_lpn)
  `THB_ASSERT(lookup_after_markers_a, lookup_after_markers)
  `THB_ASSERT(host_lu_once_a, host_lu_once)
  `THB_ASSERT(host_lu_lpn_a, host_lu_lpn)
  `THB_ASSERT(host_lu_after_writes_a, host_lu_after_writes)
  `THB_ASSERT(rsp_once_a, rsp_once)
  `THB_ASSERT(rsp_after_result_a, rsp_after_result)
  `THB_ASSERT(bg_rsp_once_a, bg_rsp_once)
  `THB_ASSERT(lookup_progress_a, lookup_progress)
  `THB_ASSERT(fence_covers_a, fence_covers)
  `THB_ASSERT(fence_only_lookups_a, fence_only_lookups)
`endif

endmodule
