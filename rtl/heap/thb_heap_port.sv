// Heap allocator cache port
//
// Requests of the sequencer pass through two registers: the first holds the
// request as issued, the second the line request with its address added in,
// which stays on the cache port until accepted. Every write is also kept in a
// log until all requests have been answered. If one write failed, the port
// takes nothing new and sends the whole log again in order once the rest is
// answered, up to WriteRetryLimit times, and only then tells the sequencer
// to give its lists up.
module thb_heap_port
  import thb_pkg::*;
  import thb_heap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [LineAddrW-1:0] heap_base_i,
    input logic [LineAddrW-1:0] meta_base_i,

    input logic clear_i,
    input logic hold_i,

    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  thb_heap_req_t             req_i,
    input  logic          [LineW-1:0] state_line_i,

    output logic                             cache_req_valid_o,
    input  logic                             cache_req_ready_i,
    output thb_cache_req_t                   cache_req_o,
    input  logic                             cache_rsp_valid_i,
    input  logic           [CacheReqIdW-1:0] cache_rsp_id_i,
    input  logic                             cache_rsp_ok_i,

    output logic                    idle_o,
    output logic                    settled_o,
    output logic [PendingLines-1:0] pending_o,
    output logic                    give_up_o,
    output logic                    busy_o
);

  `include "thb_assert.svh"

  // Requests issued and not yet answered, the two registers included
  localparam int unsigned InFlightW = 4;
  localparam logic [InFlightW-1:0] MaxInFlight = '1;

  logic                                issue_valid_q;
  thb_heap_req_t                       issue_q;
  logic                                line_valid_q;
  thb_cache_req_t                      line_q;
  thb_cache_req_t                      line_d;
  logic            [    InFlightW-1:0] in_flight_q;
  logic            [    InFlightW-1:0] in_flight_d;

  logic                                take;
  logic                                move;
  logic                                sent;
  logic                                open;
  logic            [    LineAddrW-1:0] base;
  logic            [    LineAddrW-1:0] line;

  // Write log
  thb_heap_write_t [WriteLogDepth-1:0] log_q;
  logic            [    WriteLogW-1:0] log_count_q;
  logic            [    WriteLogW-1:0] log_count_d;
  logic            [    WriteLogW-1:0] log_slot;
  logic            [    WriteLogW-1:0] replay_slot_q;
  logic            [  WriteRetryW-1:0] rounds_q;
  logic            [  WriteRetryW-1:0] rounds_d;
  logic                                failed_q;
  logic                                failed_d;
  logic                                replay_q;
  logic                                replay_d;
  logic                                replay_take;
  logic                                log_write;
  logic                                drained;
  logic                                log_clear;
  logic                                round_start;
  logic                                give_up;
  logic            [ PendingLines-1:0] pending_q;
  logic            [ PendingLines-1:0] pending_d;
  thb_heap_write_t                     replay_entry;
  thb_heap_req_t                       replay_req;

  assign sent = line_valid_q && cache_req_ready_i;
  assign move = issue_valid_q && (!line_valid_q || cache_req_ready_i);
  assign open = (!issue_valid_q || move) && (in_flight_q != MaxInFlight);
  assign req_ready_o = open && !failed_q && !replay_q && (log_count_q != WriteLogW'(WriteLogDepth));
  assign take = req_valid_i && req_ready_o;
  assign replay_take = replay_q && open && !hold_i;

  // Once everything is answered the log is settled: dropped if every write
  // went through, sent again if one failed, or given up after the last round
  assign drained = in_flight_q == '0;
  assign log_clear = drained && !failed_q && !replay_q;
  assign round_start = drained && failed_q && !replay_q && !hold_i &&
      (rounds_q != WriteRetryW'(WriteRetryLimit));
  assign give_up = drained && failed_q && !replay_q && (rounds_q == WriteRetryW'(WriteRetryLimit));
  assign log_write = take && (req_i.kind != HeapReqRead);
  assign log_slot = log_clear ? '0 : log_count_q;

  assign replay_entry = log_q[replay_slot_q[WriteSlotW-1:0]];

  always_comb begin
    replay_req       = '0;
    replay_req.kind  = replay_entry.kind;
    replay_req.meta  = replay_entry.meta;
    replay_req.index = replay_entry.index;
    replay_req.lane  = replay_entry.lane;
    replay_req.value = replay_entry.value;
    replay_req.id    = IdWrite;
  end

  always_comb begin
    log_count_d = log_count_q;
    rounds_d    = rounds_q;
    failed_d    = failed_q;
    replay_d    = replay_q;
    pending_d   = pending_q;

    if (log_clear) begin
      log_count_d = '0;
      rounds_d    = '0;
      pending_d   = '0;
    end
    if (log_write) begin
      log_count_d = log_slot + 1'b1;
      pending_d[req_i.index[PendingW-1:0]] = 1'b1;
    end

    if (round_start) begin
      failed_d = 1'b0;
      replay_d = 1'b1;
      rounds_d = rounds_q + 1'b1;
    end
    if (replay_take && (replay_slot_q + 1'b1 == log_count_q)) begin
      replay_d = 1'b0;
    end
    if (give_up) begin
      failed_d    = 1'b0;
      log_count_d = '0;
      rounds_d    = '0;
      pending_d   = '0;
    end
    if (cache_rsp_valid_i && (cache_rsp_id_i == IdWrite) && !cache_rsp_ok_i) begin
      failed_d = 1'b1;
    end

    if (clear_i) begin
      log_count_d = '0;
      rounds_d    = '0;
      failed_d    = 1'b0;
      replay_d    = 1'b0;
      pending_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_count_q   <= '0;
      rounds_q      <= '0;
      failed_q      <= 1'b0;
      replay_q      <= 1'b0;
      replay_slot_q <= '0;
      pending_q     <= '0;
    end else begin
      pending_q   <= pending_d;
      log_count_q <= log_count_d;
      rounds_q    <= rounds_d;
      failed_q    <= failed_d;
      replay_q    <= replay_d;
      if (round_start) begin
        replay_slot_q <= '0;
      end else if (replay_take) begin
        replay_slot_q <= replay_slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_write) begin
      log_q[log_slot[WriteSlotW-1:0]] <= '{
          kind: req_i.kind,
          meta: req_i.meta,
          index: req_i.index,
          lane: req_i.lane,
          value: req_i.value
      };
    end
  end

  // Line request
  assign base = issue_q.meta ? meta_base_i : heap_base_i;

  // Carry-select add of the line within its region in three sections, because
  // a 34-bit ripple after the region select does not fit the cycle
  localparam int unsigned LowW = 12;
  localparam int unsigned MidW = 11;
  localparam int unsigned HighW = LineAddrW - LowW - MidW;
  localparam int unsigned MidLsb = LowW;
  localparam int unsigned HighLsb = LowW + MidW;

  logic [LineAddrW-1:0] index;
  logic [       LowW:0] low_sum;
  logic [       MidW:0] mid_sum;
  logic [       MidW:0] mid_carry_sum;
  logic [    HighW-1:0] high_sum;
  logic [    HighW-1:0] high_carry_sum;
  logic                 mid_carry;

  assign index = LineAddrW'(issue_q.index);
  assign low_sum = {1'b0, base[LowW-1:0]} + {1'b0, index[LowW-1:0]};
  assign mid_sum = {1'b0, base[HighLsb-1:MidLsb]} + {1'b0, index[HighLsb-1:MidLsb]};
  assign mid_carry_sum = {1'b0, base[HighLsb-1:MidLsb]} + {1'b0, index[HighLsb-1:MidLsb]} + 1'b1;
  assign high_sum = base[LineAddrW-1:HighLsb] + index[LineAddrW-1:HighLsb];
  assign high_carry_sum = base[LineAddrW-1:HighLsb] + index[LineAddrW-1:HighLsb] + 1'b1;
  assign mid_carry = low_sum[LowW] ? mid_carry_sum[MidW] : mid_sum[MidW];
  assign line = {
    mid_carry ? high_carry_sum : high_sum,
    low_sum[LowW] ? mid_carry_sum[MidW-1:0] : mid_sum[MidW-1:0],
    low_sum[LowW-1:0]
  };

  always_comb begin
    line_d      = '0;
    line_d.id   = issue_q.id;
    line_d.line = line;
    unique case (issue_q.kind)
      HeapReqWord: begin
        line_d.op      = CacheWriteMask;
        line_d.byte_en = LineBytes'(64'hF) << {issue_q.lane[LineWordW-1:0], 2'b00};
        line_d.data    = {LineWords{issue_q.value}};
      end
      HeapReqByte: begin
        line_d.op      = CacheWriteMask;
        line_d.byte_en = LineBytes'(1) << issue_q.lane;
        line_d.data    = {LineBytes{issue_q.value[7:0]}};
      end
      HeapReqZero: begin
        line_d.op = CacheWriteFull;
      end
      HeapReqState: begin
        line_d.op   = CacheWriteFull;
        line_d.data = state_line_i;
      end
      default: begin
        line_d.op = CacheRead;
      end
    endcase
  end

  always_comb begin
    in_flight_d = in_flight_q;
    if ((take || replay_take) && !cache_rsp_valid_i) begin
      in_flight_d = in_flight_q + 1'b1;
    end else if (cache_rsp_valid_i && !(take || replay_take)) begin
      in_flight_d = in_flight_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      line_valid_q  <= 1'b0;
      in_flight_q   <= '0;
    end else begin
      in_flight_q <= in_flight_d;
      if (take || replay_take) begin
        issue_valid_q <= 1'b1;
      end else if (move) begin
        issue_valid_q <= 1'b0;
      end
      if (move) begin
        line_valid_q <= 1'b1;
      end else if (sent) begin
        line_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      issue_q <= req_i;
    end else if (replay_take) begin
      issue_q <= replay_req;
    end
    if (move) begin
      line_q <= line_d;
    end
  end

  assign cache_req_valid_o = line_valid_q;
  assign cache_req_o       = line_q;
  assign idle_o            = drained;
  assign give_up_o = give_up;

  // A read must not pass a write of its line that may still fail, because
  // the replay would then land after it
  assign pending_o         = pending_q;
  assign settled_o         = (log_count_q == '0) && !failed_q && !replay_q;

  // The log is settled in the cycle after the last response, so that cycle
  // needs the clock
  assign busy_o            = issue_valid_q || line_valid_q || replay_q ||
      (drained && (failed_q || (log_count_q != '0)));

  // Assertions
  `THB_ASSERT_HANDSHAKE(CacheRequestHeld, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT(NoResponseUnasked, cache_rsp_valid_i |-> in_flight_q != '0)
  `THB_ASSERT(RegistersCounted, (32'(issue_valid_q) + 32'(line_valid_q)) <= 32'(in_flight_q))
  `THB_ASSERT_KNOWN(CacheReadyKnown, cache_req_ready_i)
  `THB_ASSERT_KNOWN(CacheResponseKnown, cache_rsp_valid_i)
  `THB_ASSERT(LogBounded, log_count_q <= WriteLogW'(WriteLogDepth))
  `THB_ASSERT(ReplayInLog, replay_q |-> replay_slot_q < log_count_q)
  `THB_ASSERT(NoTakeWhileReplay, replay_q |-> !take)
  `THB_ASSERT(FailedWriteLogged, failed_q |-> log_count_q != '0)
  `THB_ASSERT(RoundsBounded, rounds_q <= WriteRetryW'(WriteRetryLimit))

endmodule
