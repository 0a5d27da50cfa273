// GC relocation engine
//
// While the free pool is below the GC threshold, we take the head of the lowest
// bucket list as the victim, read the OOB record of each of its units and look
// every LU up. LUs that still resolve to the victim go to the packer as
// conditional relocations. Once the victim's curpgs has fallen to zero, every
// host tag that held a lookup at that moment has been released and the scrub
// engine has let go of the PB, the victim is done. With checkpoints off it is
// erased at once; with them on it is set aside until a checkpoint commits,
// and the checkpoint unit erases it.

module thb_gc
  import thb_pkg::*;
  import thb_gc_pkg::*;
#(
    // Polls with an unchanged curpgs before the victim is scanned again
    parameter int unsigned StallPolls = 65536,
    // The same after a scan with a failed lookup, counted once the packer is drained
    parameter int unsigned ErrorPolls = 4,

    localparam int unsigned StallW = $clog2(StallPolls + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // ENABLE and CKPT_ON are read
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic gc_needed_i,
    input logic host_stall_i,
    input logic pool_dry_i,
    input logic lost_i,

    // Block table victim port
    output logic        victim_req_valid_o,
    input  logic        victim_req_ready_i,
    input  logic        victim_rsp_valid_i,
    input  logic        victim_found_i,
    // verilator lint_off UNUSEDSIGNAL
    input  thb_victim_t victim_i,
    // verilator lint_on UNUSEDSIGNAL

    // Block table: curpgs of the victim
    output logic                  pgs_req_valid_o,
    input  logic                  pgs_req_ready_i,
    output logic [      PbnW-1:0] pgs_req_pbn_o,
    input  logic                  pgs_rsp_valid_i,
    input  logic [PbLuCountW-1:0] pgs_rsp_curpgs_i,

    // Block table operations, source BlkSrcGc
    output logic        blk_op_valid_o,
    input  logic        blk_op_ready_i,
    output thb_blk_op_t blk_op_o,

    // Flash command unit, client FlashClientGc
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    // Background lookups through the front end
    output logic            bg_req_valid_o,
    input  logic            bg_req_ready_i,
    output thb_bg_req_t     bg_req_o,
    input  logic            bg_rsp_valid_i,
    output logic            bg_rsp_ready_o,
    input  thb_lookup_rsp_t bg_rsp_i,

    // Erase fence
    input logic [NumTags-1:0] fence_tags_i,
    input logic               rel_fire_i,
    input logic [   TagW-1:0] rel_tag_i,

    // Relocations to the packer
    output logic          gc_lu_valid_o,
    input  logic          gc_lu_ready_i,
    output thb_reloc_lu_t gc_lu_o,

    // Checkpoint: quiet point, floors, ends and the request for one
    input  logic                               hold_i,
    output logic                               quiet_o,
    input  logic [NumStreams-1:0][SerialW-1:0] erase_floor_i,
    output logic                               ckpt_req_o,
    input  logic                               ckpt_done_i,
    input  logic                               ckpt_commit_i,
    input  logic                               ckpt_fail_i,

    // Set-aside victims: released ones go to the checkpoint unit's release,
    // and format and recovery drop the list
    output logic            aside_o,
    output logic            released_valid_o,
    output logic [PbnW-1:0] released_pbn_o,
    input  logic            released_take_i,
    input  logic            clear_i,

    // Scrub erase fence and the packer's close
    output logic            fence_req_o,
    output logic [PbnW-1:0] fence_pbn_o,
    input  logic            fence_ack_i,
    output logic            close_o,
    input  logic            scrub_pending_i,

    // No LU of the GC stream left in the packer
    input logic drained_i,

    output logic       busy_o,
    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  logic clk_gated;
  logic clk_en;
  logic clk_en_q;
  logic ready_q;
  logic quiet_q;

  // Victim control
  thb_gc_state_e state_q;
  thb_gc_state_e state_d;
  logic [PbnW-1:0] pbn_q;
  logic abandon_q;
  logic abandon_d;
  logic retire_q;
  logic retire_d;
  logic retire_load;
  logic scan_start;
  logic found_full;
  logic scan_done;
  logic poll_zero;
  logic poll_stalled;
  logic [PbLuCountW-1:0] last_curpgs_q;
  logic [StallW-1:0] stall_q;

  // Failed lookups: the scan that had one, a rescan already made for it, and
  // the victim returned to the block table
  logic errored_q;
  logic retried_q;
  logic parked_q;
  logic error_stalled;
  logic [StallW-1:0] error_q;
  logic park_load;

  // Victim serial against the floors, which only a failed checkpoint's
  // release reads
  logic [SerialW-1:0] serial_q;
  logic [PbLuCountW-1:0] maxpgs_q;
  logic full_q;
  logic [1:0] serial_stream;
  logic barred;
  logic low_q;

  // Set-aside victims. With checkpoints off GC erases released PBs itself.
  logic ckpt_on_q;
  logic setaside_q;
  logic setaside_load;
  logic release_q;
  logic release_load;
  logic own_release;
  logic own_release_work;
  logic starved_q;
  logic blk_op_taken;
  logic aside_push;
  logic aside_pop;
  logic aside_full;
  logic aside_released;
  logic [PbnW-1:0] aside_pbn;
  logic aside_work;

  // Backoff timer, on the free-running clock
  logic [BackoffW-1:0] timer_q;
  logic timer_start;
  logic victim_take;
  logic timer_done;

  // Erase fence
  logic [NumTags-1:0] snap_q;
  logic [NumTags-1:0] snap_d;
  logic [NumTags-1:0] released;
  logic snap_load;
  logic fence_wake;

  // Erase and block table
  logic erase_taken;
  logic erase_done;
  logic erase_ok;
  logic blk_op_valid_q;
  thb_blk_op_t blk_op_q;

  // Stages
  logic reads_idle;
  logic reads_work;
  logic uncorrectable;
  logic rec_ready;
  logic rec_valid;
  thb_gc_pu_t rec;
  logic lookup_idle;
  logic lookup_work;
  logic lookup_err;
  thb_event_t events_d;
  thb_event_t events_q;
  logic ctrl_work;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  assign clk_en = !ready_q || ctrl_work || reads_work || lookup_work || (events_q != '0) ||
      aside_work;

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (clk_gated)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Victim control
  // ---------------------------------------------------------------------------
  // The block table may answer in the cycle it takes the request
  assign victim_take = victim_rsp_valid_i &&
      ((state_q == GcVictimWait) || (state_q == GcVictimReq && victim_req_ready_i));
  assign found_full = victim_rsp_valid_i && victim_found_i && (victim_i.curpgs != '0);
  assign scan_done = reads_idle && lookup_idle;
  assign poll_zero = pgs_rsp_valid_i && (pgs_rsp_curpgs_i == '0);
  assign poll_stalled = (pgs_rsp_curpgs_i == last_curpgs_q) && (stall_q == StallW'(StallPolls - 1));
  assign error_stalled = errored_q && drained_i && (pgs_rsp_curpgs_i == last_curpgs_q) &&
      (error_q == StallW'(ErrorPolls - 1));

  // A PB offered to the checkpoint unit, or taken by it in this cycle, is not
  // ours to erase even if CKPT_ON has just fallen
  assign own_release_work = !ckpt_on_q && aside_released;
  assign own_release = own_release_work && !released_valid_o && !released_take_i;

  always_comb begin
    state_d       = state_q;
    scan_start    = 1'b0;
    timer_start   = 1'b0;
    snap_load     = 1'b0;
    park_load     = 1'b0;
    release_load  = 1'b0;
    setaside_load = 1'b0;

    unique case (state_q)
      // A released PB goes first. While the set-aside list is full no victim
      // is taken, as if none were listed.
      GcIdle: begin
        if (ready_q && own_release) begin
          state_d      = GcErase;
          release_load = 1'b1;
        end else if (ready_q && cfg_i.enable && gc_needed_i && !lost_i && aside_full) begin
          state_d     = GcRetry;
          timer_start = 1'b1;
        end else if (ready_q && cfg_i.enable && gc_needed_i && !lost_i) begin
          state_d = GcVictimReq;
        end
      end
      GcRetry: begin
        if (timer_done) begin
          state_d = GcIdle;
        end
      end
      GcVictimReq, GcVictimWait: begin
        if (state_q == GcVictimReq && victim_req_ready_i && !victim_rsp_valid_i) begin
          state_d = GcVictimWait;
        end
        if (victim_take) begin
          if (!victim_found_i) begin
            state_d     = GcRetry;
            timer_start = 1'b1;
          end else begin
            state_d = GcCheck;
          end
        end
      end

      // The reads start from the registered victim
      GcCheck: begin
        if (full_q) begin
          state_d    = GcScan;
          scan_start = 1'b1;
        end else begin
          state_d   = GcFence;
          snap_load = 1'b1;
        end
      end
      GcScan: begin
        if (scan_done) begin
          if (abandon_q) begin
            state_d = GcBlkOp;
          end else begin
            state_d     = GcPollWait;
            timer_start = 1'b1;
          end
        end
      end
      GcPollWait: begin
        if (timer_done) begin
          state_d = GcPollReq;
        end
      end
      GcPollReq: begin
        if (pgs_req_ready_i) begin
          state_d = GcPollRsp;
        end
      end
      // A victim whose failed lookups leave live LUs behind is scanned once
      // more, then parked
      GcPollRsp: begin
        if (poll_zero) begin
          state_d   = GcFence;
          snap_load = 1'b1;
        end else if (pgs_rsp_valid_i && error_stalled && retried_q) begin
          state_d   = GcBlkOp;
          park_load = 1'b1;
        end else if (pgs_rsp_valid_i && error_stalled) begin
          state_d    = GcScan;
          scan_start = 1'b1;
        end else if (pgs_rsp_valid_i && poll_stalled) begin
          state_d    = GcScan;
          scan_start = 1'b1;
        end else if (pgs_rsp_valid_i) begin
          state_d     = GcPollWait;
          timer_start = 1'b1;
        end
      end
      GcFence: begin
        if (snap_q == '0) begin
          state_d = GcScrubFence;
        end
      end

      // Scrub lets go of the PB, and its copies that may read it are programmed.
      // Once the block table has lost its counts the victim is held here,
      // because its curpgs may have missed live LUs.
      GcScrubFence: begin
        if (fence_ack_i) begin
          state_d = GcScrubClose;
        end
      end
      GcScrubClose: state_d = GcScrubDrain;
      GcScrubDrain: begin
        if (!scrub_pending_i && !lost_i && ckpt_on_q) begin
          state_d       = GcBlkOp;
          setaside_load = 1'b1;
        end else if (!scrub_pending_i && !lost_i) begin
          state_d = GcErase;
        end
      end

      GcErase: begin
        if (erase_taken) begin
          state_d = GcEraseWait;
        end
      end
      GcEraseWait: begin
        if (erase_done) begin
          state_d = GcBlkOp;
        end
      end
      GcBlkOp: begin
        if (blk_op_valid_q && blk_op_ready_i) begin
          state_d = GcIdle;
        end
      end
      default: state_d = GcIdle;
    endcase
  end

  // Read errors give the victim up, and the stop ends its read scan for good.
  // The mark of the last victim is kept until the next one starts. A victim
  // with an uncorrectable read is also retired as bad, so it is not lost
  // unseen.
  always_comb begin
    abandon_d = abandon_q;
    retire_d  = retire_q;
    if (state_q == GcCheck) begin
      abandon_d = 1'b0;
      retire_d  = 1'b0;
    end
    if (uncorrectable) begin
      abandon_d = 1'b1;
      retire_d  = 1'b1;
    end
  end

  // A failed lookup only skips its LU
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      errored_q <= 1'b0;
      retried_q <= 1'b0;
      parked_q  <= 1'b0;
    end else begin
      if (scan_start) begin
        errored_q <= 1'b0;
      end else if (lookup_err) begin
        errored_q <= 1'b1;
      end
      if (victim_take) begin
        retried_q <= 1'b0;
        parked_q  <= 1'b0;
      end else if (scan_start && errored_q) begin
        retried_q <= 1'b1;
      end
      if (park_load) begin
        parked_q <= 1'b1;
      end
    end
  end

  assign retire_load = state_q == GcScan && scan_done && abandon_q && retire_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= GcIdle;
      pbn_q      <= '0;
      abandon_q  <= 1'b0;
      retire_q   <= 1'b0;
      setaside_q <= 1'b0;
      release_q  <= 1'b0;
      starved_q  <= 1'b0;
    end else begin
      state_q   <= state_d;
      abandon_q <= abandon_d;
      retire_q  <= retire_d;
      if (victim_take && victim_found_i) begin
        pbn_q <= victim_i.pbn;
      end else if (release_load) begin
        pbn_q <= aside_pbn;
      end
      if (victim_take) begin
        starved_q <= !victim_found_i;
      end
      if (victim_take || release_load) begin
        setaside_q <= 1'b0;
      end else if (setaside_load) begin
        setaside_q <= 1'b1;
      end
      if (release_load) begin
        release_q <= 1'b1;
      end else if (blk_op_taken) begin
        release_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (victim_take && victim_found_i) begin
      serial_q <= victim_i.serial;
      maxpgs_q <= victim_i.maxpgs;
      full_q   <= found_full;
    end
    if (state_q == GcCheck) begin
      low_q <= !barred;
    end
  end

  // A victim below its floor has no unit that the newest record replays. Only
  // such a victim may be released by a failed checkpoint, when the pool can
  // get no PB back any other way. Serials of the checkpoint stream are never
  // on a data PB, so they have no floor.
  assign serial_stream = serial_q[SerialW-1-:2];
  always_comb begin
    barred = 1'b0;
    for (int stream = 0; stream < NumStreams; stream++) begin
      if (serial_stream == 2'(stream) &&
          serial_q[SerialW-3:0] >= erase_floor_i[stream][SerialW-3:0]) begin
        barred = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Set-aside victims
  // ---------------------------------------------------------------------------
  assign blk_op_taken = state_q == GcBlkOp && blk_op_valid_q && blk_op_ready_i;
  assign aside_push = blk_op_taken && blk_op_q.op == BlkAside;
  assign aside_pop = blk_op_taken && release_q;

  // CKPT_ON is registered on the free clock, so it follows a write while the
  // gate is shut and never reaches an output straight from the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_on_q <= 1'b0;
    end else begin
      ckpt_on_q <= cfg_i.ckpt_on;
    end
  end

  thb_gc_aside u_aside (
      .clk_i         (clk_gated),
      .rst_ni,
      .ckpt_on_i     (ckpt_on_q),
      .clear_i,
      .push_i        (aside_push),
      .push_pbn_i    (pbn_q),
      .push_low_i    (low_q),
      .released_o    (aside_released),
      .released_pbn_o(aside_pbn),
      .pop_i         (aside_pop),
      .offer_en_i    (ckpt_on_q && !release_q),
      .offer_valid_o (released_valid_o),
      .offer_pbn_o   (released_pbn_o),
      .take_i        (released_take_i),
      .hold_i,
      .done_i        (ckpt_done_i),
      .commit_i      (ckpt_commit_i),
      .fail_i        (ckpt_fail_i),
      .host_stall_i,
      .starved_i     (starved_q),
      .pool_dry_i,
      .ckpt_req_o,
      .full_o        (aside_full),
      .holds_o       (aside_o),
      .work_o        (aside_work)
  );

  assign fence_req_o = !release_q && state_q inside {GcScrubFence, GcScrubClose, GcScrubDrain,
                                                     GcErase, GcEraseWait};
  assign fence_pbn_o = pbn_q;
  // The end of a scan closes the GC batch, which a batch timeout of 0 would
  // otherwise leave open
  assign close_o = (state_q == GcScrubClose) || (state_q == GcScan && scan_done && !abandon_q);

  // A victim whose erase has completed but whose block-table operation waits
  // for the hold to fall is quiet. The flag is registered to keep hold_i off a
  // path straight to an output. While hold_i stays high GC starts no erase and
  // raises no operation, so a quiet GC stays quiet until the hold falls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= hold_i && state_q != GcEraseWait && !blk_op_valid_q;
    end
  end

  assign quiet_o = quiet_q;

  // A curpgs that stays put for StallPolls polls (about 31 ms by default, far
  // longer than a program) means a relocation group failed in the update
  // engine, so the victim is scanned again
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      last_curpgs_q <= '0;
      stall_q       <= '0;
      error_q       <= '0;
    end else if (scan_start) begin
      last_curpgs_q <= '0;
      stall_q       <= '0;
      error_q       <= '0;
    end else if (state_q == GcPollRsp && pgs_rsp_valid_i) begin
      last_curpgs_q <= pgs_rsp_curpgs_i;
      if (pgs_rsp_curpgs_i == last_curpgs_q) begin
        stall_q <= stall_q + 1'b1;
      end else begin
        stall_q <= '0;
      end
      if (pgs_rsp_curpgs_i == last_curpgs_q && drained_i) begin
        error_q <= error_q + 1'b1;
      end else begin
        error_q <= '0;
      end
    end
  end

  assign busy_o = !(state_q inside {GcIdle, GcRetry});
  assign victim_req_valid_o = (state_q == GcVictimReq);
  assign pgs_req_valid_o = (state_q == GcPollReq);
  assign pgs_req_pbn_o = pbn_q;

  // ---------------------------------------------------------------------------
  // Backoff timer
  // ---------------------------------------------------------------------------
  // The timer runs on the free-running clock, so the engine's own clock stays
  // off between polls. It is loaded only in cycles where the gate is open, and
  // read only in the two wait states, where it is not loaded, so the gated
  // flops never see it change on their own edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (clk_en && timer_start) begin
      timer_q <= BackoffW'(BackoffCycles - 1);
    end else if (timer_q != '0) begin
      timer_q <= timer_q - 1'b1;
    end
  end

  assign timer_done = (timer_q == '0);

  // ---------------------------------------------------------------------------
  // Erase fence
  // ---------------------------------------------------------------------------
  // A tag leaves the snapshot on its release or in any cycle its fence bit is
  // low. The bit stays low for a cycle before a new lookup can raise it, and
  // the gate opens on that cycle, so a tag is never kept for a newer lookup.
  always_comb begin
    released = '0;
    if (rel_fire_i) begin
      released[rel_tag_i] = 1'b1;
    end
  end

  always_comb begin
    snap_d = snap_q;
    if (snap_load) begin
      snap_d = fence_tags_i & ~released;
    end else if (state_q == GcFence) begin
      snap_d = snap_q & fence_tags_i & ~released;
    end
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else begin
      snap_q <= snap_d;
    end
  end

  // Any release wakes the fence, because the tag's bit in the snapshot is a
  // 64-way choice from a port, too deep for the gate's enable
  assign fence_wake = (snap_q == '0) || ((snap_q & ~fence_tags_i) != '0) || rel_fire_i;

  // ---------------------------------------------------------------------------
  // Block table operation
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_op_valid_q <= 1'b0;
      blk_op_q       <= '0;
    end else if (state_q == GcEraseWait && erase_done) begin
      blk_op_valid_q <= !hold_i;
      blk_op_q.op    <= erase_ok ? BlkErased : BlkBad;
      blk_op_q.pbn   <= pbn_q;
      blk_op_q.count <= '0;
    end else if (retire_load) begin
      blk_op_valid_q <= !hold_i;
      blk_op_q.op    <= BlkBad;
      blk_op_q.pbn   <= pbn_q;
      blk_op_q.count <= '0;
    end else if (park_load) begin
      blk_op_valid_q <= !hold_i;
      blk_op_q.op    <= BlkClose;
      blk_op_q.pbn   <= pbn_q;
      blk_op_q.count <= '0;
    end else if (setaside_load) begin
      blk_op_valid_q <= !hold_i;
      blk_op_q.op    <= BlkAside;
      blk_op_q.pbn   <= pbn_q;
      blk_op_q.count <= '0;
    end else if (state_q == GcBlkOp && !blk_op_valid_q && !hold_i) begin
      blk_op_valid_q <= 1'b1;
    end else if (blk_op_ready_i) begin
      blk_op_valid_q <= 1'b0;
    end
  end

  assign blk_op_valid_o = blk_op_valid_q;
  assign blk_op_o = blk_op_q;

  // ---------------------------------------------------------------------------
  // Work in this cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    unique case (state_q)
      GcIdle:       ctrl_work = (cfg_i.enable && gc_needed_i && !lost_i) || own_release_work;
      GcRetry:      ctrl_work = timer_done;
      GcVictimReq:  ctrl_work = victim_req_ready_i || victim_rsp_valid_i;
      GcVictimWait: ctrl_work = victim_rsp_valid_i;
      GcScan:       ctrl_work = scan_done;
      GcPollWait:   ctrl_work = timer_done;
      GcPollReq:    ctrl_work = pgs_req_ready_i;
      GcPollRsp:    ctrl_work = pgs_rsp_valid_i;
      GcFence:      ctrl_work = fence_wake;
      GcCheck:      ctrl_work = 1'b1;
      GcScrubFence: ctrl_work = fence_ack_i;
      GcScrubClose: ctrl_work = 1'b1;
      GcScrubDrain: ctrl_work = !scrub_pending_i && !lost_i;
      GcBlkOp:      ctrl_work = blk_op_ready_i || (!blk_op_valid_q && !hold_i);
      default:      ctrl_work = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  thb_gc_reads u_reads (
      .clk_i          (clk_gated),
      .rst_ni,
      .ready_i        (ready_q),
      .start_i        (scan_start),
      .stop_i         (abandon_q),
      .pbn_i          (pbn_q),
      .maxpgs_i       (maxpgs_q),
      .erase_req_i    (state_q == GcErase && !hold_i),
      .erase_taken_o  (erase_taken),
      .erase_done_o   (erase_done),
      .erase_ok_o     (erase_ok),
      .flash_cmd_valid_o,
      .flash_cmd_ready_i,
      .flash_cmd_o,
      .flash_cpl_valid_i,
      .flash_cpl_ready_o,
      .flash_cpl_i,
      .rec_valid_o    (rec_valid),
      .rec_ready_i    (rec_ready),
      .rec_o          (rec),
      .uncorrectable_o(uncorrectable),
      .idle_o         (reads_idle),
      .work_o         (reads_work)
  );

  thb_gc_lookup u_lookup (
      .clk_i       (clk_gated),
      .rst_ni,
      .ready_i     (ready_q),
      .pbn_i       (pbn_q),
      .drop_i      (abandon_q),
      .rec_valid_i (rec_valid),
      .rec_ready_o (rec_ready),
      .rec_i       (rec),
      .bg_req_valid_o,
      .bg_req_ready_i,
      .bg_req_o,
      .bg_rsp_valid_i,
      .bg_rsp_ready_o,
      .bg_rsp_i,
      .gc_lu_valid_o,
      .gc_lu_ready_i,
      .gc_lu_o,
      .lookup_err_o(lookup_err),
      .idle_o      (lookup_idle),
      .work_o      (lookup_work)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    events_d                    = '0;
    events_d.mem_err            = uncorrectable;
    events_d.read_uncorrectable = uncorrectable;
    events_d.gc_relocated       = gc_lu_valid_o && gc_lu_ready_i;
    events_d.gc_victim_done     = blk_op_valid_q && blk_op_ready_i && blk_op_q.op == BlkErased;
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign events_o = events_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Erases of the current victim and whether its relocations resolved
  logic [1:0] erases_q;
  logic resolved_q;
  logic erase_fire;

  assign erase_fire = flash_cmd_valid_o && flash_cmd_ready_i && flash_cmd_o.op == FlashErase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erases_q   <= '0;
      resolved_q <= 1'b0;
    end else begin
      if (victim_take || (release_load && clk_en)) begin
        erases_q   <= '0;
        resolved_q <= 1'b0;
      end
      if (snap_load && clk_en) begin
        resolved_q <= 1'b1;
      end
      if (erase_fire) begin
        erases_q <= erases_q + 1'b1;
      end
    end
  end

  `THB_ASSERT(read_in_scan,
              flash_cmd_valid_o && flash_cmd_o.op == FlashReadOob |-> state_q == GcScan)
  `THB_ASSERT(erase_after_resolve,
              erase_fire |-> release_q || (resolved_q && snap_q == '0 && !abandon_q))
  `THB_ASSERT(retire_only_unreadable, retire_load |-> !erase_fire && abandon_q)
  `THB_ASSERT(one_erase_per_victim, erase_fire |-> erases_q == '0)
  `THB_ASSERT(victim_erased_once_or_retired,
              blk_op_taken && !setaside_q |-> (erases_q == 2'd1) != (retire_q || parked_q))
  `THB_ASSERT(set_aside_unerased,
              aside_push |-> setaside_q && erases_q == '0 && !retire_q && !parked_q && resolved_q)
  `THB_ASSERT(park_after_two_failed_scans, park_load |-> errored_q && retried_q && !abandon_q)
  `THB_ASSERT(resolved_at_zero, snap_load |-> poll_zero || (state_q == GcCheck && !full_q))
  `THB_ASSERT(erase_only_unset, erase_fire |-> !setaside_q)
  `THB_ASSERT(erase_behind_scrub_fence, erase_fire |-> fence_req_o || release_q)
  `THB_ASSERT(no_erase_in_hold, erase_taken |-> !hold_i)
  `THB_ASSERT(victim_held_when_lost, state_q == GcScrubDrain && state_d != GcScrubDrain |-> !lost_i)
  `THB_ASSERT(no_victim_when_lost, state_q == GcIdle && state_d == GcVictimReq |-> !lost_i)
`endif

  `THB_ASSERT_INIT(stall_polls_range, StallPolls >= 2)
  `THB_ASSERT_INIT(error_polls_range, ErrorPolls >= 2 && ErrorPolls <= StallPolls)
  `THB_ASSERT_KNOWN(gc_needed_known, gc_needed_i)
  `THB_ASSERT_KNOWN(victim_req_ready_known, victim_req_ready_i)
  `THB_ASSERT_KNOWN(victim_rsp_valid_known, victim_rsp_valid_i)
  `THB_ASSERT_KNOWN(pgs_req_ready_known, pgs_req_ready_i)
  `THB_ASSERT_KNOWN(pgs_rsp_valid_known, pgs_rsp_valid_i)
  `THB_ASSERT_KNOWN(blk_op_ready_known, blk_op_ready_i)
  `THB_ASSERT_KNOWN(rel_fire_known, rel_fire_i)
  `THB_ASSERT_KNOWN(clk_en_known, clk_en)
  `THB_ASSERT(gated_state_holds,
              !clk_en |-> state_d == state_q && snap_d == snap_q && abandon_d == abandon_q)
  `THB_ASSERT_HANDSHAKE(victim_req_stable, victim_req_valid_o, victim_req_ready_i, 1'b1)
  `THB_ASSERT_HANDSHAKE(pgs_req_stable, pgs_req_valid_o, pgs_req_ready_i, pgs_req_pbn_o)
  `THB_ASSERT_HANDSHAKE(blk_op_stable, blk_op_valid_o, blk_op_ready_i, blk_op_o)
  `THB_ASSERT(victim_rsp_expected, victim_rsp_valid_i |-> victim_take)
  `THB_ASSERT(pgs_rsp_expected, pgs_rsp_valid_i |-> state_q == GcPollRsp)
  `THB_ASSERT(victim_in_range,
              victim_rsp_valid_i && victim_found_i |-> victim_i.pbn < cfg_i.pb_count)
  `THB_ASSERT(erase_cpl_expected, erase_done |-> state_q == GcEraseWait)
  `THB_ASSERT_KNOWN(hold_known, hold_i)
  `THB_ASSERT_KNOWN(ckpt_done_known, {ckpt_done_i, ckpt_commit_i, ckpt_fail_i, released_take_i})
  `THB_ASSERT(commit_is_an_end, ckpt_commit_i || ckpt_fail_i |-> ckpt_done_i)
  `THB_ASSERT_KNOWN(fence_ack_known, fence_ack_i)
  `THB_ASSERT_KNOWN(scrub_pending_known, scrub_pending_i)
  `THB_ASSERT_PAST(no_blk_op_raised_in_hold, !blk_op_valid_o ##1 blk_op_valid_o |-> !$past(hold_i))
  `THB_ASSERT(close_at_scan_end_or_in_fence,
              close_o |-> fence_req_o || (state_q == GcScan && scan_done))
  `THB_ASSERT_PAST(fence_pbn_stable, fence_req_o && $past(fence_req_o) |-> $stable(fence_pbn_o))
  `THB_ASSERT_PAST(ckpt_req_pulse, ckpt_req_o |=> !ckpt_req_o)
  `THB_ASSERT(scan_ends_quiet, state_q == GcScan && scan_done |-> !gc_lu_valid_o && !bg_req_valid_o)

endmodule
