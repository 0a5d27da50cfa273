// Background lookup port shared by GC and scrub
//
// GC owns IDs 0 to 7 and scrub IDs 8 to 15. Requests are granted round robin
// and the grant is held while the front end stalls a request, so the payload
// it sees stays stable. Responses go back by ID bit 3.
module thb_bg_arb
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // GC side
    input  logic            gc_req_valid_i,
    output logic            gc_req_ready_o,
    input  thb_bg_req_t     gc_req_i,
    output logic            gc_rsp_valid_o,
    input  logic            gc_rsp_ready_i,

    // Scrub side
    input  logic            scrub_req_valid_i,
    output logic            scrub_req_ready_o,
    input  thb_bg_req_t     scrub_req_i,
    output logic            scrub_rsp_valid_o,
    input  logic            scrub_rsp_ready_i,

    // Front end
    output logic            req_valid_o,
    input  logic            req_ready_i,
    output thb_bg_req_t     req_o,
    input  logic            rsp_valid_i,
    output logic            rsp_ready_o,
    // Only the ID is read here
    // verilator lint_off UNUSEDSIGNAL
    input  thb_lookup_rsp_t rsp_i
    // verilator lint_on UNUSEDSIGNAL
);

  `include "thb_assert.svh"

  localparam int unsigned NumRequesters = 2;
  localparam int unsigned ReqGc = 0;
  localparam int unsigned ReqScrub = 1;
  localparam int unsigned ScrubIdBit = 3;

  logic [NumRequesters-1:0] request;
  logic [NumRequesters-1:0] arb_grant;
  logic [NumRequesters-1:0] grant;
  logic [NumRequesters-1:0] locked_grant_q;
  logic                     locked_q;
  logic                     transfer;
  logic                     rsp_to_scrub;

  assign request = {scrub_req_valid_i, gc_req_valid_i};

  thb_rr_arb #(
      .N(NumRequesters)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (request),
      .grant_o    (arb_grant),
      .grant_idx_o(),
      .advance_i  (transfer)
  );

  assign grant       = locked_q ? locked_grant_q : arb_grant;
  assign req_valid_o = |(grant & request);
  assign req_o       = grant[ReqScrub] ? scrub_req_i : gc_req_i;
  assign transfer    = req_valid_o && req_ready_i;

  assign gc_req_ready_o    = grant[ReqGc] && req_ready_i;
  assign scrub_req_ready_o = grant[ReqScrub] && req_ready_i;

  // Hold the grant across a stall
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q       <= 1'b0;
      locked_grant_q <= '0;
    end else begin
      locked_q       <= req_valid_o && !req_ready_i;
      locked_grant_q <= grant;
    end
  end

  // Responses by ID
  assign rsp_to_scrub      = rsp_i.id[ScrubIdBit];
  assign gc_rsp_valid_o    = rsp_valid_i && !rsp_to_scrub;
  assign scrub_rsp_valid_o = rsp_valid_i && rsp_to_scrub;
  assign rsp_ready_o       = rsp_to_scrub ? scrub_rsp_ready_i : gc_rsp_ready_i;

  `THB_ASSERT(grant_onehot, $onehot0(grant))
  `THB_ASSERT(gc_ids_low, gc_req_valid_i |-> !gc_req_i.id[ScrubIdBit])
  `THB_ASSERT(scrub_ids_high, scrub_req_valid_i |-> scrub_req_i.id[ScrubIdBit])
  `THB_ASSERT_HANDSHAKE(req_held, req_valid_o, req_ready_i, req_o)

endmodule
