// Request front end
//
// The front end owns the host tags and the per-LB locks. Each host request is
// checked against the tag table, a lookup then waits in the lock table for its
// shared lock before it goes to the lookup engine, and every response leaves
// through one merged port. The host channels are checked in the order they
// were accepted, and everything past their skid buffers runs on a gated clock
// that is enabled only in cycles with work.
module thb_fe
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    input thb_cfg_t cfg_i,

    // The drive is full and the host holds no room: writes are refused
    input logic drive_full_i,

    // Host requests, responses and releases
    input  logic                    xlt_req_valid_i,
    output logic                    xlt_req_ready_o,
    input  thb_xlt_req_t            xlt_req_i,
    output logic                    xlt_rsp_valid_o,
    input  logic                    xlt_rsp_ready_i,
    output thb_xlt_rsp_t            xlt_rsp_o,
    input  logic                    rel_valid_i,
    output logic                    rel_ready_o,
    input  logic         [TagW-1:0] rel_tag_i,

    // Compressed sizes
    input  logic           csz_valid_i,
    output logic           csz_ready_o,
    input  thb_comp_size_t csz_i,

    // Lookup engine
    output logic            lookup_req_valid_o,
    input  logic            lookup_req_ready_i,
    output thb_lookup_req_t lookup_req_o,
    input  logic            lookup_rsp_valid_i,
    output logic            lookup_rsp_ready_o,
    input  thb_lookup_rsp_t lookup_rsp_i,
    input  logic            unlock_valid_i,
    output logic            unlock_ready_o,
    input  thb_unlock_t     unlock_i,

    // GC and scrub lookups
    input  logic            bg_req_valid_i,
    output logic            bg_req_ready_o,
    input  thb_bg_req_t     bg_req_i,
    output logic            bg_rsp_valid_o,
    input  logic            bg_rsp_ready_i,
    output thb_lookup_rsp_t bg_rsp_o,

    // GC erase fence
    output logic [NumTags-1:0] fence_tags_o,

    // Write packer
    output logic         host_lu_valid_o,
    input  logic         host_lu_ready_i,
    output thb_host_lu_t host_lu_o,
    output logic         flush_o,

    // Update engine
    input  logic                   commit_valid_i,
    output logic                   commit_ready_o,
    input  thb_commit_t            commit_i,
    input  logic                   excl_req_valid_i,
    output logic                   excl_req_ready_o,
    input  logic        [LbnW-1:0] excl_req_lbn_i,
    output logic                   excl_gnt_o,
    input  logic                   excl_rel_valid_i,
    input  logic        [LbnW-1:0] excl_rel_lbn_i,

    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  localparam int unsigned ArrivalDepth = 4;
  localparam int unsigned ErrDepth = 4;
  localparam int unsigned WrRspDepth = 2;
  localparam int unsigned ArrivalLevelW = $clog2(ArrivalDepth + 1);
  localparam int unsigned ErrLevelW = $clog2(ErrDepth + 1);
  localparam int unsigned WrRspLevelW = $clog2(WrRspDepth + 1);

  // The LBN range and the full state are checked at the port, where the
  // request arrives early in the cycle, and travel with the request
  typedef struct packed {
    logic         in_range;
    logic         full;
    thb_xlt_req_t req;
  } checked_req_t;

  typedef struct packed {
    logic            marker;
    logic [TagW-1:0] tag;
    logic [LbnW-1:0] lbn;
  } arrival_t;

  logic                                            gclk;
  logic                                            clk_en;
  logic                                            clk_en_q;

  // Input stage
  logic                                            out_of_reset_q;
  logic                                            enable_q;
  logic              [         LbnW-1:0]           lb_count_q;
  logic                                            drive_full_q;
  logic                                            req_room_q;
  logic                                            req_room_d;
  logic                                            req_accept;
  logic                                            req_in_ready;
  logic                                            req_valid;
  logic                                            rel_in_ready;
  logic                                            rel_valid;
  logic              [         TagW-1:0]           rel_tag;
  logic                                            csz_in_ready;
  logic                                            csz_valid;
  logic                                            excl_gnt_d;
  logic                                            excl_gnt_q;
  logic                                            unused_cfg;

  checked_req_t                                    req_in;

  checked_req_t                                    req;
  thb_comp_size_t                                  csz;
  thb_event_t                                      events_d;
  thb_event_t                                      events_q;

  // Engine-side inputs
  logic                                            lookup_rsp_valid;
  logic                                            lookup_rsp_in_ready;
  logic                                            lookup_rsp_ready;
  logic                                            unlock_valid;
  logic                                            unlock_in_ready;
  logic                                            unlock_ready;
  logic                                            bg_req_valid;
  logic                                            bg_req_in_ready;
  logic                                            bg_req_ready;
  logic                                            excl_req_valid;
  logic                                            excl_req_in_ready;
  logic                                            excl_req_ready;
  logic              [         LbnW-1:0]           excl_req_lbn;
  logic                                            excl_rel_valid;
  logic              [         LbnW-1:0]           excl_rel_lbn;
  logic                                            commit_valid;
  logic                                            commit_ready;
  logic                                            commit_in_ready;

  thb_lookup_rsp_t                                 lookup_rsp;
  thb_unlock_t                                     unlock;
  thb_bg_req_t                                     bg_req;
  thb_commit_t                                     commit;

  // Tag table and the queues behind it
  logic                                            arrival_push;
  logic                                            arrival_push_ready;
  logic                                            arrival_valid;
  logic                                            arrival_ready;
  logic              [ArrivalLevelW-1:0]           arrival_level;
  logic                                            err_push;
  logic                                            err_push_ready;
  logic                                            err_valid;
  logic                                            err_ready;
  logic              [    ErrLevelW-1:0]           err_level;
  logic                                            bad_release;
  logic                                            bad_size;
  logic                                            tag_busy;

  arrival_t                                        arrival_in;
  arrival_t                                        arrival;
  thb_xlt_rsp_t                                    err_in;
  thb_xlt_rsp_t                                    err;

  logic              [      NumTags-1:0][LpnW-1:0] host_lpn;
  logic              [      NumTags-1:0]           lookup_queued;
  logic              [      NumTags-1:0]           lookup_granted;
  logic              [      NumTags-1:0]           lookup_unlocked;
  logic              [      NumTags-1:0]           write_open;
  logic              [      NumTags-1:0]           write_packed;
  logic                                            rewrite_flush;

  // Lock table
  logic                                            commit_room;
  logic                                            commit_take;
  logic                                            granted_valid;
  logic              [         TagW-1:0]           granted_id;
  logic                                            unlocked_valid;
  logic              [         TagW-1:0]           unlocked_tag;
  logic                                            committed_valid;
  logic              [         TagW-1:0]           committed_tag;
  logic              [     NumBgIds-1:0][LpnW-1:0] bg_lpn;
  logic              [     NumBgIds-1:0]           bg_locked;
  logic              [      NumTags-1:0]           lock_held;
  logic              [      NumTags-1:0]           waiting;
  logic              [      NumTags-1:0]           marker;
  logic              [      NumTags-1:0]           lookup_behind;
  logic                                            lock_busy;
  logic                                            issue_busy;

  thb_lookup_class_e                               granted_cls;

  // Responses
  logic                                            wr_valid;
  logic                                            wr_ready;
  logic                                            rsp_push_valid;
  logic              [         TagW-1:0]           rsp_push_tag;
  logic                                            rsp_sent_valid;
  logic              [         TagW-1:0]           rsp_sent_tag;
  logic                                            lookup_done;
  logic                                            fe_err_rsp;
  logic                                            rsp_busy;

  thb_xlt_rsp_t                                    wr_rsp;
  thb_xlt_rsp_t                                    commit_rsp;
  logic                                            wr_push_ready;
  logic              [  WrRspLevelW-1:0]           wr_level;

  // Always-clocked input stage
  // The request skid is fed only while the queues behind the tag check have
  // room for every request that may still be in flight, so the check never
  // waits and the three host channels stay in acceptance order. The LB count
  // is registered because it only changes while the unit is offline. The
  // enable is registered so that no host ready depends on a port between
  // units, and since it resets low the host channels also wait out the first
  // cycle after reset. The drive-full state is registered too, so a write sees
  // the state of the cycle before its transfer, as STATUS.DRIVE_FULL showed it.
  assign req_accept = xlt_req_valid_i && xlt_req_ready_o;
  assign req_room_d = (32'(arrival_level) + 32'(arrival_push) + 32'(req_accept) < ArrivalDepth) &&
                      (32'(err_level) + 32'(err_push) + 32'(req_accept) < ErrDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      enable_q       <= 1'b0;
      req_room_q     <= 1'b0;
      lb_count_q     <= '0;
      drive_full_q   <= 1'b0;
      events_q       <= '0;
      excl_gnt_q     <= 1'b0;
      clk_en_q       <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      enable_q       <= cfg_i.enable;
      req_room_q     <= req_room_d;
      lb_count_q     <= cfg_i.lb_count;
      drive_full_q   <= drive_full_i;
      events_q       <= events_d;
      excl_gnt_q     <= excl_gnt_d;
      clk_en_q       <= clk_en;
    end
  end

  // Only the enable and the LB count matter here
  assign unused_cfg = ^cfg_i;

  assign xlt_req_ready_o = req_in_ready && req_room_q && enable_q;
  assign rel_ready_o = rel_in_ready && enable_q;
  assign csz_ready_o = csz_in_ready && enable_q;

  assign req_in.in_range = (xlt_req_i.lpn[LpnW-1:PosW] < lb_count_q);
  assign req_in.full = drive_full_q && (xlt_req_i.op == XltWrite);
  assign req_in.req = xlt_req_i;

  thb_skid #(
      .T(checked_req_t)
  ) u_req_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (xlt_req_valid_i && req_room_q && enable_q),
      .in_ready_o (req_in_ready),
      .in_i       (req_in),
      .out_valid_o(req_valid),
      .out_ready_i(1'b1),
      .out_o      (req)
  );

  thb_skid #(
      .T(logic [TagW-1:0])
  ) u_rel_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (rel_valid_i && enable_q),
      .in_ready_o (rel_in_ready),
      .in_i       (rel_tag_i),
      .out_valid_o(rel_valid),
      .out_ready_i(1'b1),
      .out_o      (rel_tag)
  );

  thb_skid #(
      .T(thb_comp_size_t)
  ) u_csz_skid (
      .clk_i,
      .rst_ni,
      .in_valid_i (csz_valid_i && enable_q),
      .in_ready_o (csz_in_ready),
      .in_i       (csz_i),
      .out_valid_o(csz_valid),
      .out_ready_i(1'b1),
      .out_o      (csz)
  );

  // Engine-side inputs
  // Each channel enters through a skid buffer, so its ready comes from a flop
  // and the lock table starts from flops. Nothing is taken before the first
  // edge after reset.
  thb_skid #(
      .T(thb_lookup_rsp_t)
  ) u_lookup_rsp_skid (
      .clk_i      (gclk),
      .rst_ni,
      .in_valid_i (lookup_rsp_valid_i && out_of_reset_q),
      .in_ready_o (lookup_rsp_in_ready),
      .in_i       (lookup_rsp_i),
      .out_valid_o(lookup_rsp_valid),
      .out_ready_i(lookup_rsp_ready),
      .out_o      (lookup_rsp)
  );

  thb_skid #(
      .T(thb_unlock_t)
  ) u_unlock_skid (
      .clk_i      (gclk),
      .rst_ni,
      .in_valid_i (unlock_valid_i && out_of_reset_q),
      .in_ready_o (unlock_in_ready),
      .in_i       (unlock_i),
      .out_valid_o(unlock_valid),
      .out_ready_i(unlock_ready),
      .out_o      (unlock)
  );

  thb_skid #(
      .T(thb_bg_req_t)
  ) u_bg_req_skid (
      .clk_i      (gclk),
      .rst_ni,
      .in_valid_i (bg_req_valid_i && out_of_reset_q),
      .in_ready_o (bg_req_in_ready),
      .in_i       (bg_req_i),
      .out_valid_o(bg_req_valid),
      .out_ready_i(bg_req_ready),
      .out_o      (bg_req)
  );

  thb_skid #(
      .T(logic [LbnW-1:0])
  ) u_excl_req_skid (
      .clk_i      (gclk),
      .rst_ni,
      .in_valid_i (excl_req_valid_i && out_of_reset_q),
      .in_ready_o (excl_req_in_ready),
      .in_i       (excl_req_lbn_i),
      .out_valid_o(excl_req_valid),
      .out_ready_i(excl_req_ready),
      .out_o      (excl_req_lbn)
  );

  assign lookup_rsp_ready_o = lookup_rsp_in_ready && out_of_reset_q;
  assign unlock_ready_o     = unlock_in_ready && out_of_reset_q;
  assign bg_req_ready_o     = bg_req_in_ready && out_of_reset_q;
  assign excl_req_ready_o   = excl_req_in_ready && out_of_reset_q;

  // The exclusive release has no ready, so it is only registered
  always_ff @(posedge gclk or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_rel_valid <= 1'b0;
      excl_rel_lbn   <= '0;
    end else begin
      excl_rel_valid <= excl_rel_valid_i && out_of_reset_q;
      if (excl_rel_valid_i) begin
        excl_rel_lbn <= excl_rel_lbn_i;
      end
    end
  end

  // Clock gate
  // The gated clock also runs in reset and at the first edge after it. Reset
  // is asynchronous, but Verilator samples disable iff only at a clock edge,
  // so a check started just before reset would otherwise fire at the next
  // gated edge.
  assign clk_en = !out_of_reset_q || req_valid || rel_valid || csz_valid || lookup_rsp_valid_i ||
                  unlock_valid_i || commit_valid_i || bg_req_valid_i ||
                  excl_req_valid_i || excl_rel_valid_i || lookup_rsp_valid || unlock_valid ||
                  commit_valid || bg_req_valid || excl_req_valid || excl_rel_valid ||
                  arrival_valid || err_valid || wr_valid || lock_busy || issue_busy || tag_busy ||
                  rsp_busy;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (gclk)
  );

  // The activity output leaves from a flop, one cycle late, because the
  // engine-side valids reach the enable straight from their ports
  assign clk_en_o = clk_en_q;

  // Tag table
  thb_fe_tag_table u_tag_table (
      .clk_i            (gclk),
      .rst_ni,
      .req_valid_i      (req_valid),
      .req_i            (req.req),
      .req_in_range_i   (req.in_range),
      .req_full_i       (req.full),
      .rel_valid_i      (rel_valid),
      .rel_tag_i        (rel_tag),
      .csz_valid_i      (csz_valid),
      .csz_i            (csz),
      .arrival_valid_o  (arrival_push),
      .arrival_marker_o (arrival_in.marker),
      .arrival_tag_o    (arrival_in.tag),
      .arrival_lbn_o    (arrival_in.lbn),
      .err_valid_o      (err_push),
      .err_o            (err_in),
      .bad_release_o    (bad_release),
      .bad_size_o       (bad_size),
      .granted_valid_i  (granted_valid && (granted_cls == LookupHost)),
      .granted_tag_i    (granted_id),
      .unlocked_valid_i (unlocked_valid),
      .unlocked_tag_i   (unlocked_tag),
      .committed_valid_i(committed_valid),
      .committed_tag_i  (committed_tag),
      .rsp_push_valid_i (rsp_push_valid),
      .rsp_push_tag_i   (rsp_push_tag),
      .rsp_sent_valid_i (rsp_sent_valid),
      .rsp_sent_tag_i   (rsp_sent_tag),
      .marker_placed_i  (marker),
      .host_lu_valid_o,
      .host_lu_ready_i,
      .host_lu_o,
      .lpn_o            (host_lpn),
      .lookup_queued_o  (lookup_queued),
      .lookup_granted_o (lookup_granted),
      .lookup_unlocked_o(lookup_unlocked),
      .write_open_o     (write_open),
      .write_packed_o   (write_packed),
      .rewrite_flush_o  (rewrite_flush),
      .fence_o          (fence_tags_o),
      .busy_o           (tag_busy)
  );

  // Queues behind the tag check
  thb_fifo #(
      .T    (arrival_t),
      .Depth(ArrivalDepth)
  ) u_arrival_fifo (
      .clk_i       (gclk),
      .rst_ni,
      .push_valid_i(arrival_push),
      .push_ready_o(arrival_push_ready),
      .push_i      (arrival_in),
      .pop_valid_o (arrival_valid),
      .pop_ready_i (arrival_ready),
      .pop_o       (arrival),
      .level_o     (arrival_level)
  );

  thb_fifo #(
      .T    (thb_xlt_rsp_t),
      .Depth(ErrDepth)
  ) u_err_fifo (
      .clk_i       (gclk),
      .rst_ni,
      .push_valid_i(err_push),
      .push_ready_o(err_push_ready),
      .push_i      (err_in),
      .pop_valid_o (err_valid),
      .pop_ready_i (err_ready),
      .pop_o       (err),
      .level_o     (err_level)
  );

  // Write responses, taken with their commit
  thb_skid #(
      .T(thb_commit_t)
  ) u_commit_skid (
      .clk_i      (gclk),
      .rst_ni,
      .in_valid_i (commit_valid_i && out_of_reset_q),
      .in_ready_o (commit_in_ready),
      .in_i       (commit_i),
      .out_valid_o(commit_valid),
      .out_ready_i(commit_ready),
      .out_o      (commit)
  );

  assign commit_ready_o    = commit_in_ready && out_of_reset_q;
  assign commit_rsp.tag    = commit.tag;
  assign commit_rsp.status = commit.status;
  assign commit_rsp.slot   = commit.slot;
  assign commit_rsp.pua    = commit.pua;
  assign commit_room       = (wr_level < WrRspLevelW'(WrRspDepth));

  thb_fifo #(
      .T    (thb_xlt_rsp_t),
      .Depth(WrRspDepth)
  ) u_wr_fifo (
      .clk_i       (gclk),
      .rst_ni,
      .push_valid_i(commit_take),
      .push_ready_o(wr_push_ready),
      .push_i      (commit_rsp),
      .pop_valid_o (wr_valid),
      .pop_ready_i (wr_ready),
      .pop_o       (wr_rsp),
      .level_o     (wr_level)
  );

  assign commit_take = commit_valid && commit_ready;

  // Lock table
  thb_fe_lock_table u_lock_table (
      .clk_i            (gclk),
      .rst_ni,
      .arrival_valid_i  (arrival_valid),
      .arrival_ready_o  (arrival_ready),
      .arrival_marker_i (arrival.marker),
      .arrival_tag_i    (arrival.tag),
      .arrival_lbn_i    (arrival.lbn),
      .unlock_valid_i   (unlock_valid),
      .unlock_ready_o   (unlock_ready),
      .unlock_i         (unlock),
      .commit_valid_i   (commit_valid && commit_room),
      .commit_ready_o   (commit_ready),
      .commit_tag_i     (commit.tag),
      .bg_req_valid_i   (bg_req_valid),
      .bg_req_ready_o   (bg_req_ready),
      .bg_req_i         (bg_req),
      .excl_req_valid_i (excl_req_valid),
      .excl_req_ready_o (excl_req_ready),
      .excl_req_lbn_i   (excl_req_lbn),
      .excl_gnt_o       (excl_gnt_d),
      .excl_rel_valid_i (excl_rel_valid),
      .excl_rel_lbn_i   (excl_rel_lbn),
      .granted_valid_o  (granted_valid),
      .granted_cls_o    (granted_cls),
      .granted_id_o     (granted_id),
      .unlocked_valid_o (unlocked_valid),
      .unlocked_tag_o   (unlocked_tag),
      .committed_valid_o(committed_valid),
      .committed_tag_o  (committed_tag),
      .bg_lpn_o         (bg_lpn),
      .bg_locked_o      (bg_locked),
      .lock_held_o      (lock_held),
      .waiting_o        (waiting),
      .marker_o         (marker),
      .lookup_behind_o  (lookup_behind),
      .busy_o           (lock_busy)
  );

  assign flush_o = ((lookup_behind & marker & write_packed) != '0) || rewrite_flush;

  // Lookup issue
  thb_fe_lookup_issue u_lookup_issue (
      .clk_i          (gclk),
      .rst_ni,
      .granted_valid_i(granted_valid),
      .granted_cls_i  (granted_cls),
      .granted_id_i   (granted_id),
      .host_lpn_i     (host_lpn),
      .bg_lpn_i       (bg_lpn),
      .lookup_req_valid_o,
      .lookup_req_ready_i,
      .lookup_req_o,
      .busy_o         (issue_busy)
  );

  // Responses
  thb_fe_rsp u_rsp (
      .clk_i             (gclk),
      .rst_ni,
      .lookup_rsp_valid_i(lookup_rsp_valid),
      .lookup_rsp_ready_o(lookup_rsp_ready),
      .lookup_rsp_i      (lookup_rsp),
      .host_unlocked_i   (lookup_unlocked),
      .bg_locked_i       (bg_locked),
      .err_valid_i       (err_valid),
      .err_ready_o       (err_ready),
      .err_i             (err),
      .wr_valid_i        (wr_valid),
      .wr_ready_o        (wr_ready),
      .wr_i              (wr_rsp),
      .xlt_rsp_valid_o,
      .xlt_rsp_ready_i,
      .xlt_rsp_o,
      .bg_rsp_valid_o,
      .bg_rsp_ready_i,
      .bg_rsp_o,
      .rsp_push_valid_o  (rsp_push_valid),
      .rsp_push_tag_o    (rsp_push_tag),
      .rsp_sent_valid_o  (rsp_sent_valid),
      .rsp_sent_tag_o    (rsp_sent_tag),
      .lookup_done_o     (lookup_done),
      .fe_err_rsp_o      (fe_err_rsp),
      .busy_o            (rsp_busy)
  );

  // Events and grant pulses leave from always-clocked flops, so a pulse never
  // sticks while the gated clock is off
  always_comb begin
    events_d             = '0;
    events_d.lookup_done = lookup_done;
    events_d.fe_err_rsp  = fe_err_rsp;
    events_d.bad_size    = bad_size;
    events_d.bad_release = bad_release;
  end

  assign events_o   = events_q;
  assign excl_gnt_o = excl_gnt_q;

  // Assertions
  `THB_ASSERT_HANDSHAKE(xlt_req_stable, xlt_req_valid_i, xlt_req_ready_o, xlt_req_i)
  `THB_ASSERT_HANDSHAKE(rel_stable, rel_valid_i, rel_ready_o, rel_tag_i)
  `THB_ASSERT_HANDSHAKE(csz_stable, csz_valid_i, csz_ready_o, csz_i)
  `THB_ASSERT_HANDSHAKE(commit_stable, commit_valid_i, commit_ready_o, commit_i)
  `THB_ASSERT_KNOWN(clk_en_known, clk_en)
  `THB_ASSERT(arrival_room, arrival_push |-> arrival_push_ready)
  `THB_ASSERT(err_room, err_push |-> err_push_ready)
  `THB_ASSERT(wr_room, commit_take |-> wr_push_ready)
  `THB_ASSERT(lock_matches_tag, lock_held == lookup_granted)
  `THB_ASSERT(fence_covers_held, (lock_held & ~fence_tags_o) == '0)
  `THB_ASSERT(waiting_is_queued, (waiting & ~lookup_queued) == '0)
  `THB_ASSERT(marker_is_open_write, (marker & ~write_open) == '0)
  `THB_ASSERT(
      lookup_rsp_for_sent,
      lookup_rsp_valid_i && (lookup_rsp_i.cls == LookupHost) |-> lookup_granted[lookup_rsp_i.id] || lookup_unlocked[lookup_rsp_i.id])
  `THB_ASSERT(commit_for_packed, commit_valid_i |-> write_packed[commit_i.tag])
  `THB_ASSERT_PAST(offline_not_ready, !$past(cfg_i.enable)
                                      |-> !xlt_req_ready_o && !rel_ready_o && !csz_ready_o)
  `THB_COVER(flush_raised, flush_o)

endmodule
