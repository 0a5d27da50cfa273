// Scrub lookups
//
// Sends one background lookup per LU of the LB in position order, up to eight
// in flight on ids 8 to 15. In the check pass the answers only have to be
// mapped, and the first one that is not ends the pass early. In the rewrite
// pass each answer goes into the LU's window entry, and a lookup is sent only
// while its position has a free entry, so the response port is never held up.
module thb_scrub_lookup
  import thb_pkg::*;
  import thb_scrub_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input logic            start_i,
    input logic [LbnW-1:0] lbn_i,
    input logic            hold_i,

    // Check pass
    input  logic check_start_i,
    input  logic check_i,
    input  logic check_cut_i,
    output logic check_done_o,
    output logic check_pass_o,

    // Oldest position still in the window
    input logic [PosCountW-1:0] head_i,

    output logic            bg_req_valid_o,
    input  logic            bg_req_ready_i,
    output thb_bg_req_t     bg_req_o,
    input  logic            bg_rsp_valid_i,
    output logic            bg_rsp_ready_o,
    input  thb_lookup_rsp_t bg_rsp_i,

    // Answer written to the window
    output logic             win_we_o,
    output logic [ WinW-1:0] win_idx_o,
    output logic             win_mapped_o,
    output logic [ PuaW-1:0] win_pua_o,
    output logic [SlotW-1:0] win_slot_o,

    output logic quiet_o,
    output logic work_o
);

  `include "thb_assert.svh"

  logic [PosCountW-1:0] next_q;
  logic [PosCountW-1:0] ahead;
  logic win_room;
  logic issue;
  logic check_fail_q;
  logic unmapped;

  // Ids
  logic [ScrubBgIds-1:0] busy_q;
  logic [ScrubBgIds-1:0] busy_d;
  logic id_free;
  logic [ScrubBgIdW-1:0] id_next;
  logic [WinW-1:0] id_idx_q[ScrubBgIds];

  // Request register
  logic req_valid_q;
  logic [ScrubBgIdW-1:0] req_id_q;
  logic [LpnW-1:0] req_lpn_q;

  // Answer register
  logic rsp_take;
  logic rsp_valid_q;
  logic [ScrubBgIdW-1:0] rsp_id_q;
  logic rsp_mapped_q;
  logic [PuaW-1:0] rsp_pua_q;
  logic [SlotW-1:0] rsp_slot_q;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  always_comb begin
    id_free = 1'b0;
    id_next = '0;
    for (int id = ScrubBgIds - 1; id >= 0; id--) begin
      if (!busy_q[id]) begin
        id_free = 1'b1;
        id_next = ScrubBgIdW'(id);
      end
    end
  end

  assign ahead = next_q - head_i;
  assign win_room = (ahead < PosCountW'(WinDepth));
  assign issue = ready_i && !next_q[PosW] && !hold_i && id_free && (check_i || win_room) &&
      (!req_valid_q || bg_req_ready_i);

  // A failed or cut check jumps past the last position, so the lookups still
  // in flight are the last ones of the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= PosCountW'(LusPerLb);
    end else if (start_i || check_start_i) begin
      next_q <= '0;
    end else if (unmapped || (check_i && check_cut_i)) begin
      next_q <= PosCountW'(LusPerLb);
    end else if (issue) begin
      next_q <= next_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_id_q    <= '0;
      req_lpn_q   <= '0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
      req_id_q    <= id_next;
      req_lpn_q   <= {lbn_i, next_q[PosW-1:0]};
    end else if (bg_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      id_idx_q[id_next] <= next_q[WinW-1:0];
    end
  end

  assign bg_req_valid_o = req_valid_q;
  assign bg_req_o.id = TagW'({1'b1, req_id_q});
  assign bg_req_o.lpn = req_lpn_q;

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------
  assign bg_rsp_ready_o = ready_i;
  assign rsp_take = bg_rsp_valid_i && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      rsp_id_q     <= bg_rsp_i.id[ScrubBgIdW-1:0];
      rsp_mapped_q <= (bg_rsp_i.status == RspOk);
      rsp_pua_q    <= bg_rsp_i.pua;
      rsp_slot_q   <= bg_rsp_i.slot;
    end
  end

  assign win_we_o = rsp_valid_q && !check_i;
  assign win_idx_o = id_idx_q[rsp_id_q];
  assign win_mapped_o = rsp_mapped_q;
  assign win_pua_o = rsp_pua_q;
  assign win_slot_o = rsp_slot_q;

  // An id is free once its answer is taken. A lookup sent on it in the next
  // cycle writes id_idx_q on the edge where the window write still reads the
  // old index.
  always_comb begin
    busy_d = busy_q;
    if (rsp_take) begin
      busy_d[bg_rsp_i.id[ScrubBgIdW-1:0]] = 1'b0;
    end
    if (issue) begin
      busy_d[id_next] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Check pass
  // ---------------------------------------------------------------------------
  assign unmapped = check_i && rsp_valid_q && !rsp_mapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_fail_q <= 1'b0;
    end else if (check_start_i) begin
      check_fail_q <= 1'b0;
    end else if (unmapped || (check_i && check_cut_i)) begin
      check_fail_q <= 1'b1;
    end
  end

  assign check_done_o = check_i && next_q[PosW] && quiet_o && !req_valid_q;
  assign check_pass_o = !check_fail_q;

  assign quiet_o = (busy_q == '0) && !rsp_valid_q;
  assign work_o = issue || (req_valid_q && bg_req_ready_i) || bg_rsp_valid_i || rsp_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(bg_req_ready_known, bg_req_ready_i)
  `THB_ASSERT_KNOWN(bg_rsp_valid_known, bg_rsp_valid_i)
  `THB_ASSERT_HANDSHAKE(bg_req_stable, bg_req_valid_o, bg_req_ready_i, bg_req_o)
  `THB_ASSERT(bg_req_scrub_id,
              bg_req_valid_o |-> bg_req_o.id[3] && bg_req_o.id < TagW'(2 * ScrubBgIds))
  `THB_ASSERT(bg_rsp_scrub_id, rsp_take |-> bg_rsp_i.id[3] && bg_rsp_i.id < TagW'(2 * ScrubBgIds))
  `THB_ASSERT(bg_rsp_class, rsp_take |-> bg_rsp_i.cls == LookupBg)
  `THB_ASSERT(bg_rsp_busy_id, rsp_take |-> busy_q[bg_rsp_i.id[ScrubBgIdW-1:0]])
  `THB_ASSERT(bg_rsp_always_ready, bg_rsp_valid_i && ready_i |-> bg_rsp_ready_o)
  `THB_ASSERT(window_bound, !check_i |-> 32'(ahead) <= WinDepth)
  `THB_ASSERT(start_when_quiet, start_i || check_start_i |-> quiet_o && !req_valid_q)
  `THB_ASSERT(no_window_in_check, check_i |-> !win_we_o)
  `THB_ASSERT(start_one_pass, !(start_i && check_start_i))

endmodule
