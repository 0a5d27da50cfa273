// Scrub engine
//
// Each token lets us scan a bounded number of LBs from a cursor for a cold,
// page-mapped LB. We first look up all 1,024 LUs of that LB and drop it if any
// is unmapped. Once a fully mapped LB has room in the scrub stream, we look its
// LUs up again, read the OOB record of every source PU for the sizes, and hand
// the LUs that still check out to the packer in LPN order as conditional
// relocations. GC's erase fence stops new reads and drops LUs of the victim.
module thb_scrub
  import thb_pkg::*;
  import thb_scrub_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      test_en_i,
    input thb_cfg_t                  cfg_i,
    input logic     [TimestampW-1:0] timestamp_i,

    input logic token_i,
    input logic gc_needed_i,

    // Format or recovery starts, which drops the marks of the last rewrites
    input logic clear_i,

    // Packer's scrub stream
    output logic arm_o,
    input  logic room_i,
    input  logic pending_i,

    // GC's erase fence
    input  logic            fence_req_i,
    input  logic [PbnW-1:0] fence_pbn_i,
    output logic            fence_ack_o,

    // Background lookups, ids 8 to 15
    output logic            bg_req_valid_o,
    input  logic            bg_req_ready_i,
    output thb_bg_req_t     bg_req_o,
    input  logic            bg_rsp_valid_i,
    output logic            bg_rsp_ready_o,
    input  thb_lookup_rsp_t bg_rsp_i,

    // Cache client ClientScrub
    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    input  thb_cache_rsp_t cache_rsp_i,

    // Flash client FlashClientScrub
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    // LUs to the packer
    output logic          scrub_lu_valid_o,
    input  logic          scrub_lu_ready_i,
    output thb_reloc_lu_t scrub_lu_o,

    output logic       busy_o,
    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  logic clk_gated;
  logic clk_en;
  logic clk_en_q;
  logic ready_q;
  logic work;
  logic work_q;
  logic wake;

  // Token and fence, on the free-running clock
  logic token_q;
  logic fence_q;
  logic [PbnW-1:0] fence_pbn_q;
  logic swept_q;
  logic sweep;
  logic fence_ack_q;

  // Control
  logic online;
  thb_scrub_ctrl_e state_q;
  thb_scrub_ctrl_e state_d;
  logic [LbnW-1:0] lbn_q;
  logic found_q;
  logic scan_start;
  logic check_start;
  logic check_hold;
  logic check_cut;
  logic cut_q;
  logic lb_start;
  logic ctrl_work;

  // Stages
  logic scan_done;
  logic scan_found;
  logic [LbnW-1:0] scan_lbn;
  logic scan_mem_err;
  logic scan_busy;
  logic scan_work;
  logic lookup_quiet;
  logic lookup_work;
  logic check_done;
  logic check_pass;
  logic win_we;
  logic [WinW-1:0] win_idx;
  logic win_mapped;
  logic [PuaW-1:0] win_pua;
  logic [SlotW-1:0] win_slot;
  logic [PosCountW-1:0] head;
  logic item_valid;
  logic item_ready;
  logic item_lu;
  logic item_dropped;
  thb_reloc_lu_t item;
  logic drained;
  logic uncorrectable;
  logic reads_quiet;
  logic reads_work;
  logic lb_done;
  logic lb_handed;
  logic lb_mark;
  logic lb_done_event;
  logic dropped_event;
  logic out_quiet;
  logic out_work;

  // Events
  logic mem_err_q;
  logic uncorrectable_q;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  assign work = !ready_q || ctrl_work || scan_work || lookup_work || reads_work || out_work ||
      sweep || mem_err_q || uncorrectable_q;

  // The work terms run deep through the stages, so they set work_q on the free
  // clock, which keeps the clock on for the cycle after any work. A wait is
  // ended by a token, the inputs of the state that waits, either edge of a
  // fence, or a handshake, response or completion at a stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= 1'b1;
    end else begin
      work_q <= work;
    end
  end

  always_comb begin
    unique case (state_q)
      CtrlIdle:  wake = token_q && online && !gc_needed_i;
      CtrlCheck: wake = gc_needed_i && !cut_q;
      CtrlWant:  wake = (room_i && !pending_i && !fence_q) || gc_needed_i || !online;
      default:   wake = 1'b0;
    endcase
    wake = wake || fence_q != swept_q || cache_rsp_valid_i ||
        (cache_req_valid_o && cache_req_ready_i) || (bg_req_valid_o && bg_req_ready_i) ||
        bg_rsp_valid_i || (flash_cmd_valid_o && flash_cmd_ready_i) || flash_cpl_valid_i ||
        (scrub_lu_valid_o && scrub_lu_ready_i) || clear_i;
  end

  assign clk_en = work_q || wake;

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
  // Token and fence
  // ---------------------------------------------------------------------------
  // The token is cleared only on an edge where the gate is open, since the scan
  // starts on that same edge. Tokens are dropped while the block is offline.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= 1'b0;
    end else begin
      token_q <= online && (token_i || (token_q && !(clk_en && scan_start)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q     <= 1'b0;
      fence_pbn_q <= '0;
      swept_q     <= 1'b0;
      fence_ack_q <= 1'b0;
    end else begin
      fence_q     <= fence_req_i;
      fence_pbn_q <= fence_pbn_i;
      swept_q     <= fence_q;
      fence_ack_q <= fence_req_i && fence_q && swept_q && lookup_quiet && reads_quiet && out_quiet;
    end
  end

  // The first fence cycle opens the gate, so every LU held marks itself dropped.
  // The acknowledgement needs fence_q as well as swept_q, because a fence raised
  // again right after one ended still sees the old sweep for a cycle.
  assign sweep = fence_q && !swept_q;
  assign fence_ack_o = fence_ack_q;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  assign online = cfg_i.enable;
  assign scan_start = ready_q && (state_q == CtrlIdle) && token_q && online && !gc_needed_i;
  assign lb_start = ready_q && (state_q == CtrlWant) && room_i && !pending_i && online &&
      !gc_needed_i && !fence_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // A budget of 0 spends the token in the cycle it is taken
      CtrlIdle: begin
        if (scan_start && !scan_done) begin
          state_d = CtrlScan;
        end
      end
      CtrlScan: begin
        if (scan_done) begin
          state_d = (found_q || scan_found) ? CtrlCheck : CtrlIdle;
        end
      end
      // A rejected LB ends the token. The cursor is already past it, so the
      // next token goes on from the LB after it.
      CtrlCheck: begin
        if (check_done) begin
          state_d = check_pass ? CtrlWant : CtrlIdle;
        end
      end
      // A GC shortage gives up an LB that has not started, because the armed
      // stream holds its PBs out of a pool that may never reach the threshold.
      // Going offline gives it up too.
      CtrlWant: begin
        if (lb_start) begin
          state_d = CtrlRun;
        end else if (ready_q && (gc_needed_i || !online)) begin
          state_d = CtrlIdle;
        end
      end
      CtrlRun: begin
        if (lb_done) begin
          state_d = CtrlIdle;
        end
      end
      default: state_d = CtrlIdle;
    endcase
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CtrlIdle;
      lbn_q   <= '0;
      found_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (scan_start) begin
        found_q <= 1'b0;
      end else if (scan_found) begin
        found_q <= 1'b1;
        lbn_q   <= scan_lbn;
      end
    end
  end

  always_comb begin
    unique case (state_q)
      CtrlIdle:  ctrl_work = token_q && online && !gc_needed_i;
      CtrlScan:  ctrl_work = scan_done;
      CtrlCheck: ctrl_work = check_done || check_cut;
      CtrlWant:  ctrl_work = lb_start || gc_needed_i || !online;
      CtrlRun:   ctrl_work = lb_done;
      default:   ctrl_work = 1'b1;
    endcase
  end

  assign check_start = (state_q == CtrlScan) && (state_d == CtrlCheck);

  // A rewrite that handed anything is marked for the scan, because its header
  // only changes once the update engine has committed it
  assign lb_mark = (state_q == CtrlRun) && lb_done && lb_handed;

  // The check pass waits out a fence, and a GC shortage ends it as a
  // rejection. The packer is armed only after it, so a rejected LB never costs
  // the scrub stream a spare PB.
  assign check_hold = fence_q || ((state_q == CtrlCheck) && gc_needed_i);
  assign check_cut = (state_q == CtrlCheck) && gc_needed_i && !cut_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q <= 1'b0;
    end else if (check_start) begin
      cut_q <= 1'b0;
    end else if (check_cut) begin
      cut_q <= 1'b1;
    end
  end

  assign arm_o  = (state_q inside {CtrlWant, CtrlRun});
  assign busy_o = (state_q != CtrlIdle);

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  thb_scrub_scan u_scan (
      .clk_i     (clk_gated),
      .rst_ni,
      .cfg_i,
      .timestamp_i,
      .start_i   (scan_start),
      .done_o    (scan_done),
      .mark_i    (lb_mark),
      .mark_lbn_i(lbn_q),
      .clear_i,
      .found_o   (scan_found),
      .lbn_o     (scan_lbn),
      .cache_req_valid_o,
      .cache_req_ready_i,
      .cache_req_o,
      .cache_rsp_valid_i,
      .cache_rsp_i,
      .mem_err_o (scan_mem_err),
      .busy_o    (scan_busy),
      .work_o    (scan_work)
  );

  thb_scrub_lookup u_lookup (
      .clk_i        (clk_gated),
      .rst_ni,
      .ready_i      (ready_q),
      .start_i      (lb_start),
      .lbn_i        (lbn_q),
      .hold_i       (check_hold),
      .check_start_i(check_start),
      .check_i      (state_q == CtrlCheck),
      .check_cut_i  (check_cut),
      .check_done_o (check_done),
      .check_pass_o (check_pass),
      .head_i       (head),
      .bg_req_valid_o,
      .bg_req_ready_i,
      .bg_req_o,
      .bg_rsp_valid_i,
      .bg_rsp_ready_o,
      .bg_rsp_i,
      .win_we_o     (win_we),
      .win_idx_o    (win_idx),
      .win_mapped_o (win_mapped),
      .win_pua_o    (win_pua),
      .win_slot_o   (win_slot),
      .quiet_o      (lookup_quiet),
      .work_o       (lookup_work)
  );

  thb_scrub_reads u_reads (
      .clk_i          (clk_gated),
      .rst_ni,
      .ready_i        (ready_q),
      .start_i        (lb_start),
      .lbn_i          (lbn_q),
      .fence_i        (fence_q),
      .fence_pbn_i    (fence_pbn_q),
      .win_we_i       (win_we),
      .win_idx_i      (win_idx),
      .win_mapped_i   (win_mapped),
      .win_pua_i      (win_pua),
      .win_slot_i     (win_slot),
      .head_o         (head),
      .flash_cmd_valid_o,
      .flash_cmd_ready_i,
      .flash_cmd_o,
      .flash_cpl_valid_i,
      .flash_cpl_ready_o,
      .flash_cpl_i,
      .item_valid_o   (item_valid),
      .item_ready_i   (item_ready),
      .item_lu_o      (item_lu),
      .item_dropped_o (item_dropped),
      .item_o         (item),
      .drained_o      (drained),
      .uncorrectable_o(uncorrectable),
      .quiet_o        (reads_quiet),
      .work_o         (reads_work)
  );

  thb_scrub_out u_out (
      .clk_i          (clk_gated),
      .rst_ni,
      .start_i        (lb_start),
      .fence_i        (fence_q),
      .fence_pbn_i    (fence_pbn_q),
      .item_valid_i   (item_valid),
      .item_ready_o   (item_ready),
      .item_lu_i      (item_lu),
      .item_dropped_i (item_dropped),
      .item_i         (item),
      .drained_i      (drained),
      .scrub_lu_valid_o,
      .scrub_lu_ready_i,
      .scrub_lu_o,
      .lb_done_o      (lb_done),
      .handed_o       (lb_handed),
      .lb_done_event_o(lb_done_event),
      .dropped_event_o(dropped_event),
      .quiet_o        (out_quiet),
      .work_o         (out_work)
  );

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_err_q       <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      mem_err_q       <= scan_mem_err;
      uncorrectable_q <= uncorrectable;
    end
  end

  always_comb begin
    events_o                    = '0;
    events_o.mem_err            = mem_err_q;
    events_o.read_uncorrectable = uncorrectable_q;
    events_o.scrub_dropped      = dropped_event;
    events_o.scrub_lb_done      = lb_done_event;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(token_known, token_i)
  `THB_ASSERT_KNOWN(gc_needed_known, gc_needed_i)
  `THB_ASSERT_KNOWN(fence_req_known, fence_req_i)
  `THB_ASSERT_KNOWN(room_known, room_i)
  `THB_ASSERT_KNOWN(pending_known, pending_i)
  `THB_ASSERT_KNOWN(clk_en_known, clk_en)
  `THB_ASSERT(clock_for_work, work |-> clk_en)
  `THB_ASSERT(scan_only_idle_lb, scan_busy |-> state_q == CtrlScan)
  `THB_ASSERT(lb_starts_with_room, lb_start |-> room_i && !pending_i)
  `THB_ASSERT_PAST(no_reads_in_fence, fence_q && swept_q |-> !(bg_req_valid_o && !$past
                                      (bg_req_valid_o)))
  `THB_ASSERT(ack_when_quiet, fence_ack_o && fence_req_i |-> lookup_quiet && reads_quiet)
  `THB_ASSERT(lu_only_in_lb, scrub_lu_valid_o |-> state_q == CtrlRun)
  `THB_ASSERT(no_oob_in_check, state_q == CtrlCheck |-> !flash_cmd_valid_o)
  `THB_ASSERT(check_from_scan, check_start |-> scan_done)
  `THB_ASSERT(fence_pbn_held, fence_q && fence_req_i |-> fence_pbn_i == fence_pbn_q)

endmodule
