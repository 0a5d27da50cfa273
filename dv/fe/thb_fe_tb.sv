// Front end under test, with its packed ports split into fields for the harness
`include "thb_assert.svh"

module thb_fe_tb
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic            cfg_enable_i,
    input logic [LbnW-1:0] cfg_lb_count_i,

    // Host requests, responses and releases
    input  logic                 xlt_req_valid_i,
    output logic                 xlt_req_ready_o,
    input  logic                 xlt_req_op_i,
    input  logic [     TagW-1:0] xlt_req_tag_i,
    input  logic [     LpnW-1:0] xlt_req_lpn_i,
    output logic                 xlt_rsp_valid_o,
    input  logic                 xlt_rsp_ready_i,
    output logic [     TagW-1:0] xlt_rsp_tag_o,
    output logic [          2:0] xlt_rsp_status_o,
    output logic [    SlotW-1:0] xlt_rsp_slot_o,
    output logic [     PuaW-1:0] xlt_rsp_pua_o,
    input  logic                 rel_valid_i,
    output logic                 rel_ready_o,
    input  logic [     TagW-1:0] rel_tag_i,
    input  logic                 csz_valid_i,
    output logic                 csz_ready_o,
    input  logic [     TagW-1:0] csz_tag_i,
    input  logic [CompSizeW-1:0] csz_size_i,

    // Lookup engine
    output logic             lookup_req_valid_o,
    input  logic             lookup_req_ready_i,
    output logic             lookup_req_cls_o,
    output logic [ TagW-1:0] lookup_req_id_o,
    output logic [ LpnW-1:0] lookup_req_lpn_o,
    input  logic             lookup_rsp_valid_i,
    output logic             lookup_rsp_ready_o,
    input  logic             lookup_rsp_cls_i,
    input  logic [ TagW-1:0] lookup_rsp_id_i,
    input  logic [      2:0] lookup_rsp_status_i,
    input  logic [SlotW-1:0] lookup_rsp_slot_i,
    input  logic [ PuaW-1:0] lookup_rsp_pua_i,
    input  logic             unlock_valid_i,
    output logic             unlock_ready_o,
    input  logic             unlock_cls_i,
    input  logic [ TagW-1:0] unlock_id_i,

    // Background lookups
    input  logic             bg_req_valid_i,
    output logic             bg_req_ready_o,
    input  logic [ TagW-1:0] bg_req_id_i,
    input  logic [ LpnW-1:0] bg_req_lpn_i,
    output logic             bg_rsp_valid_o,
    input  logic             bg_rsp_ready_i,
    output logic             bg_rsp_cls_o,
    output logic [ TagW-1:0] bg_rsp_id_o,
    output logic [      2:0] bg_rsp_status_o,
    output logic [SlotW-1:0] bg_rsp_slot_o,
    output logic [ PuaW-1:0] bg_rsp_pua_o,

    // Write packer
    output logic                 host_lu_valid_o,
    input  logic                 host_lu_ready_i,
    output logic [     TagW-1:0] host_lu_tag_o,
    output logic [     LpnW-1:0] host_lu_lpn_o,
    output logic [CompSizeW-1:0] host_lu_size_o,
    output logic                 flush_o,

    // Update engine
    input  logic             commit_valid_i,
    output logic             commit_ready_o,
    input  logic [ TagW-1:0] commit_tag_i,
    input  logic [      2:0] commit_status_i,
    input  logic [SlotW-1:0] commit_slot_i,
    input  logic [ PuaW-1:0] commit_pua_i,
    input  logic             excl_req_valid_i,
    output logic             excl_req_ready_o,
    input  logic [ LbnW-1:0] excl_req_lbn_i,
    output logic             excl_gnt_o,
    input  logic             excl_rel_valid_i,
    input  logic [ LbnW-1:0] excl_rel_lbn_i,

    // Events and power
    output logic ev_lookup_done_o,
    output logic ev_fe_err_rsp_o,
    output logic ev_bad_size_o,
    output logic ev_bad_release_o,
    output logic ev_other_o,
    output logic clk_en_o
);

  thb_cfg_t        cfg;
  thb_xlt_req_t    xlt_req;
  thb_xlt_rsp_t    xlt_rsp;
  thb_comp_size_t  csz;
  thb_lookup_req_t lookup_req;
  thb_lookup_rsp_t lookup_rsp;
  thb_unlock_t     unlock;
  thb_bg_req_t     bg_req;
  thb_lookup_rsp_t bg_rsp;
  thb_host_lu_t    host_lu;
  thb_commit_t     commit;
  thb_event_t      events;
  thb_event_t      events_other;

  // Configuration fields the front end does not use stay fixed
  always_comb begin
    cfg            = '0;
    cfg.enable     = cfg_enable_i;
    cfg.lb_count   = cfg_lb_count_i;
    cfg.pb_count   = PbnW'(4096);
    cfg.dir_base   = AddrW'(40'h10_0000_0000);
    cfg.heap_base  = AddrW'(40'h20_0000_0000);
    cfg.heap_size  = AddrW'(40'h01_0000_0000);
    cfg.block_base = AddrW'(40'h30_0000_0000);
    cfg.ckpt_base  = AddrW'(40'h40_0000_0000);
  end

  // Inputs
  always_comb begin
    xlt_req.op        = thb_xlt_op_e'(xlt_req_op_i);
    xlt_req.tag       = xlt_req_tag_i;
    xlt_req.lpn       = xlt_req_lpn_i;
    csz.tag           = csz_tag_i;
    csz.size          = csz_size_i;
    lookup_rsp.cls    = thb_lookup_class_e'(lookup_rsp_cls_i);
    lookup_rsp.id     = lookup_rsp_id_i;
    lookup_rsp.status = thb_rsp_status_e'(lookup_rsp_status_i);
    lookup_rsp.slot   = lookup_rsp_slot_i;
    lookup_rsp.pua    = lookup_rsp_pua_i;
    unlock.cls        = thb_lookup_class_e'(unlock_cls_i);
    unlock.id         = unlock_id_i;
    bg_req.id         = bg_req_id_i;
    bg_req.lpn        = bg_req_lpn_i;
    commit.tag        = commit_tag_i;
    commit.status     = thb_rsp_status_e'(commit_status_i);
    commit.slot       = commit_slot_i;
    commit.pua        = commit_pua_i;
  end

  // Outputs
  always_comb begin
    xlt_rsp_tag_o    = xlt_rsp.tag;
    xlt_rsp_status_o = xlt_rsp.status;
    xlt_rsp_slot_o   = xlt_rsp.slot;
    xlt_rsp_pua_o    = xlt_rsp.pua;
    lookup_req_cls_o = lookup_req.cls;
    lookup_req_id_o  = lookup_req.id;
    lookup_req_lpn_o = lookup_req.lpn;
    bg_rsp_cls_o     = bg_rsp.cls;
    bg_rsp_id_o      = bg_rsp.id;
    bg_rsp_status_o  = bg_rsp.status;
    bg_rsp_slot_o    = bg_rsp.slot;
    bg_rsp_pua_o     = bg_rsp.pua;
    host_lu_tag_o    = host_lu.tag;
    host_lu_lpn_o    = host_lu.lpn;
    host_lu_size_o   = host_lu.size;
  end

  // Events the front end owns, and the rest folded into one bit
  always_comb begin
    ev_lookup_done_o         = events.lookup_done;
    ev_fe_err_rsp_o          = events.fe_err_rsp;
    ev_bad_size_o            = events.bad_size;
    ev_bad_release_o         = events.bad_release;
    events_other             = events;
    events_other.lookup_done = 1'b0;
    events_other.fe_err_rsp  = 1'b0;
    events_other.bad_size    = 1'b0;
    events_other.bad_release = 1'b0;
    ev_other_o               = |events_other;
  end

  thb_fe u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i(1'b0),
      .cfg_i             (cfg),
      .xlt_req_valid_i   (xlt_req_valid_i),
      .xlt_req_ready_o   (xlt_req_ready_o),
      .xlt_req_i         (xlt_req),
      .xlt_rsp_valid_o   (xlt_rsp_valid_o),
      .xlt_rsp_ready_i   (xlt_rsp_ready_i),
      .xlt_rsp_o         (xlt_rsp),
      .rel_valid_i       (rel_valid_i),
      .rel_ready_o       (rel_ready_o),
      .rel_tag_i         (rel_tag_i),
      .csz_valid_i       (csz_valid_i),
      .csz_ready_o       (csz_ready_o),
      .csz_i             (csz),
      .lookup_req_valid_o(lookup_req_valid_o),
      .lookup_req_ready_i(lookup_req_ready_i),
      .lookup_req_o      (lookup_req),
      .lookup_rsp_valid_i(lookup_rsp_valid_i),
      .lookup_rsp_ready_o(lookup_rsp_ready_o),
      .lookup_rsp_i      (lookup_rsp),
      .unlock_valid_i    (unlock_valid_i),
      .unlock_ready_o    (unlock_ready_o),
      .unlock_i          (unlock),
      .bg_req_valid_i    (bg_req_valid_i),
      .bg_req_ready_o    (bg_req_ready_o),
      .bg_req_i          (bg_req),
      .bg_rsp_valid_o    (bg_rsp_valid_o),
      .bg_rsp_ready_i    (bg_rsp_ready_i),
      .bg_rsp_o          (bg_rsp),
      .fence_tags_o      (),
      .host_lu_valid_o   (host_lu_valid_o),
      .host_lu_ready_i   (host_lu_ready_i),
      .host_lu_o         (host_lu),
      .flush_o           (flush_o),
      .commit_valid_i    (commit_valid_i),
      .commit_ready_o    (commit_ready_o),
      .commit_i          (commit),
      .excl_req_valid_i  (excl_req_valid_i),
      .excl_req_ready_o  (excl_req_ready_o),
      .excl_req_lbn_i    (excl_req_lbn_i),
      .excl_gnt_o        (excl_gnt_o),
      .excl_rel_valid_i  (excl_rel_valid_i),
      .excl_rel_lbn_i    (excl_rel_lbn_i),
      .events_o          (events),
      .clk_en_o          (clk_en_o)
  );

  // Output channels keep valid and payload until taken
  `THB_ASSERT_HANDSHAKE(xlt_rsp_hold, xlt_rsp_valid_o, xlt_rsp_ready_i, xlt_rsp)
  `THB_ASSERT_HANDSHAKE(lookup_req_hold, lookup_req_valid_o, lookup_req_ready_i, lookup_req)
  `THB_ASSERT_HANDSHAKE(bg_rsp_hold, bg_rsp_valid_o, bg_rsp_ready_i, bg_rsp)
  `THB_ASSERT_HANDSHAKE(host_lu_hold, host_lu_valid_o, host_lu_ready_i, host_lu)
  `THB_ASSERT_KNOWN(outputs_known, {xlt_req_ready_o, xlt_rsp_valid_o, rel_ready_o, csz_ready_o,
                                    lookup_req_valid_o, lookup_rsp_ready_o, unlock_ready_o,
                                    bg_req_ready_o, bg_rsp_valid_o, host_lu_valid_o, flush_o,
                                    commit_ready_o, excl_req_ready_o, excl_gnt_o, clk_en_o})

endmodule
