// Heap allocator with the descriptor cache and AXI4 master, with flat ports
`include "thb_assert.svh"

module tb_heap_top
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Heap regions
    input logic [AddrW-1:0] heap_base_i,
    input logic [AddrW-1:0] heap_size_i,
    input logic [AddrW-1:0] heap_meta_base_i,

    // Heap allocator
    input  logic                  init_i,
    input  logic                  reload_i,
    input  logic                  alloc_req_valid_i,
    output logic                  alloc_req_ready_o,
    input  logic [SizeClassW-1:0] alloc_class_i,
    output logic                  alloc_rsp_valid_o,
    output logic                  alloc_rsp_ok_o,
    output logic [ DirEntryW-1:0] alloc_rsp_offset_o,
    input  logic                  free_valid_i,
    output logic                  free_ready_o,
    input  logic [SizeClassW-1:0] free_class_i,
    input  logic [ DirEntryW-1:0] free_offset_i,
    input  logic                  spill_req_i,
    output logic                  spill_done_o,
    output logic                  heap_exhausted_o,
    output logic                  heap_mem_err_o,
    output logic                  heap_other_event_o,
    output logic                  heap_clk_en_o,

    // The heap's cache port, observed
    output logic heap_cache_req_valid_o,
    output logic heap_cache_req_ready_o,
    output logic heap_cache_rsp_valid_o,

    // A second cache client for other traffic and flushes
    input  logic                   other_req_valid_i,
    output logic                   other_req_ready_o,
    input  logic [            2:0] other_req_op_i,
    input  logic [CacheReqIdW-1:0] other_req_id_i,
    input  logic [  LineAddrW-1:0] other_req_line_i,
    output logic                   other_rsp_valid_o,
    output logic [            1:0] other_rsp_status_o,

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

    output logic cache_clk_en_o,
    output logic axi_clk_en_o
);

  localparam int unsigned OtherClient = 32'(ClientLookup);

  thb_cfg_t cfg;
  always_comb begin
    cfg                = '0;
    cfg.heap_base      = heap_base_i;
    cfg.heap_size      = heap_size_i;
    cfg.heap_meta_base = heap_meta_base_i;
  end

  // Cache clients: the heap and one request port of the testbench
  logic           [NumCacheClients-1:0] req_valid;
  logic           [NumCacheClients-1:0] req_ready;
  thb_cache_req_t [NumCacheClients-1:0] req;
  logic           [NumCacheClients-1:0] rsp_valid;
  thb_cache_rsp_t                       rsp;
  thb_cache_req_t                       heap_req;
  logic                                 heap_req_valid;
  thb_cache_req_t                       other_req;

  always_comb begin
    other_req              = '0;
    other_req.op           = thb_cache_op_e'(other_req_op_i);
    other_req.id           = other_req_id_i;
    other_req.line         = other_req_line_i;

    req_valid              = '0;
    req                    = '0;
    req_valid[ClientHeap]  = heap_req_valid;
    req[ClientHeap]        = heap_req;
    req_valid[OtherClient] = other_req_valid_i;
    req[OtherClient]       = other_req;
  end

  assign other_req_ready_o = req_ready[OtherClient];
  assign other_rsp_valid_o = rsp_valid[OtherClient];
  assign other_rsp_status_o = rsp.status;

  assign heap_cache_req_valid_o = heap_req_valid;
  assign heap_cache_req_ready_o = req_ready[ClientHeap];
  assign heap_cache_rsp_valid_o = rsp_valid[ClientHeap];

  // Heap allocator
  thb_heap_alloc_rsp_t alloc_rsp;
  thb_heap_free_t      free_req;
  thb_event_t          heap_events;
  thb_event_t          heap_other;

  assign free_req.size_class = free_class_i;
  assign free_req.offset     = free_offset_i;
  assign alloc_rsp_ok_o      = alloc_rsp.ok;
  assign alloc_rsp_offset_o  = alloc_rsp.offset;

  thb_heap u_heap (
      .clk_i,
      .rst_ni,
      .test_en_i        (1'b0),
      .cfg_i            (cfg),
      .init_i,
      .reload_i,
      .alloc_req_valid_i,
      .alloc_req_ready_o,
      .alloc_class_i,
      .alloc_rsp_valid_o,
      .alloc_rsp_o      (alloc_rsp),
      .free_valid_i,
      .free_ready_o,
      .free_i           (free_req),
      .spill_req_i,
      .spill_done_o,
      .cache_req_valid_o(heap_req_valid),
      .cache_req_ready_i(req_ready[ClientHeap]),
      .cache_req_o      (heap_req),
      .cache_rsp_valid_i(rsp_valid[ClientHeap]),
      .cache_rsp_i      (rsp),
      .events_o         (heap_events),
      .clk_en_o         (heap_clk_en_o)
  );

  assign heap_exhausted_o = heap_events.heap_exhausted;
  assign heap_mem_err_o   = heap_events.mem_err;
  always_comb begin
    heap_other                = heap_events;
    heap_other.heap_exhausted = 1'b0;
    heap_other.mem_err        = 1'b0;
  end
  assign heap_other_event_o = |heap_other;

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
  /* verilator lint_off UNUSEDSIGNAL */
  thb_event_t    cache_events;
  thb_event_t    axi_events;
  /* verilator lint_on UNUSEDSIGNAL */

  thb_dcache u_dcache (
      .clk_i,
      .rst_ni,
      .test_en_i       (1'b0),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_i           (req),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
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
      .clk_en_o        (cache_clk_en_o),
      .wb_stall_o      (),
      .blk_wait_o      (),
      .blk_lossy_i     (1'b0)
  );

  thb_axi_master u_axi_master (
      .clk_i,
      .rst_ni,
      .test_en_i       (1'b0),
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

  // The heap's clock must run whenever it answers or talks to the cache; its
  // enable output lags by a cycle
  `THB_ASSERT(HeapOnForResponse, alloc_rsp_valid_o |-> heap_clk_en_o)
  `THB_ASSERT(HeapOnForCacheResponse, rsp_valid[ClientHeap] |=> heap_clk_en_o)
  `THB_ASSERT(HeapOnWhileRequesting, heap_req_valid |=> heap_clk_en_o)
  `THB_ASSERT(
      HeapOnForAccept,
      (alloc_req_valid_i && alloc_req_ready_o) || (free_valid_i && free_ready_o) |=> heap_clk_en_o)

endmodule
