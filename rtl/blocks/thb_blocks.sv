// Block table and victim selector
//
// Each operation takes a slot, reads its PB's entry through the cache, computes
// the new counts and bucket list in a pipelined divider and either writes the
// changed words back or hands the PB to the list sequencer, which moves it
// between the bucket lists and the free pool. Up to 16 PBs are in flight, a
// later count operation on a PB whose read is still out merges into its slot,
// and any other operation on a PB in flight waits at the head of its source.
// A curpgs poll from GC stops the intake until every operation taken so far has
// left its slot, then reads the entry behind them. After recovery, a rebuild
// walk sends every PB through the same pipeline to relink the lists and the pool.
module thb_blocks
  import thb_pkg::*;
  import thb_blocks_pkg::*;
#(
    parameter int unsigned SlotWaitCycles = 16384
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     test_en_i,
    input thb_cfg_t cfg_i,

    // Operations, indexed by thb_blk_src_e
    input  logic        [NumBlkSources-1:0] op_valid_i,
    output logic        [NumBlkSources-1:0] op_ready_o,
    input  thb_blk_op_t [NumBlkSources-1:0] op_i,

    // Free PBs, indexed by thb_stream_e
    input  logic          [NumStreams-1:0] pb_req_valid_i,
    input  logic          [NumStreams-1:0] pb_req_repl_i,
    input  logic          [           1:0] gc_held_i,
    input  logic          [  GcUnitsW-1:0] gc_units_i,
    output logic          [NumStreams-1:0] pb_req_ready_o,
    output logic          [NumStreams-1:0] pb_gnt_valid_o,
    output thb_pb_grant_t                  pb_gnt_o,
    input  logic                           pb_hold_i,

    // Image PBs of the checkpoint unit, the PBs kept for them, and the
    // release of the previous image
    input  logic            ckpt_req_valid_i,
    output logic            ckpt_req_ready_o,
    output logic            ckpt_gnt_valid_o,
    input  logic [PbnW-1:0] ckpt_need_i,
    input  logic            ckpt_release_i,

    // Victims
    input  logic        victim_req_valid_i,
    output logic        victim_req_ready_o,
    output logic        victim_rsp_valid_o,
    output logic        victim_found_o,
    output thb_victim_t victim_o,

    // curpgs polls
    input  logic                  pgs_req_valid_i,
    output logic                  pgs_req_ready_o,
    input  logic [      PbnW-1:0] pgs_req_pbn_i,
    output logic                  pgs_rsp_valid_o,
    output logic [PbLuCountW-1:0] pgs_rsp_curpgs_o,

    output logic [PbnW-1:0] free_count_o,
    output logic            gc_needed_o,
    output logic            host_stall_o,

    // Drive full, and the pool without a PB the streams may take
    input  logic gc_busy_i,
    input  logic gc_aside_i,
    input  logic host_low_i,
    output logic full_o,
    output logic pool_dry_o,

    // Block-open serials and the rebuild after recovery
    output logic [NumStreams-1:0][SerialW-1:0] serial_next_o,
    input  logic                               rebuild_i,
    input  logic [NumStreams-1:0][SerialW-1:0] serial_next_i,

    // Cache client ClientBlock
    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    input  thb_cache_rsp_t cache_rsp_i,

    // Write-back stall: a request of ours waits for a slot, and the counts
    // have been given up
    input  logic slot_wait_i,
    output logic lost_o,

    output thb_event_t events_o,
    output logic       idle_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  localparam int unsigned QueueLevelW = $clog2(NumSlots + 1);
  localparam int unsigned OutstandingW = 8;
  localparam int unsigned BadOwedW = 2;
  localparam int unsigned SlotWaitW = $clog2(SlotWaitCycles + 1);

  typedef logic [SlotIdW-1:0] slot_id_t;

  logic                      clk_gated;
  logic                      clk_en;
  logic                      alive_q;
  logic                      work;
  logic                      wake;
  logic       [    PbnW-1:0] ckpt_need_q;
  logic       [    PbnW-1:0] image_need_q;
  logic       [GcUnitsW-1:0] gc_units_q;

  // ---------------------------------------------------------------------------
  // Free-running part: reset release, enable copy, status and events
  // ---------------------------------------------------------------------------
  logic                      host_stall_d;
  logic                      host_stall_q;
  logic                      gc_needed_q;
  logic                      clk_en_q;
  thb_event_t                events_d;
  thb_event_t                events_q;
  logic       [    PbnW-1:0] free_count;
  logic       [    PbnW-1:0] avail;
  logic                      idle_d;
  logic                      idle_q;
  logic                      decide_bad;
  logic                      admit_format_bad;
  logic       [BadOwedW-1:0] bad_owed_d;
  logic       [BadOwedW-1:0] bad_owed_q;

  // Configuration is held in flops on the free clock, so the deep paths start
  // from registers and a value written while the unit sleeps is already in
  // place when work arrives
  thb_cfg_t                  cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q              <= '0;
      cfg_q.block_base   <= cfg_i.block_base;
      cfg_q.pb_count     <= cfg_i.pb_count;
      cfg_q.gc_threshold <= cfg_i.gc_threshold;
      cfg_q.reserve      <= cfg_i.reserve;
      cfg_q.ckpt_pbs     <= cfg_i.ckpt_pbs;
    end
  end

  // The PBs kept for the checkpoint and GC's units are registered at the
  // port, because the pool's view, the victim fit and the drive-full rule all
  // start from them. The checkpoint unit raises its count a cycle early to
  // make up for it. GC asks for a victim only once the packer has taken its
  // relocations, so its units hold still while a victim is handed out. With
  // checkpoints on the pool keeps a spare beyond the image, the only kept PB
  // that is ever lent. While GC holds set-aside PBs it also keeps a retry PB,
  // so that two image PBs lost to failed programs before a commit still leave
  // the next attempt its image.
  logic [PbnW-1:0] ckpt_need_spare;

  assign ckpt_need_spare = ckpt_need_i + PbnW'(cfg_i.ckpt_pbs != '0) +
      PbnW'(cfg_i.ckpt_pbs != '0 && gc_aside_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_need_q  <= '0;
      image_need_q <= '0;
      gc_units_q   <= '0;
    end else begin
      ckpt_need_q  <= ckpt_need_spare;
      image_need_q <= ckpt_need_i;
      gc_units_q   <= gc_units_i;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.lb_count, cfg_i.dir_base, cfg_i.heap_base,
                        cfg_i.heap_size, cfg_i.heap_meta_base, cfg_i.ckpt_base,
                        cfg_i.batch_timeout, cfg_i.ts_prescale, cfg_i.scrub_period,
                        cfg_i.scrub_age, cfg_i.scrub_count, cfg_i.scrub_scan, cfg_i.ckpt_period,
                        cfg_i.ckpt_on};

  logic host_waits;
  logic host_usual;
  logic gain_empty;
  logic full_take;
  logic full_q;
  logic full_used_q;
  logic full_set;
  logic lost_q;
  logic gc_erase_taken;
  logic rebuild_take;

  assign host_stall_d = alive_q && host_waits;

  // GC without gain: while the host waits, free + gc_held has not risen over
  // the four steps between five. A step is a GC erase, or with checkpoints on
  // the end of a checkpoint's release, which erases GC's set-aside victims in
  // one batch. Judging each erase of a batch would miss the gain of the whole.
  localparam int unsigned GainlessErases = 5;
  localparam int unsigned ErasesW = $clog2(GainlessErases + 1);

  logic [   PbnW+1:0] room_now;
  logic [   PbnW+1:0] room_ref_q;
  logic               room_rose_q;
  logic [ErasesW-1:0] erases_q;
  logic               gainless_q;
  logic               release_q;
  logic               gain_step;

  assign room_now = (PbnW + 2)'(avail) + (PbnW + 2)'(gc_held_i);
  assign gc_erase_taken = op_valid_i[BlkSrcGc] && op_ready_o[BlkSrcGc] &&
      op_i[BlkSrcGc].op == BlkErased;
  assign gain_step = gc_erase_taken || (release_q && !ckpt_release_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= ckpt_release_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_ref_q  <= '0;
      room_rose_q <= 1'b0;
      erases_q    <= '0;
      gainless_q  <= 1'b0;
    end else if (!host_stall_q) begin
      room_ref_q  <= room_now;
      room_rose_q <= 1'b0;
      erases_q    <= '0;
      gainless_q  <= 1'b0;
    end else begin
      if (room_now > room_ref_q) begin
        room_ref_q  <= room_now;
        room_rose_q <= 1'b1;
        gainless_q  <= 1'b0;
      end
      if (gain_step) begin
        room_rose_q <= 1'b0;
        if (room_rose_q || room_now > room_ref_q) begin
          erases_q <= ErasesW'(1);
        end else if (erases_q != ErasesW'(GainlessErases)) begin
          erases_q <= erases_q + 1'b1;
          if (erases_q == ErasesW'(GainlessErases - 1)) gainless_q <= 1'b1;
        end
      end
    end
  end

  // A victim refused for want of room while the host waits counts as no
  // victim for the drive-full rule. A refusal during an image release does not
  // count, because avail is up to the image size lower until the old image is
  // erased, and the victim may fit once it is.
  logic refused;
  logic unfit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfit_q <= 1'b0;
    end else if (!host_stall_q || (victim_rsp_valid_o && victim_found_o)) begin
      unfit_q <= 1'b0;
    end else if (refused && !ckpt_release_i) begin
      unfit_q <= 1'b1;
    end
  end

  // GC's set-aside PBs hold the drive-full rule off while a checkpoint can
  // still take its image: the pool holds what the attempt still needs, or an
  // image release is returning PBs. Below that they cannot come back.
  logic aside_hold;
  logic lend;
  logic pool_dry_q;
  logic gc_stuck;

  assign aside_hold = gc_aside_i && !lost_q && (free_count >= image_need_q || ckpt_release_i);

  // With checkpoints on GC erases nothing itself, so a busy GC in a dry pool
  // with nothing to lend is waiting for a PB that only a release could bring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_dry_q <= 1'b0;
    end else begin
      pool_dry_q <= cfg_q.ckpt_pbs != '0 && avail == '0 && !ckpt_release_i;
    end
  end

  assign pool_dry_o = pool_dry_q;
  assign gc_stuck = gc_busy_i && pool_dry_q && !lend;

  // Drive full, and the one host grant of a full period from the reserve
  // Once the counts are lost GC frees nothing and a checkpoint cannot bring
  // the set-aside PBs back, so the rule follows the host alone
  assign full_set = host_stall_q && host_low_i && (lost_q || (!aside_hold &&
      (gc_stuck || (!gc_busy_i && (gain_empty || gainless_q || unfit_q)))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q      <= 1'b0;
      full_used_q <= 1'b0;
    end else begin
      if (host_usual || rebuild_take || aside_hold) begin
        full_q <= 1'b0;
      end else if (full_set) begin
        full_q <= 1'b1;
      end
      if (!full_q) begin
        full_used_q <= 1'b0;
      end else if (full_take) begin
        full_used_q <= 1'b1;
      end
    end
  end

  assign full_o = full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q      <= 1'b0;
      host_stall_q <= 1'b0;
      gc_needed_q  <= 1'b0;
      clk_en_q     <= 1'b0;
      events_q     <= '0;
      idle_q       <= 1'b0;
      bad_owed_q   <= '0;
    end else begin
      alive_q      <= 1'b1;
      host_stall_q <= host_stall_d;
      gc_needed_q  <= avail < cfg_q.gc_threshold || host_stall_d;
      clk_en_q     <= clk_en;
      events_q     <= events_d;
      idle_q       <= idle_d;
      bad_owed_q   <= bad_owed_d;
    end
  end

  assign idle_o       = idle_q;

  assign host_stall_o = host_stall_q;
  assign gc_needed_o  = gc_needed_q;
  assign clk_en_o     = clk_en_q;
  assign events_o     = events_q;
  assign free_count_o = free_count;
  assign ckpt_req_ready_o = ckpt_gnt_valid_o;

  thb_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  // Slot table
  logic            [  NumSlots-1:0]           slot_valid_q;
  logic            [  NumSlots-1:0]           slot_rsp_q;
  logic            [  NumSlots-1:0]           slot_issued_q;
  logic            [  NumSlots-1:0]           slot_stale_q;
  logic            [  NumSlots-1:0][PbnW-1:0] slot_pbn_q;
  thb_slot_class_e                            slot_class_q  [NumSlots];
  logic            [PbLuCountW-1:0]           slot_prog_q   [NumSlots];
  logic            [PbLuCountW-1:0]           slot_commit_q [NumSlots];
  logic            [PbLuCountW-1:0]           slot_inval_q  [NumSlots];
  thb_blk_action_t                            slot_action_q [NumSlots];

  function automatic thb_slot_class_e class_of(thb_blk_op_e op);
    unique case (op)
      BlkClose:      return ClassClose;
      BlkBad:        return ClassBad;
      BlkErased:     return ClassErased;
      BlkFormat:     return ClassFormat;
      BlkFormatBad:  return ClassFormatBad;
      BlkRecover:    return ClassRecover;
      BlkAside:      return ClassAside;
      OpRebuild:     return ClassRebuild;
      BlkProgrammed: return ClassCount;
      BlkCommitted:  return ClassCount;
      BlkInvalidate: return ClassCount;
      default:       return ClassNone;
    endcase
  endfunction

  // Claims of the list sequencer
  logic                probe_valid;
  logic     [PbnW-1:0] probe_pbn;
  logic                probe_hit;
  logic                claim_valid;
  logic     [PbnW-1:0] claim_pbn;

  // Response to an operation's read
  logic                rsp_op_read;
  slot_id_t            rsp_slot;
  assign rsp_slot = cache_rsp_i.id[SlotIdW-1:0];
  assign rsp_op_read = cache_rsp_valid_i &&
      (thb_blk_kind_e'(cache_rsp_i.id[CacheReqIdW-1-:2]) == KindOpRead);

  // The operation admitted last cycle is written into its slot this cycle.
  // Until then it counts as a slot for the intake, the allocation and the
  // claims, so its own PB is never given a second slot.
  logic                                  adm_valid_q;
  logic                                  adm_new_q;
  logic                                  adm_format_q;
  slot_id_t                              adm_slot_q;
  thb_blk_op_t                           adm_op_q;
  logic        [LineAddrW-1:0]           adm_line_q;
  logic                                  adm_half_q;
  logic        [ NumSlots-1:0]           adm_reserved;
  logic        [ NumSlots-1:0]           view_valid;
  logic        [ NumSlots-1:0][PbnW-1:0] view_pbn;
  logic        [ NumSlots-1:0]           view_mergeable;

  always_comb begin
    adm_reserved = '0;
    if (adm_valid_q && adm_new_q) adm_reserved[adm_slot_q] = 1'b1;
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_view
    logic count_class;
    assign count_class = slot_class_q[slot] == ClassCount;
    assign view_valid[slot] = slot_valid_q[slot] || adm_reserved[slot];
    assign view_pbn[slot] = adm_reserved[slot] ? adm_op_q.pbn : slot_pbn_q[slot];
    // A merge lands one cycle after it is admitted and the compute stage reads
    // the sums two cycles after the response, so a merge taken in the cycle
    // of the response still counts
    assign view_mergeable[slot] = adm_reserved[slot] ? (class_of(
        adm_op_q.op
    ) == ClassCount) : (slot_valid_q[slot] && count_class && !slot_rsp_q[slot]);
  end

  slot_id_t slot_alloc;

  always_comb begin
    slot_alloc = '0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (!view_valid[slot]) slot_alloc = slot_id_t'(slot);
    end
  end

  // ---------------------------------------------------------------------------
  // Rebuild walk
  // ---------------------------------------------------------------------------
  // The walk owns the format source's FIFO while it runs and the ports take
  // nothing. It ends once the last PB has left its slot.
  logic                            rebuild_q;
  logic                            rebuild_start_q;
  logic                            walk_left;
  logic        [         PbnW-1:0] walk_pbn_q;
  logic                            walk_end;
  logic        [NumBlkSources-1:0] intake_valid;
  logic        [NumBlkSources-1:0] intake_ready;
  thb_blk_op_t [NumBlkSources-1:0] intake_op;
  logic                            pipe_empty;
  logic                            walk_drained;

  assign rebuild_take = alive_q && rebuild_i && !rebuild_q;
  assign walk_left    = walk_pbn_q < cfg_q.pb_count;
  assign walk_end     = rebuild_q && !rebuild_start_q && !walk_left && walk_drained;

  always_comb begin
    for (int src = 0; src < NumBlkSources; src++) begin
      intake_op[src] = op_i[src];
      if (op_i[src].op > BlkAside) intake_op[src].op = OpIgnore;
    end
    intake_valid = rebuild_q ? '0 : op_valid_i;
    if (rebuild_q && !rebuild_start_q && walk_left) begin
      intake_valid[BlkSrcFormat]  = 1'b1;
      intake_op[BlkSrcFormat]     = '0;
      intake_op[BlkSrcFormat].op  = OpRebuild;
      intake_op[BlkSrcFormat].pbn = walk_pbn_q;
    end
  end

  assign op_ready_o = rebuild_q ? '0 : intake_ready;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_q       <= 1'b0;
      rebuild_start_q <= 1'b0;
      walk_pbn_q      <= '0;
    end else begin
      rebuild_start_q <= rebuild_take;
      if (rebuild_take) begin
        rebuild_q  <= 1'b1;
        walk_pbn_q <= '0;
      end else if (walk_end) begin
        rebuild_q <= 1'b0;
      end else if (intake_valid[BlkSrcFormat] && intake_ready[BlkSrcFormat] && rebuild_q) begin
        walk_pbn_q <= walk_pbn_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------
  logic                        div_valid;
  logic                        div_valid_next;
  logic                        admit_new;
  logic                        admit_merge;
  logic                        admit_format;
  slot_id_t                    admit_merge_slot;
  thb_blk_op_t                 admit_op;
  logic        [LineAddrW-1:0] admit_line;
  logic                        admit_half;
  logic                        intake_busy;
  logic                        div_busy;
  logic                        pgs_hold;

  thb_blocks_intake u_intake (
      .clk_i           (clk_gated),
      .rst_ni          (rst_ni),
      .alive_i         (alive_q),
      .pb_count_i      (cfg_q.pb_count),
      .entry_base_i    (cfg_q.block_base[AddrW-1:EntryOffW]),
      .op_valid_i      (intake_valid),
      .op_ready_o      (intake_ready),
      .op_i            (intake_op),
      .slot_valid_i    (view_valid),
      .slot_pbn_i      (view_pbn),
      .slot_mergeable_i(view_mergeable),
      .probe_valid_i   (probe_valid),
      .probe_pbn_i     (probe_pbn),
      .claim_valid_i   (claim_valid),
      .claim_pbn_i     (claim_pbn),
      .format_hold_i   (div_valid_next),
      .hold_i          (pgs_hold),
      .lost_i          (lost_q),
      .admit_new_o     (admit_new),
      .admit_merge_o   (admit_merge),
      .admit_format_o  (admit_format),
      .merge_slot_o    (admit_merge_slot),
      .admit_op_o      (admit_op),
      .admit_line_o    (admit_line),
      .admit_half_o    (admit_half),
      .format_bad_o    (admit_format_bad),
      .busy_o          (intake_busy)
  );


  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_valid_q <= 1'b0;
    end else begin
      adm_valid_q <= admit_new || admit_merge;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (admit_new || admit_merge) begin
      adm_new_q    <= admit_new;
      adm_format_q <= admit_format;
      adm_slot_q   <= admit_new ? slot_alloc : admit_merge_slot;
      adm_op_q     <= admit_op;
      adm_line_q   <= admit_line;
      adm_half_q   <= admit_half;
    end
  end

  logic adm_create;
  logic adm_merge;
  assign adm_create = adm_valid_q && adm_new_q;
  assign adm_merge  = adm_valid_q && !adm_new_q;

  // ---------------------------------------------------------------------------
  // Queues of slots
  // ---------------------------------------------------------------------------
  logic                       read_q_valid;
  logic                       read_q_pop;
  slot_id_t                   read_q_slot;
  logic                       write_q_push;
  logic                       write_q_valid;
  logic                       write_q_pop;
  slot_id_t                   write_q_slot;
  logic                       list_q_push;
  slot_id_t                   list_q_push_slot;
  logic                       list_q_valid;
  logic                       list_q_pop;
  slot_id_t                   list_q_slot;
  slot_id_t                   decide_slot;
  logic                       decide_list;

  logic     [QueueLevelW-1:0] read_q_level_unused;
  logic     [QueueLevelW-1:0] write_q_level_unused;
  logic     [QueueLevelW-1:0] list_q_level_unused;
  logic                       read_q_ready_unused;
  logic                       write_q_ready_unused;
  logic                       list_q_ready_unused;

  // Each queue has a place for every slot, so a push is never refused
  thb_fifo #(
      .T    (slot_id_t),
      .Depth(NumSlots)
  ) u_read_q (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .push_valid_i(adm_create && !adm_format_q),
      .push_ready_o(read_q_ready_unused),
      .push_i      (adm_slot_q),
      .pop_valid_o (read_q_valid),
      .pop_ready_i (read_q_pop),
      .pop_o       (read_q_slot),
      .level_o     (read_q_level_unused)
  );

  thb_fifo #(
      .T    (slot_id_t),
      .Depth(NumSlots)
  ) u_write_q (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .push_valid_i(write_q_push),
      .push_ready_o(write_q_ready_unused),
      .push_i      (decide_slot),
      .pop_valid_o (write_q_valid),
      .pop_ready_i (write_q_pop),
      .pop_o       (write_q_slot),
      .level_o     (write_q_level_unused)
  );

  assign list_q_push      = decide_list || (adm_create && adm_format_q);
  assign list_q_push_slot = decide_list ? decide_slot : adm_slot_q;

  thb_fifo #(
      .T    (slot_id_t),
      .Depth(NumSlots)
  ) u_list_q (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .push_valid_i(list_q_push),
      .push_ready_o(list_q_ready_unused),
      .push_i      (list_q_push_slot),
      .pop_valid_o (list_q_valid),
      .pop_ready_i (list_q_pop),
      .pop_o       (list_q_slot),
      .level_o     (list_q_level_unused)
  );

  // ---------------------------------------------------------------------------
  // Cache port: list sequencer first, then count writes, then reads
  // ---------------------------------------------------------------------------
  logic                      port_valid_q;
  thb_cache_req_t            port_req_q;
  logic                      port_load;
  logic                      list_req_valid;
  thb_cache_req_t            list_req;
  logic                      list_req_taken;
  thb_cache_req_t            write_req;
  thb_cache_req_t            read_req;
  logic                      link_write;
  logic           [PbnW-1:0] link_write_pbn;
  logic                      pgs_read;
  logic                      pgs_taken;
  thb_cache_req_t            pgs_req;

  assign port_load = !port_valid_q || cache_req_ready_i;
  assign list_req_taken = port_load && list_req_valid;
  assign pgs_taken = port_load && !list_req_valid && pgs_read;
  assign write_q_pop = port_load && !list_req_valid && !pgs_read && write_q_valid;
  assign read_q_pop = port_load && !list_req_valid && !pgs_read && !write_q_valid && read_q_valid;

  // Count writes change words 0 and 1 of the entry
  logic [LineAddrW-1:0] write_line;
  logic                 write_half;
  logic [         63:0] write_words;

  assign write_line  = slot_action_q[write_q_slot].line;
  assign write_half  = slot_action_q[write_q_slot].half;
  assign write_words = {slot_action_q[write_q_slot].status, slot_action_q[write_q_slot].counts};

  always_comb begin
    write_req      = '0;
    write_req.op   = CacheWriteMask;
    write_req.id   = {KindWrite, (CacheReqIdW - 2)'(write_q_slot)};
    write_req.line = write_line;
    if (write_half) begin
      write_req.data[LineW/2+:64]       = write_words;
      write_req.byte_en[LineBytes/2+:8] = '1;
    end else begin
      write_req.data[63:0]   = write_words;
      write_req.byte_en[7:0] = '1;
    end
  end

  always_comb begin
    read_req      = '0;
    read_req.op   = CacheRead;
    read_req.id   = {KindOpRead, (CacheReqIdW - 2)'(read_q_slot)};
    read_req.line = slot_action_q[read_q_slot].line;
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
    end else if (port_load) begin
      port_valid_q <= list_req_valid || pgs_read || write_q_valid || read_q_valid;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (port_load) begin
      if (list_req_valid) begin
        port_req_q <= list_req;
      end else if (pgs_read) begin
        port_req_q <= pgs_req;
      end else if (write_q_valid) begin
        port_req_q <= write_req;
      end else if (read_q_valid) begin
        port_req_q <= read_req;
      end
    end
  end

  assign cache_req_valid_o = port_valid_q;
  assign cache_req_o       = port_req_q;

  // ---------------------------------------------------------------------------
  // Read responses: new counts, then the divider
  // ---------------------------------------------------------------------------
  logic          rsp_ok;
  logic          rsp_failed;
  logic          rsp_list_read;
  logic          c1_valid_q;
  slot_id_t      c1_slot_q;
  thb_pb_entry_t c1_entry_q;
  thb_pb_entry_t rsp_entry;

  assign rsp_ok = cache_rsp_i.status == CacheOk;
  assign rsp_failed = cache_rsp_valid_i && !rsp_ok;
  assign rsp_list_read = cache_rsp_valid_i &&
      (thb_blk_kind_e'(cache_rsp_i.id[CacheReqIdW-1-:2]) == KindListRead);
  assign rsp_entry     = slot_action_q[rsp_slot].half ? cache_rsp_i.data[LineW-1:LineW/2] :
      cache_rsp_i.data[LineW/2-1:0];

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= rsp_op_read && rsp_ok;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (rsp_op_read && rsp_ok) begin
      c1_slot_q  <= rsp_slot;
      c1_entry_q <= rsp_entry;
    end
  end

  // One more stage, so that a merge taken in the cycle of the response has
  // landed in the sums before they are read
  logic          c2_valid_q;
  slot_id_t      c2_slot_q;
  thb_pb_entry_t c2_entry_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (c1_valid_q) begin
      c2_slot_q  <= c1_slot_q;
      c2_entry_q <= c1_entry_q;
    end
  end

  // Spare and padding bits of the entry are written 0 and never read
  logic unused_entry;
  assign unused_entry = ^{c2_entry_q.spare, c2_entry_q.next_zero,
                          c2_entry_q.prev_zero, c2_entry_q.bucket_zero, c2_entry_q.state_zero,
                          c2_entry_q.pending_zero, c2_entry_q.maxpgs_zero,
                          c2_entry_q.curpgs_zero};

  thb_blk_calc_t calc;

  always_comb begin
    calc.slot    = c2_slot_q;
    calc.cls     = slot_class_q[c2_slot_q];
    calc.state   = c2_entry_q.state;
    calc.bucket  = c2_entry_q.bucket;
    calc.prev    = c2_entry_q.prev;
    calc.next    = c2_entry_q.next;
    // Counts wrap, so merged deltas give the same result in any order
    calc.maxpgs  = c2_entry_q.maxpgs + slot_prog_q[c2_slot_q];
    calc.curpgs  = c2_entry_q.curpgs + slot_prog_q[c2_slot_q] - slot_inval_q[c2_slot_q];
    calc.pending = c2_entry_q.pending + slot_prog_q[c2_slot_q] - slot_commit_q[c2_slot_q];
    calc.same_serial = entry_serial(c2_entry_q.serial_high, c2_entry_q.serial_low) == slot_action_q[c2_slot_q].serial;
  end

  logic          [BucketW-1:0] div_list;
  thb_blk_calc_t               div_calc;

  thb_blocks_div #(
      .T(thb_blk_calc_t)
  ) u_div (
      .clk_i       (clk_gated),
      .rst_ni      (rst_ni),
      .valid_i     (c2_valid_q),
      .curpgs_i    (calc.curpgs),
      .maxpgs_i    (calc.maxpgs),
      .payload_i   (calc),
      .valid_o     (div_valid),
      .valid_next_o(div_valid_next),
      .busy_o      (div_busy),
      .list_o      (div_list),
      .payload_o   (div_calc)
  );

  // ---------------------------------------------------------------------------
  // Decide: write the counts, hand over to the list sequencer, or drop
  // ---------------------------------------------------------------------------
  logic            decide_write;
  logic            decide_drop;
  logic            free_drop;
  thb_blk_action_t decide_action;

  assign decide_slot = div_calc.slot;

  thb_blocks_decide u_decide (
      .valid_i      (div_valid),
      .calc_i       (div_calc),
      .list_i       (div_list),
      .slot_action_i(slot_action_q[div_calc.slot]),
      .action_o     (decide_action),
      .write_o      (decide_write),
      .list_o       (decide_list),
      .drop_o       (decide_drop),
      .free_drop_o  (free_drop),
      .bad_o        (decide_bad)
  );

  assign write_q_push = decide_write;

  // ---------------------------------------------------------------------------
  // Slot table updates
  // ---------------------------------------------------------------------------
  logic                    list_release;
  slot_id_t                list_release_slot;

  logic     [NumSlots-1:0] slot_release;
  always_comb begin
    slot_release = '0;
    if (decide_drop) slot_release[decide_slot] = 1'b1;
    if (write_q_pop) slot_release[write_q_slot] = 1'b1;
    if (list_release) slot_release[list_release_slot] = 1'b1;
    if (rsp_op_read && !rsp_ok) slot_release[rsp_slot] = 1'b1;
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= '0;
      slot_rsp_q    <= '0;
      slot_issued_q <= '0;
      slot_stale_q  <= '0;
    end else begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (adm_create && adm_slot_q == slot_id_t'(slot)) begin
          slot_valid_q[slot]  <= 1'b1;
          slot_rsp_q[slot]    <= 1'b0;
          slot_issued_q[slot] <= 1'b0;
          slot_stale_q[slot]  <= 1'b0;
        end else begin
          if (slot_release[slot]) slot_valid_q[slot] <= 1'b0;
          if (rsp_op_read && rsp_slot == slot_id_t'(slot)) slot_rsp_q[slot] <= 1'b1;
          if (read_q_pop && read_q_slot == slot_id_t'(slot)) slot_issued_q[slot] <= 1'b1;
          // A neighbour's link write that reaches the cache after this slot's
          // read makes the links it read stale
          if (link_write && slot_issued_q[slot] && slot_pbn_q[slot] == link_write_pbn) begin
            slot_stale_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (adm_create && adm_slot_q == slot_id_t'(slot)) begin
        slot_pbn_q[slot] <= adm_op_q.pbn;
        slot_class_q[slot] <= class_of(adm_op_q.op);
        slot_prog_q[slot] <= (adm_op_q.op == BlkProgrammed) ? adm_op_q.count : '0;
        slot_commit_q[slot] <= (adm_op_q.op == BlkCommitted) ? adm_op_q.count : '0;
        slot_inval_q[slot] <= (adm_op_q.op == BlkInvalidate) ? adm_op_q.count : '0;
        slot_action_q[slot] <= '0;
        slot_action_q[slot].pbn <= adm_op_q.pbn;
        slot_action_q[slot].line <= adm_line_q;
        slot_action_q[slot].half <= adm_half_q;
        slot_action_q[slot].fresh <= adm_format_q;
        slot_action_q[slot].push <= adm_op_q.op == BlkFormat;
        slot_action_q[slot].serial <= adm_op_q.serial;
        slot_action_q[slot].next <= PbnNull;
        slot_action_q[slot].prev <= PbnNull;
        slot_action_q[slot].status <= status_word(
            '0, (adm_op_q.op == BlkFormatBad) ? PbBad : PbFree, '0
        );
      end else if (adm_merge && adm_slot_q == slot_id_t'(slot)) begin
        unique case (adm_op_q.op)
          BlkProgrammed: slot_prog_q[slot] <= slot_prog_q[slot] + adm_op_q.count;
          BlkCommitted:  slot_commit_q[slot] <= slot_commit_q[slot] + adm_op_q.count;
          default:       slot_inval_q[slot] <= slot_inval_q[slot] + adm_op_q.count;
        endcase
      end else if ((decide_write || decide_list) && decide_slot == slot_id_t'(slot)) begin
        slot_action_q[slot] <= decide_action;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // List sequencer
  // ---------------------------------------------------------------------------
  thb_blk_action_t list_action;

  always_comb begin
    list_action       = slot_action_q[list_q_slot];
    list_action.stale = slot_stale_q[list_q_slot];
  end

  always_comb begin
    probe_hit = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (view_valid[slot] && view_pbn[slot] == probe_pbn) probe_hit = 1'b1;
    end
  end

  // PB requests as the list sees them
  logic [NumStreams-1:0] req_shown;

  logic list_work;
  logic list_idle;

  thb_blocks_list u_list (
      .clk_i             (clk_gated),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_q),
      .action_valid_i    (list_q_valid),
      .action_take_o     (list_q_pop),
      .action_i          (list_action),
      .action_slot_i     (list_q_slot),
      .release_o         (list_release),
      .release_slot_o    (list_release_slot),
      .free_drop_i       (free_drop),
      .recover_i         (adm_create && adm_op_q.op == BlkRecover),
      .recover_serial_i  (adm_op_q.serial),
      .rebuild_start_i   (rebuild_start_q),
      .serial_next_i     (serial_next_i),
      .serial_next_o     (serial_next_o),
      .probe_valid_o     (probe_valid),
      .probe_pbn_o       (probe_pbn),
      .probe_hit_i       (probe_hit),
      .claim_valid_o     (claim_valid),
      .claim_pbn_o       (claim_pbn),
      .link_write_o      (link_write),
      .link_write_pbn_o  (link_write_pbn),
      .req_valid_o       (list_req_valid),
      .req_taken_i       (list_req_taken),
      .req_o             (list_req),
      .rsp_valid_i       (rsp_list_read),
      .rsp_i             (cache_rsp_i),
      .pb_req_valid_i    (req_shown),
      .pb_req_repl_i     (pb_req_repl_i),
      .gc_held_i         (gc_held_i),
      .ckpt_req_valid_i  (ckpt_req_valid_i && alive_q && !rebuild_q),
      .ckpt_need_i       (ckpt_need_q),
      .ckpt_gnt_valid_o  (ckpt_gnt_valid_o),
      .avail_o           (avail),
      .gc_units_i        (gc_units_q),
      .gc_busy_i         (gc_busy_i && !lost_q),
      .gc_aside_i        (gc_aside_i),
      .lend_o            (lend),
      .full_i            (full_q && !full_used_q),
      .no_victim_i       (gainless_q || lost_q),
      .lost_i            (lost_q),
      .host_waits_o      (host_waits),
      .full_take_o       (full_take),
      .host_usual_o      (host_usual),
      .gain_empty_o      (gain_empty),
      .refused_o         (refused),
      .pb_req_ready_o    (pb_req_ready_o),
      .pb_gnt_valid_o    (pb_gnt_valid_o),
      .pb_gnt_o          (pb_gnt_o),
      .victim_req_valid_i(victim_req_valid_i && alive_q && !rebuild_q),
      .victim_req_ready_o(victim_req_ready_o),
      .victim_rsp_valid_o(victim_rsp_valid_o),
      .victim_found_o    (victim_found_o),
      .victim_o          (victim_o),
      .free_count_o      (free_count),
      .work_o            (list_work),
      .idle_o            (list_idle)
  );

  // ---------------------------------------------------------------------------
  // curpgs polls
  // ---------------------------------------------------------------------------
  // The request is taken at once. The intake then takes nothing more until
  // every slot has handed its last write to the port, and the read that
  // follows them through the port sees their result.
  thb_pgs_state_e                       pgs_state_q;
  thb_pgs_state_e                       pgs_state_d;
  logic                                 pgs_take;
  logic                                 pgs_drained;
  logic                                 pgs_rsp;
  logic                                 pgs_ready_q;
  logic                                 pgs_rsp_valid_q;
  logic           [           PbnW-1:0] pgs_pbn_q;
  logic           [      LineAddrW-1:0] pgs_line_q;
  logic                                 pgs_half_q;
  logic           [     PbLuCountW-1:0] pgs_curpgs_q;
  logic           [AddrW-EntryOffW-1:0] pgs_addr;
  thb_pb_entry_t                        pgs_entry;

  assign pgs_take = alive_q && pgs_req_valid_i && pgs_state_q == PgsIdle;
  assign pgs_drained = !intake_busy && !adm_valid_q && slot_valid_q == '0;
  assign pipe_empty = pgs_drained && list_idle && !list_q_valid;
  assign pgs_rsp = cache_rsp_valid_i &&
      (thb_blk_kind_e'(cache_rsp_i.id[CacheReqIdW-1-:2]) == KindPgsRead);
  assign pgs_hold = pgs_state_q inside {PgsDrain, PgsRead};
  assign pgs_read = pgs_state_q == PgsRead;
  assign pgs_addr = cfg_q.block_base[AddrW-1:EntryOffW] + (AddrW - EntryOffW)'(pgs_pbn_q);
  assign pgs_entry = pgs_half_q ? cache_rsp_i.data[LineW-1:LineW/2] : cache_rsp_i.data[LineW/2-1:0];

  always_comb begin
    pgs_state_d = pgs_state_q;
    unique case (pgs_state_q)
      PgsIdle:  if (pgs_take) pgs_state_d = PgsDrain;
      PgsDrain: if (pgs_drained) pgs_state_d = PgsRead;
      PgsRead:  if (pgs_taken) pgs_state_d = PgsWait;
      // A failed read is sent again
      PgsWait: begin
        if (pgs_rsp) pgs_state_d = (rsp_ok || lost_q) ? PgsIdle : PgsDrain;
      end
      default:  pgs_state_d = PgsIdle;
    endcase
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      pgs_state_q     <= PgsIdle;
      pgs_ready_q     <= 1'b0;
      pgs_rsp_valid_q <= 1'b0;
    end else begin
      pgs_state_q     <= pgs_state_d;
      pgs_ready_q     <= pgs_take;
      pgs_rsp_valid_q <= pgs_rsp && (rsp_ok || lost_q);
    end
  end

  always_ff @(posedge clk_gated) begin
    if (pgs_take) begin
      pgs_pbn_q <= pgs_req_pbn_i;
    end
    if (pgs_state_q == PgsDrain) begin
      pgs_line_q <= pgs_addr[AddrW-EntryOffW-1:1];
      pgs_half_q <= pgs_addr[0];
    end
    // Once the counts are lost a failed read is answered as a full PB
    if (pgs_rsp) begin
      pgs_curpgs_q <= rsp_ok ? pgs_entry.curpgs : '1;
    end
  end

  always_comb begin
    pgs_req      = '0;
    pgs_req.op   = CacheRead;
    pgs_req.id   = {KindPgsRead, (CacheReqIdW - 2)'(0)};
    pgs_req.line = pgs_line_q;
  end

  assign pgs_req_ready_o  = pgs_ready_q;
  assign pgs_rsp_valid_o  = pgs_rsp_valid_q;
  assign pgs_rsp_curpgs_o = pgs_curpgs_q;

  // Only curpgs of the polled entry is used
  logic unused_pgs_entry;
  assign unused_pgs_entry = ^{pgs_entry.spare, pgs_entry.next_zero, pgs_entry.next,
                              pgs_entry.prev_zero, pgs_entry.prev, pgs_entry.serial_low, pgs_entry.serial_high,
                              pgs_entry.bucket_zero, pgs_entry.bucket, pgs_entry.state_zero,
                              pgs_entry.state, pgs_entry.pending_zero, pgs_entry.pending,
                              pgs_entry.maxpgs_zero, pgs_entry.maxpgs, pgs_entry.curpgs_zero};

  // ---------------------------------------------------------------------------
  // Counts lost
  // ---------------------------------------------------------------------------
  // A dropped operation, a failed entry write, or a request that waited
  // SlotWaitCycles for a write-back slot. From then on the counts may
  // miss live LUs, so no victim is handed out and no operation is taken until
  // a format or a rebuild starts a new table. The wait is timed on the free
  // clock because the gate is shut while a request is out.
  logic [SlotWaitW-1:0] slot_wait_q;
  logic                 lost_clear;
  logic                 lost_set;

  assign lost_clear = rebuild_take || (admit_format && admit_op.pbn == '0);
  assign lost_set = slot_wait_q == SlotWaitW'(SlotWaitCycles) ||
      (cache_rsp_valid_i && !rsp_ok && !rsp_list_read && !pgs_rsp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_wait_q <= '0;
      lost_q      <= 1'b0;
    end else begin
      if (!slot_wait_i || lost_q) begin
        slot_wait_q <= '0;
      end else if (slot_wait_q != SlotWaitW'(SlotWaitCycles)) begin
        slot_wait_q <= slot_wait_q + 1'b1;
      end
      if (lost_clear) begin
        lost_q <= 1'b0;
      end else if (lost_set) begin
        lost_q <= 1'b1;
      end
    end
  end

  assign lost_o = lost_q;

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  logic [OutstandingW-1:0] outstanding_q;
  logic                    req_accept;

  assign req_accept = cache_req_valid_o && cache_req_ready_i;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (req_accept && !cache_rsp_valid_i) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!req_accept && cache_rsp_valid_i) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // The walk also waits for its last writes to be answered, so that the ports
  // open at most one cycle before idle_o rises
  assign walk_drained = pipe_empty && !port_valid_q && outstanding_q == '0;

  assign idle_d = alive_q && !intake_busy && !adm_valid_q && slot_valid_q == '0 &&
      !port_valid_q && outstanding_q == '0 && list_idle && pgs_state_q == PgsIdle && !rebuild_q &&
      !rebuild_i;

  // ---------------------------------------------------------------------------
  // Enable and events
  // ---------------------------------------------------------------------------
  // Work in this cycle, which the enable below must cover. The gated clock
  // also runs in reset, so that assertions in the gated domain see the reset
  // at an edge. A slot whose read is out needs no clock, and the response
  // turns it back on.
  assign work = !alive_q || (op_valid_i != '0) || intake_busy || adm_valid_q ||
      read_q_valid || write_q_valid || list_q_valid || c1_valid_q || c2_valid_q || div_busy ||
      port_valid_q || cache_rsp_valid_i || list_work || pgs_take || pgs_ready_q ||
      pgs_rsp_valid_q || pgs_hold || rebuild_i || rebuild_q;

  // The pool's rules behind a PB request, a checkpoint grant or a victim are
  // far too deep for the gate's enable, so the enable takes every other work
  // term, each a flop or a few, and in place of those rules a shallow
  // superset: a victim or checkpoint request that can be answered, and a PB
  // request while anything the rules read may have changed since the cycle
  // before (a new request, the replacement, GC and kept-PB inputs, the pool's
  // count, the full-period grant, the configuration, a step of the list
  // sequencer, which holds the grants and GC's claim, or the claim's release
  // when gc_busy_i falls). A request that waits for room therefore keeps the
  // clock off.
  logic [NumStreams-1:0] req_seen_q;
  logic [NumStreams-1:0] repl_seen_q;
  logic [           1:0] held_seen_q;
  logic [      PbnW-1:0] free_seen_q;
  logic                  gc_busy_seen_q;
  logic                  full_seen_q;
  logic                  need_moved_q;
  logic                  cfg_moved_q;
  logic                  list_moved_q;
  logic                  busy_moved_q;
  logic                  pool_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_seen_q     <= '0;
      repl_seen_q    <= '0;
      held_seen_q    <= '0;
      free_seen_q    <= '0;
      gc_busy_seen_q <= 1'b0;
      full_seen_q    <= 1'b0;
      need_moved_q   <= 1'b0;
      cfg_moved_q    <= 1'b0;
      list_moved_q   <= 1'b0;
      busy_moved_q   <= 1'b0;
    end else begin
      req_seen_q     <= req_shown;
      repl_seen_q    <= pb_req_repl_i;
      held_seen_q    <= gc_held_i;
      free_seen_q    <= free_count;
      gc_busy_seen_q <= gc_busy_i;
      full_seen_q    <= full_q && !full_used_q;
      need_moved_q   <= ckpt_need_spare != ckpt_need_q;
      cfg_moved_q    <= cfg_i.block_base != cfg_q.block_base || cfg_i.pb_count != cfg_q.pb_count ||
          cfg_i.reserve != cfg_q.reserve || cfg_i.ckpt_pbs != cfg_q.ckpt_pbs ||
          cfg_i.gc_threshold != cfg_q.gc_threshold;
      list_moved_q   <= !list_idle;
      busy_moved_q   <= gc_busy_i != gc_busy_seen_q;
    end
  end

  // The list sees the requests only while the unit is alive, not rebuilding
  // and not held by format or recovery, so the end of each shows them as new
  assign req_shown = pb_req_valid_i & {NumStreams{alive_q && !rebuild_q && !pb_hold_i}};
  assign pool_moved = (req_shown & ~req_seen_q) != '0 || pb_req_repl_i != repl_seen_q ||
      gc_held_i != held_seen_q || free_count != free_seen_q ||
      (full_q && !full_used_q) != full_seen_q || need_moved_q || cfg_moved_q || list_moved_q ||
      busy_moved_q;

  assign wake = (alive_q && (victim_req_valid_i || (ckpt_req_valid_i && free_count != '0))) ||
      gc_busy_i != gc_busy_seen_q || (req_shown != '0 && pool_moved);

  assign clk_en = !alive_q || (op_valid_i != '0) || intake_busy || adm_valid_q ||
      read_q_valid || write_q_valid || list_q_valid || c1_valid_q || c2_valid_q || div_busy ||
      port_valid_q || cache_rsp_valid_i || !list_idle || wake || pgs_take || pgs_ready_q ||
      pgs_rsp_valid_q || pgs_hold || rebuild_i || rebuild_q;

  // Format-bad at the intake and a new bad PB at the decide stage can meet in
  // one cycle, so a second pulse is owed for the next
  always_comb begin
    bad_owed_d             = bad_owed_q + BadOwedW'(decide_bad) + BadOwedW'(admit_format_bad);
    events_d               = '0;
    events_d.bad_block     = bad_owed_d != '0;
    events_d.mem_err       = rsp_failed;
    events_d.reserve_stall = host_stall_d && !host_stall_q;
    events_d.drive_full    = full_set && !full_q && !host_usual && !rebuild_take;
    if (bad_owed_d != '0) bad_owed_d = bad_owed_d - 1'b1;
  end

  // Assertions
  logic [NumSlots-1:0] slot_dup;
  always_comb begin
    slot_dup = '0;
    for (int first = 0; first < NumSlots; first++) begin
      for (int second = first + 1; second < NumSlots; second++) begin
        if (slot_valid_q[first] && slot_valid_q[second] &&
            slot_pbn_q[first] == slot_pbn_q[second]) begin
          slot_dup[first] = 1'b1;
        end
      end
    end
  end

  `THB_ASSERT_KNOWN(pb_req_valid_known, pb_req_valid_i)
  `THB_ASSERT_KNOWN(ckpt_req_valid_known, {ckpt_req_valid_i, ckpt_release_i})
  `THB_ASSERT_KNOWN(victim_req_valid_known, victim_req_valid_i)
  `THB_ASSERT_KNOWN(cache_rsp_valid_known, cache_rsp_valid_i)
  `THB_ASSERT(clock_for_work, work |-> clk_en)
  `THB_ASSERT_HANDSHAKE(cache_req_held, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT_PAST(victim_req_held,
                   victim_req_valid_i && !victim_req_ready_o |=> victim_req_valid_i)
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream_assert
    `THB_ASSERT_PAST(pb_req_held,
                     pb_req_valid_i[stream] && !pb_req_ready_o[stream] |=> pb_req_valid_i[stream])
    `THB_ASSERT(grant_with_ready, pb_gnt_valid_o[stream] == pb_req_ready_o[stream])
  end
  `THB_ASSERT(one_slot_per_pb, slot_dup == '0)
  `THB_ASSERT(free_count_at_most_pbs, free_count <= cfg_q.pb_count)
  `THB_ASSERT(full_grant_once, full_take |-> full_q && !full_used_q)
  `THB_ASSERT(gc_held_range, alive_q |-> gc_held_i <= 2'd2)
  `THB_ASSERT(rsp_for_live_slot, rsp_op_read |-> slot_valid_q[rsp_slot] && !slot_rsp_q[rsp_slot])
  `THB_ASSERT(decide_for_live_slot, div_valid |-> slot_valid_q[decide_slot])
  `THB_ASSERT(one_decision, div_valid |-> $onehot({decide_write, decide_list, decide_drop}))
  `THB_ASSERT(bad_stays_off_lists, decide_list |-> div_calc.state != PbBad)
  `THB_ASSERT(bad_count_keeps_state,
              decide_write && div_calc.state == PbBad |->
              decide_action.status == status_word(div_calc.bucket, PbBad, div_calc.pending))
  `THB_ASSERT(list_push_not_shared, !(decide_list && adm_create && adm_format_q))
  `THB_ASSERT(created_slot_free, adm_create |-> !slot_valid_q[adm_slot_q])
  `THB_ASSERT(merged_slot_live, adm_merge |-> slot_valid_q[adm_slot_q])
  `THB_ASSERT(released_slot_live, (slot_release & ~slot_valid_q) == '0)
  `THB_ASSERT(gated_clock_on_for_response, cache_rsp_valid_i |-> clk_en)
  `THB_ASSERT(gated_clock_on_for_admit, admit_new || admit_merge |-> clk_en)
  `THB_ASSERT_KNOWN(pgs_req_valid_known, pgs_req_valid_i)
  `THB_ASSERT_HANDSHAKE(pgs_req_held, pgs_req_valid_i, pgs_req_ready_o, pgs_req_pbn_i)
  `THB_ASSERT(pgs_rsp_after_request, pgs_rsp |-> pgs_state_q == PgsWait)
  `THB_ASSERT(pgs_ready_with_request, pgs_req_ready_o |-> pgs_req_valid_i)
  `THB_ASSERT(pgs_read_after_drain, pgs_read |-> pgs_drained)
  `THB_ASSERT(pgs_intake_held, pgs_hold |-> op_ready_o == '0)
  `THB_ASSERT(outstanding_bounded, outstanding_q != '1)
  `THB_ASSERT(bad_owed_bounded, bad_owed_q != '1)
  `THB_ASSERT_KNOWN(rebuild_known, rebuild_i)
  `THB_ASSERT(rebuild_when_idle, rebuild_take |-> !intake_busy && slot_valid_q == '0 && list_idle)
  `THB_ASSERT(no_ops_in_rebuild, rebuild_q |-> op_ready_o == '0)
  `THB_ASSERT(gated_clock_on_for_slot_work,
              read_q_valid || write_q_valid || list_q_valid || div_valid |-> clk_en)

endmodule
