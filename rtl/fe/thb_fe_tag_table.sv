// Host tag table
//
// One state per tag, with the LPN, the compressed size and the same-LPN order
// of requests. Requests, releases and sizes are checked here in the cycle after
// their transfer and never stall, so the three host channels are seen in the
// order they were accepted. A write whose size is in goes to the packer
// (round-robin) once its marker is in the lock table, the youngest earlier
// write to its LPN has committed and the youngest earlier lookup to its LPN
// holds its lock.
module thb_fe_tag_table
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Checks
    input  logic                      req_valid_i,
    input  thb_xlt_req_t              req_i,
    input  logic                      req_in_range_i,
    input  logic                      req_full_i,
    input  logic                      rel_valid_i,
    input  logic           [TagW-1:0] rel_tag_i,
    input  logic                      csz_valid_i,
    input  thb_comp_size_t            csz_i,
    output logic                      arrival_valid_o,
    output logic                      arrival_marker_o,
    output logic           [TagW-1:0] arrival_tag_o,
    output logic           [LbnW-1:0] arrival_lbn_o,
    output logic                      err_valid_o,
    output thb_xlt_rsp_t              err_o,
    output logic                      bad_release_o,
    output logic                      bad_size_o,

    // Progress from the lock table and the response merge
    input logic               granted_valid_i,
    input logic [   TagW-1:0] granted_tag_i,
    input logic               unlocked_valid_i,
    input logic [   TagW-1:0] unlocked_tag_i,
    input logic               committed_valid_i,
    input logic [   TagW-1:0] committed_tag_i,
    input logic               rsp_push_valid_i,
    input logic [   TagW-1:0] rsp_push_tag_i,
    input logic               rsp_sent_valid_i,
    input logic [   TagW-1:0] rsp_sent_tag_i,
    input logic [NumTags-1:0] marker_placed_i,

    // Host LUs to the packer
    output logic         host_lu_valid_o,
    input  logic         host_lu_ready_i,
    output thb_host_lu_t host_lu_o,

    // Per-tag views
    output logic [NumTags-1:0][LpnW-1:0] lpn_o,
    output logic [NumTags-1:0]           lookup_queued_o,
    output logic [NumTags-1:0]           lookup_granted_o,
    output logic [NumTags-1:0]           lookup_unlocked_o,
    output logic [NumTags-1:0]           write_open_o,
    output logic [NumTags-1:0]           write_packed_o,
    output logic                         rewrite_flush_o,
    output logic [NumTags-1:0]           fence_o,
    output logic                         busy_o
);

  `include "thb_assert.svh"

  typedef enum logic [3:0] {
    TagFree       = 4'd0,
    TagLkQueued   = 4'd1,
    TagLkGranted  = 4'd2,
    TagLkUnlocked = 4'd3,
    TagWrSize     = 4'd4,
    TagWrReady    = 4'd5,
    TagWrIssued   = 4'd6,
    TagWrPacked   = 4'd7,
    TagRspPend    = 4'd8,
    TagDone       = 4'd9
  } tag_state_e;

  tag_state_e   [  NumTags-1:0]                state_q;
  tag_state_e   [  NumTags-1:0]                state_d;
  logic         [  NumTags-1:0][     LpnW-1:0] lpn_q;
  logic         [  NumTags-1:0][     LpnW-1:0] lpn_d;

  // Same-LPN order of writes
  logic         [  NumTags-1:0]                has_pred_q;
  logic         [  NumTags-1:0]                has_pred_d;
  logic         [  NumTags-1:0][     TagW-1:0] pred_q;
  logic         [  NumTags-1:0][     TagW-1:0] pred_d;
  logic         [  NumTags-1:0]                is_last_q;
  logic         [  NumTags-1:0]                is_last_d;
  logic         [  NumTags-1:0]                rewrite_q;
  logic         [  NumTags-1:0]                rewrite_d;
  logic         [  NumTags-1:0]                has_lookup_pred_q;
  logic         [  NumTags-1:0]                has_lookup_pred_d;
  logic         [  NumTags-1:0][     TagW-1:0] lookup_pred_q;
  logic         [  NumTags-1:0][     TagW-1:0] lookup_pred_d;
  logic         [  NumTags-1:0]                lookup_last_q;
  logic         [  NumTags-1:0]                lookup_last_d;
  logic         [  NumTags-1:0]                write_open;
  logic         [  NumTags-1:0]                lookup_queued;
  logic         [  NumTags-1:0]                lpn_equal;
  logic         [  NumTags-1:0]                last_match;
  logic         [     TagW-1:0]                last_match_tag;
  logic         [  NumTags-1:0]                lookup_match;
  logic         [     TagW-1:0]                lookup_match_tag;

  // Packer issue
  logic         [  NumTags-1:0]                lu_eligible;
  logic         [  NumTags-1:0]                lu_grant;
  logic         [     TagW-1:0]                lu_grant_tag;
  logic                                        lu_load;
  logic                                        lu_sent;
  logic                                        lu_valid_q;
  thb_host_lu_t                                lu_q;
  logic         [     LpnW-1:0]                pick_lpn;
  logic         [CompSizeW-1:0]                pick_size;
  logic         [  NumTags-1:0][CompSizeW-1:0] size_q;
  logic         [  NumTags-1:0][CompSizeW-1:0] size_d;

  // Erase fence
  logic         [  NumTags-1:0]                fence_q;
  logic         [  NumTags-1:0]                fence_d;

  // Request check
  logic                                        req_tag_free;
  logic         [     LbnW-1:0]                req_lbn;
  logic                                        req_take_lookup;
  logic                                        req_take_write;
  logic                                        req_refuse;
  logic                                        release_ok;
  logic                                        size_ok;

  for (genvar t = 0; t < NumTags; t++) begin : g_view
    assign write_open[t] = (state_q[t] == TagWrSize) || (state_q[t] == TagWrReady) ||
                           (state_q[t] == TagWrIssued) || (state_q[t] == TagWrPacked);
    assign lookup_queued[t] = (state_q[t] == TagLkQueued);
    assign lookup_granted_o[t] = (state_q[t] == TagLkGranted);
    assign lookup_unlocked_o[t] = (state_q[t] == TagLkUnlocked);
    assign write_packed_o[t] = (state_q[t] == TagWrPacked);
  end

  assign write_open_o = write_open;
  assign lookup_queued_o = lookup_queued;
  assign lpn_o = lpn_q;

  // A packed write stops being the last of its LPN only when a later write to
  // that LPN arrives, which then waits for its commit. A write that was held
  // that way also closes the batch it joins, because it was held out of a
  // batch it would have helped to fill and no other LU may come to close the
  // next one.
  assign rewrite_flush_o = ((write_packed_o & (~is_last_q | rewrite_q)) != '0);

  // Request check
  assign req_tag_free = (state_q[req_i.tag] == TagFree);
  assign req_lbn = req_i.lpn[LpnW-1:PosW];
  assign req_take_lookup = req_valid_i && req_tag_free && req_in_range_i && (req_i.op == XltLookup);
  assign req_take_write = req_valid_i && req_tag_free && req_in_range_i && !req_full_i &&
      (req_i.op == XltWrite);
  assign req_refuse = req_valid_i && !req_take_lookup && !req_take_write;

  assign arrival_valid_o = req_take_lookup || req_take_write;
  assign arrival_marker_o = req_take_write;
  assign arrival_tag_o = req_i.tag;
  assign arrival_lbn_o = req_lbn;

  always_comb begin
    err_o        = '0;
    err_o.tag    = req_i.tag;
    err_o.status = !req_tag_free ? RspErrTag : !req_in_range_i ? RspErrRange : RspErrFull;
  end

  assign err_valid_o   = req_refuse;

  // Release and size checks
  assign release_ok    = (state_q[rel_tag_i] == TagDone);
  assign size_ok       = (state_q[csz_i.tag] == TagWrSize);
  assign bad_release_o = rel_valid_i && !release_ok;
  assign bad_size_o    = csz_valid_i && !size_ok;

  // Youngest open write and youngest queued lookup to the request's LPN. A
  // write committing or a lookup granted in this cycle is left out, or the new
  // write would wait on an event already gone.
  always_comb begin
    last_match       = '0;
    last_match_tag   = '0;
    lookup_match     = '0;
    lookup_match_tag = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      lpn_equal[t] = (lpn_q[t] == req_i.lpn);
      last_match[t]   = write_open[t] && is_last_q[t] && lpn_equal[t] &&
                        !(committed_valid_i && (committed_tag_i == TagW'(t)));
      lookup_match[t] = lookup_queued[t] && lookup_last_q[t] && lpn_equal[t] &&
                        !(granted_valid_i && (granted_tag_i == TagW'(t)));
      if (last_match[t]) begin
        last_match_tag = last_match_tag | TagW'(t);
      end
      if (lookup_match[t]) begin
        lookup_match_tag = lookup_match_tag | TagW'(t);
      end
    end
  end

  // State updates
  always_comb begin
    state_d           = state_q;
    lpn_d             = lpn_q;
    size_d            = size_q;
    has_pred_d        = has_pred_q;
    pred_d            = pred_q;
    is_last_d         = is_last_q;
    rewrite_d         = rewrite_q;
    has_lookup_pred_d = has_lookup_pred_q;
    lookup_pred_d     = lookup_pred_q;
    lookup_last_d     = lookup_last_q;

    // New request
    if (req_refuse && req_tag_free) begin
      state_d[req_i.tag] = TagRspPend;
    end
    if (req_take_lookup) begin
      state_d[req_i.tag]       = TagLkQueued;
      lpn_d[req_i.tag]         = req_i.lpn;
      lookup_last_d            = lookup_last_d & ~lookup_match;
      lookup_last_d[req_i.tag] = 1'b1;
    end
    if (req_take_write) begin
      state_d[req_i.tag]           = TagWrSize;
      lpn_d[req_i.tag]             = req_i.lpn;
      has_pred_d[req_i.tag]        = (last_match != '0);
      rewrite_d[req_i.tag]         = (last_match != '0);
      pred_d[req_i.tag]            = last_match_tag;
      is_last_d                    = is_last_d & ~last_match;
      is_last_d[req_i.tag]         = 1'b1;
      has_lookup_pred_d[req_i.tag] = (lookup_match != '0);
      lookup_pred_d[req_i.tag]     = lookup_match_tag;
    end

    // Release and size
    if (rel_valid_i && release_ok) begin
      state_d[rel_tag_i] = TagFree;
    end
    if (csz_valid_i && size_ok) begin
      state_d[csz_i.tag] = TagWrReady;
      size_d[csz_i.tag]  = csz_i.size;
    end

    // Lookup progress
    if (granted_valid_i) begin
      state_d[granted_tag_i]       = TagLkGranted;
      lookup_last_d[granted_tag_i] = 1'b0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (has_lookup_pred_q[t] && (lookup_pred_q[t] == granted_tag_i)) begin
          has_lookup_pred_d[t] = 1'b0;
        end
      end
    end
    if (unlocked_valid_i) begin
      state_d[unlocked_tag_i] = TagLkUnlocked;
    end
    if (rsp_push_valid_i) begin
      state_d[rsp_push_tag_i] = TagRspPend;
    end
    if (rsp_sent_valid_i) begin
      state_d[rsp_sent_tag_i] = TagDone;
    end

    // Write progress
    if (lu_load) begin
      state_d[lu_grant_tag] = TagWrIssued;
    end
    if (lu_sent) begin
      state_d[lu_q.tag] = TagWrPacked;
    end
    if (committed_valid_i) begin
      state_d[committed_tag_i]   = TagRspPend;
      is_last_d[committed_tag_i] = 1'b0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (has_pred_q[t] && (pred_q[t] == committed_tag_i)) begin
          has_pred_d[t] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        state_q[t] <= TagFree;
      end
      has_pred_q        <= '0;
      pred_q            <= '0;
      is_last_q         <= '0;
      rewrite_q         <= '0;
      has_lookup_pred_q <= '0;
      lookup_pred_q     <= '0;
      lookup_last_q     <= '0;
    end else begin
      state_q           <= state_d;
      has_pred_q        <= has_pred_d;
      pred_q            <= pred_d;
      is_last_q         <= is_last_d;
      rewrite_q         <= rewrite_d;
      has_lookup_pred_q <= has_lookup_pred_d;
      lookup_pred_q     <= lookup_pred_d;
      lookup_last_q     <= lookup_last_d;
    end
  end

  always_ff @(posedge clk_i) begin
    lpn_q  <= lpn_d;
    size_q <= size_d;
  end

  // Packer issue
  for (genvar t = 0; t < NumTags; t++) begin : g_eligible
    assign lu_eligible[t] = (state_q[t] == TagWrReady) && marker_placed_i[t] && !has_pred_q[t] &&
                            !has_lookup_pred_q[t];
  end

  thb_rr_arb #(
      .N(NumTags)
  ) u_lu_arb (
      .clk_i,
      .rst_ni,
      .req_i      (lu_eligible),
      .grant_o    (lu_grant),
      .grant_idx_o(lu_grant_tag),
      .advance_i  (lu_load)
  );

  // The one-hot grant selects the LU, which is quicker than the index
  always_comb begin
    pick_lpn  = '0;
    pick_size = '0;
    for (int unsigned t = 0; t < NumTags; t++) begin
      pick_lpn  = pick_lpn | (lpn_q[t] & {LpnW{lu_grant[t]}});
      pick_size = pick_size | (size_q[t] & {CompSizeW{lu_grant[t]}});
    end
  end

  assign lu_sent = lu_valid_q && host_lu_ready_i;
  assign lu_load = (lu_eligible != '0) && (!lu_valid_q || host_lu_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lu_valid_q <= 1'b0;
      lu_q       <= '0;
    end else if (lu_load) begin
      lu_valid_q <= 1'b1;
      lu_q.tag   <= lu_grant_tag;
      lu_q.lpn   <= pick_lpn;
      lu_q.size  <= pick_size;
    end else if (lu_sent) begin
      lu_valid_q <= 1'b0;
    end
  end

  assign host_lu_valid_o = lu_valid_q;
  assign host_lu_o       = lu_q;
  assign busy_o          = lu_valid_q || (lu_eligible != '0);

  // Erase fence: granted lookups until their release. The response pending and
  // done states are shared with writes and refused requests, so the mark is
  // kept in its own register.
  always_comb begin
    fence_d = fence_q;
    if (granted_valid_i) begin
      fence_d[granted_tag_i] = 1'b1;
    end
    if (rel_valid_i && release_ok) begin
      fence_d[rel_tag_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= '0;
    end else begin
      fence_q <= fence_d;
    end
  end

  assign fence_o = fence_q;

  // Assertions
  `THB_ASSERT_HANDSHAKE(host_lu_stable, host_lu_valid_o, host_lu_ready_i, host_lu_o)
  `THB_ASSERT_KNOWN(host_lu_valid_known, host_lu_valid_o)
  `THB_ASSERT(last_writer_unique, $onehot0(last_match))
  `THB_ASSERT(grant_from_queued, granted_valid_i |-> state_q[granted_tag_i] == TagLkQueued)
  `THB_ASSERT(unlock_from_granted, unlocked_valid_i |-> state_q[unlocked_tag_i] == TagLkGranted)
  `THB_ASSERT(rsp_from_unlocked, rsp_push_valid_i |-> state_q[rsp_push_tag_i] == TagLkUnlocked)
  `THB_ASSERT(sent_from_pending, rsp_sent_valid_i |-> state_q[rsp_sent_tag_i] == TagRspPend)
  `THB_ASSERT(commit_from_packed, committed_valid_i |-> state_q[committed_tag_i] == TagWrPacked)
  `THB_ASSERT(packed_in_register, lu_valid_q |-> state_q[lu_q.tag] == TagWrIssued)
  `THB_ASSERT(issue_without_pred,
              lu_load |-> !has_pred_q[lu_grant_tag] && !has_lookup_pred_q[lu_grant_tag])
  `THB_ASSERT(last_lookup_unique, $onehot0(lookup_match))
  `THB_COVER(same_lpn_held, req_take_write && (last_match != '0))
  `THB_COVER(lookup_ahead_held, req_take_write && (lookup_match != '0))
  `THB_COVER(rewrite_behind_packed, (write_packed_o & ~is_last_q) != '0)
  `THB_COVER(rewrite_packed, (write_packed_o & rewrite_q) != '0)
  `THB_COVER(tag_in_use, req_valid_i && !req_tag_free)
  `THB_COVER(release_dropped, bad_release_o)

  for (genvar t = 0; t < NumTags; t++) begin : g_fence_check
    `THB_ASSERT(fence_granted,
                (state_q[t] == TagLkGranted) || (state_q[t] == TagLkUnlocked) |-> fence_q[t])
    `THB_ASSERT(fence_lookup_only,
                fence_q[t] |->
                (state_q[t] == TagLkGranted) || (state_q[t] == TagLkUnlocked) ||
                (state_q[t] == TagRspPend) || (state_q[t] == TagDone))
  end

endmodule
