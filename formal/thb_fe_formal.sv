// Proof harness: the front end with free neighbours on a few tags, ids and LBs
`include "thb_assert.svh"

module thb_fe_formal
  import thb_pkg::*;
#(
    parameter int unsigned HostIds       = 4,
    parameter int unsigned BgIds         = 2,
    parameter int unsigned LbCount       = 2,
    parameter int unsigned ProgressBound = 6 * (HostIds + BgIds) + 16,
    localparam int unsigned HostIdxW = $clog2(HostIds),
    localparam int unsigned BgIdxW = $clog2(BgIds),
    localparam int unsigned FreeLbnW = $clog2(LbCount + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Free inputs, drawn from small sets of tags, ids and LBs (see README.rst)
    input logic                enable_i,
    input logic                xlt_req_valid_i,
    input logic                xlt_req_op_i,
    input logic [HostIdxW-1:0] xlt_req_tag_i,
    input logic [FreeLbnW-1:0] xlt_req_lbn_i,
    input logic                xlt_req_pos_i,
    input logic                xlt_rsp_ready_i,
    input logic                rel_valid_i,
    input logic [HostIdxW-1:0] rel_tag_i,
    input logic                csz_valid_i,
    input logic [HostIdxW-1:0] csz_tag_i,
    input logic                lookup_req_ready_i,
    input logic                lookup_rsp_valid_i,
    input logic                lookup_rsp_cls_i,
    input logic [HostIdxW-1:0] lookup_rsp_id_i,
    input logic [         2:0] lookup_rsp_status_i,
    input logic                unlock_valid_i,
    input logic                unlock_cls_i,
    input logic [HostIdxW-1:0] unlock_id_i,
    input logic                bg_req_valid_i,
    input logic [  BgIdxW-1:0] bg_req_id_i,
    input logic [FreeLbnW-1:0] bg_req_lbn_i,
    input logic                bg_req_pos_i,
    input logic                bg_rsp_ready_i,
    input logic                host_lu_ready_i,
    input logic                commit_valid_i,
    input logic [HostIdxW-1:0] commit_tag_i,
    input logic [         2:0] commit_status_i,
    input logic                excl_req_valid_i,
    input logic [FreeLbnW-1:0] excl_req_lbn_i,
    input logic                excl_rel_valid_i,
    input logic [FreeLbnW-1:0] excl_rel_lbn_i
);

  typedef struct packed {
    logic            enable;
    logic            xlt_req_valid;
    thb_xlt_req_t    xlt_req;
    logic            xlt_rsp_ready;
    logic            rel_valid;
    logic [TagW-1:0] rel_tag;
    logic            csz_valid;
    thb_comp_size_t  csz;
    logic            lookup_req_ready;
    logic            lookup_rsp_valid;
    thb_lookup_rsp_t lookup_rsp;
    logic            unlock_valid;
    thb_unlock_t     unlock;
    logic            bg_req_valid;
    thb_bg_req_t     bg_req;
    logic            bg_rsp_ready;
    logic            host_lu_ready;
    logic            commit_valid;
    thb_commit_t     commit;
    logic            excl_req_valid;
    logic [LbnW-1:0] excl_req_lbn;
    logic            excl_rel_valid;
    logic [LbnW-1:0] excl_rel_lbn;
  } stimulus_t;

  // Slot, PUA and size are fixed, because no property reads them
  stimulus_t stim;

  always_comb begin
    stim                   = '0;
    stim.enable            = enable_i;
    stim.xlt_req_valid     = xlt_req_valid_i;
    stim.xlt_req.op        = thb_xlt_op_e'(xlt_req_op_i);
    stim.xlt_req.tag       = TagW'(xlt_req_tag_i);
    stim.xlt_req.lpn       = lpn_of(xlt_req_lbn_i, xlt_req_pos_i);
    stim.xlt_rsp_ready     = xlt_rsp_ready_i;
    stim.rel_valid         = rel_valid_i;
    stim.rel_tag           = TagW'(rel_tag_i);
    stim.csz_valid         = csz_valid_i;
    stim.csz.tag           = TagW'(csz_tag_i);
    stim.csz.size          = CompSizeW'(1000);
    stim.lookup_req_ready  = lookup_req_ready_i;
    stim.lookup_rsp_valid  = lookup_rsp_valid_i;
    stim.lookup_rsp.cls    = thb_lookup_class_e'(lookup_rsp_cls_i);
    stim.lookup_rsp.id     = TagW'(lookup_rsp_id_i);
    stim.lookup_rsp.status = thb_rsp_status_e'(lookup_rsp_status_i);
    stim.unlock_valid      = unlock_valid_i;
    stim.unlock.cls        = thb_lookup_class_e'(unlock_cls_i);
    stim.unlock.id         = TagW'(unlock_id_i);
    stim.bg_req_valid      = bg_req_valid_i;
    stim.bg_req.id         = TagW'(bg_req_id_i);
    stim.bg_req.lpn        = lpn_of(bg_req_lbn_i, bg_req_pos_i);
    stim.bg_rsp_ready      = bg_rsp_ready_i;
    stim.host_lu_ready     = host_lu_ready_i;
    stim.commit_valid      = commit_valid_i;
    stim.commit.tag        = TagW'(commit_tag_i);
    stim.commit.status     = thb_rsp_status_e'(commit_status_i);
    stim.excl_req_valid    = excl_req_valid_i;
    stim.excl_req_lbn      = LbnW'(excl_req_lbn_i);
    stim.excl_rel_valid    = excl_rel_valid_i;
    stim.excl_rel_lbn      = LbnW'(excl_rel_lbn_i);
  end

  thb_cfg_t        cfg;
  logic            xlt_req_ready;
  logic            xlt_rsp_valid;
  thb_xlt_rsp_t    xlt_rsp;
  logic            rel_ready;
  logic            csz_ready;
  logic            lookup_req_valid;
  thb_lookup_req_t lookup_req;
  logic            lookup_rsp_ready;
  logic            unlock_ready;
  logic            bg_req_ready;
  logic            bg_rsp_valid;
  thb_lookup_rsp_t bg_rsp;
  logic            [NumTags-1:0] fence_tags;
  logic            host_lu_valid;
  thb_host_lu_t    host_lu;
  logic            commit_ready;
  logic            excl_req_ready;
  logic            excl_gnt;
  // Outputs that no property reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic            flush;
  thb_event_t      events;
  logic            clk_en;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cfg          = '0;
    cfg.enable   = stim.enable;
    cfg.lb_count = LbnW'(LbCount);
  end

  thb_fe u_fe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i(1'b0),
      .cfg_i             (cfg),
      .xlt_req_valid_i   (stim.xlt_req_valid),
      .xlt_req_ready_o   (xlt_req_ready),
      .xlt_req_i         (stim.xlt_req),
      .xlt_rsp_valid_o   (xlt_rsp_valid),
      .xlt_rsp_ready_i   (stim.xlt_rsp_ready),
      .xlt_rsp_o         (xlt_rsp),
      .rel_valid_i       (stim.rel_valid),
      .rel_ready_o       (rel_ready),
      .rel_tag_i         (stim.rel_tag),
      .csz_valid_i       (stim.csz_valid),
      .csz_ready_o       (csz_ready),
      .csz_i             (stim.csz),
      .lookup_req_valid_o(lookup_req_valid),
      .lookup_req_ready_i(stim.lookup_req_ready),
      .lookup_req_o      (lookup_req),
      .lookup_rsp_valid_i(stim.lookup_rsp_valid),
      .lookup_rsp_ready_o(lookup_rsp_ready),
      .lookup_rsp_i      (stim.lookup_rsp),
      .unlock_valid_i    (stim.unlock_valid),
      .unlock_ready_o    (unlock_ready),
      .unlock_i          (stim.unlock),
      .bg_req_valid_i    (stim.bg_req_valid),
      .bg_req_ready_o    (bg_req_ready),
      .bg_req_i          (stim.bg_req),
      .bg_rsp_valid_o    (bg_rsp_valid),
      .bg_rsp_ready_i    (stim.bg_rsp_ready),
      .bg_rsp_o          (bg_rsp),
      .fence_tags_o      (fence_tags),
      .host_lu_valid_o   (host_lu_valid),
      .host_lu_ready_i   (stim.host_lu_ready),
      .host_lu_o         (host_lu),
      .flush_o           (flush),
      .commit_valid_i    (stim.commit_valid),
      .commit_ready_o    (commit_ready),
      .commit_i          (stim.commit),
      .excl_req_valid_i  (stim.excl_req_valid),
      .excl_req_ready_o  (excl_req_ready),
      .excl_req_lbn_i    (stim.excl_req_lbn),
      .excl_gnt_o        (excl_gnt),
      .excl_rel_valid_i  (stim.excl_rel_valid),
      .excl_rel_lbn_i    (stim.excl_rel_lbn),
      .events_o          (events),
      .clk_en_o          (clk_en)
  );

  thb_fe_props #(
      .HostIds      (HostIds),
      .BgIds        (BgIds),
      .ProgressBound(ProgressBound)
  ) u_props (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .xlt_req_valid_i   (stim.xlt_req_valid),
      .xlt_req_ready_o   (xlt_req_ready),
      .xlt_req_i         (stim.xlt_req),
      .xlt_rsp_valid_o   (xlt_rsp_valid),
      .xlt_rsp_ready_i   (stim.xlt_rsp_ready),
      .xlt_rsp_o         (xlt_rsp),
      .rel_valid_i       (stim.rel_valid),
      .rel_ready_o       (rel_ready),
      .rel_tag_i         (stim.rel_tag),
      .csz_valid_i       (stim.csz_valid),
      .csz_ready_o       (csz_ready),
      .csz_i             (stim.csz),
      .lookup_req_valid_o(lookup_req_valid),
      .lookup_req_ready_i(stim.lookup_req_ready),
      .lookup_req_o      (lookup_req),
      .lookup_rsp_valid_i(stim.lookup_rsp_valid),
      .lookup_rsp_ready_o(lookup_rsp_ready),
      .lookup_rsp_i      (stim.lookup_rsp),
      .unlock_valid_i    (stim.unlock_valid),
      .unlock_ready_o    (unlock_ready),
      .unlock_i          (stim.unlock),
      .bg_req_valid_i    (stim.bg_req_valid),
      .bg_req_ready_o    (bg_req_ready),
      .bg_req_i          (stim.bg_req),
      .bg_rsp_valid_o    (bg_rsp_valid),
      .bg_rsp_ready_i    (stim.bg_rsp_ready),
      .bg_rsp_o          (bg_rsp),
      .fence_tags_o      (fence_tags),
      .host_lu_valid_o   (host_lu_valid),
      .host_lu_ready_i   (stim.host_lu_ready),
      .host_lu_o         (host_lu),
      .commit_valid_i    (stim.commit_valid),
      .commit_ready_o    (commit_ready),
      .commit_i          (stim.commit),
      .excl_req_valid_i  (stim.excl_req_valid),
      .excl_req_ready_o  (excl_req_ready),
      .excl_req_lbn_i    (stim.excl_req_lbn),
      .excl_gnt_o        (excl_gnt),
      .excl_rel_valid_i  (stim.excl_rel_valid),
      .excl_rel_lbn_i    (stim.excl_rel_lbn)
  );

  // ---------------------------------------------------------------------------
  // Input channels hold valid and payload until the transfer
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                xlt_req_op;
    logic [HostIdxW-1:0] xlt_req_tag;
    logic [FreeLbnW-1:0] xlt_req_lbn;
    logic                xlt_req_pos;
    logic [HostIdxW-1:0] rel_tag;
    logic [HostIdxW-1:0] csz_tag;
    logic                lookup_rsp_cls;
    logic [HostIdxW-1:0] lookup_rsp_id;
    logic [2:0]          lookup_rsp_status;
    logic                unlock_cls;
    logic [HostIdxW-1:0] unlock_id;
    logic [BgIdxW-1:0]   bg_req_id;
    logic [FreeLbnW-1:0] bg_req_lbn;
    logic                bg_req_pos;
    logic [HostIdxW-1:0] commit_tag;
    logic [2:0]          commit_status;
    logic [FreeLbnW-1:0] excl_req_lbn;
  } payload_t;

  payload_t payload;
  payload_t payload_q;

  assign payload = '{
          xlt_req_op: xlt_req_op_i,
          xlt_req_tag: xlt_req_tag_i,
          xlt_req_lbn: xlt_req_lbn_i,
          xlt_req_pos: xlt_req_pos_i,
          rel_tag: rel_tag_i,
          csz_tag: csz_tag_i,
          lookup_rsp_cls: lookup_rsp_cls_i,
          lookup_rsp_id: lookup_rsp_id_i,
          lookup_rsp_status: lookup_rsp_status_i,
          unlock_cls: unlock_cls_i,
          unlock_id: unlock_id_i,
          bg_req_id: bg_req_id_i,
          bg_req_lbn: bg_req_lbn_i,
          bg_req_pos: bg_req_pos_i,
          commit_tag: commit_tag_i,
          commit_status: commit_status_i,
          excl_req_lbn: excl_req_lbn_i
      };

  logic xlt_req_stall_q;
  logic rel_stall_q;
  logic csz_stall_q;
  logic lookup_rsp_stall_q;
  logic unlock_stall_q;
  logic bg_req_stall_q;
  logic commit_stall_q;
  logic excl_req_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_q          <= '0;
      xlt_req_stall_q    <= 1'b0;
      rel_stall_q        <= 1'b0;
      csz_stall_q        <= 1'b0;
      lookup_rsp_stall_q <= 1'b0;
      unlock_stall_q     <= 1'b0;
      bg_req_stall_q     <= 1'b0;
      commit_stall_q     <= 1'b0;
      excl_req_stall_q   <= 1'b0;
    end else begin
      payload_q          <= payload;
      xlt_req_stall_q    <= xlt_req_valid_i && !xlt_req_ready;
      rel_stall_q        <= rel_valid_i && !rel_ready;
      csz_stall_q        <= csz_valid_i && !csz_ready;
      lookup_rsp_stall_q <= lookup_rsp_valid_i && !lookup_rsp_ready;
      unlock_stall_q     <= unlock_valid_i && !unlock_ready;
      bg_req_stall_q     <= bg_req_valid_i && !bg_req_ready;
      commit_stall_q     <= commit_valid_i && !commit_ready;
      excl_req_stall_q   <= excl_req_valid_i && !excl_req_ready;
    end
  end

`ifdef FORMAL
  // Reset in the first two cycles, and free after them. The counter starts
  // from its declared value, which only the proof uses.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] start_q = 2'd0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    if (start_q != 2'd2) start_q <= start_q + 2'd1;
  end

  always_comb begin
    if (start_q != 2'd2) reset_first : assume (!rst_ni);
    if (rst_ni) begin
      // Held channels
      if (xlt_req_stall_q) begin
        hold_xlt_req : assume (xlt_req_valid_i && payload.xlt_req_op == payload_q.xlt_req_op &&
                               payload.xlt_req_tag == payload_q.xlt_req_tag &&
                               payload.xlt_req_lbn == payload_q.xlt_req_lbn &&
                               payload.xlt_req_pos == payload_q.xlt_req_pos);
      end
      if (rel_stall_q) hold_rel : assume (rel_valid_i && payload.rel_tag == payload_q.rel_tag);
      if (csz_stall_q) hold_csz : assume (csz_valid_i && payload.csz_tag == payload_q.csz_tag);
      if (lookup_rsp_stall_q) begin
        hold_lookup_rsp : assume (lookup_rsp_valid_i &&
                                  payload.lookup_rsp_cls == payload_q.lookup_rsp_cls &&
                                  payload.lookup_rsp_id == payload_q.lookup_rsp_id &&
                                  payload.lookup_rsp_status == payload_q.lookup_rsp_status);
      end
      if (unlock_stall_q) begin
        hold_unlock : assume (unlock_valid_i && payload.unlock_cls == payload_q.unlock_cls &&
                              payload.unlock_id == payload_q.unlock_id);
      end
      if (bg_req_stall_q) begin
        hold_bg_req : assume (bg_req_valid_i && payload.bg_req_id == payload_q.bg_req_id &&
                              payload.bg_req_lbn == payload_q.bg_req_lbn &&
                              payload.bg_req_pos == payload_q.bg_req_pos);
      end
      if (commit_stall_q) begin
        hold_commit : assume (commit_valid_i && payload.commit_tag == payload_q.commit_tag &&
                              payload.commit_status == payload_q.commit_status);
      end
      if (excl_req_stall_q) begin
        hold_excl_req : assume (excl_req_valid_i && payload.excl_req_lbn == payload_q.excl_req_lbn);
      end

      // LBs up to the one past the range, and in range for the neighbours
      few_lbs : assume (32'(xlt_req_lbn_i) <= LbCount && 32'(bg_req_lbn_i) < LbCount &&
                        32'(excl_req_lbn_i) < LbCount && 32'(excl_rel_lbn_i) < LbCount);
    end
  end
`endif

  function automatic logic [LpnW-1:0] lpn_of(logic [FreeLbnW-1:0] lbn, logic pos);
    return {LbnW'(lbn), PosW'(pos)};
  endfunction

endmodule
