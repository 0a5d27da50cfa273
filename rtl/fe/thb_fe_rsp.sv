// Response merge: host lookup results, front-end errors and write responses
// share xlt_rsp round-robin; background results go to bg_rsp
module thb_fe_rsp
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup engine results
    input  logic                           lookup_rsp_valid_i,
    output logic                           lookup_rsp_ready_o,
    input  thb_lookup_rsp_t                lookup_rsp_i,
    input  logic            [ NumTags-1:0] host_unlocked_i,
    input  logic            [NumBgIds-1:0] bg_locked_i,

    // Front-end errors and write responses
    input  logic         err_valid_i,
    output logic         err_ready_o,
    input  thb_xlt_rsp_t err_i,
    input  logic         wr_valid_i,
    output logic         wr_ready_o,
    input  thb_xlt_rsp_t wr_i,

    output logic         xlt_rsp_valid_o,
    input  logic         xlt_rsp_ready_i,
    output thb_xlt_rsp_t xlt_rsp_o,

    output logic            bg_rsp_valid_o,
    input  logic            bg_rsp_ready_i,
    output thb_lookup_rsp_t bg_rsp_o,

    // Tag progress and events
    output logic            rsp_push_valid_o,
    output logic [TagW-1:0] rsp_push_tag_o,
    output logic            rsp_sent_valid_o,
    output logic [TagW-1:0] rsp_sent_tag_o,
    output logic            lookup_done_o,
    output logic            fe_err_rsp_o,
    output logic            busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned SrcLookup = 0;
  localparam int unsigned SrcErr = 1;
  localparam int unsigned SrcWrite = 2;
  localparam int unsigned NumSrc = 3;
  localparam int unsigned BgIdW = $clog2(NumBgIds);

  typedef struct packed {
    logic         from_lookup;
    logic         from_fe;
    thb_xlt_rsp_t rsp;
  } out_rsp_t;

  logic         [        NumSrc-1:0] src_req;
  logic         [        NumSrc-1:0] src_grant;
  logic         [$clog2(NumSrc)-1:0] src_grant_idx;
  logic                              host_rsp;
  logic                              bg_rsp;
  logic                              push;
  logic                              out_in_ready;
  logic                              out_valid;
  logic                              bg_in_ready;
  logic                              sent;
  out_rsp_t                          push_rsp;
  out_rsp_t                          out_rsp;
  thb_xlt_rsp_t                      lookup_as_xlt;
  thb_xlt_rsp_t                      wr_clean;

  // Host results wait for their unlock, background ones for theirs
  assign host_rsp = lookup_rsp_valid_i && (lookup_rsp_i.cls == LookupHost) &&
                    host_unlocked_i[lookup_rsp_i.id];
  assign bg_rsp   = lookup_rsp_valid_i && (lookup_rsp_i.cls == LookupBg) &&
                    !bg_locked_i[lookup_rsp_i.id[BgIdW-1:0]];

  assign src_req[SrcLookup] = host_rsp;
  assign src_req[SrcErr] = err_valid_i;
  assign src_req[SrcWrite] = wr_valid_i;

  thb_rr_arb #(
      .N(NumSrc)
  ) u_arb (
      .clk_i,
      .rst_ni,
      .req_i      (src_req),
      .grant_o    (src_grant),
      .grant_idx_o(src_grant_idx),
      .advance_i  (push)
  );

  assign push = (src_req != '0) && out_in_ready;

  assign lookup_rsp_ready_o = (host_rsp && src_grant[SrcLookup] && out_in_ready) ||
                              (bg_rsp && bg_in_ready);
  assign err_ready_o = src_grant[SrcErr] && out_in_ready;
  assign wr_ready_o = src_grant[SrcWrite] && out_in_ready;

  // Slot and PUA only go out with RspOk
  always_comb begin
    lookup_as_xlt        = '0;
    lookup_as_xlt.tag    = lookup_rsp_i.id;
    lookup_as_xlt.status = lookup_rsp_i.status;
    if (lookup_rsp_i.status == RspOk) begin
      lookup_as_xlt.slot = lookup_rsp_i.slot;
      lookup_as_xlt.pua  = lookup_rsp_i.pua;
    end
    wr_clean = wr_i;
    if (wr_i.status != RspOk) begin
      wr_clean.slot = '0;
      wr_clean.pua  = '0;
    end
  end

  always_comb begin
    push_rsp = '0;
    case (src_grant_idx)
      2'(SrcLookup): begin
        push_rsp.from_lookup = 1'b1;
        push_rsp.rsp         = lookup_as_xlt;
      end
      2'(SrcErr): begin
        push_rsp.from_fe = 1'b1;
        push_rsp.rsp     = err_i;
      end
      default: begin
        push_rsp.rsp = wr_clean;
      end
    endcase
  end

  thb_skid #(
      .T(out_rsp_t)
  ) u_out (
      .clk_i,
      .rst_ni,
      .in_valid_i (push),
      .in_ready_o (out_in_ready),
      .in_i       (push_rsp),
      .out_valid_o(out_valid),
      .out_ready_i(xlt_rsp_ready_i),
      .out_o      (out_rsp)
  );

  thb_skid #(
      .T(thb_lookup_rsp_t)
  ) u_bg_out (
      .clk_i,
      .rst_ni,
      .in_valid_i (bg_rsp),
      .in_ready_o (bg_in_ready),
      .in_i       (lookup_rsp_i),
      .out_valid_o(bg_rsp_valid_o),
      .out_ready_i(bg_rsp_ready_i),
      .out_o      (bg_rsp_o)
  );

  assign xlt_rsp_valid_o  = out_valid;
  assign xlt_rsp_o        = out_rsp.rsp;
  assign sent             = out_valid && xlt_rsp_ready_i;

  // A tag error belongs to a request that never took the tag
  assign rsp_push_valid_o = host_rsp && src_grant[SrcLookup] && out_in_ready;
  assign rsp_push_tag_o   = lookup_rsp_i.id;
  assign rsp_sent_valid_o = sent && !(out_rsp.from_fe && (out_rsp.rsp.status == RspErrTag));
  assign rsp_sent_tag_o   = out_rsp.rsp.tag;
  assign lookup_done_o    = sent && out_rsp.from_lookup;
  assign fe_err_rsp_o     = sent && out_rsp.from_fe;
  assign busy_o           = out_valid || bg_rsp_valid_o;

  // Assertions
  `THB_ASSERT_HANDSHAKE(lookup_rsp_stable, lookup_rsp_valid_i, lookup_rsp_ready_o, lookup_rsp_i)
  `THB_ASSERT_HANDSHAKE(xlt_rsp_stable, xlt_rsp_valid_o, xlt_rsp_ready_i, xlt_rsp_o)
  `THB_ASSERT_HANDSHAKE(bg_rsp_stable, bg_rsp_valid_o, bg_rsp_ready_i, bg_rsp_o)
  `THB_ASSERT_KNOWN(xlt_rsp_valid_known, xlt_rsp_valid_o)
  `THB_ASSERT_KNOWN(bg_rsp_valid_known, bg_rsp_valid_o)
  `THB_ASSERT(
      bg_rsp_id_range,
      lookup_rsp_valid_i && (lookup_rsp_i.cls == LookupBg) |-> lookup_rsp_i.id < TagW'(NumBgIds))
  `THB_ASSERT(
      lookup_status_own,
      lookup_rsp_valid_i |-> !(lookup_rsp_i.status inside {RspErrTag, RspErrRange, RspErrWrite, RspErrFull}))
  `THB_ASSERT(
      commit_status_own,
      wr_valid_i |-> !(wr_i.status inside {RspErrTag, RspErrRange, RspErrWrite, RspErrFull}))
  `THB_ASSERT(err_status_own,
              err_valid_i |-> err_i.status inside {RspErrTag, RspErrRange, RspErrFull})
  `THB_COVER(all_sources_wait, src_req == '1)

endmodule
