// S0: client arbiter and source select of the descriptor cache
//
// The client grant is a register that stays with a waiting client and moves
// round-robin after each acceptance. Each cycle S0 hands one operation on,
// taking a queued fill first, then a flush step, a retry, a replay and last the
// granted client, which is accepted only when every resource it may need is
// free for it and for the client requests already in S1 and S2. The ready
// comes from flops only, so a barrier is taken like any request and waits in
// the barrier engine for the cache to drain.
module thb_dcache_s0
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic clk_free_i,
    input logic rst_ni,

    // Clients
    input  logic           [NumCacheClients-1:0] req_valid_i,
    output logic           [NumCacheClients-1:0] req_ready_o,
    input  thb_cache_req_t [NumCacheClients-1:0] req_i,

    // Fills from the AXI master
    input logic          fill_rsp_valid_i,
    input thb_fill_rsp_t fill_rsp_i,

    // Internal sources
    input  logic                         flush_valid_i,
    input  thb_dc_set_t                  flush_set_i,
    output logic                         flush_take_o,
    input  logic                         retry_valid_i,
    input  logic         [  MshrIdW-1:0] retry_idx_i,
    output logic                         retry_take_o,
    input  logic                         replay_valid_i,
    input  logic         [  MshrIdW-1:0] replay_mshr_i,
    input  thb_dc_park_t                 replay_i,
    output logic                         replay_take_o,
    output logic         [  MshrIdW-1:0] issue_idx_o,
    input  logic         [LineAddrW-1:0] issue_line_i,

    // Resources and cache state
    input  logic [MshrCountW-1:0] mshr_free_i,
    input  logic [ParkCountW-1:0] park_free_i,
    input  logic [  WbCountW-1:0] wb_free_i,
    output logic                  wb_room_o,
    input  logic                  wb_stall_i,
    input  logic                  blk_lossy_i,
    input  logic                  mshr_refused_i,
    input  logic                  keep_waits_i,
    input  logic                  barrier_idle_i,
    input  logic                  drained_i,
    output logic                  quiescent_o,

    // S2 progress
    input logic         s2_advance_i,
    input thb_dc_kind_e s2_kind_i,

    // Accepted barrier
    output logic                   barrier_accept_o,
    output logic                   barrier_inval_o,
    output logic [    ClientW-1:0] barrier_client_o,
    output logic [CacheReqIdW-1:0] barrier_id_o,

    // S1
    output logic       op_valid_o,
    input  logic       op_ready_i,
    output thb_dc_op_t op_o,

    output logic busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned InflightW = 3;

  logic                                 ready_q;

  // Arbiter
  logic           [NumCacheClients-1:0] grant_q;
  logic           [NumCacheClients-1:0] grant_d;
  logic           [        ClientW-1:0] grant_idx;
  logic           [NumCacheClients-1:0] arb_request;
  logic           [NumCacheClients-1:0] arb_grant;
  logic                                 grant_hold;
  logic                                 grant_blocked;
  logic           [NumCacheClients-1:0] barrier_op;
  logic           [NumCacheClients-1:0] barrier_held_q;
  logic           [NumCacheClients-1:0] accepted;
  logic                                 client_ok;
  logic                                 barrier_ok;
  thb_cache_req_t                       granted;
  logic                                 resources_ok;
  logic                                 tolerant;
  logic                                 quiescent;
  logic                                 accept_client;
  logic                                 accept_barrier;

  // Fill queue
  logic                                 fill_queue_valid;
  logic                                 fill_queue_ready;
  logic                                 fill_queue_push_ready;
  thb_fill_rsp_t                        fill_queue_head;

  // Source select
  logic                                 select_fill;
  logic                                 select_flush;
  logic                                 select_retry;
  logic                                 select_replay;
  logic                                 select_client;
  logic                                 higher_valid;
  logic                                 wb_user;

  logic           [      InflightW-1:0] inflight_client_q;
  logic           [      InflightW-1:0] inflight_wb_q;
  logic           [      InflightW-1:0] client_entering;
  logic           [      InflightW-1:0] wb_user_entering;

  // No request is taken until the first gated clock after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Client arbiter
  // ---------------------------------------------------------------------------
  // The grant is registered so that req_ready_o does not wait on req_valid_i.
  // It stays with a client that keeps asking and moves round-robin to the
  // others after each acceptance, so one busy client still gets every cycle.
  // During a write-back stall the block table, once it waits for a slot, lets
  // the grant go, so that the other clients and barriers are still served
  assign accepted = req_valid_i & req_ready_o;
  assign grant_blocked = wb_stall_i && !tolerant && keep_waits_i && ((grant_q & barrier_op) == '0);
  assign grant_hold = ((grant_q & req_valid_i & ~accepted) != '0) && !grant_blocked;
  assign arb_request = req_valid_i & ~accepted;

  // The grant and the barrier flags run on the free clock, so that moving the
  // grant to a client that starts asking takes no cycle of the gated clock
  thb_rr_arb #(
      .N(NumCacheClients)
  ) u_arbiter (
      .clk_i      (clk_free_i),
      .rst_ni,
      .req_i      (arb_request),
      .grant_o    (arb_grant),
      // verilator lint_off PINCONNECTEMPTY
      // The grant is kept one-hot, so its index is not needed
      .grant_idx_o(),
      // verilator lint_on PINCONNECTEMPTY
      .advance_i  (!grant_hold && (arb_request != '0))
  );

  always_comb begin
    grant_d = grant_q;
    if (!grant_hold) begin
      if (arb_request != '0) begin
        grant_d = arb_grant;
      end else if (accepted != '0) begin
        grant_d = accepted;
      end
    end
  end

  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant_d;
    end
  end

  // One-hot select, so an index past the last client reads nothing
  always_comb begin
    granted   = '0;
    grant_idx = '0;
    for (int client = 0; client < NumCacheClients; client++) begin
      barrier_op[client] = (req_i[client].op == CacheFlushAll) ||
          (req_i[client].op == CacheInvalAll);
      if (grant_q[client]) begin
        granted   = granted | req_i[client];
        grant_idx = grant_idx | ClientW'(client);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  // Room for everything already between S0 and S2 plus this request. During a
  // write-back stall requests go in without a slot and are answered with an
  // error if they need one. The block table is the exception, because it drops
  // an operation whose access fails and its counts would then miss live LUs.
  // Its request that needs a slot parks without a way instead, and from then
  // on the block table waits at the port, so that it ties up one MSHR rather
  // than many. It also waits while an MSHR answers errors, so that none of its
  // requests merges into it. Once the block table has given up waiting and
  // dropped its counts, it takes errors like the others.
  assign tolerant = grant_idx != ClientW'(ClientBlock) || blk_lossy_i;
  assign wb_room_o = wb_free_i > WbCountW'(inflight_wb_q);
  assign resources_ok = (mshr_free_i > MshrCountW'(inflight_client_q)) &&
      (park_free_i > ParkCountW'(inflight_client_q)) &&
      (wb_room_o || (wb_stall_i && (tolerant || !keep_waits_i))) &&
      (tolerant || !mshr_refused_i);

  assign quiescent = drained_i && !fill_queue_valid;
  assign quiescent_o = quiescent;

  assign select_fill = fill_queue_valid;
  assign select_flush = !select_fill && flush_valid_i;
  assign select_retry = !select_fill && !select_flush && retry_valid_i && (wb_room_o || wb_stall_i);
  assign select_replay = !select_fill && !select_flush && !select_retry && replay_valid_i;
  assign higher_valid = select_fill || select_flush || select_retry || select_replay;

  assign client_ok = ready_q && resources_ok && barrier_idle_i && !higher_valid && op_ready_i;
  assign barrier_ok = ready_q && barrier_idle_i;

  // A request that has waited a cycle is known to be a barrier from a flop.
  // Anything else is offered the client condition, and a barrier taken that
  // way needs none of its resources.
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_held_q <= '0;
    end else begin
      barrier_held_q <= req_valid_i & barrier_op & ~accepted;
    end
  end

  assign req_ready_o = grant_q & ({NumCacheClients{client_ok}} |
                                  (barrier_held_q & {NumCacheClients{barrier_ok}}));

  assign accept_client = (accepted & ~barrier_op) != '0;
  assign accept_barrier = (accepted & barrier_op) != '0;
  assign select_client = accept_client;

  assign barrier_accept_o = accept_barrier;
  assign barrier_inval_o = granted.op == CacheInvalAll;
  assign barrier_client_o = grant_idx;
  assign barrier_id_o = granted.id;

  // ---------------------------------------------------------------------------
  // Source select
  // ---------------------------------------------------------------------------
  assign issue_idx_o = select_fill ? fill_queue_head.mshr : retry_idx_i;

  always_comb begin
    op_o          = '0;
    op_o.req.line = issue_line_i;
    if (select_fill) begin
      op_o.kind     = KindFill;
      op_o.mshr     = fill_queue_head.mshr;
      op_o.fill_err = fill_queue_head.err;
      op_o.req.data = fill_queue_head.data;
    end else if (select_flush) begin
      op_o.kind     = KindFlush;
      op_o.req.line = LineAddrW'(flush_set_i);
    end else if (select_retry) begin
      op_o.kind = KindRetry;
      op_o.mshr = retry_idx_i;
    end else if (select_replay) begin
      op_o.kind   = KindReplay;
      op_o.mshr   = replay_mshr_i;
      op_o.client = replay_i.client;
      op_o.req    = replay_i.req;
    end else begin
      op_o.kind   = KindClient;
      op_o.client = grant_idx;
      op_o.req    = granted;
    end
  end

  assign op_valid_o       = higher_valid || select_client;
  assign fill_queue_ready = select_fill && op_ready_i;
  assign flush_take_o     = select_flush && op_ready_i;
  assign retry_take_o     = select_retry && op_ready_i;
  assign replay_take_o    = select_replay && op_ready_i;

  assign wb_user          = (select_flush || select_retry || select_client) && op_ready_i;

  // Fills arrive at most every other cycle and wait behind at most two
  // operations that can each stall S2 for three cycles, so five entries are
  // used at most. Seven keep the queue within the flop limit.
  thb_fifo #(
      .T    (thb_fill_rsp_t),
      .Depth(FillQueueDepth)
  ) u_fill_queue (
      .clk_i,
      .rst_ni,
      .push_valid_i(fill_rsp_valid_i),
      .push_ready_o(fill_queue_push_ready),
      .push_i      (fill_rsp_i),
      .pop_valid_o (fill_queue_valid),
      .pop_ready_i (fill_queue_ready),
      .pop_o       (fill_queue_head),
      // verilator lint_off PINCONNECTEMPTY
      // Fills are taken by priority, so the level is not needed
      .level_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Requests between S0 and the end of S2 that may need a resource
  // ---------------------------------------------------------------------------
  assign client_entering  = inflight_client_q + InflightW'(select_client && op_ready_i);
  assign wb_user_entering = inflight_wb_q + InflightW'(wb_user);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_client_q <= '0;
      inflight_wb_q     <= '0;
    end else begin
      // The late S2 advance only selects between two precomputed counts
      inflight_client_q <= (s2_advance_i && (s2_kind_i == KindClient)) ?
          client_entering - InflightW'(1) : client_entering;
      inflight_wb_q <= (s2_advance_i && (s2_kind_i inside {KindClient, KindRetry, KindFlush})) ?
          wb_user_entering - InflightW'(1) : wb_user_entering;
    end
  end

  // An accepted request also needs the clock, which the caller adds from the
  // ports last
  assign busy_o = !ready_q || higher_valid || fill_queue_valid;

  // Assertions
  `THB_ASSERT(fill_queue_never_full, fill_rsp_valid_i |-> fill_queue_push_ready)
  `THB_ASSERT(no_ready_in_first_cycle, !ready_q |-> req_ready_o == '0)
  `THB_ASSERT(inflight_bounded, inflight_wb_q <= InflightW'(3))
  `THB_ASSERT(held_barrier_granted_only_when_requested,
              ((barrier_held_q & grant_q) != '0) |-> ((req_valid_i & barrier_op & grant_q) != '0))
  `THB_ASSERT(grant_onehot, $onehot0(grant_q))

endmodule
