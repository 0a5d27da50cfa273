// Heap allocator cache port
//
// Requests of the sequencer pass through two registers: the first holds the
// request as issued, the second the line request with its address added in,
// which stays on the cache port until accepted. Responses are only counted
// here; the sequencer reads their data by ID.
module thb_heap_port
  import thb_pkg::*;
  import thb_heap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [LineAddrW-1:0] heap_base_i,
    input logic [LineAddrW-1:0] meta_base_i,

    input  logic                      req_valid_i,
    output logic                      req_ready_o,
    input  thb_heap_req_t             req_i,
    input  logic          [LineW-1:0] state_line_i,

    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,

    output logic idle_o,
    output logic busy_o
);

  `include "thb_assert.svh"

  // Requests issued and not yet answered, the two registers included
  localparam int unsigned InFlightW = 4;
  localparam logic [InFlightW-1:0] MaxInFlight = '1;

  logic                           issue_valid_q;
  thb_heap_req_t                  issue_q;
  logic                           line_valid_q;
  thb_cache_req_t                 line_q;
  thb_cache_req_t                 line_d;
  logic           [InFlightW-1:0] in_flight_q;
  logic           [InFlightW-1:0] in_flight_d;

  logic                           take;
  logic                           move;
  logic                           sent;
  logic           [LineAddrW-1:0] base;
  logic           [LineAddrW-1:0] line;

  assign sent        = line_valid_q && cache_req_ready_i;
  assign move        = issue_valid_q && (!line_valid_q || cache_req_ready_i);
  assign req_ready_o = (!issue_valid_q || move) && (in_flight_q != MaxInFlight);
  assign take        = req_valid_i && req_ready_o;

  // Line request
  assign base        = issue_q.meta ? meta_base_i : heap_base_i;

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
    if (take && !cache_rsp_valid_i) begin
      in_flight_d = in_flight_q + 1'b1;
    end else if (cache_rsp_valid_i && !take) begin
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
      if (take) begin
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
    end
    if (move) begin
      line_q <= line_d;
    end
  end

  assign cache_req_valid_o = line_valid_q;
  assign cache_req_o       = line_q;
  assign idle_o            = (in_flight_q == '0);
  assign busy_o            = issue_valid_q || line_valid_q;

  // Assertions
  `THB_ASSERT_HANDSHAKE(CacheRequestHeld, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT(NoResponseUnasked, cache_rsp_valid_i |-> in_flight_q != '0)
  `THB_ASSERT(RegistersCounted, (32'(issue_valid_q) + 32'(line_valid_q)) <= 32'(in_flight_q))
  `THB_ASSERT_KNOWN(CacheReadyKnown, cache_req_ready_i)
  `THB_ASSERT_KNOWN(CacheResponseKnown, cache_rsp_valid_i)

endmodule
