// Update engine with the heap allocator, descriptor cache and AXI master, with
// flat ports for the C++ harness
`include "thb_assert.svh"

module tb_update_top
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Configuration and timestamp
    input logic                  cfg_enable_i,
    input logic [      LbnW-1:0] cfg_lb_count_i,
    input logic [     AddrW-1:0] cfg_dir_base_i,
    input logic [     AddrW-1:0] cfg_heap_base_i,
    input logic [     AddrW-1:0] cfg_heap_size_i,
    input logic [     AddrW-1:0] cfg_heap_meta_base_i,
    input logic [TimestampW-1:0] timestamp_i,

    // Packer side
    input  logic                 upd_lu_valid_i,
    output logic                 upd_lu_ready_o,
    input  logic [          1:0] upd_lu_stream_i,
    input  logic                 upd_lu_last_i,
    input  logic [     TagW-1:0] upd_lu_tag_i,
    input  logic [     LpnW-1:0] upd_lu_lpn_i,
    input  logic [     PuaW-1:0] upd_lu_pua_i,
    input  logic [    SlotW-1:0] upd_lu_slot_i,
    input  logic [     PuaW-1:0] upd_lu_src_pua_i,
    input  logic [    SlotW-1:0] upd_lu_src_slot_i,
    input  logic [DirEntryW-1:0] upd_lu_scrub_dir_i,

    // Front end side
    output logic            excl_req_valid_o,
    input  logic            excl_req_ready_i,
    output logic [LbnW-1:0] excl_req_lbn_o,
    input  logic            excl_gnt_i,
    output logic            excl_rel_valid_o,
    output logic [LbnW-1:0] excl_rel_lbn_o,

    output logic             commit_valid_o,
    input  logic             commit_ready_i,
    output logic [ TagW-1:0] commit_tag_o,
    output logic [      2:0] commit_status_o,
    output logic [SlotW-1:0] commit_slot_o,
    output logic [ PuaW-1:0] commit_pua_o,

    // Block table side
    output logic                  blk_op_valid_o,
    input  logic                  blk_op_ready_i,
    output logic [           3:0] blk_op_o,
    output logic [      PbnW-1:0] blk_pbn_o,
    output logic [PbLuCountW-1:0] blk_count_o,

    // Heap controls
    input  logic heap_init_i,
    input  logic heap_spill_req_i,
    output logic heap_spill_done_o,

    // Between the update engine and the heap, observed
    output logic                  alloc_req_valid_o,
    output logic                  alloc_req_ready_o,
    output logic [SizeClassW-1:0] alloc_class_o,
    output logic                  alloc_rsp_valid_o,
    output logic                  alloc_rsp_ok_o,
    output logic [ DirEntryW-1:0] alloc_rsp_offset_o,
    output logic                  free_valid_o,
    output logic                  free_ready_o,
    output logic [SizeClassW-1:0] free_class_o,
    output logic [ DirEntryW-1:0] free_offset_o,

    // Update engine's cache port, observed
    output logic                   upd_cache_valid_o,
    output logic                   upd_cache_ready_o,
    output logic [            2:0] upd_cache_op_o,
    output logic [CacheReqIdW-1:0] upd_cache_id_o,
    output logic [  LineAddrW-1:0] upd_cache_line_o,
    output logic [  LineBytes-1:0] upd_cache_byte_en_o,
    output logic [      LineW-1:0] upd_cache_data_o,
    output logic [  LineWordW-1:0] upd_cache_cas_word_o,
    output logic [           31:0] upd_cache_cas_expect_o,
    output logic [           31:0] upd_cache_cas_new_o,
    output logic                   upd_cache_rsp_valid_o,
    output logic                   upd_cache_rsp_cas_ok_o,
    output logic [            1:0] upd_cache_rsp_status_o,

    // Heap's cache port, observed
    output logic                 heap_cache_valid_o,
    output logic                 heap_cache_ready_o,
    output logic [          2:0] heap_cache_op_o,
    output logic [LineAddrW-1:0] heap_cache_line_o,
    output logic                 heap_cache_rsp_valid_o,

    // Bench client on the cache (the scrub client's port)
    input  logic                   bench_req_valid_i,
    output logic                   bench_req_ready_o,
    input  logic [            2:0] bench_req_op_i,
    input  logic [CacheReqIdW-1:0] bench_req_id_i,
    input  logic [  LineAddrW-1:0] bench_req_line_i,
    input  logic [  LineBytes-1:0] bench_req_byte_en_i,
    input  logic [      LineW-1:0] bench_req_data_i,
    output logic                   bench_rsp_valid_o,
    output logic [CacheReqIdW-1:0] bench_rsp_id_o,
    output logic [            1:0] bench_rsp_status_o,
    output logic [      LineW-1:0] bench_rsp_data_o,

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

    // Status, events and clock enables
    output logic                          update_idle_o,
    output logic [$bits(thb_event_t)-1:0] update_events_o,
    output logic [$bits(thb_event_t)-1:0] heap_events_o,
    output logic [$bits(thb_event_t)-1:0] memory_events_o,
    output logic                          update_clk_en_o,
    output logic                          heap_clk_en_o,
    output logic                          cache_clk_en_o,
    output logic                          axi_clk_en_o,

    // Sequencer, decoder and writer states and the enable of the same cycle,
    // for the cost per phase
    output logic [                   4:0] update_state_o,
    output logic [                   3:0] update_dec_state_o,
    output logic [                   3:0] update_emit_state_o,
    output logic                          update_clk_en_now_o
);

  // Configuration
  thb_cfg_t cfg;
  always_comb begin
    cfg                = '0;
    cfg.enable         = cfg_enable_i;
    cfg.lb_count       = cfg_lb_count_i;
    cfg.dir_base       = cfg_dir_base_i;
    cfg.heap_base      = cfg_heap_base_i;
    cfg.heap_size      = cfg_heap_size_i;
    cfg.heap_meta_base = cfg_heap_meta_base_i;
  end

  // Packer LU
  thb_upd_lu_t upd_lu;
  always_comb begin
    upd_lu           = '0;
    upd_lu.stream    = thb_stream_e'(upd_lu_stream_i);
    upd_lu.last      = upd_lu_last_i;
    upd_lu.tag       = upd_lu_tag_i;
    upd_lu.lpn       = upd_lu_lpn_i;
    upd_lu.pua       = upd_lu_pua_i;
    upd_lu.slot      = upd_lu_slot_i;
    upd_lu.src_pua   = upd_lu_src_pua_i;
    upd_lu.src_slot  = upd_lu_src_slot_i;
    upd_lu.scrub_dir = upd_lu_scrub_dir_i;
  end

  // Cache clients: the update engine, the heap and the bench; the rest idle
  logic           [NumCacheClients-1:0] cache_req_valid;
  thb_cache_req_t [NumCacheClients-1:0] cache_req;
  thb_cache_rsp_t                       cache_rsp;

  // The idle clients' bits are left open
  // verilator lint_off UNUSEDSIGNAL
  logic           [NumCacheClients-1:0] cache_req_ready;
  logic           [NumCacheClients-1:0] cache_rsp_valid;
  // verilator lint_on UNUSEDSIGNAL

  thb_cache_req_t                       bench_req;
  always_comb begin
    bench_req         = '0;
    bench_req.op      = thb_cache_op_e'(bench_req_op_i);
    bench_req.id      = bench_req_id_i;
    bench_req.line    = bench_req_line_i;
    bench_req.byte_en = bench_req_byte_en_i;
    bench_req.data    = bench_req_data_i;
  end

  always_comb begin
    cache_req_valid           = '0;
    cache_req                 = '0;
    cache_req_valid[ClientScrub] = bench_req_valid_i;
    cache_req[ClientScrub]       = bench_req;
  end

  assign bench_req_ready_o  = cache_req_ready[ClientScrub];
  assign bench_rsp_valid_o  = cache_rsp_valid[ClientScrub];
  assign bench_rsp_id_o     = cache_rsp.id;
  assign bench_rsp_status_o = cache_rsp.status;
  assign bench_rsp_data_o   = cache_rsp.data;

  // Update engine
  logic                                 upd_cache_req_valid;
  thb_cache_req_t                       upd_cache_req;
  logic                                 alloc_req_valid;
  logic                                 alloc_req_ready;
  logic                [SizeClassW-1:0] alloc_class;
  logic                                 alloc_rsp_valid;
  thb_heap_alloc_rsp_t                  alloc_rsp;
  logic                                 free_valid;
  logic                                 free_ready;
  thb_heap_free_t                       free_req;
  thb_commit_t                          commit;
  thb_blk_op_t                          blk_op;
  thb_event_t                           update_events;
  thb_event_t                           heap_events;

  thb_update u_update (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i            (cfg),
      .timestamp_i,
      .upd_lu_valid_i,
      .upd_lu_ready_o,
      .upd_lu_i         (upd_lu),
      .excl_req_valid_o,
      .excl_req_ready_i,
      .excl_req_lbn_o,
      .excl_gnt_i,
      .excl_rel_valid_o,
      .excl_rel_lbn_o,
      .commit_valid_o,
      .commit_ready_i,
      .commit_o         (commit),
      .alloc_req_valid_o(alloc_req_valid),
      .alloc_req_ready_i(alloc_req_ready),
      .alloc_class_o    (alloc_class),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .free_valid_o     (free_valid),
      .free_ready_i     (free_ready),
      .free_o           (free_req),
      .blk_op_valid_o,
      .blk_op_ready_i,
      .blk_op_o         (blk_op),
      .cache_req_valid_o(upd_cache_req_valid),
      .cache_req_ready_i(cache_req_ready[ClientUpdate]),
      .cache_req_o      (upd_cache_req),
      .cache_rsp_valid_i(cache_rsp_valid[ClientUpdate]),
      .cache_rsp_i      (cache_rsp),
      .idle_o           (update_idle_o),
      .events_o         (update_events),
      .clk_en_o         (update_clk_en_o)
  );

  assign commit_tag_o    = commit.tag;
  assign commit_status_o = commit.status;
  assign commit_slot_o   = commit.slot;
  assign commit_pua_o    = commit.pua;
  assign blk_op_o        = blk_op.op;
  assign blk_pbn_o       = blk_op.pbn;
  assign blk_count_o     = blk_op.count;

  // Heap allocator
  logic           heap_cache_req_valid;
  thb_cache_req_t heap_cache_req;

  thb_heap u_heap (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .cfg_i            (cfg),
      .init_i           (heap_init_i),
      .reload_i         (1'b0),
      .spill_req_i      (heap_spill_req_i),
      .spill_done_o     (heap_spill_done_o),
      .alloc_req_valid_i(alloc_req_valid),
      .alloc_req_ready_o(alloc_req_ready),
      .alloc_class_i    (alloc_class),
      .alloc_rsp_valid_o(alloc_rsp_valid),
      .alloc_rsp_o      (alloc_rsp),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_i           (free_req),
      .cache_req_valid_o(heap_cache_req_valid),
      .cache_req_ready_i(cache_req_ready[ClientHeap]),
      .cache_req_o      (heap_cache_req),
      .cache_rsp_valid_i(cache_rsp_valid[ClientHeap]),
      .cache_rsp_i      (cache_rsp),
      .events_o         (heap_events),
      .clk_en_o         (heap_clk_en_o)
  );

  // Cache requests of both units on their own ports
  thb_cache_req_t [NumCacheClients-1:0] cache_req_all;
  logic           [NumCacheClients-1:0] cache_req_valid_all;
  always_comb begin
    cache_req_all                     = cache_req;
    cache_req_valid_all               = cache_req_valid;
    cache_req_all[ClientUpdate]       = upd_cache_req;
    cache_req_valid_all[ClientUpdate] = upd_cache_req_valid;
    cache_req_all[ClientHeap]         = heap_cache_req;
    cache_req_valid_all[ClientHeap]   = heap_cache_req_valid;
  end

  // Observed ports
  assign alloc_req_valid_o      = alloc_req_valid;
  assign alloc_req_ready_o      = alloc_req_ready;
  assign alloc_class_o          = alloc_class;
  assign alloc_rsp_valid_o      = alloc_rsp_valid;
  assign alloc_rsp_ok_o         = alloc_rsp.ok;
  assign alloc_rsp_offset_o     = alloc_rsp.offset;
  assign free_valid_o           = free_valid;
  assign free_ready_o           = free_ready;
  assign free_class_o           = free_req.size_class;
  assign free_offset_o          = free_req.offset;
  assign upd_cache_valid_o      = upd_cache_req_valid;
  assign upd_cache_ready_o      = cache_req_ready[ClientUpdate];
  assign upd_cache_op_o         = upd_cache_req.op;
  assign upd_cache_id_o         = upd_cache_req.id;
  assign upd_cache_line_o       = upd_cache_req.line;
  assign upd_cache_byte_en_o    = upd_cache_req.byte_en;
  assign upd_cache_data_o       = upd_cache_req.data;
  assign upd_cache_cas_word_o   = upd_cache_req.cas_word;
  assign upd_cache_cas_expect_o = upd_cache_req.cas_expect;
  assign upd_cache_cas_new_o    = upd_cache_req.cas_new;
  assign upd_cache_rsp_valid_o  = cache_rsp_valid[ClientUpdate];
  assign heap_cache_valid_o     = heap_cache_req_valid;
  assign heap_cache_ready_o     = cache_req_ready[ClientHeap];
  assign heap_cache_op_o        = heap_cache_req.op;
  assign heap_cache_line_o      = heap_cache_req.line;
  assign heap_cache_rsp_valid_o = cache_rsp_valid[ClientHeap];
  assign upd_cache_rsp_cas_ok_o = cache_rsp.cas_ok;
  assign upd_cache_rsp_status_o = cache_rsp.status;

  // Descriptor cache and AXI master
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

  thb_dcache u_dcache (
      .clk_i,
      .rst_ni,
      .test_en_i(1'b0),
      .req_valid_i     (cache_req_valid_all),
      .req_ready_o     (cache_req_ready),
      .req_i           (cache_req_all),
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
      .clk_en_o        (cache_clk_en_o),
      .wb_stall_o      (),
      .blk_wait_o      (),
      .blk_lossy_i     (1'b0)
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

  assign update_state_o      = 5'(u_update.state_q);
  assign update_dec_state_o  = 4'(u_update.u_decode.state_q);
  assign update_emit_state_o = 4'(u_update.u_emit.state_q);
  assign update_clk_en_now_o = u_update.clk_en;

  assign update_events_o = update_events;
  assign heap_events_o   = heap_events;
  assign memory_events_o = cache_events | axi_events;

  // Error injection into resident lines, as in the cache testbench
  localparam int unsigned MacroBits = 256;

  export "DPI-C" function tb_line_valid;
  export "DPI-C" function tb_tag_word;
  export "DPI-C" function tb_flip_bit;

  function automatic int tb_line_valid(input int set, input int way);
    return int'(u_dcache.u_state.valid_q[set][way]);
  endfunction

  `define TB_TAG_WORD(tile, column) \
    if (set / 128 == tile && word == column) \
      return u_dcache.u_tags.g_macros.g_row[tile].g_col[column].g_128x64.u_macro.mem[set % 128];

  `define TB_TAG_TILE(tile) \
    `TB_TAG_WORD(tile, 0) \
    `TB_TAG_WORD(tile, 1) \
    `TB_TAG_WORD(tile, 2) \
    `TB_TAG_WORD(tile, 3)

  function automatic longint unsigned tb_tag_word(input int set, input int word);
    `TB_TAG_TILE(0)
    `TB_TAG_TILE(1)
    `TB_TAG_TILE(2)
    `TB_TAG_TILE(3)
    return '0;
  endfunction

  `define TB_FLIP_BANK(bank) \
    if (bank_index == bank) begin \
      if (bit_index < MacroBits) begin \
        u_dcache.u_data.g_bank[bank].u_line.g_macros.g_row[0].g_col[0].g_256x256.u_macro.mem[row][bit_index] ^= 1'b1; \
      end else if (bit_index < LineW) begin \
        u_dcache.u_data.g_bank[bank].u_line.g_macros.g_row[0].g_col[1].g_256x256.u_macro.mem[row][bit_index - MacroBits] ^= 1'b1; \
      end else begin \
        u_dcache.u_data.g_bank[bank].u_check.g_macros.g_row[0].g_col[0].g_256x32.u_macro.mem[row][bit_index - LineW] ^= 1'b1; \
      end \
    end

  function automatic void tb_flip_bit(input int bank_index, input int row, input int bit_index);
    `TB_FLIP_BANK(0)
    `TB_FLIP_BANK(1)
    `TB_FLIP_BANK(2)
    `TB_FLIP_BANK(3)
    `TB_FLIP_BANK(4)
    `TB_FLIP_BANK(5)
    `TB_FLIP_BANK(6)
    `TB_FLIP_BANK(7)
    `TB_FLIP_BANK(8)
    `TB_FLIP_BANK(9)
    `TB_FLIP_BANK(10)
    `TB_FLIP_BANK(11)
    `TB_FLIP_BANK(12)
    `TB_FLIP_BANK(13)
    `TB_FLIP_BANK(14)
    `TB_FLIP_BANK(15)
  endfunction

  `undef TB_TAG_WORD
  `undef TB_TAG_TILE
  `undef TB_FLIP_BANK

  // Port rules the harness relies on
  `THB_ASSERT_HANDSHAKE(AllocHeld, alloc_req_valid, alloc_req_ready, alloc_class)
  `THB_ASSERT_HANDSHAKE(FreeHeld, free_valid, free_ready, free_req)
  `THB_ASSERT_HANDSHAKE(UpdateCacheHeld, upd_cache_req_valid, cache_req_ready[ClientUpdate],
                        upd_cache_req)
  `THB_ASSERT_HANDSHAKE(HeapCacheHeld, heap_cache_req_valid, cache_req_ready[ClientHeap],
                        heap_cache_req)
  `THB_ASSERT_HANDSHAKE(CommitHeld, commit_valid_o, commit_ready_i, commit)
  `THB_ASSERT_HANDSHAKE(BlockOpHeld, blk_op_valid_o, blk_op_ready_i, blk_op)
  `THB_ASSERT_HANDSHAKE(ExclusiveHeld, excl_req_valid_o, excl_req_ready_i, excl_req_lbn_o)
  `THB_ASSERT_KNOWN(UpdateValidsKnown, {upd_lu_ready_o, excl_req_valid_o, excl_rel_valid_o,
                                        commit_valid_o, alloc_req_valid, free_valid,
                                        blk_op_valid_o, upd_cache_req_valid, update_idle_o})

endmodule
