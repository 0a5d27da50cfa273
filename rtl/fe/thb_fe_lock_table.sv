// Lock table
//
// One entry per active LB holds a reader count, a parked background count, an
// exclusive flag and the tail of a FIFO of waiting lookups and write markers,
// linked through the tags. One lock operation per cycle goes through two
// stages: stage A picks a source round-robin and searches the LBN in the entry
// CAM, stage B executes it against the current state. Empty entries are freed
// by a sweep one cycle later, and stage B writes its entry back as valid, so a
// search never needs the outcome of the operation in front of it.
module thb_fe_lock_table
  import thb_pkg::*;
#(
    parameter bit WritePathEn = 1'b0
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
    output logic [NumBgIds-1:0][LpnW-1:0] bg_lpn_o,
    output logic [NumBgIds-1:0]           bg_locked_o,
    output logic [ NumTags-1:0]           lock_held_o,
    output logic [ NumTags-1:0]           waiting_o,
    output logic [ NumTags-1:0]           marker_o,
    output logic [ NumTags-1:0]           lookup_behind_o,
    output logic                          busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned ExclMax = 2;
  localparam int unsigned NumEntries = NumTags + NumBgIds + ExclMax;
  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned EntrySpace = 2 ** EntryW;
  localparam int unsigned ReaderW = $clog2(NumTags + NumBgIds + 1);
  localparam int unsigned ParkW = $clog2(NumBgIds + 1);
  localparam int unsigned BgIdW = $clog2(NumBgIds);
  localparam int unsigned ExclCountW = $clog2(ExclMax + 1);
  localparam int unsigned NumGrantIds = NumTags + NumBgIds;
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

  typedef enum logic [2:0] {
    OpUnlock  = 3'd0,
    OpCommit  = 3'd1,
    OpExclReq = 3'd2,
    OpArrival = 3'd3,
    OpBgReq   = 3'd4,
    OpGrant   = 3'd5,
    OpExclRel = 3'd6
  } lock_op_e;

  typedef struct packed {
    lock_op_e          op;
    logic              bg;
    logic              marker;
    logic [TagW-1:0]   id;
    logic [LbnW-1:0]   lbn;
    logic              hit;
    logic [EntryW-1:0] entry;
  } lock_op_t;

  // Entries
  logic     [ NumEntries-1:0]              ent_valid_q;
  logic     [ NumEntries-1:0]              ent_valid_d;
  logic     [ NumEntries-1:0][   LbnW-1:0] ent_lbn_q;
  logic     [ NumEntries-1:0][   LbnW-1:0] ent_lbn_d;
  logic     [ NumEntries-1:0][ReaderW-1:0] readers_q;
  logic     [ NumEntries-1:0][ReaderW-1:0] readers_d;
  logic     [ NumEntries-1:0][  ParkW-1:0] parked_q;
  logic     [ NumEntries-1:0][  ParkW-1:0] parked_d;
  logic     [ NumEntries-1:0]              excl_held_q;
  logic     [ NumEntries-1:0]              excl_held_d;
  logic     [ NumEntries-1:0]              list_busy_q;
  logic     [ NumEntries-1:0]              list_busy_d;
  logic     [ NumEntries-1:0][   TagW-1:0] tail_q;
  logic     [ NumEntries-1:0][   TagW-1:0] tail_d;
  logic     [ NumEntries-1:0]              ent_empty;

  // Waiting exclusive and count of held or waiting ones
  logic                                    excl_wait_valid_q;
  logic                                    excl_wait_valid_d;
  logic     [     EntryW-1:0]              excl_wait_entry_q;
  logic     [     EntryW-1:0]              excl_wait_entry_d;
  logic     [ ExclCountW-1:0]              excl_count_q;
  logic     [ ExclCountW-1:0]              excl_count_d;

  // Per host tag
  logic     [    NumTags-1:0][ EntryW-1:0] entry_of_q;
  logic     [    NumTags-1:0][ EntryW-1:0] entry_of_d;
  logic     [    NumTags-1:0][   TagW-1:0] next_q;
  logic     [    NumTags-1:0][   TagW-1:0] next_d;
  logic     [    NumTags-1:0][   TagW-1:0] prev_q;
  logic     [    NumTags-1:0][   TagW-1:0] prev_d;
  logic     [    NumTags-1:0]              has_next_q;
  logic     [    NumTags-1:0]              has_next_d;
  logic     [    NumTags-1:0]              has_prev_q;
  logic     [    NumTags-1:0]              has_prev_d;
  logic     [    NumTags-1:0]              in_list_q;
  logic     [    NumTags-1:0]              in_list_d;
  logic     [    NumTags-1:0]              is_marker_q;
  logic     [    NumTags-1:0]              is_marker_d;
  logic     [    NumTags-1:0]              waiting_q;
  logic     [    NumTags-1:0]              waiting_d;
  logic     [    NumTags-1:0]              blocked_q;
  logic     [    NumTags-1:0]              blocked_d;
  logic     [    NumTags-1:0]              behind_q;
  logic     [    NumTags-1:0]              behind_d;
  logic     [    NumTags-1:0]              lock_held_q;
  logic     [    NumTags-1:0]              lock_held_d;

  // Per background id
  logic     [   NumBgIds-1:0][ EntryW-1:0] bg_entry_q;
  logic     [   NumBgIds-1:0][ EntryW-1:0] bg_entry_d;
  logic     [   NumBgIds-1:0]              bg_parked_q;
  logic     [   NumBgIds-1:0]              bg_parked_d;
  logic     [   NumBgIds-1:0]              bg_wake_q;
  logic     [   NumBgIds-1:0]              bg_wake_d;
  logic     [   NumBgIds-1:0]              bg_locked_q;
  logic     [   NumBgIds-1:0]              bg_locked_d;
  logic     [   NumBgIds-1:0][   LpnW-1:0] bg_lpn_q;

  // Stage A
  logic     [     NumSrc-1:0]              src_req;
  logic     [     NumSrc-1:0]              src_grant;
  logic     [    SrcIdxW-1:0]              src_grant_idx;
  logic                                    rel_now;
  logic                                    a_valid;
  logic                                    a_advance;
  lock_op_t                                a_op;
  lock_op_t                                a_op_found;
  logic     [     EntryW-1:0]              grant_entry;
  logic                                    a_cam;
  logic                                    excl_req_ok;
  logic     [ NumEntries-1:0]              match;
  logic     [     EntryW-1:0]              match_entry;
  logic                                    bypass;
  logic     [ NumEntries-1:0]              free_vec;
  logic                                    free_any;
  logic     [     EntryW-1:0]              free_entry;
  logic     [    NumTags-1:0]              host_ready;
  logic     [NumGrantIds-1:0]              grant_req;
  logic     [NumGrantIds-1:0]              grant_pick;
  logic     [  GrantIdxW-1:0]              grant_pick_idx;
  logic                                    grant_advance;
  logic     [      BgIdW-1:0]              bg_req_id;
  logic     [NumGrantIds-1:0]              granting_q;

  // Stage B
  logic                                    op_valid_q;
  lock_op_t                                op_q;
  logic                                    b_revalidate;
  logic     [     EntryW-1:0]              b_entry;
  logic                                    b_excl_held;
  logic                                    b_list_busy;
  logic     [    ReaderW-1:0]              b_readers;
  logic     [      ParkW-1:0]              b_parked;
  logic     [       TagW-1:0]              b_tail;
  logic     [ EntrySpace-1:0]              excl_held_view;
  logic     [ EntrySpace-1:0]              list_busy_view;
  logic     [ EntrySpace-1:0][ReaderW-1:0] readers_view;
  logic     [ EntrySpace-1:0][  ParkW-1:0] parked_view;
  logic     [ EntrySpace-1:0][   TagW-1:0] tail_view;
  logic     [      BgIdW-1:0]              b_bg;
  logic                                    b_wait_here;
  logic                                    b_grant_ok;
  logic                                    b_excl_bad_rel;
  logic                                    do_append;
  logic                                    do_remove;
  logic                                    readers_up;
  logic                                    readers_down;
  logic                                    parked_up;
  logic                                    parked_down;
  logic                                    excl_grant;
  logic                                    excl_free;
  logic                                    excl_released;
  logic     [       TagW-1:0]              tag;
  logic     [       TagW-1:0]              rm_prev;
  logic     [       TagW-1:0]              rm_next;

  assign bg_req_id = bg_req_i.id[BgIdW-1:0];
  assign b_bg = op_q.id[BgIdW-1:0];

  // Stage A: sources
  assign rel_now = excl_rel_valid_i;
  assign excl_req_ok = !excl_wait_valid_q && !(op_valid_q && (op_q.op == OpExclReq)) &&
                       (excl_count_q < ExclCountW'(ExclMax));

  for (genvar t = 0; t < NumTags; t++) begin : g_host_ready
    assign host_ready[t] = waiting_q[t] && !has_prev_q[t] && !blocked_q[t];
  end

  // Leave out the id that stage B grants now, its flags are still set. The
  // grant pick is kept one-hot next to stage B to keep a decoder off this path.
  assign grant_req           = {bg_wake_q, host_ready} & ~granting_q;

  assign src_req[SrcUnlock]  = unlock_valid_i;
  assign src_req[SrcCommit]  = commit_valid_i && WritePathEn;
  assign src_req[SrcExclReq] = excl_req_valid_i && excl_req_ok;
  assign src_req[SrcArrival] = arrival_valid_i;
  assign src_req[SrcBg]      = bg_req_valid_i;
  assign src_req[SrcGrant]   = (grant_req != '0);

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
          a_op.bg = (grant_pick_idx >= GrantIdxW'(NumTags));
          a_op.id = TagW'(grant_pick_idx);
        end
      endcase
    end
  end

  assign a_cam = (a_op.op == OpExclRel) || (a_op.op == OpExclReq) || (a_op.op == OpArrival) ||
                 (a_op.op == OpBgReq);

  // Stage A: entry search, with the entry stage B writes back this cycle
  assign b_revalidate = op_valid_q && ((op_q.op == OpArrival) || (op_q.op == OpBgReq) ||
                                       (op_q.op == OpExclReq) || ((op_q.op == OpExclRel) && op_q.hit));
  assign bypass = b_revalidate && (op_q.lbn == a_op.lbn);

  always_comb begin
    match       = '0;
    match_entry = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      match[e] = ent_valid_q[e] && (ent_lbn_q[e] == a_op.lbn);
      if (match[e]) begin
        match_entry = match_entry | EntryW'(e);
      end
    end
  end

  always_comb begin
    free_vec = ~ent_valid_q;
    if (b_revalidate) begin
      free_vec[op_q.entry] = 1'b0;
    end
    free_any   = (free_vec != '0);
    free_entry = '0;
    for (int unsigned e = NumEntries; e > 0; e--) begin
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
    for (int unsigned t = 0; t < NumTags; t++) begin
      grant_entry = grant_entry | (entry_of_q[t] & {EntryW{grant_pick[t]}});
    end
    for (int unsigned b = 0; b < NumBgIds; b++) begin
      grant_entry = grant_entry | (bg_entry_q[b] & {EntryW{grant_pick[NumTags+b]}});
    end
  end

  always_comb begin
    a_op_found     = a_op;
    a_op_found.hit = bypass || (match != '0);
    if (a_op.op == OpGrant) begin
      a_op_found.entry = grant_entry;
    end else if (!a_cam) begin
      a_op_found.entry = a_op.bg ? bg_entry_q[a_op.id[BgIdW-1:0]] : entry_of_q[a_op.id];
    end else if (bypass) begin
      a_op_found.entry = op_q.entry;
    end else if (match != '0) begin
      a_op_found.entry = match_entry;
    end else begin
      a_op_found.entry = free_entry;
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

  assign b_entry        = op_q.entry;

  // Entry fields of stage B. The index reaches past the last entry, so the
  // reads go through views padded with zeros to the whole index range.
  assign excl_held_view = {{(EntrySpace - NumEntries) {1'b0}}, excl_held_q};
  assign list_busy_view = {{(EntrySpace - NumEntries) {1'b0}}, list_busy_q};
  assign readers_view   = {{((EntrySpace - NumEntries) * ReaderW) {1'b0}}, readers_q};
  assign parked_view    = {{((EntrySpace - NumEntries) * ParkW) {1'b0}}, parked_q};
  assign tail_view      = {{((EntrySpace - NumEntries) * TagW) {1'b0}}, tail_q};
  assign b_excl_held    = excl_held_view[b_entry];
  assign b_list_busy    = list_busy_view[b_entry];
  assign b_readers      = readers_view[b_entry];
  assign b_parked       = parked_view[b_entry];
  assign b_tail         = tail_view[b_entry];


  assign b_wait_here    = excl_wait_valid_q && (excl_wait_entry_q == b_entry);
  assign b_grant_ok     = waiting_q[op_q.id] && !has_prev_q[op_q.id] && !blocked_q[op_q.id];
  assign b_excl_bad_rel = !op_q.hit || !b_excl_held;

  for (genvar e = 0; e < NumEntries; e++) begin : g_empty
    assign ent_empty[e] = (readers_q[e] == '0) && (parked_q[e] == '0) && !excl_held_q[e] &&
                          !list_busy_q[e] &&
                          !(excl_wait_valid_q && (excl_wait_entry_q == EntryW'(unsigned'(e))));
  end

  // Stage B: execute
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
    granted_cls_o     = op_q.bg ? LookupBg : LookupHost;
    granted_id_o      = op_q.id;
    unlocked_valid_o  = 1'b0;
    unlocked_tag_o    = op_q.id;
    committed_valid_o = 1'b0;
    committed_tag_o   = op_q.id;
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
    tag               = op_q.id;
    rm_prev           = prev_q[tag];
    rm_next           = next_q[tag];

    // Sweep of empty entries
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (ent_valid_q[e] && ent_empty[e]) begin
        ent_valid_d[e] = 1'b0;
      end
    end

    if (op_valid_q) begin
      if (b_revalidate) begin
        ent_valid_d[b_entry] = 1'b1;
        ent_lbn_d[b_entry]   = op_q.lbn;
      end

      unique case (op_q.op)
        OpArrival: begin
          entry_of_d[tag] = b_entry;
          if (op_q.marker) begin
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
            for (int unsigned t = 0; t < NumTags; t++) begin
              if (is_marker_q[t] && (entry_of_q[t] == b_entry)) begin
                behind_d[t] = 1'b1;
              end
            end
          end
        end

        OpBgReq: begin
          bg_entry_d[b_bg] = b_entry;
          if (!b_excl_held) begin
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
          if (op_q.bg) begin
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
          if (op_q.bg) begin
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
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (waiting_q[t] && (entry_of_q[t] == b_entry)) begin
          blocked_d[t] = 1'b1;
        end
      end
    end

    // Exclusive release unblocks waiters and wakes parked background lookups
    if (excl_free) begin
      excl_held_d[b_entry] = 1'b0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (waiting_q[t] && (entry_of_q[t] == b_entry)) begin
          blocked_d[t] = 1'b0;
        end
      end
      for (int unsigned b = 0; b < NumBgIds; b++) begin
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
      ent_valid_q       <= '0;
      readers_q         <= '0;
      parked_q          <= '0;
      excl_held_q       <= '0;
      list_busy_q       <= '0;
      tail_q            <= '0;
      excl_wait_valid_q <= 1'b0;
      excl_wait_entry_q <= '0;
      excl_count_q      <= '0;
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
      excl_count_q      <= excl_count_d;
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

  assign bg_lpn_o        = bg_lpn_q;
  assign bg_locked_o     = bg_locked_q;
  assign lock_held_o     = lock_held_q;
  assign waiting_o       = waiting_q;
  assign marker_o        = is_marker_q;
  assign lookup_behind_o = behind_q;
  assign busy_o          = op_valid_q || (host_ready != '0) || (bg_wake_q != '0);

  // Assertions
  `THB_ASSERT_HANDSHAKE(arrival_stable, arrival_valid_i, arrival_ready_o, {
                        arrival_marker_i, arrival_tag_i, arrival_lbn_i})
  `THB_ASSERT_HANDSHAKE(unlock_stable, unlock_valid_i, unlock_ready_o, unlock_i)
  `THB_ASSERT_HANDSHAKE(bg_req_stable, bg_req_valid_i, bg_req_ready_o, bg_req_i)
  `THB_ASSERT_HANDSHAKE(excl_req_stable, excl_req_valid_i, excl_req_ready_o, excl_req_lbn_i)
  `THB_ASSERT_KNOWN(excl_rel_known, excl_rel_valid_i)
  `THB_ASSERT_KNOWN(excl_gnt_known, excl_gnt_o)
  `THB_ASSERT(lbn_unique, $onehot0(match))
  `THB_ASSERT(entry_available, a_valid && a_cam && !bypass && (match == '0) |-> free_any)
  `THB_ASSERT(excl_count_bound, excl_count_q <= ExclCountW'(ExclMax))
  `THB_ASSERT(bg_id_range, bg_req_valid_i |-> bg_req_i.id < TagW'(NumBgIds))
  `THB_ASSERT(bg_id_idle, bg_req_valid_i |-> !bg_locked_q[bg_req_id] && !bg_parked_q[bg_req_id])
  `THB_ASSERT(unlock_bg_range,
              unlock_valid_i && (unlock_i.cls == LookupBg) |-> unlock_i.id < TagW'(NumBgIds))
  `THB_ASSERT(
      unlock_held,
      op_valid_q && (op_q.op == OpUnlock) |-> (op_q.bg ? bg_locked_q[b_bg] : lock_held_q[op_q.id]))
  `THB_ASSERT(commit_marker,
              op_valid_q && (op_q.op == OpCommit) |-> in_list_q[op_q.id] && is_marker_q[op_q.id])
  `THB_ASSERT(arrival_tag_idle,
              op_valid_q && (op_q.op == OpArrival) |-> !in_list_q[op_q.id] && !lock_held_q[op_q.id])
  `THB_ASSERT(
      entry_still_held,
      op_valid_q && ((op_q.op == OpUnlock) || (op_q.op == OpCommit) || (op_q.op == OpGrant)) |-> (op_q.entry == (op_q.bg ? bg_entry_q[b_bg] : entry_of_q[op_q.id])))
  `THB_ASSERT(excl_rel_held, op_valid_q && (op_q.op == OpExclRel) |-> !b_excl_bad_rel)
  `THB_ASSERT(readers_no_wrap, readers_down |-> b_readers != '0)
  `THB_ASSERT(waiting_in_list, (waiting_q & ~in_list_q) == '0)
  `THB_ASSERT(marker_in_list, (is_marker_q & ~in_list_q) == '0)
  `THB_ASSERT(marker_not_waiting, (is_marker_q & waiting_q) == '0)
  `THB_ASSERT(list_members_known, (in_list_q & ~(is_marker_q | waiting_q)) == '0)
  `THB_ASSERT(waiter_not_reader, (waiting_q & lock_held_q) == '0)
  `THB_ASSERT(wake_only_parked, (bg_wake_q & ~bg_parked_q) == '0)
  `THB_ASSERT(parked_not_reader, (bg_parked_q & bg_locked_q) == '0)

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry_check
    `THB_ASSERT(excl_alone, excl_held_q[e] |-> readers_q[e] == '0)
    `THB_ASSERT(fields_only_valid, !ent_valid_q[e] |-> ent_empty[e])
    `THB_ASSERT(tail_is_last,
                ent_valid_q[e] && list_busy_q[e] |->
                              in_list_q[tail_q[e]] && !has_next_q[tail_q[e]] &&
                              (entry_of_q[tail_q[e]] == EntryW'(unsigned'(e))))
  end

  for (genvar t = 0; t < NumTags; t++) begin : g_tag_check
    `THB_ASSERT(held_excl_blocks, waiting_q[t] && excl_held_q[entry_of_q[t]] |-> blocked_q[t])
    `THB_ASSERT(link_back,
                in_list_q[t] && has_next_q[t] |->
                           has_prev_q[next_q[t]] && (prev_q[next_q[t]] == TagW'(unsigned'(t))))
  end

  `THB_COVER(excl_handover, op_valid_q && (op_q.op == OpExclRel) && b_wait_here && !b_excl_bad_rel)
  `THB_COVER(marker_mid_removed,
             op_valid_q && (op_q.op == OpCommit) && has_prev_q[op_q.id] && has_next_q[op_q.id])
  `THB_COVER(bg_parked, op_valid_q && (op_q.op == OpBgReq) && b_excl_held)
  `THB_COVER(search_bypass, a_valid && bypass)

endmodule
