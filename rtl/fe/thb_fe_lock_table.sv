// Lock table
//
// One entry per active LB holds a reader count, a parked background count, an
// exclusive flag and the tail of a FIFO of waiting lookups and write markers,
// linked through the tags. One lock operation per cycle goes through two
// stages: stage A (here) picks a source round-robin and searches the LBN in the
// entry CAM, and stage B (thb_fe_lock_exec) executes it against the current
// state.
module thb_fe_lock_table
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

    // Checked host requests
    input  logic            arrival_valid_i,
    output logic            arrival_ready_o,
    input  logic            arrival_marker_i,
    input  logic [TagW-1:0] arrival_tag_i,
    input  logic [LbnW-1:0] arrival_lbn_i,

    // Lookup engine unlocks
    input  logic        unlock_valid_i,
    output logic        unlock_ready_o,
    input  thb_unlock_t unlock_i,

    // Commits (valid only when the write response has room)
    input  logic            commit_valid_i,
    output logic            commit_ready_o,
    input  logic [TagW-1:0] commit_tag_i,

    // Background lookups
    input  logic        bg_req_valid_i,
    output logic        bg_req_ready_o,
    input  thb_bg_req_t bg_req_i,

    // Exclusive locks
    input  logic            excl_req_valid_i,
    output logic            excl_req_ready_o,
    input  logic [LbnW-1:0] excl_req_lbn_i,
    output logic            excl_gnt_o,
    input  logic            excl_rel_valid_i,
    input  logic [LbnW-1:0] excl_rel_lbn_i,

    // Progress
    output logic                         granted_valid_o,
    output thb_lookup_class_e            granted_cls_o,
    output logic              [TagW-1:0] granted_id_o,
    output logic                         unlocked_valid_o,
    output logic              [TagW-1:0] unlocked_tag_o,
    output logic                         committed_valid_o,
    output logic              [TagW-1:0] committed_tag_o,

    // Per-id views
    output logic [  BgIds-1:0][LpnW-1:0] bg_lpn_o,
    output logic [  BgIds-1:0]           bg_locked_o,
    output logic [HostIds-1:0]           lock_held_o,
    output logic [HostIds-1:0]           waiting_o,
    output logic [HostIds-1:0]           marker_o,
    output logic [HostIds-1:0]           lookup_behind_o,
    output logic                         busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned ExclCountW = $clog2(ExclMax + 1);
  localparam int unsigned NumGrantIds = HostIds + BgIds;
  localparam int unsigned GrantIdxW = $clog2(NumGrantIds);

  // Stage A sources
  localparam int unsigned SrcUnlock = 0;
  localparam int unsigned SrcCommit = 1;
  localparam int unsigned SrcExclReq = 2;
  localparam int unsigned SrcArrival = 3;
  localparam int unsigned SrcBg = 4;
  localparam int unsigned SrcGrant = 5;
  localparam int unsigned NumSrc = 6;
  localparam int unsigned SrcIdxW = $clog2(NumSrc);

  // State kept by stage B
  logic         [    Entries-1:0]             ent_valid;
  logic         [    Entries-1:0][  KeyW-1:0] ent_lbn;
  logic         [    HostIds-1:0][EntryW-1:0] entry_of;
  logic         [      BgIds-1:0][EntryW-1:0] bg_entry;
  logic         [    HostIds-1:0]             host_ready;
  logic         [      BgIds-1:0]             bg_wake;
  logic         [      BgIds-1:0]             bg_parked;
  logic         [      BgIds-1:0]             bg_locked;
  logic                                       excl_wait_valid;
  logic                                       excl_released;
  logic                                       revalidate;

  // Exclusive locks held or waiting
  logic         [ ExclCountW-1:0]             excl_count_q;
  logic         [ ExclCountW-1:0]             excl_count_d;

  logic         [      BgIds-1:0][  LpnW-1:0] bg_lpn_q;

  // Stage A
  logic         [     NumSrc-1:0]             src_req;
  logic         [     NumSrc-1:0]             src_grant;
  logic         [    SrcIdxW-1:0]             src_grant_idx;
  logic                                       rel_now;
  logic                                       a_valid;
  logic                                       a_advance;
  thb_lock_op_t                               a_op;
  thb_lock_op_t                               a_op_found;
  logic         [     EntryW-1:0]             grant_entry;
  logic                                       a_cam;
  logic                                       excl_req_ok;
  logic         [    Entries-1:0]             match;
  logic         [     EntryW-1:0]             match_entry;
  logic                                       bypass;
  logic         [    Entries-1:0]             free_vec;
  logic                                       free_any;
  logic         [     EntryW-1:0]             free_entry;
  logic         [NumGrantIds-1:0]             grant_req;
  logic         [NumGrantIds-1:0]             grant_pick;
  logic         [  GrantIdxW-1:0]             grant_pick_idx;
  logic                                       grant_advance;
  logic         [     BgIdxW-1:0]             bg_req_id;
  logic         [NumGrantIds-1:0]             granting_q;

  // Stage B
  logic                                       op_valid_q;
  thb_lock_op_t                               op_q;

  assign bg_req_id = bg_req_i.id[BgIdxW-1:0];

  // Stage A: sources
  assign rel_now = excl_rel_valid_i;
  assign excl_req_ok = !excl_wait_valid && !(op_valid_q && (op_q.op == OpExclReq)) &&
                       (excl_count_q < ExclCountW'(ExclMax));

  // Leave out the id that stage B grants now, its flags are still set. The
  // grant pick is kept one-hot next to stage B to keep a decoder off this path.
  assign grant_req = {bg_wake, host_ready} & ~granting_q;

  assign src_req[SrcUnlock] = unlock_valid_i;
  assign src_req[SrcCommit] = commit_valid_i;
  assign src_req[SrcExclReq] = excl_req_valid_i && excl_req_ok;
  assign src_req[SrcArrival] = arrival_valid_i;
  assign src_req[SrcBg] = bg_req_valid_i;
  assign src_req[SrcGrant] = (grant_req != '0);

  thb_rr_arb #(
      .N(NumSrc)
  ) u_src_arb (
      .clk_i,
      .rst_ni,
      .req_i      (src_req),
      .grant_o    (src_grant),
      .grant_idx_o(src_grant_idx),
      .advance_i  (a_advance)
  );

  thb_rr_arb #(
      .N(NumGrantIds)
  ) u_grant_arb (
      .clk_i,
      .rst_ni,
      .req_i      (grant_req),
      .grant_o    (grant_pick),
      .grant_idx_o(grant_pick_idx),
      .advance_i  (grant_advance)
  );

  // The exclusive release has no ready, so it takes stage A outright
  assign a_advance        = !rel_now && (src_req != '0);
  assign a_valid          = rel_now || (src_req != '0);
  assign grant_advance    = a_advance && src_grant[SrcGrant];

  assign unlock_ready_o   = a_advance && src_grant[SrcUnlock];
  assign commit_ready_o   = a_advance && src_grant[SrcCommit];
  assign excl_req_ready_o = a_advance && src_grant[SrcExclReq];
  assign arrival_ready_o  = a_advance && src_grant[SrcArrival];
  assign bg_req_ready_o   = a_advance && src_grant[SrcBg];

  always_comb begin
    a_op     = '0;
    a_op.op  = OpExclRel;
    a_op.lbn = excl_rel_lbn_i;
    if (!rel_now) begin
      case (src_grant_idx)
        SrcIdxW'(SrcUnlock): begin
          a_op.op = OpUnlock;
          a_op.bg = (unlock_i.cls == LookupBg);
          a_op.id = unlock_i.id;
        end
        SrcIdxW'(SrcCommit): begin
          a_op.op = OpCommit;
          a_op.id = commit_tag_i;
        end
        SrcIdxW'(SrcExclReq): begin
          a_op.op  = OpExclReq;
          a_op.lbn = excl_req_lbn_i;
        end
        SrcIdxW'(SrcArrival): begin
          a_op.op     = OpArrival;
          a_op.marker = arrival_marker_i;
          a_op.id     = arrival_tag_i;
          a_op.lbn    = arrival_lbn_i;
        end
        SrcIdxW'(SrcBg): begin
          a_op.op  = OpBgReq;
          a_op.bg  = 1'b1;
          a_op.id  = bg_req_i.id;
          a_op.lbn = bg_req_i.lpn[LpnW-1:PosW];
        end
        default: begin
          a_op.op = OpGrant;
          a_op.bg = (grant_pick_idx >= GrantIdxW'(HostIds));
          a_op.id = TagW'(grant_pick_idx[HostIdxW-1:0]);
        end
      endcase
    end
  end

  assign a_cam = (a_op.op == OpExclRel) || (a_op.op == OpExclReq) || (a_op.op == OpArrival) ||
                 (a_op.op == OpBgReq);

  // Stage A: entry search, with the entry stage B writes back this cycle
  assign bypass = revalidate && (op_q.lbn[KeyW-1:0] == a_op.lbn[KeyW-1:0]);

  always_comb begin
    match       = '0;
    match_entry = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      match[e] = ent_valid[e] && (ent_lbn[e] == a_op.lbn[KeyW-1:0]);
      if (match[e]) begin
        match_entry = match_entry | EntryW'(e);
      end
    end
  end

  always_comb begin
    free_vec = ~ent_valid;
    if (revalidate) begin
      free_vec[op_q.entry[EntryW-1:0]] = 1'b0;
    end
    free_any   = (free_vec != '0);
    free_entry = '0;
    for (int unsigned e = Entries; e > 0; e--) begin
      if (free_vec[e-1]) begin
        free_entry = EntryW'(e - 1);
      end
    end
  end

  // Operations on a tag or background id take the entry it already holds,
  // read here to keep the id lookup out of stage B. A grant selects it with
  // the one-hot pick, which is quicker than the encoded index.
  always_comb begin
    grant_entry = '0;
    for (int unsigned t = 0; t < HostIds; t++) begin
      grant_entry = grant_entry | (entry_of[t] & {EntryW{grant_pick[t]}});
    end
    for (int unsigned b = 0; b < BgIds; b++) begin
      grant_entry = grant_entry | (bg_entry[b] & {EntryW{grant_pick[HostIds+b]}});
    end
  end

  always_comb begin
    a_op_found     = a_op;
    a_op_found.hit = bypass || (match != '0);
    if (a_op.op == OpGrant) begin
      a_op_found.entry = LockEntryW'(grant_entry);
    end else if (!a_cam) begin
      a_op_found.entry = LockEntryW'(a_op.bg ? bg_entry[a_op.id[BgIdxW-1:0]] :
                                               entry_of[a_op.id[HostIdxW-1:0]]);
    end else if (bypass) begin
      a_op_found.entry = op_q.entry;
    end else if (match != '0) begin
      a_op_found.entry = LockEntryW'(match_entry);
    end else begin
      a_op_found.entry = LockEntryW'(free_entry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      granting_q <= '0;
      op_q       <= '0;
    end else begin
      op_valid_q <= a_valid;
      granting_q <= grant_advance ? grant_pick : '0;
      if (a_valid) begin
        op_q <= a_op_found;
      end
    end
  end

  // Background LPNs are kept for the lookup issue
  always_ff @(posedge clk_i) begin
    if (bg_req_valid_i && bg_req_ready_o) begin
      bg_lpn_q[bg_req_id] <= bg_req_i.lpn;
    end
  end

  // Stage B
  thb_fe_lock_exec #(
      .HostIds(HostIds),
      .BgIds  (BgIds),
      .KeyW   (KeyW)
  ) u_exec (
      .clk_i,
      .rst_ni,
      .op_valid_i       (op_valid_q),
      .op_i             (op_q),
      .revalidate_o     (revalidate),
      .ent_valid_o      (ent_valid),
      .ent_lbn_o        (ent_lbn),
      .entry_of_o       (entry_of),
      .bg_entry_o       (bg_entry),
      .host_ready_o     (host_ready),
      .bg_wake_o        (bg_wake),
      .excl_wait_valid_o(excl_wait_valid),
      .excl_released_o  (excl_released),
      .granted_valid_o,
      .granted_cls_o,
      .granted_id_o,
      .unlocked_valid_o,
      .unlocked_tag_o,
      .committed_valid_o,
      .committed_tag_o,
      .excl_gnt_o,
      .bg_locked_o      (bg_locked),
      .bg_parked_o      (bg_parked),
      .lock_held_o,
      .waiting_o,
      .marker_o,
      .lookup_behind_o
  );

  // Exclusive count: one more per accepted request, one less per release
  always_comb begin
    excl_count_d = excl_count_q;
    if (excl_req_valid_i && excl_req_ready_o) begin
      excl_count_d = excl_count_d + 1'b1;
    end
    if (excl_released) begin
      excl_count_d = excl_count_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_count_q <= '0;
    end else begin
      excl_count_q <= excl_count_d;
    end
  end

  assign bg_lpn_o    = bg_lpn_q;
  assign bg_locked_o = bg_locked;
  assign busy_o      = op_valid_q || (host_ready != '0) || (bg_wake != '0);

  // Assertions
  // Grant indices above the host tags name background ids by their low bits
  `THB_ASSERT_INIT(id_space, (HostIds == 2 ** HostIdxW) && (BgIds <= HostIds) && (KeyW <= LbnW))
  `THB_ASSERT_HANDSHAKE(arrival_stable, arrival_valid_i, arrival_ready_o, {
                        arrival_marker_i, arrival_tag_i, arrival_lbn_i})
  `THB_ASSERT_HANDSHAKE(unlock_stable, unlock_valid_i, unlock_ready_o, unlock_i)
  `THB_ASSERT_HANDSHAKE(bg_req_stable, bg_req_valid_i, bg_req_ready_o, bg_req_i)
  `THB_ASSERT_HANDSHAKE(excl_req_stable, excl_req_valid_i, excl_req_ready_o, excl_req_lbn_i)
  `THB_ASSERT_KNOWN(excl_rel_known, excl_rel_valid_i)
  `THB_ASSERT(lbn_unique, $onehot0(match))
  `THB_ASSERT(entry_available, a_valid && a_cam && !bypass && (match == '0) |-> free_any)
  `THB_ASSERT(excl_count_bound, excl_count_q <= ExclCountW'(ExclMax))
  `THB_ASSERT(bg_id_range, bg_req_valid_i |-> bg_req_i.id < TagW'(BgIds))
  `THB_ASSERT(bg_id_idle, bg_req_valid_i |-> !bg_locked[bg_req_id] && !bg_parked[bg_req_id])
  `THB_ASSERT(unlock_bg_range,
              unlock_valid_i && (unlock_i.cls == LookupBg) |-> unlock_i.id < TagW'(BgIds))
  `THB_COVER(search_bypass, a_valid && bypass)

endmodule
