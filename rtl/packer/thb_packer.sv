// Write packer and open-block manager
//
// Host, GC and scrub LUs each go to their own stream, which batches and sorts
// them, packs them into PUs of the stream's open PB, programs them and, once
// the programs completed, hands the batch to the update engine in LB groups.
// The streams share the command port (which stamps the global sequence number
// and timestamp), the block-table operation port and the update port, where an
// LB group is never split. Batch timers and close requests run on the free
// clock so that the gated engine can sleep while a batch waits. The checkpoint's
// hold stops the command port and new groups until the snapshot is taken.
module thb_packer
  import thb_pkg::*;
  import thb_packer_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      test_en_i,
    input thb_cfg_t                  cfg_i,
    input logic     [TimestampW-1:0] timestamp_i,

    // Front end
    input  logic         host_lu_valid_i,
    output logic         host_lu_ready_o,
    input  thb_host_lu_t host_lu_i,
    input  logic         flush_i,

    // GC and scrub
    input  logic          gc_lu_valid_i,
    output logic          gc_lu_ready_o,
    input  thb_reloc_lu_t gc_lu_i,
    input  logic          scrub_lu_valid_i,
    output logic          scrub_lu_ready_o,
    input  thb_reloc_lu_t scrub_lu_i,
    input  logic          close_i,
    input  logic          scrub_arm_i,
    output logic          scrub_room_o,
    output logic          scrub_pending_o,
    output logic          scrub_drain_o,

    // Checkpoint and recovery
    input  logic                        hold_i,
    output logic                        quiet_o,
    output thb_wr_snapshot_t            snapshot_o,
    input  logic                        seq_load_valid_i,
    input  logic             [SeqW-1:0] seq_load_i,
    input  logic                        clear_i,

    // Block table
    output logic          [NumStreams-1:0] pb_req_valid_o,
    output logic          [NumStreams-1:0] pb_req_repl_o,
    output logic          [           1:0] gc_held_o,
    output logic          [  GcUnitsW-1:0] gc_units_o,
    output logic                           gc_drained_o,
    output logic                           host_low_o,
    input  logic          [NumStreams-1:0] pb_req_ready_i,
    input  logic          [NumStreams-1:0] pb_gnt_valid_i,
    input  thb_pb_grant_t                  pb_gnt_i,
    output logic                           blk_op_valid_o,
    input  logic                           blk_op_ready_i,
    output thb_blk_op_t                    blk_op_o,

    // Flash command unit
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    // Update engine
    output logic        upd_lu_valid_o,
    input  logic        upd_lu_ready_i,
    output thb_upd_lu_t upd_lu_o,

    output logic       idle_o,
    output logic       rest_o,
    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  localparam int unsigned StreamW = $clog2(NumStreams);
  localparam int unsigned StreamSlots = 2 ** StreamW;

  logic                                gclk;
  logic                                cmd_clk;
  logic                                cmd_skid_clk;
  logic                                clk_en;
  logic                                out_of_reset_q;
  logic                                clk_en_q;

  // Streams
  logic              [ NumStreams-1:0] lu_valid;
  logic              [ NumStreams-1:0] lu_ready;
  logic              [ NumStreams-1:0] close_req;
  logic              [ NumStreams-1:0] stream_close;
  logic              [ NumStreams-1:0] stream_insert;
  logic              [ NumStreams-1:0] stream_nonempty;
  logic              [ NumStreams-1:0] stream_pending;
  logic              [ NumStreams-1:0] blk_valid;
  logic              [ NumStreams-1:0] blk_ready;
  thb_blk_op_t                         blk               [ NumStreams];
  logic              [ NumStreams-1:0] cmd_valid;
  logic              [ NumStreams-1:0] cmd_ready;
  thb_packer_prog_t                    cmd               [ NumStreams];
  logic              [ NumStreams-1:0] cpl_valid;
  logic              [ NumStreams-1:0] cpl_ready;
  logic              [ NumStreams-1:0] upd_valid;
  logic              [ NumStreams-1:0] upd_ready;
  thb_upd_lu_t                         upd               [ NumStreams];
  logic              [ NumStreams-1:0] stream_idle;
  logic              [ NumStreams-1:0] stream_rest;
  logic              [ NumStreams-1:0] stream_busy;
  logic              [ NumStreams-1:0] stream_arm;
  logic              [ NumStreams-1:0] stream_quiet;
  thb_packer_view_t                    stream_view       [ NumStreams];

  // Only the scrub stream's spare and pending state leave the packer
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [ NumStreams-1:0] stream_room;
  logic              [ NumStreams-1:0] stream_wait;
  logic              [ NumStreams-1:0] stream_bank_wait;
  logic              [ NumStreams-1:0] stream_drained;
  logic              [   GcUnitsW-1:0] stream_units      [ NumStreams];
  /* verilator lint_on UNUSEDSIGNAL */

  // Scrub and checkpoint
  logic                                arm_q;
  logic                                scrub_pending_q;
  logic                                scrub_drain_q;
  logic                                lb_close_q;
  logic                                lb_recent_q;
  logic              [   GcUnitsW-1:0] gc_units_q;
  logic                                gc_drained_q;
  logic                                stop;
  logic                                park;
  logic                                cmd_stop_q;
  logic                                cpl_in;
  logic              [ StampAddrW-1:0] stamp_addr;
  thb_packer_stamp_t                   stamp_data;

  // The same, padded to the index range of a stream number
  logic              [StreamSlots-1:0] blk_valid_at;
  thb_blk_op_t                         blk_at            [StreamSlots];
  thb_packer_prog_t                    cmd_at            [StreamSlots];
  logic              [StreamSlots-1:0] upd_valid_at;
  thb_upd_lu_t                         upd_at            [StreamSlots];

  // Completions
  logic                                cpl_valid_q;
  thb_packer_cpl_t                     cpl_q;
  logic                                cpl_take;
  logic              [    StreamW-1:0] cpl_stream;

  // Shared output ports
  logic              [ NumStreams-1:0] cmd_grant;
  logic              [    StreamW-1:0] cmd_grant_idx;
  logic                                cmd_load;
  logic                                cmd_out_valid_q;
  thb_flash_cmd_t                      cmd_out_q;
  logic              [       SeqW-1:0] seq_q;
  logic              [     SeqW/2-1:0] seq_high_next_q;
  logic              [       SeqW-1:0] first_seq_q           [2**FlashLocalW];
  logic              [       SeqW-1:0] first_seq;
  logic                                cmd_take;
  logic                                cmd_out_en;
  logic                                cmd_out_free;
  logic                                cmd_skid_en;
  logic                                cmd_skid_valid_q;
  thb_flash_cmd_t                      cmd_skid_q;
  thb_flash_cmd_t                      cmd_new;
  logic              [    StreamW-1:0] blk_grant_idx;
  logic              [    StreamW-1:0] blk_sel;
  logic                                blk_take;
  logic                                blk_hold_q;
  logic              [    StreamW-1:0] blk_held_q;
  logic              [    StreamW-1:0] upd_grant_idx;
  logic                                upd_owner_valid_q;
  logic              [    StreamW-1:0] upd_owner_q;
  logic              [    StreamW-1:0] upd_sel;
  logic                                upd_done;

  // Free-running part: reset release, flush, batch timers and close requests
  logic                                flush_q;
  logic                                unused_cfg;
  logic              [     TimerW-1:0] timer_q           [ NumStreams];
  logic              [ NumStreams-1:0] close_flag_q;
  logic              [ NumStreams-1:0] timeout_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      flush_q        <= 1'b0;
      close_flag_q   <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        timer_q[s] <= '0;
      end
    end else begin
      out_of_reset_q <= 1'b1;
      flush_q        <= flush_i;
      for (int s = 0; s < NumStreams; s++) begin
        if (!stream_nonempty[s] || stream_insert[s]) begin
          timer_q[s] <= '0;
        end else if (timer_q[s] != '1) begin
          timer_q[s] <= timer_q[s] + 1'b1;
        end
        if (stream_close[s]) begin
          close_flag_q[s] <= 1'b0;
        end else if ((stream_pending[s] && close_i) || (stream_nonempty[s] && timeout_hit[s]) ||
                     (s == int'(StreamScrub) && lb_close_q && !lb_recent_q && stream_nonempty[s])) begin
          close_flag_q[s] <= 1'b1;
        end
      end
    end
  end

  // A timeout of 0 leaves batches open until another rule closes them
  for (genvar s = 0; s < NumStreams; s++) begin : g_timeout
    assign timeout_hit[s] = (cfg_i.batch_timeout != '0) && (timer_q[s] >= cfg_i.batch_timeout);
  end

  assign unused_cfg = ^cfg_i;
  assign close_req  = close_flag_q | {{(NumStreams - 1) {1'b0}}, flush_q};

  // Scrub arm and pending, both registered. Pending is high from the cycle
  // after a scrub LU is taken until the last LU of the stream's last batch has
  // been transferred on the update port, and one cycle more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q           <= 1'b0;
      scrub_pending_q <= 1'b0;
    end else begin
      arm_q           <= scrub_arm_i;
      scrub_pending_q <= (scrub_lu_valid_i && scrub_lu_ready_o) || stream_wait[StreamScrub];
    end
  end

  // An LU with lb_last closes the scrub batch, and no LU of the next LB joins
  // before the sorter has emptied, so a scrub batch holds one LB. The close is
  // asked for from the second cycle after the transfer, once the LU is in the
  // sorter.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_close_q  <= 1'b0;
      lb_recent_q <= 1'b0;
    end else begin
      lb_recent_q <= scrub_lu_valid_i && scrub_lu_ready_o && scrub_lu_i.lb_last;
      if (scrub_lu_valid_i && scrub_lu_ready_o && scrub_lu_i.lb_last) begin
        lb_close_q <= 1'b1;
      end else if (!stream_pending[StreamScrub] && !lb_recent_q) begin
        lb_close_q <= 1'b0;
      end
    end
  end

  // GC's erase waits for the scrub batches closed or closing, not for a batch
  // still open after its close pulse. GC's units count only with its stream
  // drained.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_drain_q <= 1'b0;
      gc_units_q    <= '0;
      gc_drained_q  <= 1'b0;
    end else begin
      scrub_drain_q <= (close_i && stream_pending[StreamScrub]) || close_flag_q[StreamScrub] ||
          stream_bank_wait[StreamScrub];
      gc_drained_q  <= stream_drained[StreamGc] && !(gc_lu_valid_i && gc_lu_ready_o);
      gc_units_q    <= (stream_drained[StreamGc] && !(gc_lu_valid_i && gc_lu_ready_o)) ?
          stream_units[StreamGc] : '0;
    end
  end

  assign stream_arm = {arm_q, 2'b00};
  // PBs held per stream, and whether a stream is low on units
  logic [NumStreams-1:0][1:0] stream_pbs;
  logic [NumStreams-1:0]      stream_low;

  assign scrub_room_o = stream_room[StreamScrub];
  assign gc_held_o    = stream_pbs[StreamGc];
  assign host_low_o   = stream_low[StreamHost];

  // Only GC's PB count and the host's room leave the packer
  logic unused_stream_state;
  assign unused_stream_state = ^{stream_pbs[StreamHost], stream_pbs[StreamScrub],
                                 stream_low[StreamGc], stream_low[StreamScrub]};
  assign scrub_pending_o = scrub_pending_q;
  assign scrub_drain_o   = scrub_drain_q;
  assign gc_units_o      = gc_units_q;
  assign gc_drained_o    = gc_drained_q;

  // Streams
  assign lu_valid = {scrub_lu_valid_i && !lb_close_q, gc_lu_valid_i, host_lu_valid_i} &
      {NumStreams{out_of_reset_q}};
  assign host_lu_ready_o = lu_ready[StreamHost] && out_of_reset_q;
  assign gc_lu_ready_o = lu_ready[StreamGc] && out_of_reset_q;
  assign scrub_lu_ready_o = lu_ready[StreamScrub] && out_of_reset_q && !lb_close_q;

  thb_packer_stream #(
      .Banks   (HostBanks),
      .BankBase(0),
      .Stream  (StreamHost),
      .PayloadW(TagW)
  ) u_host (
      .clk_i         (gclk),
      .clk_free_i    (clk_i),
      .rst_ni,
      .test_en_i,
      .lu_valid_i    (lu_valid[StreamHost]),
      .lu_ready_o    (lu_ready[StreamHost]),
      .lu_lpn_i      (host_lu_i.lpn),
      .lu_size_i     (host_lu_i.size),
      .lu_lb_last_i  (1'b0),
      .lu_payload_i  (host_lu_i.tag),
      .close_req_i   (close_req[StreamHost]),
      .close_o       (stream_close[StreamHost]),
      .insert_o      (stream_insert[StreamHost]),
      .nonempty_o    (stream_nonempty[StreamHost]),
      .pending_o     (stream_pending[StreamHost]),
      .arm_i         (stream_arm[StreamHost]),
      .room_o        (stream_room[StreamHost]),
      .pbs_o         (stream_pbs[StreamHost]),
      .low_o         (stream_low[StreamHost]),
      .wait_o        (stream_wait[StreamHost]),
      .bank_wait_o   (stream_bank_wait[StreamHost]),
      .drained_o     (stream_drained[StreamHost]),
      .units_o       (stream_units[StreamHost]),
      .stop_i        (stop),
      .park_i        (park),
      .clear_i,
      .quiet_o       (stream_quiet[StreamHost]),
      .view_o        (stream_view[StreamHost]),
      .pb_req_valid_o(pb_req_valid_o[StreamHost]),
      .pb_req_repl_o (pb_req_repl_o[StreamHost]),
      .pb_req_ready_i(pb_req_ready_i[StreamHost]),
      .pb_gnt_valid_i(pb_gnt_valid_i[StreamHost]),
      .pb_gnt_i,
      .blk_valid_o   (blk_valid[StreamHost]),
      .blk_ready_i   (blk_ready[StreamHost]),
      .blk_o         (blk[StreamHost]),
      .cmd_valid_o   (cmd_valid[StreamHost]),
      .cmd_ready_i   (cmd_ready[StreamHost]),
      .cmd_o         (cmd[StreamHost]),
      .cpl_valid_i   (cpl_valid[StreamHost]),
      .cpl_ready_i   (cpl_take),
      .cpl_ready_o   (cpl_ready[StreamHost]),
      .cpl_i         (cpl_q),
      .upd_valid_o   (upd_valid[StreamHost]),
      .upd_ready_i   (upd_ready[StreamHost]),
      .upd_o         (upd[StreamHost]),
      .idle_o        (stream_idle[StreamHost]),
      .rest_o        (stream_rest[StreamHost]),
      .busy_o        (stream_busy[StreamHost])
  );

  thb_packer_stream #(
      .Banks   (RelocBanks),
      .BankBase(HostBanks),
      .Stream  (StreamGc),
      .PayloadW(RelocPayloadW)
  ) u_gc (
      .clk_i         (gclk),
      .clk_free_i    (clk_i),
      .rst_ni,
      .test_en_i,
      .lu_valid_i    (lu_valid[StreamGc]),
      .lu_ready_o    (lu_ready[StreamGc]),
      .lu_lpn_i      (gc_lu_i.lpn),
      .lu_size_i     (gc_lu_i.size),
      .lu_lb_last_i  (gc_lu_i.lb_last),
      .lu_payload_i  ({gc_lu_i.src_pua, gc_lu_i.src_slot, gc_lu_i.scrub_dir}),
      .close_req_i   (close_req[StreamGc]),
      .close_o       (stream_close[StreamGc]),
      .insert_o      (stream_insert[StreamGc]),
      .nonempty_o    (stream_nonempty[StreamGc]),
      .pending_o     (stream_pending[StreamGc]),
      .arm_i         (stream_arm[StreamGc]),
      .room_o        (stream_room[StreamGc]),
      .pbs_o         (stream_pbs[StreamGc]),
      .low_o         (stream_low[StreamGc]),
      .wait_o        (stream_wait[StreamGc]),
      .bank_wait_o   (stream_bank_wait[StreamGc]),
      .drained_o     (stream_drained[StreamGc]),
      .units_o       (stream_units[StreamGc]),
      .stop_i        (stop),
      .park_i        (park),
      .clear_i,
      .quiet_o       (stream_quiet[StreamGc]),
      .view_o        (stream_view[StreamGc]),
      .pb_req_valid_o(pb_req_valid_o[StreamGc]),
      .pb_req_repl_o (pb_req_repl_o[StreamGc]),
      .pb_req_ready_i(pb_req_ready_i[StreamGc]),
      .pb_gnt_valid_i(pb_gnt_valid_i[StreamGc]),
      .pb_gnt_i,
      .blk_valid_o   (blk_valid[StreamGc]),
      .blk_ready_i   (blk_ready[StreamGc]),
      .blk_o         (blk[StreamGc]),
      .cmd_valid_o   (cmd_valid[StreamGc]),
      .cmd_ready_i   (cmd_ready[StreamGc]),
      .cmd_o         (cmd[StreamGc]),
      .cpl_valid_i   (cpl_valid[StreamGc]),
      .cpl_ready_i   (cpl_take),
      .cpl_ready_o   (cpl_ready[StreamGc]),
      .cpl_i         (cpl_q),
      .upd_valid_o   (upd_valid[StreamGc]),
      .upd_ready_i   (upd_ready[StreamGc]),
      .upd_o         (upd[StreamGc]),
      .idle_o        (stream_idle[StreamGc]),
      .rest_o        (stream_rest[StreamGc]),
      .busy_o        (stream_busy[StreamGc])
  );

  thb_packer_stream #(
      .Banks   (RelocBanks),
      .BankBase(HostBanks + RelocBanks),
      .Stream  (StreamScrub),
      .PayloadW(RelocPayloadW),
      .Drop    (1'b1)
  ) u_scrub (
      .clk_i         (gclk),
      .clk_free_i    (clk_i),
      .rst_ni,
      .test_en_i,
      .lu_valid_i    (lu_valid[StreamScrub]),
      .lu_ready_o    (lu_ready[StreamScrub]),
      .lu_lpn_i      (scrub_lu_i.lpn),
      .lu_size_i     (scrub_lu_i.size),
      .lu_lb_last_i  (scrub_lu_i.lb_last),
      .lu_payload_i  ({scrub_lu_i.src_pua, scrub_lu_i.src_slot, scrub_lu_i.scrub_dir}),
      .close_req_i   (close_req[StreamScrub]),
      .close_o       (stream_close[StreamScrub]),
      .insert_o      (stream_insert[StreamScrub]),
      .nonempty_o    (stream_nonempty[StreamScrub]),
      .pending_o     (stream_pending[StreamScrub]),
      .arm_i         (stream_arm[StreamScrub]),
      .room_o        (stream_room[StreamScrub]),
      .pbs_o         (stream_pbs[StreamScrub]),
      .low_o         (stream_low[StreamScrub]),
      .wait_o        (stream_wait[StreamScrub]),
      .bank_wait_o   (stream_bank_wait[StreamScrub]),
      .drained_o     (stream_drained[StreamScrub]),
      .units_o       (stream_units[StreamScrub]),
      .stop_i        (stop),
      .park_i        (park),
      .clear_i,
      .quiet_o       (stream_quiet[StreamScrub]),
      .view_o        (stream_view[StreamScrub]),
      .pb_req_valid_o(pb_req_valid_o[StreamScrub]),
      .pb_req_repl_o (pb_req_repl_o[StreamScrub]),
      .pb_req_ready_i(pb_req_ready_i[StreamScrub]),
      .pb_gnt_valid_i(pb_gnt_valid_i[StreamScrub]),
      .pb_gnt_i,
      .blk_valid_o   (blk_valid[StreamScrub]),
      .blk_ready_i   (blk_ready[StreamScrub]),
      .blk_o         (blk[StreamScrub]),
      .cmd_valid_o   (cmd_valid[StreamScrub]),
      .cmd_ready_i   (cmd_ready[StreamScrub]),
      .cmd_o         (cmd[StreamScrub]),
      .cpl_valid_i   (cpl_valid[StreamScrub]),
      .cpl_ready_i   (cpl_take),
      .cpl_ready_o   (cpl_ready[StreamScrub]),
      .cpl_i         (cpl_q),
      .upd_valid_o   (upd_valid[StreamScrub]),
      .upd_ready_i   (upd_ready[StreamScrub]),
      .upd_o         (upd[StreamScrub]),
      .idle_o        (stream_idle[StreamScrub]),
      .rest_o        (stream_rest[StreamScrub]),
      .busy_o        (stream_busy[StreamScrub])
  );

  assign blk_valid_at = StreamSlots'(blk_valid);
  assign upd_valid_at = StreamSlots'(upd_valid);
  for (genvar s = 0; s < StreamSlots; s++) begin : g_at
    if (s < NumStreams) begin : g_stream
      assign blk_at[s] = blk[s];
      assign cmd_at[s] = cmd[s];
      assign upd_at[s] = upd[s];
    end else begin : g_none
      assign blk_at[s] = '0;
      assign cmd_at[s] = '0;
      assign upd_at[s] = '0;
    end
  end

  // Completions wait in a register on the free clock, which keeps the port
  // off every path into the streams. Only the status and ID are kept.
  assign cpl_take          = cpl_valid_q && (cpl_ready == '1);
  assign flash_cpl_ready_o = out_of_reset_q && (!cpl_valid_q || cpl_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else if (!cpl_valid_q || cpl_take) begin
      cpl_valid_q <= flash_cpl_valid_i && out_of_reset_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flash_cpl_valid_i && flash_cpl_ready_o) begin
      cpl_q.status <= flash_cpl_i.status;
      cpl_q.tag    <= flash_cpl_i.id[FlashLocalW-1:0];
    end
  end

  // Route by the bank in the tag
  always_comb begin
    logic [GlobalBankW-1:0] bank;
    bank = cpl_q.tag[FlashLocalW-1-:GlobalBankW];
    if (32'(bank) < HostBanks) begin
      cpl_stream = StreamW'(StreamHost);
    end else if (32'(bank) < HostBanks + RelocBanks) begin
      cpl_stream = StreamW'(StreamGc);
    end else begin
      cpl_stream = StreamW'(StreamScrub);
    end
  end

  // A stream takes its completion only when every stream has room, which
  // keeps the routing off the ready
  for (genvar s = 0; s < NumStreams; s++) begin : g_cpl
    assign cpl_valid[s] = cpl_valid_q && (cpl_stream == StreamW'(s));
  end

  // A retry keeps the sequence number of its PU's first program, which stays
  // with the local tag, since a retry reuses the tag of the failed program
  assign first_seq = cmd_at[cmd_grant_idx].retry ? first_seq_q[cmd_at[cmd_grant_idx].tag] : seq_q;

  always_ff @(posedge clk_i) begin
    if (cmd_load && !cmd_at[cmd_grant_idx].retry) begin
      first_seq_q[cmd_at[cmd_grant_idx].tag] <= seq_q;
    end
  end

  // Program commands on the free clock: sequence number and timestamp are
  // stamped as they are taken from a stream. The output register has a skid
  // register behind it, so that the streams are answered from flops and
  // flash_cmd_ready_i reaches only these two registers.
  thb_rr_arb #(
      .N(NumStreams)
  ) u_cmd_arb (
      .clk_i,
      .rst_ni,
      .req_i      (cmd_valid),
      .grant_o    (cmd_grant),
      .grant_idx_o(cmd_grant_idx),
      .advance_i  (cmd_load)
  );

  // cmd_stop_q is the skid register's valid or the checkpoint's hold, both known
  // a cycle ahead, so the stop adds nothing to the ready paths into the streams
  assign cmd_load = (cmd_valid != '0) && !cmd_stop_q;
  assign cmd_ready = cmd_grant & {NumStreams{cmd_load}};
  assign cmd_take = cmd_out_valid_q && flash_cmd_ready_i;

  // Where a command goes: the output register when it is free, else the skid
  assign cmd_out_free = !cmd_out_valid_q || cmd_take;
  assign cmd_out_en = (cmd_load && cmd_out_free) || (cmd_take && cmd_skid_valid_q);
  assign cmd_skid_en = cmd_load && !cmd_out_free;

  always_comb begin
    cmd_new               = '0;
    cmd_new.oob           = cmd_at[cmd_grant_idx].oob;
    cmd_new.oob.seq       = seq_q;
    cmd_new.oob.first_seq = first_seq;
    cmd_new.oob.timestamp = timestamp_i;
    cmd_new.host_tag      = cmd_at[cmd_grant_idx].host_tag;
    cmd_new.pua           = cmd_at[cmd_grant_idx].pua;
    cmd_new.op            = FlashProgram;
    cmd_new.id            = {FlashClientPacker, cmd_at[cmd_grant_idx].tag};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_out_valid_q  <= 1'b0;
      cmd_skid_valid_q <= 1'b0;
      cmd_stop_q       <= 1'b0;
      seq_q            <= '0;
      seq_high_next_q  <= (SeqW / 2)'(1);
    end else begin
      cmd_out_valid_q  <= (cmd_out_valid_q && !cmd_take) || cmd_load || cmd_skid_valid_q;
      cmd_skid_valid_q <= cmd_skid_valid_q ? !cmd_take : cmd_skid_en;
      cmd_stop_q       <= (cmd_skid_valid_q ? !cmd_take : cmd_skid_en) || hold_i;
      // The upper half takes its increment from a register computed a cycle
      // ahead, so a 64-bit carry chain never lies between two programs. The
      // lower half cannot wrap twice in two cycles.
      if (seq_load_valid_i) begin
        seq_q <= seq_load_i;
      end else if (cmd_load) begin
        seq_q[SeqW/2-1:0] <= seq_q[SeqW/2-1:0] + 1'b1;
        if (&seq_q[SeqW/2-1:0]) begin
          seq_q[SeqW-1:SeqW/2] <= seq_high_next_q;
        end
      end
      seq_high_next_q <= (seq_load_valid_i ? seq_load_i[SeqW-1:SeqW/2] : seq_q[SeqW-1:SeqW/2]) + 1'b1;
    end
  end

  // The clock gates open on every cycle that may load, with enables made from
  // flops, so that flash_cmd_ready_i only reaches the data inputs
  thb_clock_gate u_cmd_gate (
      .clk_i,
      .en_i     (cmd_load || cmd_skid_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (cmd_clk)
  );

  thb_clock_gate u_cmd_skid_gate (
      .clk_i,
      .en_i     (cmd_load && cmd_out_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (cmd_skid_clk)
  );

  always_ff @(posedge cmd_clk) begin
    if (cmd_out_en) begin
      cmd_out_q <= cmd_skid_valid_q ? cmd_skid_q : cmd_new;
    end
  end

  // A copy taken while the output register is also taken is never used
  always_ff @(posedge cmd_skid_clk) begin
    cmd_skid_q <= cmd_new;
  end

  assign flash_cmd_valid_o = cmd_out_valid_q;
  assign flash_cmd_o = cmd_out_q;

  // Quiet point and snapshot. Each first program taken from a stream leaves
  // its sequence number and serial behind, by bank and PU. A retry leaves
  // nothing, so that the start of a stream never lies above the later PUs of
  // the batch, which were issued before the failure.
  assign stamp_addr = {
    cmd_at[cmd_grant_idx].tag[FlashLocalW-1-:GlobalBankW], cmd_at[cmd_grant_idx].pu
  };
  assign stamp_data = '{seq: seq_q, serial: cmd_at[cmd_grant_idx].oob.open_serial};
  assign cpl_in = flash_cpl_valid_i && flash_cpl_ready_o;

  thb_packer_snap u_snap (
      .clk_i,
      .rst_ni,
      .test_en_i,
      .hold_i,
      .stop_o        (stop),
      .quiet_o,
      .snapshot_o,
      .stamp_i       (cmd_load && !cmd_at[cmd_grant_idx].retry),
      .stamp_addr_i  (stamp_addr),
      .stamp_data_i  (stamp_data),
      .issue_i       (cmd_take),
      .complete_i    (cpl_in),
      .seq_next_i    (seq_q),
      .busy_i        (cmd_out_valid_q || cpl_valid_q || upd_owner_valid_q),
      .grant_i       (pb_gnt_valid_i != '0),
      .stream_quiet_i(stream_quiet),
      .view_i        (stream_view)
  );

  // Block-table operations on the free clock: the chosen FIFO head is held
  // until it is taken
  thb_rr_arb #(
      .N(NumStreams)
  ) u_blk_arb (
      .clk_i,
      .rst_ni,
      .req_i      (blk_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_idx_o(blk_grant_idx),
      .advance_i  (blk_take)
  );

  assign blk_sel        = blk_hold_q ? blk_held_q : blk_grant_idx;
  assign blk_op_valid_o = blk_valid_at[blk_sel];
  assign blk_op_o       = blk_at[blk_sel];
  assign blk_take       = blk_op_valid_o && blk_op_ready_i;

  for (genvar s = 0; s < NumStreams; s++) begin : g_blk
    assign blk_ready[s] = blk_op_ready_i && (blk_sel == StreamW'(s));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_hold_q <= 1'b0;
      blk_held_q <= '0;
    end else begin
      blk_hold_q <= blk_op_valid_o && !blk_op_ready_i;
      blk_held_q <= blk_sel;
    end
  end

  // LB groups: a stream keeps the port until the last LU of its group
  thb_rr_arb #(
      .N(NumStreams)
  ) u_upd_arb (
      .clk_i      (gclk),
      .rst_ni,
      .req_i      (upd_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_o    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_idx_o(upd_grant_idx),
      .advance_i  (upd_done)
  );

  // While the checkpoint holds, a group whose first beat has been offered goes
  // on and no other group is offered
  assign park           = stop && !upd_owner_valid_q;
  assign upd_sel        = upd_owner_valid_q ? upd_owner_q : upd_grant_idx;
  assign upd_lu_valid_o = upd_valid_at[upd_sel] && !park;
  assign upd_lu_o       = upd_at[upd_sel];
  assign upd_done       = upd_lu_valid_o && upd_lu_ready_i && upd_lu_o.last;

  for (genvar s = 0; s < NumStreams; s++) begin : g_upd
    assign upd_ready[s] = upd_lu_ready_i && !park && (upd_sel == StreamW'(s));
  end

  always_ff @(posedge gclk or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_owner_valid_q <= 1'b0;
      upd_owner_q       <= '0;
    end else if (upd_done) begin
      upd_owner_valid_q <= 1'b0;
    end else if (upd_lu_valid_o) begin
      upd_owner_valid_q <= 1'b1;
      upd_owner_q       <= upd_sel;
    end
  end

  // Clock gate
  // The gated clock also runs in reset and at the first edge after it, so that
  // the checks on the gated clock see the reset.
  assign clk_en = !out_of_reset_q || (stream_busy != '0);

  thb_clock_gate u_clock_gate (
      .clk_i,
      .en_i     (clk_en),
      .test_en_i(test_en_i),
      .clk_o    (gclk)
  );

  // The activity counter takes the enable a cycle late from a flop on the
  // free clock, because the streams' busy flags reach it deep from their state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clk_en_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en;
    end
  end

  assign clk_en_o = clk_en_q;
  assign idle_o   = (stream_idle == '1) && !cmd_out_valid_q && !cpl_valid_q;
  assign rest_o   = (stream_rest == '1) && !cmd_out_valid_q && !cpl_valid_q;

  // Bad blocks are counted by the block table from BlkBad
  assign events_o = '0;

  // Assertions
  logic any_ready;
  assign any_ready = host_lu_ready_o || gc_lu_ready_o || scrub_lu_ready_o || flash_cpl_ready_o;

  `THB_ASSERT_HANDSHAKE(host_lu_handshake, host_lu_valid_i, host_lu_ready_o, host_lu_i)
  `THB_ASSERT_HANDSHAKE(gc_lu_handshake, gc_lu_valid_i, gc_lu_ready_o, gc_lu_i)
  `THB_ASSERT_HANDSHAKE(scrub_lu_handshake, scrub_lu_valid_i, scrub_lu_ready_o, scrub_lu_i)
  `THB_ASSERT_HANDSHAKE(flash_cmd_handshake, flash_cmd_valid_o, flash_cmd_ready_i, flash_cmd_o)
  `THB_ASSERT_HANDSHAKE(flash_cpl_handshake, flash_cpl_valid_i, flash_cpl_ready_o, flash_cpl_i)
  `THB_ASSERT_HANDSHAKE(blk_op_handshake, blk_op_valid_o, blk_op_ready_i, blk_op_o)
  `THB_ASSERT_HANDSHAKE(upd_lu_handshake, upd_lu_valid_o, upd_lu_ready_i, upd_lu_o)
  for (genvar s = 0; s < NumStreams; s++) begin : g_pb_handshake
    `THB_ASSERT_HANDSHAKE(pb_req_handshake, pb_req_valid_o[s], pb_req_ready_i[s], 1'b1)
  end
  `THB_ASSERT(one_grant, $onehot0(pb_gnt_valid_i))
  `THB_ASSERT(skid_behind_output, cmd_skid_valid_q |-> cmd_out_valid_q)
  `THB_ASSERT(stop_covers_skid, cmd_skid_valid_q |-> cmd_stop_q)
  `THB_ASSERT(seq_load_idle, seq_load_valid_i |-> (cmd_valid == '0) && !cmd_out_valid_q)
  `THB_ASSERT(
      cpl_is_ours,
      flash_cpl_valid_i |-> flash_cpl_i.id[FlashCmdIdW-1-:FlashClientW] == FlashClientPacker)
  `THB_ASSERT(group_one_stream, upd_owner_valid_q |-> upd_sel == upd_owner_q)
  `THB_ASSERT(no_take_in_reset, !out_of_reset_q |-> !any_ready)
  `THB_ASSERT(enable_with_output, upd_lu_valid_o |-> clk_en)
  `THB_ASSERT_KNOWN(known_outputs, {flash_cmd_valid_o, blk_op_valid_o, upd_lu_valid_o,
                                    pb_req_valid_o, host_lu_ready_o, flash_cpl_ready_o, idle_o,
                                    clk_en_o, scrub_room_o, scrub_pending_o, quiet_o})

endmodule
