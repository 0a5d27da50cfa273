// Block table with the descriptor cache and AXI4 master, flat ports for the harness
`include "thb_assert.svh"

module tb_blocks_top
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration
    input logic [AddrW-1:0] cfg_block_base_i,
    input logic [ PbnW-1:0] cfg_pb_count_i,
    input logic [ PbnW-1:0] cfg_gc_threshold_i,
    input logic [ PbnW-1:0] cfg_reserve_i,
    input logic [ PbnW-1:0] cfg_ckpt_pbs_i,

    // Operations, source s in bits s * width up
    input  logic [NumBlkSources-1:0]                 op_valid_i,
    output logic [NumBlkSources-1:0]                 op_ready_o,
    input  logic [NumBlkSources-1:0][           3:0] op_op_i,
    input  logic [NumBlkSources-1:0][      PbnW-1:0] op_pbn_i,
    input  logic [NumBlkSources-1:0][PbLuCountW-1:0] op_count_i,
    input  logic [          63:0]                    op_serial_i     [NumBlkSources],

    // Free PBs and victims
    input  logic [NumStreams-1:0] pb_req_valid_i,
    input  logic [NumStreams-1:0] pb_req_repl_i,
    input  logic [           1:0] gc_held_i,
    input  logic [          11:0] gc_units_i,
    input  logic                  gc_busy_i,
    input  logic                  gc_aside_i,
    input  logic                  host_low_i,
    output logic [NumStreams-1:0] pb_req_ready_o,
    output logic [NumStreams-1:0] pb_gnt_valid_o,
    output logic [      PbnW-1:0] pb_gnt_pbn_o,
    output logic [          63:0] pb_gnt_serial_o,
    input  logic                  ckpt_req_valid_i,
    output logic                  ckpt_req_ready_o,
    output logic                  ckpt_gnt_valid_o,
    input  logic [      PbnW-1:0] ckpt_need_i,
    input  logic                  ckpt_release_i,
    input  logic                  victim_req_valid_i,
    output logic                  victim_req_ready_o,
    output logic                  victim_rsp_valid_o,
    output logic                  victim_found_o,
    output logic [      PbnW-1:0] victim_pbn_o,
    output logic [PbLuCountW-1:0] victim_curpgs_o,
    output logic [PbLuCountW-1:0] victim_maxpgs_o,
    output logic [          63:0] victim_serial_o,
    input  logic                  pgs_req_valid_i,
    output logic                  pgs_req_ready_o,
    input  logic [      PbnW-1:0] pgs_req_pbn_i,
    output logic                  pgs_rsp_valid_o,
    output logic [PbLuCountW-1:0] pgs_rsp_curpgs_o,

    output logic [PbnW-1:0] free_count_o,
    output logic            gc_needed_o,
    output logic            host_stall_o,
    output logic            full_o,
    output logic            pool_dry_o,

    // Serials and rebuild
    // Serials are 64 bits at the harness whatever SerialW is
    output logic [          63:0]              serial_next_o   [NumStreams],
    input  logic                               rebuild_i,
    input  logic [          63:0]              serial_next_i   [NumStreams],
    output logic                               event_bad_block_o,
    output logic                               event_reserve_stall_o,
    output logic                               event_mem_err_o,
    output logic                               event_drive_full_o,
    output logic                               event_other_o,
    output logic                               blk_clk_en_o,
    output logic                               blk_idle_o,
    output logic                               blk_lost_o,
    output logic                               blk_slot_wait_o,
    output logic                               cache_mem_err_o,
    output logic                               blk_req_valid_o,
    output logic                               blk_req_ready_o,

    // Harness cache client (flush-all, invalidate-all, reads)
    input  logic                 harness_valid_i,
    output logic                 harness_ready_o,
    input  logic [          2:0] harness_op_i,
    input  logic [LineAddrW-1:0] harness_line_i,
    output logic                 harness_rsp_valid_o,
    output logic [          1:0] harness_rsp_status_o,

    // AXI4 master to DRAM
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [   AddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [   AddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arlock_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    output logic axi_clk_en_o
);

  thb_cfg_t cfg;
  always_comb begin
    cfg              = '0;
    cfg.block_base   = cfg_block_base_i;
    cfg.pb_count     = cfg_pb_count_i;
    cfg.gc_threshold = cfg_gc_threshold_i;
    cfg.reserve      = cfg_reserve_i;
    cfg.ckpt_pbs     = cfg_ckpt_pbs_i;
  end

  thb_blk_op_t [NumBlkSources-1:0] blk_op;
  for (genvar src = 0; src < NumBlkSources; src++) begin : g_src
    assign blk_op[src].op    = thb_blk_op_e'(op_op_i[src]);
    assign blk_op[src].pbn   = op_pbn_i[src];
    assign blk_op[src].count = op_count_i[src];
    assign blk_op[src].serial = SerialW'(op_serial_i[src]);
  end

  thb_pb_grant_t  grant;
  thb_victim_t    victim;
  thb_event_t     blk_events;
  logic           blk_req_valid;
  logic           blk_req_ready;
  thb_cache_req_t blk_req;

  assign pb_gnt_pbn_o    = grant.pbn;
  assign pb_gnt_serial_o = 64'(grant.serial);
  assign victim_pbn_o    = victim.pbn;
  assign victim_curpgs_o = victim.curpgs;
  assign victim_maxpgs_o = victim.maxpgs;
  assign victim_serial_o = 64'(victim.serial);

  logic [NumStreams-1:0][SerialW-1:0] serial_next_out;
  logic [NumStreams-1:0][SerialW-1:0] serial_next_in;

  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_serial
    assign serial_next_o[stream] = 64'(serial_next_out[stream]);
    assign serial_next_in[stream] = SerialW'(serial_next_i[stream]);
  end

  // Cache clients: the block table and the harness
  logic           [NumCacheClients-1:0] req_valid;
  logic           [NumCacheClients-1:0] req_ready;
  thb_cache_req_t [NumCacheClients-1:0] cache_req;
  logic           [NumCacheClients-1:0] rsp_valid;
  thb_cache_rsp_t                       cache_rsp;

  always_comb begin
    req_valid                  = '0;
    cache_req                  = '0;
    req_valid[ClientBlock]     = blk_req_valid;
    cache_req[ClientBlock]     = blk_req;
    req_valid[ClientCkpt]      = harness_valid_i;
    cache_req[ClientCkpt].op   = thb_cache_op_e'(harness_op_i);
    cache_req[ClientCkpt].line = harness_line_i;
  end

  assign blk_req_ready        = req_ready[ClientBlock];
  assign harness_ready_o      = req_ready[ClientCkpt];
  assign harness_rsp_valid_o  = rsp_valid[ClientCkpt];
  assign harness_rsp_status_o = cache_rsp.status;

  thb_blocks u_blocks (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i             (cfg),
      .op_valid_i        (op_valid_i),
      .op_ready_o        (op_ready_o),
      .op_i              (blk_op),
      .pb_req_valid_i    (pb_req_valid_i),
      .pb_req_repl_i     (pb_req_repl_i),
      .gc_held_i         (gc_held_i),
      .gc_units_i        (gc_units_i),
      .gc_busy_i         (gc_busy_i),
      .gc_aside_i        (gc_aside_i),
      .host_low_i        (host_low_i),
      .pb_req_ready_o    (pb_req_ready_o),
      .pb_gnt_valid_o    (pb_gnt_valid_o),
      .pb_gnt_o          (grant),
      .pb_hold_i         (1'b0),
      .ckpt_req_valid_i  (ckpt_req_valid_i),
      .ckpt_req_ready_o  (ckpt_req_ready_o),
      .ckpt_gnt_valid_o  (ckpt_gnt_valid_o),
      .ckpt_need_i       (ckpt_need_i),
      .ckpt_release_i    (ckpt_release_i),
      .victim_req_valid_i(victim_req_valid_i),
      .victim_req_ready_o(victim_req_ready_o),
      .victim_rsp_valid_o(victim_rsp_valid_o),
      .victim_found_o    (victim_found_o),
      .victim_o          (victim),
      .pgs_req_valid_i   (pgs_req_valid_i),
      .pgs_req_ready_o   (pgs_req_ready_o),
      .pgs_req_pbn_i     (pgs_req_pbn_i),
      .pgs_rsp_valid_o   (pgs_rsp_valid_o),
      .pgs_rsp_curpgs_o  (pgs_rsp_curpgs_o),
      .free_count_o      (free_count_o),
      .gc_needed_o       (gc_needed_o),
      .host_stall_o      (host_stall_o),
      .full_o            (full_o),
      .pool_dry_o        (pool_dry_o),
      .serial_next_o     (serial_next_out),
      .rebuild_i         (rebuild_i),
      .serial_next_i     (serial_next_in),
      .cache_req_valid_o (blk_req_valid),
      .cache_req_ready_i (blk_req_ready),
      .cache_req_o       (blk_req),
      .cache_rsp_valid_i (rsp_valid[ClientBlock]),
      .cache_rsp_i       (cache_rsp),
      .slot_wait_i       (blk_slot_wait_o),
      .lost_o            (blk_lost_o),
      .events_o          (blk_events),
      .idle_o            (blk_idle_o),
      .clk_en_o          (blk_clk_en_o)
  );

  // Between the cache and the master
  logic          fill_req_valid;
  logic          fill_req_ready;
  thb_fill_req_t fill_req;
  logic          fill_wake;
  logic          fill_rsp_valid;
  thb_fill_rsp_t fill_rsp;
  logic          wb_req_valid;
  logic          wb_req_ready;
  thb_wb_req_t   wb_req;
  logic          wb_rsp_valid;
  thb_wb_rsp_t   wb_rsp;
  thb_event_t    cache_events;
  thb_event_t    axi_events;
  logic          cache_clk_en_unused;

  thb_dcache u_dcache (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_i           (cache_req),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (cache_rsp),
      .fill_req_valid_o(fill_req_valid),
      .fill_req_ready_i(fill_req_ready),
      .fill_req_o      (fill_req),
      .fill_wake_i     (fill_wake),
      .fill_rsp_valid_i(fill_rsp_valid),
      .fill_rsp_i      (fill_rsp),
      .wb_req_valid_o  (wb_req_valid),
      .wb_req_ready_i  (wb_req_ready),
      .wb_req_o        (wb_req),
      .wb_rsp_valid_i  (wb_rsp_valid),
      .wb_rsp_i        (wb_rsp),
      .events_o        (cache_events),
      .clk_en_o        (cache_clk_en_unused),
      .wb_stall_o      (),
      .blk_wait_o      (blk_slot_wait_o),
      .blk_lossy_i     (blk_lost_o)
  );

  thb_axi_master u_axi_master (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i           (cfg),
      .fill_req_valid_i(fill_req_valid),
      .fill_req_ready_o(fill_req_ready),
      .fill_req_i      (fill_req),
      .fill_wake_o     (fill_wake),
      .fill_rsp_valid_o(fill_rsp_valid),
      .fill_rsp_o      (fill_rsp),
      .wb_req_valid_i  (wb_req_valid),
      .wb_req_ready_o  (wb_req_ready),
      .wb_req_i        (wb_req),
      .wb_rsp_valid_o  (wb_rsp_valid),
      .wb_rsp_o        (wb_rsp),
      .m_axi_awid_o,
      .m_axi_awaddr_o,
      .m_axi_awlen_o,
      .m_axi_awsize_o,
      .m_axi_awburst_o,
      .m_axi_awlock_o,
      .m_axi_awcache_o,
      .m_axi_awprot_o,
      .m_axi_awvalid_o,
      .m_axi_awready_i,
      .m_axi_wdata_o,
      .m_axi_wstrb_o,
      .m_axi_wlast_o,
      .m_axi_wvalid_o,
      .m_axi_wready_i,
      .m_axi_bid_i,
      .m_axi_bresp_i,
      .m_axi_bvalid_i,
      .m_axi_bready_o,
      .m_axi_arid_o,
      .m_axi_araddr_o,
      .m_axi_arlen_o,
      .m_axi_arsize_o,
      .m_axi_arburst_o,
      .m_axi_arlock_o,
      .m_axi_arcache_o,
      .m_axi_arprot_o,
      .m_axi_arvalid_o,
      .m_axi_arready_i,
      .m_axi_rid_i,
      .m_axi_rdata_i,
      .m_axi_rresp_i,
      .m_axi_rlast_i,
      .m_axi_rvalid_i,
      .m_axi_rready_o,
      .events_o        (axi_events),
      .clk_en_o        (axi_clk_en_o)
  );

  // Block table events
  thb_event_t other_events;
  always_comb begin
    other_events               = blk_events;
    other_events.bad_block     = 1'b0;
    other_events.reserve_stall = 1'b0;
    other_events.mem_err       = 1'b0;
    other_events.drive_full    = 1'b0;
  end

  assign event_bad_block_o     = blk_events.bad_block;
  assign event_reserve_stall_o = blk_events.reserve_stall;
  assign event_mem_err_o       = blk_events.mem_err;
  assign event_drive_full_o    = blk_events.drive_full;
  assign event_other_o         = other_events != '0;
  assign cache_mem_err_o       = cache_events.mem_err;
  assign blk_req_valid_o       = blk_req_valid;
  assign blk_req_ready_o       = blk_req_ready;

  // Clock enable of the table, one cycle late on clk_en_o
  `THB_ASSERT(TableOnForResponse, rsp_valid[ClientBlock] |=> blk_clk_en_o)
  `THB_ASSERT(ResponseOneHot, $onehot0(rsp_valid))

endmodule
