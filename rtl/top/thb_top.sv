// Thuban-FTL top level
module thb_top
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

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

  `include "thb_assert.svh"

  logic                                      rst_n;
  thb_cfg_t                                  cfg;
  thb_cfg_t                                  fe_cfg;
  thb_cmd_t                                  cmd;
  logic                [     TimestampW-1:0] timestamp;

  // Lookup path
  logic                                      lookup_req_valid;
  logic                                      lookup_req_ready;
  thb_lookup_req_t                           lookup_req;
  logic                                      lookup_rsp_valid;
  logic                                      lookup_rsp_ready;
  thb_lookup_rsp_t                           lookup_rsp;
  logic                                      unlock_valid;
  logic                                      unlock_ready;
  thb_unlock_t                               unlock;

  // Front end to packer and update engine
  logic                                      host_lu_valid;
  logic                                      host_lu_ready;
  thb_host_lu_t                              host_lu;
  logic                                      flush;
  logic                                      commit_valid;
  logic                                      commit_ready;
  thb_commit_t                               commit;
  logic                                      excl_req_valid;
  logic                                      excl_req_ready;
  logic                [           LbnW-1:0] excl_req_lbn;
  logic                                      excl_gnt;
  logic                                      excl_rel_valid;
  logic                [           LbnW-1:0] excl_rel_lbn;

  // Packer to update engine
  logic                                      upd_lu_valid;
  logic                                      upd_lu_ready;
  thb_upd_lu_t                               upd_lu;

  // Heap allocator
  logic                                      alloc_req_valid;
  logic                                      alloc_req_ready;
  logic                [     SizeClassW-1:0] alloc_class;
  logic                                      alloc_rsp_valid;
  thb_heap_alloc_rsp_t                       alloc_rsp;
  logic                                      free_valid;
  logic                                      free_ready;
  thb_heap_free_t                            heap_free;
  logic                                      heap_init;

  // Block table
  logic                [  NumBlkSources-1:0] blk_op_valid;
  logic                [  NumBlkSources-1:0] blk_op_ready;
  thb_blk_op_t         [  NumBlkSources-1:0] blk_op;
  logic                [     NumStreams-1:0] pb_req_valid;
  logic                [     NumStreams-1:0] pb_req_ready;
  logic                [     NumStreams-1:0] pb_gnt_valid;
  thb_pb_grant_t                             pb_gnt;
  logic                [           PbnW-1:0] free_count;
  logic                                      gc_needed;
  logic                                      host_stall;
  logic                                      pool_dry;
  logic                                      host_low;
  logic                                      drive_full_state;
  logic                                      drive_full;
  logic              [            1:0]       gc_held;
  logic [thb_packer_pkg::GcUnitsW-1:0]       gc_units;
  logic                                      gc_drained;
  logic              [ NumStreams-1:0]       pb_req_repl;
  logic                                      format_refused;
  logic                                      wb_stall;
  logic                                      blocks_slot_wait;
  logic                                      counts_lost;

  // Flash command clients
  logic                [NumFlashClients-1:0] fcmd_valid;
  logic                [NumFlashClients-1:0] fcmd_ready;
  thb_flash_cmd_t      [NumFlashClients-1:0] fcmd;
  logic                [NumFlashClients-1:0] fcpl_valid;
  logic                [NumFlashClients-1:0] fcpl_ready;
  thb_flash_cpl_t                            fcpl;

  // Format, checkpoint and recovery
  logic                                      format_busy;
  logic                                      format_done;
  logic                                      blocks_idle;
  logic                                      update_idle;
  logic                                      scrub_token;
  logic                                      ckpt_token;
  logic                                      ckpt_busy;
  logic                                      flush_busy;
  logic                                      ckpt_hold;
  logic                                      ckpt_end;
  logic                                      packer_quiet;
  logic                                      packer_rest;
  logic                                      rebuilding;
  logic                                      write_busy_q;
  logic                [               3:0] wb_open_q;
  logic                                      gc_quiet;
  thb_wr_snapshot_t                          snapshot;
  logic                [NumStreams-1:0][SerialW-1:0] serial_next;
  logic                [NumStreams-1:0][SerialW-1:0] erase_floor;
  logic                [       CkptGenW-1:0] ckpt_gen;
  logic                                      spill_req;
  logic                                      spill_done;
  logic                                      gc_ckpt_req;
  logic                                      gc_aside;
  logic                                      gc_released_valid;
  logic                 [PbnW-1:0]           gc_released_pbn;
  logic                                      gc_released_take;
  logic                                      recover_busy;
  logic                                      recover_done;
  logic                                      recover_load;
  logic                [       CkptGenW-1:0] recover_gen;
  logic                [NumStreams-1:0][SerialW-1:0] recover_floor;
  logic                [    CkptAnchorW-1:0] recover_anchor;
  logic                [             PosW:0] recover_write;
  logic                [    CkptAnchors-1:0] recover_anchor_bad;
  logic                [      CkptAnchorW:0] recover_next;
  logic                [           PbnW-1:0] recover_image_pbs;
  logic                                      recover_image_valid;
  logic                [      CkptListW-1:0] recover_image_index;
  logic                [           PbnW-1:0] recover_image_pbn;
  logic                [       CkptGenW-1:0] format_gen;
  logic                                      ckpt_pb_req;
  logic                                      ckpt_pb_ready;
  logic                                      ckpt_pb_gnt;
  logic                [           PbnW-1:0] ckpt_need;
  logic                                      ckpt_release;
  logic                                      ckpt_blk_valid;
  thb_blk_op_t                               ckpt_blk_op;
  logic                                      rebuild;
  logic                [NumStreams-1:0][SerialW-1:0] rebuild_serial;
  logic                                      seq_load_valid;
  logic                [           SeqW-1:0] seq_load;
  logic                                      active_format;
  logic                                      active_ckpt;
  logic                                      active_recover;
  logic                                      ckpt_owns;
  logic                                      ckpt_pending;
  logic                                      ckpt_status_busy;

  // Owners of the shared checkpoint ports, one at a time
  logic                                      fmt_fcmd_valid;
  thb_flash_cmd_t                            fmt_fcmd;
  logic                                      fmt_fcpl_ready;
  logic                                      fmt_cache_valid;
  thb_cache_req_t                            fmt_cache_req;
  logic                                      fmt_blk_valid;
  thb_blk_op_t                               fmt_blk_op;
  logic                                      ckpt_fcmd_valid;
  thb_flash_cmd_t                            ckpt_fcmd;
  logic                                      ckpt_fcpl_ready;
  logic                                      ckpt_cache_valid;
  thb_cache_req_t                            ckpt_cache_req;
  logic                                      rec_fcmd_valid;
  thb_flash_cmd_t                            rec_fcmd;
  logic                                      rec_fcpl_ready;
  logic                                      rec_cache_valid;
  thb_cache_req_t                            rec_cache_req;
  logic                                      rec_blk_valid;
  thb_blk_op_t                               rec_blk_op;

  // Update engine input: the packer, or recovery while it replays
  logic                                      pk_upd_valid;
  logic                                      pk_upd_ready;
  thb_upd_lu_t                               pk_upd_lu;
  logic                                      rec_upd_valid;
  logic                                      rec_upd_ready;
  thb_upd_lu_t                               rec_upd_lu;
  logic                                      upd_commit_valid;
  logic                                      upd_commit_ready;
  logic                                      rec_commit_ready;

  // Scrub
  logic                                      scrub_arm;
  logic                                      scrub_room;
  logic                                      scrub_pending;
  logic                                      scrub_drain;
  logic                                      scrub_busy;
  logic                                      scrub_lu_valid;
  logic                                      scrub_lu_ready;
  thb_reloc_lu_t                             scrub_lu;
  logic                                      fence_req;
  logic                [           PbnW-1:0] fence_pbn;
  logic                                      fence_ack;
  logic                                      gc_close;
  logic                                      gc_busy;
  logic                                      gc_bg_req_valid;
  logic                                      gc_bg_req_ready;
  thb_bg_req_t                               gc_bg_req;
  logic                                      gc_bg_rsp_valid;
  logic                                      gc_bg_rsp_ready;
  logic                                      scrub_bg_req_valid;
  logic                                      scrub_bg_req_ready;
  thb_bg_req_t                               scrub_bg_req;
  logic                                      scrub_bg_rsp_valid;
  logic                                      scrub_bg_rsp_ready;
  thb_event_t                                scrub_events;
  thb_event_t                                ckpt_events;
  thb_event_t                                recover_events;

  // GC
  logic                                      victim_req_valid;
  logic                                      victim_req_ready;
  logic                                      victim_rsp_valid;
  logic                                      victim_found;
  thb_victim_t                               victim;
  logic                                      pgs_req_valid;
  logic                                      pgs_req_ready;
  logic                [           PbnW-1:0] pgs_req_pbn;
  logic                                      pgs_rsp_valid;
  logic                [     PbLuCountW-1:0] pgs_rsp_curpgs;
  logic                                      bg_req_valid;
  logic                                      bg_req_ready;
  thb_bg_req_t                               bg_req;
  logic                                      bg_rsp_valid;
  logic                                      bg_rsp_ready;
  thb_lookup_rsp_t                           bg_rsp;
  logic                [        NumTags-1:0] fence_tags;
  logic                                      gc_lu_valid;
  logic                                      gc_lu_ready;
  thb_reloc_lu_t                             gc_lu;
  thb_event_t                                gc_events;

  // Descriptor cache clients
  logic                [NumCacheClients-1:0] cache_req_valid;
  logic                [NumCacheClients-1:0] cache_req_ready;
  thb_cache_req_t      [NumCacheClients-1:0] cache_req;
  logic                [NumCacheClients-1:0] cache_rsp_valid;
  thb_cache_rsp_t                            cache_rsp;

  // Cache to AXI master
  logic                                      fill_req_valid;
  logic                                      fill_req_ready;
  thb_fill_req_t                             fill_req;
  logic                                      fill_wake;
  logic                                      fill_rsp_valid;
  thb_fill_rsp_t                             fill_rsp;
  logic                                      wb_req_valid;
  logic                                      wb_req_ready;
  thb_wb_req_t                               wb_req;
  logic                                      wb_rsp_valid;
  thb_wb_rsp_t                               wb_rsp;

  // Events and activity
  thb_event_t                                fe_events;
  thb_event_t                                lookup_events;
  thb_event_t                                cache_events;
  thb_event_t                                axi_events;
  thb_event_t                                update_events;
  thb_event_t                                heap_events;
  thb_event_t                                packer_events;
  thb_event_t                                blocks_events;
  thb_event_t                                flash_events;
  thb_event_t                                format_events;
  thb_event_t                                events;
  logic                [    NumActivity-1:0] unit_active;

  // The translation ports stay offline while format or recovery rewrites the
  // directory
  always_comb begin
    fe_cfg        = cfg;
    fe_cfg.enable = cfg.enable && !format_busy && !recover_busy;
  end

  // Format and recovery build new tables, so the write streams and GC drop
  // the PBs they hold and the block table serves no PB request meanwhile
  assign rebuilding = format_busy || recover_busy;

  // FORMAT and RECOVER are refused unless the write path is at rest. A PB
  // request may wait at the reserve for good, so it does not count. A
  // write-back still on its way to DRAM counts, because it could land after
  // recovery has read the image back over the same line.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      write_busy_q <= 1'b1;
      wb_open_q    <= '0;
    end else begin
      write_busy_q <= !packer_rest || !update_idle || !blocks_idle || unit_active[ActHeap] ||
          wb_req_valid || wb_open_q != '0;
      wb_open_q    <= wb_open_q + 4'(wb_req_valid && wb_req_ready) - 4'(wb_rsp_valid);
    end
  end

  // Reset synchronizer: every unit leaves reset on one edge of clk_i
  thb_reset_sync u_reset_sync (
      .clk_i,
      .rst_ni,
      .test_en_i,
      .rst_no   (rst_n)
  );

  // Front end
  thb_fe u_fe (
      .clk_i,
      .rst_ni            (rst_n),
      .test_en_i,
      .cfg_i             (fe_cfg),
      .drive_full_i      (drive_full),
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
      .bg_req_valid_i    (bg_req_valid),
      .bg_req_ready_o    (bg_req_ready),
      .bg_req_i          (bg_req),
      .bg_rsp_valid_o    (bg_rsp_valid),
      .bg_rsp_ready_i    (bg_rsp_ready),
      .bg_rsp_o          (bg_rsp),
      .fence_tags_o      (fence_tags),
      .host_lu_valid_o   (host_lu_valid),
      .host_lu_ready_i   (host_lu_ready),
      .host_lu_o         (host_lu),
      .flush_o           (flush),
      .commit_valid_i    (commit_valid),
      .commit_ready_o    (commit_ready),
      .commit_i          (commit),
      .excl_req_valid_i  (excl_req_valid),
      .excl_req_ready_o  (excl_req_ready),
      .excl_req_lbn_i    (excl_req_lbn),
      .excl_gnt_o        (excl_gnt),
      .excl_rel_valid_i  (excl_rel_valid),
      .excl_rel_lbn_i    (excl_rel_lbn),
      .events_o          (fe_events),
      .clk_en_o          (unit_active[ActFe])
  );

  // Lookup engine
  thb_lookup u_lookup (
      .clk_i,
      .rst_ni           (rst_n),
      .test_en_i,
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

  // Write packer
  thb_packer u_packer (
      .clk_i,
      .rst_ni           (rst_n),
      .test_en_i,
      .cfg_i            (cfg),
      .timestamp_i      (timestamp),
      .host_lu_valid_i  (host_lu_valid),
      .host_lu_ready_o  (host_lu_ready),
      .host_lu_i        (host_lu),
      .flush_i          (flush),
      .gc_lu_valid_i    (gc_lu_valid),
      .gc_lu_ready_o    (gc_lu_ready),
      .gc_lu_i          (gc_lu),
      .scrub_lu_valid_i (scrub_lu_valid),
      .scrub_lu_ready_o (scrub_lu_ready),
      .scrub_lu_i       (scrub_lu),
      .close_i          (gc_close),
      .scrub_arm_i      (scrub_arm),
      .scrub_room_o     (scrub_room),
      .scrub_pending_o  (scrub_pending),
      .scrub_drain_o    (scrub_drain),
      .hold_i           (ckpt_hold),
      .quiet_o          (packer_quiet),
      .snapshot_o       (snapshot),
      .seq_load_valid_i (seq_load_valid),
      .seq_load_i       (seq_load),
      .clear_i          (rebuilding),
      .pb_req_valid_o   (pb_req_valid),
      .pb_req_repl_o    (pb_req_repl),
      .gc_held_o        (gc_held),
      .gc_units_o       (gc_units),
      .gc_drained_o     (gc_drained),
      .host_low_o       (host_low),
      .pb_req_ready_i   (pb_req_ready),
      .pb_gnt_valid_i   (pb_gnt_valid),
      .pb_gnt_i         (pb_gnt),
      .blk_op_valid_o   (blk_op_valid[BlkSrcPacker]),
      .blk_op_ready_i   (blk_op_ready[BlkSrcPacker]),
      .blk_op_o         (blk_op[BlkSrcPacker]),
      .flash_cmd_valid_o(fcmd_valid[FlashClientPacker]),
      .flash_cmd_ready_i(fcmd_ready[FlashClientPacker]),
      .flash_cmd_o      (fcmd[FlashClientPacker]),
      .flash_cpl_valid_i(fcpl_valid[FlashClientPacker]),
      .flash_cpl_ready_o(fcpl_ready[FlashClientPacker]),
      .flash_cpl_i      (fcpl),
      .upd_lu_valid_o   (pk_upd_valid),
      .upd_lu_ready_i   (pk_upd_ready),
      .upd_lu_o         (pk_upd_lu),
      .idle_o           (),
      .rest_o           (packer_rest),
      .events_o         (packer_events),
      .clk_en_o         (unit_active[ActPacker])
  );

  // Update engine
  thb_update u_update (
      .clk_i,
      .rst_ni           (rst_n),
      .test_en_i,
      .cfg_i            (cfg),
      .timestamp_i      (timestamp),
      .upd_lu_valid_i   (upd_lu_valid),
      .upd_lu_ready_o   (upd_lu_ready),
      .upd_lu_i         (upd_lu),
      .excl_req_valid_o (excl_req_valid),
      .excl_req_ready_i (excl_req_ready),
      .excl_req_lbn_o   (excl_req_lbn),
      .excl_gnt_i       (excl_gnt),
      .excl_rel_valid_o (excl_rel_valid),
      .excl_rel_lbn_o   (excl_rel_lbn),
      .commit_valid_o   (upd_commit_valid),
      .commit_ready_i   (upd_commit_ready),
      .commit_o         (commit),
      .alloc_req_valid_o(alloc_req_valid),
      .alloc_req_ready_i(alloc_req_ready),
      .alloc_class_o    (alloc_class),
      .alloc_rsp_valid_i(alloc_rsp_valid),
      .alloc_rsp_i      (alloc_rsp),
      .free_valid_o     (free_valid),
      .free_ready_i     (free_ready),
      .free_o           (heap_free),
      .blk_op_valid_o   (blk_op_valid[BlkSrcUpdate]),
      .blk_op_ready_i   (blk_op_ready[BlkSrcUpdate]),
      .blk_op_o         (blk_op[BlkSrcUpdate]),
      .cache_req_valid_o(cache_req_valid[ClientUpdate]),
      .cache_req_ready_i(cache_req_ready[ClientUpdate]),
      .cache_req_o      (cache_req[ClientUpdate]),
      .cache_rsp_valid_i(cache_rsp_valid[ClientUpdate]),
      .cache_rsp_i      (cache_rsp),
      .idle_o           (update_idle),
      .events_o         (update_events),
      .clk_en_o         (unit_active[ActUpdate])
  );

  // Heap allocator
  thb_heap u_heap (
      .clk_i,
      .rst_ni           (rst_n),
      .test_en_i,
      .cfg_i            (cfg),
      .init_i           (heap_init),
      .reload_i         (cmd.recover),
      .alloc_req_valid_i(alloc_req_valid),
      .alloc_req_ready_o(alloc_req_ready),
      .alloc_class_i    (alloc_class),
      .alloc_rsp_valid_o(alloc_rsp_valid),
      .alloc_rsp_o      (alloc_rsp),
      .free_valid_i     (free_valid),
      .free_ready_o     (free_ready),
      .free_i           (heap_free),
      .spill_req_i      (spill_req),
      .spill_done_o     (spill_done),
      .cache_req_valid_o(cache_req_valid[ClientHeap]),
      .cache_req_ready_i(cache_req_ready[ClientHeap]),
      .cache_req_o      (cache_req[ClientHeap]),
      .cache_rsp_valid_i(cache_rsp_valid[ClientHeap]),
      .cache_rsp_i      (cache_rsp),
      .events_o         (heap_events),
      .clk_en_o         (unit_active[ActHeap])
  );

  // Update engine input and commit routing during recovery
  always_comb begin
    upd_lu_valid     = recover_busy ? rec_upd_valid : pk_upd_valid;
    upd_lu           = recover_busy ? rec_upd_lu : pk_upd_lu;
    pk_upd_ready     = !recover_busy && upd_lu_ready;
    rec_upd_ready    = recover_busy && upd_lu_ready;
    commit_valid     = !recover_busy && upd_commit_valid;
    upd_commit_ready = recover_busy ? rec_commit_ready : commit_ready;
  end

  // Background lookups of GC and scrub
  thb_bg_arb u_bg_arb (
      .clk_i,
      .rst_ni           (rst_n),
      .gc_req_valid_i   (gc_bg_req_valid),
      .gc_req_ready_o   (gc_bg_req_ready),
      .gc_req_i         (gc_bg_req),
      .gc_rsp_valid_o   (gc_bg_rsp_valid),
      .gc_rsp_ready_i   (gc_bg_rsp_ready),
      .scrub_req_valid_i(scrub_bg_req_valid),
      .scrub_req_ready_o(scrub_bg_req_ready),
      .scrub_req_i      (scrub_bg_req),
      .scrub_rsp_valid_o(scrub_bg_rsp_valid),
      .scrub_rsp_ready_i(scrub_bg_rsp_ready),
      .req_valid_o      (bg_req_valid),
      .req_ready_i      (bg_req_ready),
      .req_o            (bg_req),
      .rsp_valid_i      (bg_rsp_valid),
      .rsp_ready_o      (bg_rsp_ready),
      .rsp_i            (bg_rsp)
  );

  // Scrub engine
  thb_scrub u_scrub (
      .clk_i,
      .rst_ni           (rst_n),
      .test_en_i,
      .cfg_i            (cfg),
      .timestamp_i      (timestamp),
      .token_i          (scrub_token),
      .gc_needed_i      (gc_needed),
      .clear_i          (cmd.format || cmd.recover),
      .arm_o            (scrub_arm),
      .room_i           (scrub_room),
      .pending_i        (scrub_pending),
      .fence_req_i      (fence_req),
      .fence_pbn_i      (fence_pbn),
      .fence_ack_o      (fence_ack),
      .bg_req_valid_o   (scrub_bg_req_valid),
      .bg_req_ready_i   (scrub_bg_req_ready),
      .bg_req_o         (scrub_bg_req),
      .bg_rsp_valid_i   (scrub_bg_rsp_valid),
      .bg_rsp_ready_o   (scrub_bg_rsp_ready),
      .bg_rsp_i         (bg_rsp),
      .cache_req_valid_o(cache_req_valid[ClientScrub]),
      .cache_req_ready_i(cache_req_ready[ClientScrub]),
      .cache_req_o      (cache_req[ClientScrub]),
      .cache_rsp_valid_i(cache_rsp_valid[ClientScrub]),
      .cache_rsp_i      (cache_rsp),
      .flash_cmd_valid_o(fcmd_valid[FlashClientScrub]),
      .flash_cmd_ready_i(fcmd_ready[FlashClientScrub]),
      .flash_cmd_o      (fcmd[FlashClientScrub]),
      .flash_cpl_valid_i(fcpl_valid[FlashClientScrub]),
      .flash_cpl_ready_o(fcpl_ready[FlashClientScrub]),
      .flash_cpl_i      (fcpl),
      .scrub_lu_valid_o (scrub_lu_valid),
      .scrub_lu_ready_i (scrub_lu_ready),
      .scrub_lu_o       (scrub_lu),
      .busy_o           (scrub_busy),
      .events_o         (scrub_events),
      .clk_en_o         (unit_active[ActScrub])
  );

  // GC relocation engine. Its set-aside victims are released by the end of a
  // checkpoint and erased by that checkpoint's release.
  thb_gc u_gc (
      .clk_i,
      .rst_ni            (rst_n),
      .test_en_i,
      .cfg_i             (cfg),
      .gc_needed_i       (gc_needed),
      .host_stall_i      (host_stall),
      .pool_dry_i        (pool_dry),
      .lost_i            (counts_lost),
      .victim_req_valid_o(victim_req_valid),
      .victim_req_ready_i(victim_req_ready),
      .victim_rsp_valid_i(victim_rsp_valid),
      .victim_found_i    (victim_found),
      .victim_i          (victim),
      .pgs_req_valid_o   (pgs_req_valid),
      .pgs_req_ready_i   (pgs_req_ready),
      .pgs_req_pbn_o     (pgs_req_pbn),
      .pgs_rsp_valid_i   (pgs_rsp_valid),
      .pgs_rsp_curpgs_i  (pgs_rsp_curpgs),
      .blk_op_valid_o    (blk_op_valid[BlkSrcGc]),
      .blk_op_ready_i    (blk_op_ready[BlkSrcGc]),
      .blk_op_o          (blk_op[BlkSrcGc]),
      .flash_cmd_valid_o (fcmd_valid[FlashClientGc]),
      .flash_cmd_ready_i (fcmd_ready[FlashClientGc]),
      .flash_cmd_o       (fcmd[FlashClientGc]),
      .flash_cpl_valid_i (fcpl_valid[FlashClientGc]),
      .flash_cpl_ready_o (fcpl_ready[FlashClientGc]),
      .flash_cpl_i       (fcpl),
      .bg_req_valid_o    (gc_bg_req_valid),
      .bg_req_ready_i    (gc_bg_req_ready),
      .bg_req_o          (gc_bg_req),
      .bg_rsp_valid_i    (gc_bg_rsp_valid),
      .bg_rsp_ready_o    (gc_bg_rsp_ready),
      .bg_rsp_i          (bg_rsp),
      .fence_tags_i      (fence_tags),
      .rel_fire_i        (rel_valid_i && rel_ready_o),
      .rel_tag_i,
      .gc_lu_valid_o     (gc_lu_valid),
      .gc_lu_ready_i     (gc_lu_ready),
      .gc_lu_o           (gc_lu),
      .hold_i            (ckpt_hold),
      .quiet_o           (gc_quiet),
      .erase_floor_i     (erase_floor),
      .ckpt_req_o        (gc_ckpt_req),
      .ckpt_done_i       (ckpt_end),
      .ckpt_commit_i     (ckpt_events.ckpt_done),
      .ckpt_fail_i       (ckpt_events.ckpt_fail),
      .aside_o           (gc_aside),
      .released_valid_o  (gc_released_valid),
      .released_pbn_o    (gc_released_pbn),
      .released_take_i   (gc_released_take),
      .clear_i           (rebuilding),
      .fence_req_o       (fence_req),
      .fence_pbn_o       (fence_pbn),
      .fence_ack_i       (fence_ack),
      .close_o           (gc_close),
      .scrub_pending_i   (scrub_drain),
      .drained_i         (gc_drained),
      .busy_o            (gc_busy),
      .events_o          (gc_events),
      .clk_en_o          (unit_active[ActGc])
  );

  // Block table
  thb_blocks u_blocks (
      .clk_i,
      .rst_ni            (rst_n),
      .test_en_i,
      .cfg_i             (cfg),
      .op_valid_i        (blk_op_valid),
      .op_ready_o        (blk_op_ready),
      .op_i              (blk_op),
      .pb_req_valid_i    (pb_req_valid),
      .pb_req_repl_i     (pb_req_repl),
      .gc_held_i         (gc_held),
      .gc_units_i        (gc_units),
      .pb_req_ready_o    (pb_req_ready),
      .pb_gnt_valid_o    (pb_gnt_valid),
      .pb_gnt_o          (pb_gnt),
      .pb_hold_i         (rebuilding),
      .victim_req_valid_i(victim_req_valid),
      .victim_req_ready_o(victim_req_ready),
      .victim_rsp_valid_o(victim_rsp_valid),
      .victim_found_o    (victim_found),
      .victim_o          (victim),
      .free_count_o      (free_count),
      .ckpt_req_valid_i  (ckpt_pb_req),
      .ckpt_req_ready_o  (ckpt_pb_ready),
      .ckpt_gnt_valid_o  (ckpt_pb_gnt),
      .ckpt_need_i       (ckpt_need),
      .ckpt_release_i    (ckpt_release),
      .gc_needed_o       (gc_needed),
      .host_stall_o      (host_stall),
      .gc_busy_i         (gc_busy),
      .gc_aside_i        (gc_aside),
      .host_low_i        (host_low),
      .full_o            (drive_full_state),
      .pool_dry_o        (pool_dry),
      .pgs_req_valid_i   (pgs_req_valid),
      .pgs_req_ready_o   (pgs_req_ready),
      .pgs_req_pbn_i     (pgs_req_pbn),
      .pgs_rsp_valid_o   (pgs_rsp_valid),
      .pgs_rsp_curpgs_o  (pgs_rsp_curpgs),
      .serial_next_o     (serial_next),
      .rebuild_i         (rebuild),
      .serial_next_i     (rebuild_serial),
      .idle_o            (blocks_idle),
      .cache_req_valid_o (cache_req_valid[ClientBlock]),
      .cache_req_ready_i (cache_req_ready[ClientBlock]),
      .cache_req_o       (cache_req[ClientBlock]),
      .cache_rsp_valid_i (cache_rsp_valid[ClientBlock]),
      .cache_rsp_i       (cache_rsp),
      .slot_wait_i       (blocks_slot_wait),
      .lost_o            (counts_lost),
      .events_o          (blocks_events),
      .clk_en_o          (unit_active[ActBlock])
  );

  // Format
  thb_format u_format (
      .clk_i,
      .rst_ni           (rst_n),
      .test_en_i,
      .cfg_i            (cfg),
      .start_i          (cmd.format),
      .busy_o           (format_busy),
      .blk_idle_i       (blocks_idle),
      .free_count_i     (free_count),
      .heap_init_o      (heap_init),
      .blk_op_valid_o   (fmt_blk_valid),
      .blk_op_ready_i   (blk_op_ready[BlkSrcFormat]),
      .blk_op_o         (fmt_blk_op),
      .flash_cmd_valid_o(fmt_fcmd_valid),
      .flash_cmd_ready_i(fcmd_ready[FlashClientCkpt]),
      .flash_cmd_o      (fmt_fcmd),
      .flash_cpl_valid_i(fcpl_valid[FlashClientCkpt] && format_busy),
      .flash_cpl_ready_o(fmt_fcpl_ready),
      .flash_cpl_i      (fcpl),
      .cache_req_valid_o(fmt_cache_valid),
      .cache_req_ready_i(cache_req_ready[ClientCkpt]),
      .cache_req_o      (fmt_cache_req),
      .cache_rsp_valid_i(cache_rsp_valid[ClientCkpt] && format_busy),
      .cache_rsp_i      (cache_rsp),
      .events_o         (format_events),
      .format_gen_o     (format_gen),
      .cfg_refused_o    (format_refused),
      .clk_en_o         (active_format)
  );

  // A refused format chains no checkpoint
  assign format_done = format_events.format_done && !format_refused;

  // Writes are refused while the drive is full and the host holds no room
  assign drive_full = drive_full_state && host_low;

  // Completions and cache answers reach only the unit that owns the shared
  // ports, so the others never see a transfer that is not theirs
  assign ckpt_owns = !format_busy && !recover_busy;

  // Checkpoint
  thb_ckpt u_ckpt (
      .clk_i,
      .rst_ni           (rst_n),
      .test_en_i,
      .cfg_i            (cfg),
      .timestamp_i      (timestamp),
      .cmd_ckpt_i       (cmd.checkpoint),
      .cmd_flush_i      (cmd.flush),
      .timer_i          (ckpt_token),
      .gc_req_i         (gc_ckpt_req),
      .format_done_i    (format_done),
      .format_gen_i     (format_gen),
      .recover_done_i   (recover_done),
      .recover_image_valid_i(recover_image_valid),
      .recover_image_index_i(recover_image_index),
      .recover_image_pbn_i(recover_image_pbn),
      .recover_load_i   (recover_load),
      .recover_gen_i    (recover_gen),
      .recover_floor_i  (recover_floor),
      .recover_anchor_i (recover_anchor),
      .recover_write_i  (recover_write),
      .recover_anchor_bad_i(recover_anchor_bad),
      .recover_next_i   (recover_next),
      .recover_image_pbs_i(recover_image_pbs),
      .other_busy_i     (format_busy || recover_busy),
      .busy_o           (ckpt_busy),
      .pending_o        (ckpt_pending),
      .flush_busy_o     (flush_busy),
      .hold_o           (ckpt_hold),
      .packer_quiet_i   (packer_quiet),
      .gc_quiet_i       (gc_quiet),
      .update_idle_i    (update_idle),
      .blocks_idle_i    (blocks_idle),
      .blocks_lost_i    (counts_lost),
      .snapshot_i       (snapshot),
      .serial_next_i    (serial_next),
      .free_count_i     (free_count),
      .pb_req_valid_o   (ckpt_pb_req),
      .pb_req_ready_i   (ckpt_pb_ready),
      .pb_gnt_valid_i   (ckpt_pb_gnt),
      .pb_gnt_i         (pb_gnt),
      .pb_need_o        (ckpt_need),
      .release_o        (ckpt_release),
      .blk_op_valid_o   (ckpt_blk_valid),
      .blk_op_ready_i   (blk_op_ready[BlkSrcFormat]),
      .blk_op_o         (ckpt_blk_op),
      .released_valid_i (gc_released_valid),
      .released_pbn_i   (gc_released_pbn),
      .released_take_o  (gc_released_take),
      .spill_req_o      (spill_req),
      .spill_done_i     (spill_done),
      .erase_floor_o    (erase_floor),
      .generation_o     (ckpt_gen),
      .end_o            (ckpt_end),
      .cache_req_valid_o(ckpt_cache_valid),
      .cache_req_ready_i(cache_req_ready[ClientCkpt]),
      .cache_req_o      (ckpt_cache_req),
      .cache_rsp_valid_i(cache_rsp_valid[ClientCkpt] && ckpt_owns),
      .cache_rsp_i      (cache_rsp),
      .flash_cmd_valid_o(ckpt_fcmd_valid),
      .flash_cmd_ready_i(fcmd_ready[FlashClientCkpt]),
      .flash_cmd_o      (ckpt_fcmd),
      .flash_cpl_valid_i(fcpl_valid[FlashClientCkpt] && ckpt_owns),
      .flash_cpl_ready_o(ckpt_fcpl_ready),
      .flash_cpl_i      (fcpl),
      .events_o         (ckpt_events),
      .clk_en_o         (active_ckpt)
  );

  // Recovery
  thb_recover u_recover (
      .clk_i,
      .rst_ni           (rst_n),
      .test_en_i,
      .cfg_i            (cfg),
      .start_i          (cmd.recover),
      .busy_o           (recover_busy),
      .done_o           (recover_done),
      .image_valid_o    (recover_image_valid),
      .image_index_o    (recover_image_index),
      .image_pbn_o      (recover_image_pbn),
      .load_valid_o     (recover_load),
      .load_gen_o       (recover_gen),
      .load_floor_o     (recover_floor),
      .load_anchor_o    (recover_anchor),
      .load_write_o     (recover_write),
      .load_anchor_bad_o(recover_anchor_bad),
      .load_next_o      (recover_next),
      .load_image_pbs_o (recover_image_pbs),
      .cache_req_valid_o(rec_cache_valid),
      .cache_req_ready_i(cache_req_ready[ClientCkpt]),
      .cache_req_o      (rec_cache_req),
      .cache_rsp_valid_i(cache_rsp_valid[ClientCkpt] && recover_busy),
      .cache_rsp_i      (cache_rsp),
      .flash_cmd_valid_o(rec_fcmd_valid),
      .flash_cmd_ready_i(fcmd_ready[FlashClientCkpt]),
      .flash_cmd_o      (rec_fcmd),
      .flash_cpl_valid_i(fcpl_valid[FlashClientCkpt] && recover_busy),
      .flash_cpl_ready_o(rec_fcpl_ready),
      .flash_cpl_i      (fcpl),
      .blk_op_valid_o   (rec_blk_valid),
      .blk_op_ready_i   (blk_op_ready[BlkSrcFormat]),
      .blk_op_o         (rec_blk_op),
      .rebuild_o        (rebuild),
      .rebuild_serial_o (rebuild_serial),
      .blk_idle_i       (blocks_idle),
      .upd_lu_valid_o   (rec_upd_valid),
      .upd_lu_ready_i   (rec_upd_ready),
      .upd_lu_o         (rec_upd_lu),
      .update_idle_i    (update_idle),
      .commit_valid_i   (recover_busy && upd_commit_valid),
      .commit_ready_o   (rec_commit_ready),
      .commit_i         (commit),
      .seq_load_valid_o (seq_load_valid),
      .seq_load_o       (seq_load),
      .events_o         (recover_events),
      .clk_en_o         (active_recover)
  );

  // Shared ports of format, checkpoint and recovery. Only one of them runs at a
  // time, so its busy flag selects the owner.
  always_comb begin
    if (format_busy) begin
      fcmd_valid[FlashClientCkpt]   = fmt_fcmd_valid;
      fcmd[FlashClientCkpt]         = fmt_fcmd;
      fcpl_ready[FlashClientCkpt]   = fmt_fcpl_ready;
      cache_req_valid[ClientCkpt]   = fmt_cache_valid;
      cache_req[ClientCkpt]         = fmt_cache_req;
    end else if (recover_busy) begin
      fcmd_valid[FlashClientCkpt]   = rec_fcmd_valid;
      fcmd[FlashClientCkpt]         = rec_fcmd;
      fcpl_ready[FlashClientCkpt]   = rec_fcpl_ready;
      cache_req_valid[ClientCkpt]   = rec_cache_valid;
      cache_req[ClientCkpt]         = rec_cache_req;
    end else begin
      fcmd_valid[FlashClientCkpt]   = ckpt_fcmd_valid;
      fcmd[FlashClientCkpt]         = ckpt_fcmd;
      fcpl_ready[FlashClientCkpt]   = ckpt_fcpl_ready;
      cache_req_valid[ClientCkpt]   = ckpt_cache_valid;
      cache_req[ClientCkpt]         = ckpt_cache_req;
    end
    // The checkpoint's releases run while neither of the others is busy
    if (format_busy) begin
      blk_op_valid[BlkSrcFormat] = fmt_blk_valid;
      blk_op[BlkSrcFormat]       = fmt_blk_op;
    end else if (recover_busy) begin
      blk_op_valid[BlkSrcFormat] = rec_blk_valid;
      blk_op[BlkSrcFormat]       = rec_blk_op;
    end else begin
      blk_op_valid[BlkSrcFormat] = ckpt_blk_valid;
      blk_op[BlkSrcFormat]       = ckpt_blk_op;
    end
  end

  assign unit_active[ActCkpt] = active_format || active_ckpt || active_recover;

  // CKPT_BUSY covers the checkpoint that follows a format or a recovery from
  // the cycle that one ends, and a request not yet started, so software never
  // sees a gap with nothing busy before the chained checkpoint
  assign ckpt_status_busy = ckpt_busy || ckpt_pending || format_done || recover_done;

  // Flash command unit
  thb_flash u_flash (
      .clk_i,
      .rst_ni     (rst_n),
      .test_en_i,
      .cmd_valid_i(fcmd_valid),
      .cmd_ready_o(fcmd_ready),
      .cmd_i      (fcmd),
      .cpl_valid_o(fcpl_valid),
      .cpl_ready_i(fcpl_ready),
      .cpl_o      (fcpl),
      .flash_cmd_valid_o,
      .flash_cmd_ready_i,
      .flash_cmd_o,
      .flash_cpl_valid_i,
      .flash_cpl_ready_o,
      .flash_cpl_i,
      .events_o   (flash_events),
      .clk_en_o   (unit_active[ActFlash])
  );

  // Descriptor cache
  thb_dcache u_dcache (
      .clk_i,
      .rst_ni          (rst_n),
      .test_en_i,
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
      .clk_en_o        (unit_active[ActCache]),
      .wb_stall_o      (wb_stall),
      .blk_wait_o      (blocks_slot_wait),
      .blk_lossy_i     (counts_lost)
  );

  // AXI4 master
  thb_axi_master u_axi_master (
      .clk_i,
      .rst_ni          (rst_n),
      .test_en_i,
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

  assign events = fe_events | lookup_events | cache_events | axi_events | update_events |
      heap_events | packer_events | blocks_events | flash_events | format_events | gc_events |
      scrub_events | ckpt_events | recover_events;

  // Timers
  thb_timers u_timers (
      .clk_i,
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .timestamp_o  (timestamp),
      .scrub_token_o(scrub_token),
      .ckpt_token_o (ckpt_token)
  );

  // Register unit
  thb_regs u_regs (
      .clk_i,
      .rst_ni       (rst_n),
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
      .cmd_o        (cmd),
      .format_busy_i(format_busy),
      .ckpt_busy_i   (ckpt_status_busy),
      .recover_busy_i(recover_busy),
      .flush_busy_i  (flush_busy),
      .gc_busy_i     (gc_busy),
      .scrub_busy_i  (scrub_busy),
      .write_busy_i  (write_busy_q),
      .drive_full_i  (drive_full),
      .wb_stall_i    (wb_stall),
      .counts_lost_i (counts_lost),
      .ckpt_gen_i    (ckpt_gen),
      .cfg_refused_i (format_refused),
      .host_stall_i (host_stall),
      .free_count_i (free_count),
      .events_i     (events),
      .unit_active_i(unit_active),
      .irq_o
  );

  // No port takes a transfer while the block is in reset
  `THB_ASSERT_CLK(quiet_in_reset,
                  !rst_n |-> !xlt_req_ready_o && !rel_ready_o && !csz_ready_o && !m_axi_rready_o &&
                      !m_axi_bready_o && !flash_cpl_ready_o && !pready_o && !xlt_rsp_valid_o &&
                      !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o &&
                      !flash_cmd_valid_o, clk_i, 1'b1)
  `THB_ASSERT_CLK(reset_follows_port, !rst_ni |-> !rst_n, clk_i, 1'b1)
  `THB_ASSERT_CLK(wb_answered_once, wb_rsp_valid |-> wb_open_q != '0 || (wb_req_valid && wb_req_ready),
                  clk_i, rst_n)

endmodule
