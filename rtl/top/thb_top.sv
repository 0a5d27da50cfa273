// Thuban-FTL top level
module thb_top
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Translation requests, responses and releases
    input  logic                    xlt_req_valid_i,
    output logic                    xlt_req_ready_o,
    input  thb_xlt_req_t            xlt_req_i,
    output logic                    xlt_rsp_valid_o,
    input  logic                    xlt_rsp_ready_i,
    output thb_xlt_rsp_t            xlt_rsp_o,
    input  logic                    rel_valid_i,
    output logic                    rel_ready_o,
    input  logic         [TagW-1:0] rel_tag_i,

    // Compressed sizes
    input  logic           csz_valid_i,
    output logic           csz_ready_o,
    input  thb_comp_size_t csz_i,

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

    // Flash command queue and completions
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    // APB4 registers
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    output logic irq_o
);

  thb_cfg_t                              cfg;

  // Lookup path
  logic                                  lookup_req_valid;
  logic                                  lookup_req_ready;
  thb_lookup_req_t                       lookup_req;
  logic                                  lookup_rsp_valid;
  logic                                  lookup_rsp_ready;
  thb_lookup_rsp_t                       lookup_rsp;
  logic                                  unlock_valid;
  logic                                  unlock_ready;
  thb_unlock_t                           unlock;

  // Descriptor cache clients
  logic            [NumCacheClients-1:0] cache_req_valid;
  logic            [NumCacheClients-1:0] cache_req_ready;
  thb_cache_req_t  [NumCacheClients-1:0] cache_req;
  logic            [NumCacheClients-1:0] cache_rsp_valid;
  thb_cache_rsp_t                        cache_rsp;

  // Cache to AXI master
  logic                                  fill_req_valid;
  logic                                  fill_req_ready;
  thb_fill_req_t                         fill_req;
  logic                                  fill_wake;
  logic                                  fill_rsp_valid;
  thb_fill_rsp_t                         fill_rsp;
  logic                                  wb_req_valid;
  logic                                  wb_req_ready;
  thb_wb_req_t                           wb_req;
  logic                                  wb_rsp_valid;
  thb_wb_rsp_t                           wb_rsp;

  // Events and activity
  thb_event_t                            fe_events;
  thb_event_t                            lookup_events;
  thb_event_t                            cache_events;
  thb_event_t                            axi_events;
  thb_event_t                            events;
  logic            [    NumActivity-1:0] unit_active;

  // Front end
  thb_fe #(
      .WritePathEn(1'b0)
  ) u_fe (
      .clk_i,
      .rst_ni,
      .cfg_i             (cfg),
      .xlt_req_valid_i,
      .xlt_req_ready_o,
      .xlt_req_i,
      .xlt_rsp_valid_o,
      .xlt_rsp_ready_i,
      .xlt_rsp_o,
      .rel_valid_i,
      .rel_ready_o,
      .rel_tag_i,
      .csz_valid_i,
      .csz_ready_o,
      .csz_i,
      .lookup_req_valid_o(lookup_req_valid),
      .lookup_req_ready_i(lookup_req_ready),
      .lookup_req_o      (lookup_req),
      .lookup_rsp_valid_i(lookup_rsp_valid),
      .lookup_rsp_ready_o(lookup_rsp_ready),
      .lookup_rsp_i      (lookup_rsp),
      .unlock_valid_i    (unlock_valid),
      .unlock_ready_o    (unlock_ready),
      .unlock_i          (unlock),
      .bg_req_valid_i    (1'b0),
      .bg_req_ready_o    (),
      .bg_req_i          ('0),
      .bg_rsp_valid_o    (),
      .bg_rsp_ready_i    (1'b1),
      .bg_rsp_o          (),
      .fence_tags_o      (),
      .host_lu_valid_o   (),
      .host_lu_ready_i   (1'b0),
      .host_lu_o         (),
      .flush_o           (),
      .commit_valid_i    (1'b0),
      .commit_ready_o    (),
      .commit_i          ('0),
      .excl_req_valid_i  (1'b0),
      .excl_req_ready_o  (),
      .excl_req_lbn_i    ('0),
      .excl_gnt_o        (),
      .excl_rel_valid_i  (1'b0),
      .excl_rel_lbn_i    ('0),
      .events_o          (fe_events),
      .clk_en_o          (unit_active[ActFe])
  );

  // Lookup engine
  thb_lookup u_lookup (
      .clk_i,
      .rst_ni,
      .cfg_i            (cfg),
      .req_valid_i      (lookup_req_valid),
      .req_ready_o      (lookup_req_ready),
      .req_i            (lookup_req),
      .rsp_valid_o      (lookup_rsp_valid),
      .rsp_ready_i      (lookup_rsp_ready),
      .rsp_o            (lookup_rsp),
      .unlock_valid_o   (unlock_valid),
      .unlock_ready_i   (unlock_ready),
      .unlock_o         (unlock),
      .cache_req_valid_o(cache_req_valid[ClientLookup]),
      .cache_req_ready_i(cache_req_ready[ClientLookup]),
      .cache_req_o      (cache_req[ClientLookup]),
      .cache_rsp_valid_i(cache_rsp_valid[ClientLookup]),
      .cache_rsp_i      (cache_rsp),
      .events_o         (lookup_events),
      .clk_en_o         (unit_active[ActLookup])
  );

  // Clients not built yet stay idle
  for (genvar client = 1; client < NumCacheClients; client++) begin : g_idle_client
    assign cache_req_valid[client] = 1'b0;
    assign cache_req[client]       = '0;
  end

  // Descriptor cache
  thb_dcache u_dcache (
      .clk_i,
      .rst_ni,
      .req_valid_i     (cache_req_valid),
      .req_ready_o     (cache_req_ready),
      .req_i           (cache_req),
      .rsp_valid_o     (cache_rsp_valid),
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
      .clk_en_o        (unit_active[ActCache])
  );

  // AXI4 master
  thb_axi_master u_axi_master (
      .clk_i,
      .rst_ni,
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
      .clk_en_o        (unit_active[ActAxi])
  );

  // Flash command unit not built yet
  assign flash_cmd_valid_o = 1'b0;
  assign flash_cmd_o = '0;
  assign flash_cpl_ready_o = 1'b0;

  // Units not built yet
  assign unit_active[NumActivity-1:ActUpdate] = '0;

  assign events = fe_events | lookup_events | cache_events | axi_events;

  // Register unit
  thb_regs u_regs (
      .clk_i,
      .rst_ni,
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pprot_i,
      .prdata_o,
      .pready_o,
      .pslverr_o,
      .cfg_o        (cfg),
      .events_i     (events),
      .unit_active_i(unit_active),
      .irq_o
  );

endmodule
