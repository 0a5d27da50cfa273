// Unlock and response output
//
// A context whose reads have all returned sends its unlock first, and its
// response only once the unlock has been taken, so the front end never sees a
// response ahead of its lock release. Both outputs are registers that hold
// until taken, each fed by its own round-robin arbiter.
module thb_lookup_reply
  import thb_pkg::*;
  import thb_lookup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input thb_lookup_ctx_t [NumCtx-1:0] ctx_i,

    output logic            unlock_load_o,
    output logic [CtxW-1:0] unlock_load_ctx_o,
    output logic            unlock_ack_o,
    output logic [CtxW-1:0] unlock_ack_ctx_o,
    output logic            rsp_load_o,
    output logic [CtxW-1:0] rsp_load_ctx_o,

    output logic        unlock_valid_o,
    input  logic        unlock_ready_i,
    output thb_unlock_t unlock_o,

    output logic            rsp_valid_o,
    input  logic            rsp_ready_i,
    output thb_lookup_rsp_t rsp_o,

    output logic busy_o
);

  `include "thb_assert.svh"

  // Eligible contexts
  logic [NumCtx-1:0] unlock_req;
  logic [NumCtx-1:0] rsp_req;

  for (genvar c = 0; c < NumCtx; c++) begin : g_req
    logic reads_done;
    assign reads_done = (ctx_i[c].state == CtxReply) ||
        ((ctx_i[c].phase == PhMapB) &&
         ((ctx_i[c].state == CtxStepReq) || (ctx_i[c].state == CtxStep)));
    assign unlock_req[c] = reads_done && !ctx_i[c].unlock_sent;
    assign rsp_req[c] = (ctx_i[c].state == CtxReply) && ctx_i[c].unlock_done;
  end

  // Unlock
  logic        [NumCtx-1:0] unlock_grant;
  logic        [  CtxW-1:0] unlock_idx;
  logic                     unlock_valid_q;
  logic        [  CtxW-1:0] unlock_ctx_q;
  thb_unlock_t              unlock_q;
  logic                     unlock_free;

  assign unlock_free = !unlock_valid_q || unlock_ready_i;
  assign unlock_load_o = unlock_free && (unlock_req != '0);
  assign unlock_load_ctx_o = unlock_idx;
  assign unlock_ack_o = unlock_valid_q && unlock_ready_i;
  assign unlock_ack_ctx_o = unlock_ctx_q;

  thb_rr_arb #(
      .N(NumCtx)
  ) u_unlock_arb (
      .clk_i,
      .rst_ni,
      .req_i      (unlock_req),
      .grant_o    (unlock_grant),
      .grant_idx_o(unlock_idx),
      .advance_i  (unlock_load_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlock_valid_q <= 1'b0;
      unlock_ctx_q   <= '0;
      unlock_q       <= '0;
    end else if (unlock_free) begin
      unlock_valid_q <= unlock_load_o;
      if (unlock_load_o) begin
        unlock_ctx_q <= unlock_idx;
        unlock_q.cls <= ctx_i[unlock_idx].cls;
        unlock_q.id  <= ctx_i[unlock_idx].id;
      end
    end
  end

  assign unlock_valid_o = unlock_valid_q;
  assign unlock_o       = unlock_q;

  // Response
  logic            [NumCtx-1:0] rsp_grant;
  logic            [  CtxW-1:0] rsp_idx;
  logic                         rsp_valid_q;
  thb_lookup_rsp_t              rsp_q;
  logic                         rsp_free;

  assign rsp_free       = !rsp_valid_q || rsp_ready_i;
  assign rsp_load_o     = rsp_free && (rsp_req != '0);
  assign rsp_load_ctx_o = rsp_idx;

  thb_rr_arb #(
      .N(NumCtx)
  ) u_rsp_arb (
      .clk_i,
      .rst_ni,
      .req_i      (rsp_req),
      .grant_o    (rsp_grant),
      .grant_idx_o(rsp_idx),
      .advance_i  (rsp_load_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else if (rsp_free) begin
      rsp_valid_q <= rsp_load_o;
      if (rsp_load_o) begin
        rsp_q.cls    <= ctx_i[rsp_idx].cls;
        rsp_q.id     <= ctx_i[rsp_idx].id;
        rsp_q.status <= ctx_i[rsp_idx].status;
        rsp_q.slot   <= ctx_i[rsp_idx].slot;
        rsp_q.pua    <= ctx_i[rsp_idx].pua;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  assign busy_o      = (unlock_req != '0) || (rsp_req != '0) || unlock_valid_q || rsp_valid_q;

  // Assertions
  `THB_ASSERT_HANDSHAKE(unlock_stable, unlock_valid_o, unlock_ready_i, unlock_o)
  `THB_ASSERT_HANDSHAKE(rsp_stable, rsp_valid_o, rsp_ready_i, rsp_o)
  `THB_ASSERT(unlock_ack_pending,
              unlock_ack_o |-> ctx_i[unlock_ctx_q].unlock_sent && !ctx_i[unlock_ctx_q].unlock_done)
  `THB_ASSERT(rsp_after_unlock, rsp_load_o |-> ctx_i[rsp_idx].unlock_done)
  `THB_ASSERT(unlock_grant_matches, unlock_load_o |-> unlock_grant[unlock_idx])
  `THB_ASSERT(rsp_grant_matches, rsp_load_o |-> rsp_grant[rsp_idx])
  `THB_ASSERT(rsp_status_known,
              rsp_valid_o |-> rsp_o.status inside {RspOk, RspUnmapped, RspErrDesc, RspErrMem})

endmodule
