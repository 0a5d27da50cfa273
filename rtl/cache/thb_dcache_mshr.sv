// Miss status holding registers
//
// Each MSHR owns one line from its first miss until its last parked request has
// been replayed, and counts the requests parked on it. Every change comes from
// the S2 operation, at most one per cycle. MSHRs that enter the wait state queue
// their number for a fill request, and MSHRs without a way are flagged for a
// retry whenever an MSHR or write-back slot is released.
module thb_dcache_mshr
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // S2 lookup by line
    input  logic [LineAddrW-1:0] lookup_line_i,
    output logic                 lookup_hit_o,
    output logic [  MshrIdW-1:0] lookup_idx_o,
    output logic                 lookup_replay_o,

    // S2 read by number
    input  logic               [MshrIdW-1:0] read_idx_i,
    output thb_dc_mshr_state_e               read_state_o,
    output thb_dc_way_t                      read_way_o,
    output logic                             read_err_o,
    output logic                             read_last_o,
    output logic                             read_keep_o,
    output logic                             read_refused_o,
    output logic                             refused_any_o,
    output logic                             keep_waits_o,
    output logic                             keep_only_o,

    // S0 read by number
    input  logic [  MshrIdW-1:0] issue_idx_i,
    output logic [LineAddrW-1:0] issue_line_o,

    // Free entries
    output logic [   MshrIdW-1:0] alloc_idx_o,
    output logic [MshrCountW-1:0] free_count_o,
    output logic                  active_o,

    // S2 commands
    input logic                               alloc_i,
    input logic               [LineAddrW-1:0] alloc_line_i,
    input thb_dc_mshr_state_e                 alloc_state_i,
    input thb_dc_way_t                        alloc_way_i,
    input logic                               alloc_keep_i,
    input logic                               change_i,
    input logic               [  MshrIdW-1:0] change_idx_i,
    input thb_dc_mshr_state_e                 change_state_i,
    input thb_dc_way_t                        change_way_i,
    input logic                               change_err_i,
    input logic                               change_refuse_i,
    input logic                               park_i,
    input logic               [  MshrIdW-1:0] park_idx_i,
    input logic                               park_keep_i,
    input logic                               replay_i,
    input logic               [  MshrIdW-1:0] replay_idx_i,

    // Retry of MSHRs without a way
    input  logic               retry_kick_i,
    input  logic               retry_take_i,
    output logic               retry_valid_o,
    output logic [MshrIdW-1:0] retry_idx_o,

    // Fill requests
    output logic          fill_req_valid_o,
    input  logic          fill_req_ready_i,
    output thb_fill_req_t fill_req_o,
    output logic          fill_pending_o
);

  `include "thb_assert.svh"

  thb_dc_mshr_state_e [  NumMshrs-1:0]                 state_q;
  thb_dc_mshr_state_e [  NumMshrs-1:0]                 state_d;
  logic               [  NumMshrs-1:0][ LineAddrW-1:0] line_q;
  thb_dc_way_t        [  NumMshrs-1:0]                 way_q;
  logic               [  NumMshrs-1:0]                 err_q;
  // A request parked here that must not be answered with an error, and an
  // MSHR turned down for want of a write-back slot
  logic               [  NumMshrs-1:0]                 keep_q;
  logic               [  NumMshrs-1:0]                 refused_q;
  logic               [  NumMshrs-1:0][ParkCountW-1:0] count_q;
  logic               [  NumMshrs-1:0]                 retry_q;
  logic               [  NumMshrs-1:0]                 retry_d;
  logic               [MshrCountW-1:0]                 free_count_q;

  logic               [  NumMshrs-1:0]                 match;
  logic               [  NumMshrs-1:0]                 match_replay;
  logic               [  NumMshrs-1:0]                 free;
  logic                                                fill_push;
  logic               [   MshrIdW-1:0]                 fill_push_idx;
  logic                                                fill_push_ready;
  logic               [   MshrIdW-1:0]                 fill_head;
  logic                                                fill_head_valid;
  logic                                                fill_head_ready;
  thb_fill_req_t                                       fill_head_req;
  logic                                                freed;

  // Lookup
  always_comb begin
    lookup_idx_o = '0;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      match[entry] = (state_q[entry] != MshrFree) && (line_q[entry] == lookup_line_i);
      match_replay[entry] = match[entry] && (state_q[entry] == MshrReplay);
      if (match[entry]) begin
        lookup_idx_o = lookup_idx_o | MshrIdW'(entry);
      end
    end
  end

  assign lookup_hit_o    = |match;
  assign lookup_replay_o = |match_replay;

  assign read_state_o = state_q[read_idx_i];
  assign read_way_o   = way_q[read_idx_i];
  assign read_err_o   = err_q[read_idx_i];
  assign read_last_o  = count_q[read_idx_i] == ParkCountW'(1);
  assign read_keep_o  = keep_q[read_idx_i];
  assign read_refused_o = refused_q[read_idx_i];
  assign refused_any_o = (refused_q & ~free) != '0;

  // A block-table request parked without a way, waiting for a write-back slot,
  // and whether every MSHR in use is one of those
  always_comb begin
    keep_waits_o = 1'b0;
    keep_only_o  = 1'b1;
    for (int entry = 0; entry < NumMshrs; entry++) begin
      keep_waits_o = keep_waits_o || (keep_q[entry] && state_q[entry] == MshrNoWay);
      if (!free[entry] && !(keep_q[entry] && state_q[entry] == MshrNoWay)) begin
        keep_only_o = 1'b0;
      end
    end
    keep_only_o = keep_only_o && keep_waits_o;
  end

  assign issue_line_o = line_q[issue_idx_i];

  // First free entry
  always_comb begin
    alloc_idx_o = '0;
    for (int entry = NumMshrs - 1; entry >= 0; entry--) begin
      free[entry] = state_q[entry] == MshrFree;
      if (free[entry]) begin
        alloc_idx_o = MshrIdW'(entry);
      end
    end
  end

  assign free_count_o = free_count_q;
  assign active_o     = !(&free);

  assign freed        = replay_i && (count_q[replay_idx_i] == ParkCountW'(1));

  // Next state
  always_comb begin
    state_d = state_q;
    if (alloc_i) begin
      state_d[alloc_idx_o] = alloc_state_i;
    end
    if (change_i) begin
      state_d[change_idx_i] = change_state_i;
    end
    if (freed) begin
      state_d[replay_idx_i] = MshrFree;
    end
  end

  // Retry flags follow the no-way state
  always_comb begin
    for (int entry = 0; entry < NumMshrs; entry++) begin
      retry_d[entry] = retry_q[entry] || retry_kick_i;
      if (retry_take_i && (retry_idx_o == MshrIdW'(entry))) begin
        retry_d[entry] = retry_kick_i;
      end
      if (state_d[entry] != MshrNoWay) begin
        retry_d[entry] = 1'b0;
      end
    end
  end

  always_comb begin
    retry_idx_o = '0;
    for (int entry = NumMshrs - 1; entry >= 0; entry--) begin
      if (retry_q[entry]) begin
        retry_idx_o = MshrIdW'(entry);
      end
    end
  end

  assign retry_valid_o = |retry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {NumMshrs{MshrFree}};
      retry_q      <= '0;
      count_q      <= '0;
      free_count_q <= MshrCountW'(NumMshrs);
    end else begin
      state_q <= state_d;
      retry_q <= retry_d;

      // Counts step from their own flops, the late commands only select
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (alloc_i && (alloc_idx_o == MshrIdW'(entry))) begin
          count_q[entry] <= ParkCountW'(1);
        end else if (park_i && (park_idx_i == MshrIdW'(entry))) begin
          count_q[entry] <= count_q[entry] + ParkCountW'(1);
        end else if (replay_i && (replay_idx_i == MshrIdW'(entry))) begin
          count_q[entry] <= count_q[entry] - ParkCountW'(1);
        end
      end

      if (alloc_i && !freed) begin
        free_count_q <= free_count_q - MshrCountW'(1);
      end else if (freed && !alloc_i) begin
        free_count_q <= free_count_q + MshrCountW'(1);
      end
    end
  end

  // Payload
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q    <= '0;
      way_q     <= '0;
      err_q     <= '0;
      keep_q    <= '0;
      refused_q <= '0;
    end else begin
      if (alloc_i) begin
        line_q[alloc_idx_o]    <= alloc_line_i;
        way_q[alloc_idx_o]     <= alloc_way_i;
        err_q[alloc_idx_o]     <= 1'b0;
        keep_q[alloc_idx_o]    <= alloc_keep_i;
        refused_q[alloc_idx_o] <= 1'b0;
      end
      if (change_i) begin
        way_q[change_idx_i]     <= change_way_i;
        err_q[change_idx_i]     <= change_err_i;
        refused_q[change_idx_i] <= change_refuse_i;
      end
      if (park_i && park_keep_i) begin
        keep_q[park_idx_i] <= 1'b1;
      end
    end
  end

  // Fill request queue
  always_comb begin
    fill_push     = 1'b0;
    fill_push_idx = alloc_idx_o;
    if (alloc_i && (alloc_state_i == MshrWait)) begin
      fill_push = 1'b1;
    end
    if (change_i && (change_state_i == MshrWait)) begin
      fill_push     = 1'b1;
      fill_push_idx = change_idx_i;
    end
  end

  thb_fifo #(
      .T    (logic [MshrIdW-1:0]),
      .Depth(NumMshrs)
  ) u_fill_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(fill_push),
      .push_ready_o(fill_push_ready),
      .push_i      (fill_push_idx),
      .pop_valid_o (fill_head_valid),
      .pop_ready_i (fill_head_ready),
      .pop_o       (fill_head),
      // verilator lint_off PINCONNECTEMPTY
      // One entry per MSHR, so the queue cannot fill and its level is not needed
      .level_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A fill request waiting for the AXI master's ready holds with the clock off
  assign fill_pending_o = fill_head_valid && fill_head_ready || fill_req_valid_o && fill_req_ready_i;

  assign fill_head_req.mshr = fill_head;
  assign fill_head_req.line = line_q[fill_head];

  // Fill requests leave from flops
  thb_skid #(
      .T(thb_fill_req_t)
  ) u_fill_out (
      .clk_i,
      .rst_ni,
      .in_valid_i (fill_head_valid),
      .in_ready_o (fill_head_ready),
      .in_i       (fill_head_req),
      .out_valid_o(fill_req_valid_o),
      .out_ready_i(fill_req_ready_i),
      .out_o      (fill_req_o)
  );

  // Assertions
  `THB_ASSERT(lookup_onehot, $onehot0(match))
  `THB_ASSERT(fill_queue_never_full, fill_push |-> fill_push_ready)
  `THB_ASSERT(alloc_has_free_entry, alloc_i |-> free[alloc_idx_o])
  `THB_ASSERT(alloc_line_not_owned, alloc_i |-> !lookup_hit_o || (lookup_line_i != alloc_line_i))
  `THB_ASSERT(one_command, $onehot0({alloc_i, change_i, park_i, replay_i}))
  `THB_ASSERT(change_needs_entry, change_i |-> state_q[change_idx_i] != MshrFree)
  `THB_ASSERT(park_needs_entry, park_i |-> state_q[park_idx_i] != MshrFree)
  `THB_ASSERT(replay_needs_replay_state, replay_i |-> state_q[replay_idx_i] == MshrReplay)
  `THB_ASSERT(count_matches_state, free_count_q == MshrCountW'($countones(free)))
  `THB_ASSERT(fill_request_from_waiting_mshr,
              fill_req_valid_o |-> state_q[fill_req_o.mshr] == MshrWait)
  `THB_ASSERT_HANDSHAKE(fill_req_stable, fill_req_valid_o, fill_req_ready_i, fill_req_o)

  for (genvar entry = 0; entry < NumMshrs; entry++) begin : g_entry_checks
    `THB_ASSERT(active_entry_has_requests, (state_q[entry] != MshrFree) |-> (count_q[entry] != '0))
    for (genvar other = entry + 1; other < NumMshrs; other++) begin : g_pair
      `THB_ASSERT(one_mshr_per_line,
                  !((state_q[entry] != MshrFree) && (state_q[other] != MshrFree) &&
                    (line_q[entry] == line_q[other])))
    end
  end

endmodule
