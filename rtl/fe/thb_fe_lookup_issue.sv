// Granted lookups waiting for the lookup engine, sent round-robin over ids
module thb_fe_lookup_issue
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         granted_valid_i,
    input thb_lookup_class_e            granted_cls_i,
    input logic              [TagW-1:0] granted_id_i,

    input logic [ NumTags-1:0][LpnW-1:0] host_lpn_i,
    input logic [NumBgIds-1:0][LpnW-1:0] bg_lpn_i,

    output logic            lookup_req_valid_o,
    input  logic            lookup_req_ready_i,
    output thb_lookup_req_t lookup_req_o,

    output logic busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned NumIds = NumTags + NumBgIds;
  localparam int unsigned IdxW = $clog2(NumIds);
  localparam int unsigned BgIdW = $clog2(NumBgIds);

  logic            [NumIds-1:0] pending_q;
  logic            [NumIds-1:0] pending_d;
  logic            [NumIds-1:0] pick;
  logic            [  IdxW-1:0] pick_idx;
  logic                         pick_bg;
  logic            [  IdxW-1:0] granted_idx;
  logic                         load;
  logic                         out_valid_q;
  thb_lookup_req_t              out_q;

  assign granted_idx = (granted_cls_i == LookupBg) ?
                       IdxW'(NumTags) + IdxW'(granted_id_i[BgIdW-1:0]) : IdxW'(granted_id_i);

  thb_rr_arb #(
      .N(NumIds)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (pending_q),
      .grant_o    (pick),
      .grant_idx_o(pick_idx),
      .advance_i  (load)
  );

  assign load    = (pending_q != '0) && (!out_valid_q || lookup_req_ready_i);
  assign pick_bg = (pick_idx >= IdxW'(NumTags));

  always_comb begin
    pending_d = pending_q;
    if (load) begin
      pending_d = pending_d & ~pick;
    end
    if (granted_valid_i) begin
      pending_d[granted_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= '0;
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      pending_q <= pending_d;
      if (load) begin
        out_valid_q <= 1'b1;
        out_q.cls   <= pick_bg ? LookupBg : LookupHost;
        out_q.id    <= TagW'(pick_idx);
        out_q.lpn   <= pick_bg ? bg_lpn_i[pick_idx[BgIdW-1:0]] : host_lpn_i[pick_idx[TagW-1:0]];
      end else if (lookup_req_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign lookup_req_valid_o = out_valid_q;
  assign lookup_req_o       = out_q;
  assign busy_o             = out_valid_q || (pending_q != '0);

  // Assertions
  `THB_ASSERT_HANDSHAKE(lookup_req_stable, lookup_req_valid_o, lookup_req_ready_i, lookup_req_o)
  `THB_ASSERT_KNOWN(lookup_req_valid_known, lookup_req_valid_o)
  `THB_ASSERT(grant_once, granted_valid_i |-> !pending_q[granted_idx])
  `THB_ASSERT(
      grant_not_in_flight,
      granted_valid_i && out_valid_q |-> !((out_q.cls == granted_cls_i) && (out_q.id == granted_id_i)))

endmodule
