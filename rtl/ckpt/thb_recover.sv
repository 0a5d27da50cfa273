// Recovery
//
// Recovery finds the newest commit record in the log of the anchor PBs, reads
// its image back into DRAM along the chain of image PBs and has the block
// table rebuild itself from it. It then reads unit 0 of every data PB (or the
// first readable unit when unit 0 is unreadable), erases the image PBs of
// other checkpoints, places the PBs opened since the checkpoint into a DRAM
// array by block-open serial, replays their units in program order as
// update-engine groups, and closes every placed PB. Erased, erased-here and
// unreadable PBs are sent BlkErased or BlkBad between the rebuild and the
// replay.
module thb_recover
  import thb_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     test_en_i,
    // Counts, bases and the checkpoint switch are read
    // verilator lint_off UNUSEDSIGNAL
    input thb_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic start_i,
    output logic busy_o,
    output logic done_o,

    // Checkpoint unit: the image PBs and the record recovery loaded
    output logic                                image_valid_o,
    output logic [  CkptListW-1:0]              image_index_o,
    output logic [       PbnW-1:0]              image_pbn_o,
    output logic                                load_valid_o,
    output logic [   CkptGenW-1:0]              load_gen_o,
    output logic [ NumStreams-1:0][SerialW-1:0] load_floor_o,
    output logic [CkptAnchorW-1:0]              load_anchor_o,
    output logic [         PosW:0]              load_write_o,
    output logic [CkptAnchors-1:0]              load_anchor_bad_o,
    output logic [  CkptAnchorW:0]              load_next_o,
    output logic [       PbnW-1:0]              load_image_pbs_o,

    // Descriptor cache, client ClientCkpt
    output logic           cache_req_valid_o,
    input  logic           cache_req_ready_i,
    output thb_cache_req_t cache_req_o,
    input  logic           cache_rsp_valid_i,
    // The CAS result is never used
    // verilator lint_off UNUSEDSIGNAL
    input  thb_cache_rsp_t cache_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // Flash command unit, client FlashClientCkpt
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    // Only fields of unit-0 and record OOBs that recovery needs are read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_flash_cpl_t flash_cpl_i,
    // verilator lint_on UNUSEDSIGNAL

    // Block table, source BlkSrcFormat
    output logic                                      blk_op_valid_o,
    input  logic                                      blk_op_ready_i,
    output thb_blk_op_t                               blk_op_o,
    output logic                                      rebuild_o,
    output logic        [NumStreams-1:0][SerialW-1:0] rebuild_serial_o,
    input  logic                                      blk_idle_i,

    // Update engine
    output logic        upd_lu_valid_o,
    input  logic        upd_lu_ready_i,
    output thb_upd_lu_t upd_lu_o,
    input  logic        update_idle_i,
    // Commits of replayed host groups are taken and dropped
    // verilator lint_off UNUSEDSIGNAL
    input  logic        commit_valid_i,
    output logic        commit_ready_o,
    input  thb_commit_t commit_i,
    // verilator lint_on UNUSEDSIGNAL

    // Packer sequence counter
    output logic            seq_load_valid_o,
    output logic [SeqW-1:0] seq_load_o,

    output thb_event_t events_o,
    output logic       clk_en_o
);

  `include "thb_assert.svh"

  localparam int unsigned EntriesW = PbnW + 2;
  localparam int unsigned MaxWrites = 64;
  localparam int unsigned WritesW = $clog2(MaxWrites + 1);
  localparam int unsigned UpdSettle = 2;
  localparam logic [CacheReqIdW-1:0] IdWrite = 8'h10;
  localparam logic [CacheReqIdW-1:0] IdInval = 8'h20;

  typedef enum logic [3:0] {
    StIdle,
    StSize,
    StRecord,
    StImage,
    StInval,
    StLoad,
    StScan,
    StBounds,
    StWaitBlk,
    StReplay,
    StUpdWait,
    StClose,
    StFinish,
    StFail
  } state_e;

  state_e state_q;
  state_e state_d;
  logic   start;
  logic   started_q;
  logic   clk_en;
  logic   clk_en_q;
  logic   clk_gated;

  assign start = start_i && state_q == StIdle;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  logic [EntriesW-1:0] entries_q;
  logic [   AddrW-1:0] base1_q;
  logic [   AddrW-1:0] base2_q;
  logic [         1:0] step_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (start) begin
      step_q <= '0;
    end else if (state_q == StSize || state_q == StBounds) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (start) begin
      entries_q <= {cfg_i.pb_count, 1'b0} + EntriesW'(cfg_i.pb_count);
      base1_q   <= cfg_i.ckpt_base + AddrW'({cfg_i.pb_count, 2'b00});
      base2_q   <= cfg_i.ckpt_base + AddrW'({cfg_i.pb_count, 3'b000});
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic       ckpt_on;
  logic       record_done;
  logic       record_found;
  logic       image_done;
  logic       image_fail;
  logic       inval_done;
  logic       scan_done;
  logic       replay_done;
  logic       close_done;
  logic       cache_err_q;
  logic       rebuild_q;
  logic       armed_q;
  logic       rebuilt_q;
  logic [1:0] settle_q;
  logic       replay_begin;
  logic       close_begin;

  assign replay_begin = state_q == StWaitBlk && armed_q && blk_idle_i;
  assign close_begin  = state_q == StUpdWait && settle_q == '0 && update_idle_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (start) begin
          state_d = StSize;
        end
      end
      StSize: begin
        if (step_q == 2'd2) begin
          state_d = StRecord;
        end
      end
      StRecord: begin
        if (!ckpt_on) begin
          state_d = StFail;
        end else if (record_done) begin
          state_d = record_found ? StImage : StFail;
        end
      end
      StImage: begin
        if (image_done) begin
          state_d = image_fail ? StFail : StInval;
        end
      end
      StInval: begin
        if (inval_done) begin
          state_d = cache_err_q ? StFail : StLoad;
        end
      end
      StLoad: begin
        state_d = StScan;
      end
      StScan: begin
        if (scan_done) begin
          state_d = cache_err_q ? StFail : StBounds;
        end
      end
      StBounds: begin
        if (step_q == 2'd2) begin
          state_d = StWaitBlk;
        end
      end
      StWaitBlk: begin
        if (replay_begin) begin
          state_d = StReplay;
        end
      end
      StReplay: begin
        if (replay_done) begin
          state_d = StUpdWait;
        end
      end
      StUpdWait: begin
        if (close_begin) begin
          state_d = StClose;
        end
      end
      StClose: begin
        if (close_done) begin
          state_d = cache_err_q ? StFail : StFinish;
        end
      end
      StFinish: begin
        state_d = StIdle;
      end
      StFail: begin
        state_d = StIdle;
      end
      default: begin
        state_d = StIdle;
      end
    endcase
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      state_q   <= StIdle;
      rebuild_q <= 1'b0;
      armed_q   <= 1'b0;
      rebuilt_q <= 1'b0;
      settle_q  <= '0;
    end else begin
      started_q <= 1'b1;
      state_q   <= state_d;
      rebuild_q <= state_q == StLoad;

      // The block table drops its idle flag only after it has seen the pulse
      if (start) begin
        armed_q <= 1'b0;
      end else if (rebuild_q) begin
        armed_q <= 1'b1;
      end

      if (start) begin
        rebuilt_q <= 1'b0;
      end else if (armed_q && blk_idle_i) begin
        rebuilt_q <= 1'b1;
      end

      // A group just handed over may not show in update_idle_i yet
      if (state_q == StReplay) begin
        settle_q <= 2'(UpdSettle);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign busy_o = state_q != StIdle;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------
  logic cmd_load;
  logic cache_load;
  logic cpl_take;
  logic load_work;
  logic scan_work;
  logic replay_work;
  logic pulses;
  logic seq_raise_q;
  logic work;
  logic work_q;
  logic wake;

  assign work = !started_q || start || pulses || (busy_o && (state_d != state_q || cmd_load ||
      cache_load || cpl_take || cache_rsp_valid_i || (flash_cmd_valid_o && flash_cmd_ready_i) ||
      (cache_req_valid_o && cache_req_ready_i) || load_work || scan_work || replay_work ||
      state_q == StSize || state_q == StBounds || settle_q != '0 || seq_raise_q ||
      (armed_q && !rebuilt_q && blk_idle_i)));

  // The work terms run about 40 gates deep, too deep for the gate's enable, so
  // they go through work_q and keep the clock on for the cycle after any work.
  // A unit that only waits holds still, and then the neighbours' answers,
  // readies and idle flags, which come from their flops, wake it at once.
  // work_q is on the free clock, so the gated clock runs in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= 1'b1;
    end else begin
      work_q <= work;
    end
  end

  assign wake = start || (busy_o && (cpl_take || cache_rsp_valid_i ||
      (flash_cmd_valid_o && flash_cmd_ready_i) || (cache_req_valid_o && cache_req_ready_i) ||
      (blk_op_valid_o && blk_op_ready_i) || (upd_lu_valid_o && upd_lu_ready_i) ||
      (armed_q && blk_idle_i && (!rebuilt_q || state_q == StWaitBlk)) ||
      (state_q == StUpdWait && update_idle_i)));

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

  // ---------------------------------------------------------------------------
  // Flash commands
  // ---------------------------------------------------------------------------
  logic                            cmd_valid_q;
  thb_flash_op_e                   cmd_op_q;
  logic          [       PuaW-1:0] cmd_pua_q;
  logic          [      AddrW-1:0] cmd_addr_q;
  logic          [FlashLocalW-1:0] cmd_tag_q;
  logic                            cmd_free;
  thb_flash_op_e                   cmd_op_d;
  logic          [       PuaW-1:0] cmd_pua_d;
  logic          [FlashLocalW-1:0] cmd_tag_d;

  // Record and image reads
  logic                            load_req_valid;
  thb_flash_op_e                   load_req_op;
  logic          [       PuaW-1:0] load_req_pua;
  logic          [      AddrW-1:0] load_req_addr;
  logic          [FlashLocalW-1:0] load_req_tag;
  logic                            load_take;
  logic                            load_cpl;

  // Unit-0 scan reads
  logic                            scan_req_valid;
  thb_flash_op_e                   scan_req_op;
  logic          [       PuaW-1:0] scan_req_pua;
  logic          [FlashLocalW-1:0] scan_req_tag;
  logic                            scan_issue;
  logic                            scan_cpl_ready;
  logic                            scan_unreadable;

  // Replay reads
  logic                            replay_req_valid;
  logic          [       PuaW-1:0] replay_req_pua;
  logic          [FlashLocalW-1:0] replay_req_tag;
  logic                            replay_take;

  assign cmd_free = !cmd_valid_q || flash_cmd_ready_i;

  assign load_take = state_q inside {StRecord, StImage} && load_req_valid && cmd_free;
  assign scan_issue = scan_req_valid && cmd_free;
  assign replay_take = state_q == StReplay && replay_req_valid && cmd_free;
  assign cmd_load = load_take || scan_issue || replay_take;

  always_comb begin
    cmd_op_d  = FlashReadOob;
    cmd_pua_d = '0;
    cmd_tag_d = '0;
    unique case (state_q)
      StRecord, StImage: begin
        cmd_op_d  = load_req_op;
        cmd_pua_d = load_req_pua;
        cmd_tag_d = load_req_tag;
      end
      StScan: begin
        cmd_op_d  = scan_req_op;
        cmd_pua_d = scan_req_pua;
        cmd_tag_d = scan_req_tag;
      end
      default: begin
        cmd_pua_d = replay_req_pua;
        cmd_tag_d = replay_req_tag;
      end
    endcase
  end

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_load) begin
      cmd_valid_q <= 1'b1;
    end else if (flash_cmd_ready_i) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_gated) begin
    if (cmd_load) begin
      cmd_op_q   <= cmd_op_d;
      cmd_pua_q  <= cmd_pua_d;
      cmd_addr_q <= load_req_addr;
      cmd_tag_q  <= cmd_tag_d;
    end
  end

  always_comb begin
    flash_cmd_o           = '0;
    flash_cmd_o.op        = cmd_op_q;
    flash_cmd_o.pua       = cmd_pua_q;
    flash_cmd_o.dram_addr = cmd_op_q == FlashReadDram ? cmd_addr_q : '0;
    flash_cmd_o.id        = {FlashClientCkpt, cmd_tag_q};
  end

  assign flash_cmd_valid_o = cmd_valid_q;

  // Completions
  always_comb begin
    unique case (state_q)
      StRecord, StImage, StReplay: flash_cpl_ready_o = 1'b1;
      StScan: flash_cpl_ready_o = scan_cpl_ready;
      default: flash_cpl_ready_o = 1'b0;
    endcase
  end

  assign cpl_take = flash_cpl_valid_i && flash_cpl_ready_o;

  // ---------------------------------------------------------------------------
  // Commit record and image
  // ---------------------------------------------------------------------------
  logic [  CkptGenW-1:0]              record_gen;
  logic [NumStreams-1:0][   SeqW-1:0] start_seq;
  logic [NumStreams-1:0][  SlotW-1:0] start_slot;
  logic [NumStreams-1:0][SerialW-1:0] floor;
  logic [NumStreams-1:0][SerialW-1:0] serial_next;
  logic [      SeqW-1:0]              seq_next;

  assign load_cpl = state_q inside {StRecord, StImage} && cpl_take;

  thb_recover_load u_load (
      .clk_i         (clk_gated),
      .rst_ni,
      .cfg_i,
      .start_i       (start),
      .size_i        (state_q == StSize),
      .step_i        (step_q),
      .record_i      (state_q == StRecord),
      .image_i       (state_q == StImage),
      .req_valid_o   (load_req_valid),
      .req_op_o      (load_req_op),
      .req_pua_o     (load_req_pua),
      .req_addr_o    (load_req_addr),
      .req_tag_o     (load_req_tag),
      .req_take_i    (load_take),
      .cpl_valid_i   (load_cpl),
      .cpl_i         (flash_cpl_i),
      .ckpt_on_o     (ckpt_on),
      .record_done_o (record_done),
      .record_found_o(record_found),
      .image_done_o  (image_done),
      .image_fail_o  (image_fail),
      .gen_o         (record_gen),
      .start_seq_o   (start_seq),
      .start_slot_o  (start_slot),
      .floor_o       (floor),
      .serial_next_o (serial_next),
      .seq_next_o    (seq_next),
      .anchor_o      (load_anchor_o),
      .write_o       (load_write_o),
      .anchor_bad_o  (load_anchor_bad_o),
      .next_o        (load_next_o),
      .image_pbs_o   (load_image_pbs_o),
      .image_valid_o,
      .image_index_o,
      .image_pbn_o,
      .work_o        (load_work)
  );

  // ---------------------------------------------------------------------------
  // Cache requests
  // ---------------------------------------------------------------------------
  logic                            cache_valid_q;
  thb_cache_op_e                   cache_op_q;
  logic          [CacheReqIdW-1:0] cache_id_q;
  logic          [  LineAddrW-1:0] cache_line_q;
  logic          [  LineBytes-1:0] cache_byte_en_q;
  logic          [  DirEntryW-1:0] cache_entry_q;
  logic                            cache_free;
  logic          [    WritesW-1:0] outstanding_q;
  logic                            inval_sent_q;
  logic                            inval_load;
  logic                            zero_load;
  logic                            place_load;
  logic                            line_load;
  logic                            zero_valid;
  logic                            zero_tail;
  logic          [  LineBytes-1:0] zero_byte_en;
  logic          [  LineAddrW-1:0] zero_line;

  // Scan and replay sides
  logic                            place_valid;
  logic          [  LineAddrW-1:0] place_line;
  logic          [  LineBytes-1:0] place_byte_en;
  logic          [  DirEntryW-1:0] place_entry;
  logic                            read_valid;
  logic          [  LineAddrW-1:0] read_line;
  logic          [            1:0] read_stream;

  assign cache_free = (!cache_valid_q || cache_req_ready_i) && outstanding_q != WritesW'(MaxWrites);
  assign inval_load = state_q == StInval && !inval_sent_q && cache_free;
  assign zero_load = zero_valid && cache_free;
  assign place_load = state_q == StScan && !zero_valid && place_valid && cache_free;
  assign line_load = state_q inside {StReplay, StClose} && read_valid && cache_free;
  assign cache_load = inval_load || zero_load || place_load || line_load;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= 1'b0;
      outstanding_q <= '0;
      inval_sent_q  <= 1'b0;
      cache_err_q   <= 1'b0;
    end else begin
      if (cache_load) begin
        cache_valid_q <= 1'b1;
      end else if (cache_req_ready_i) begin
        cache_valid_q <= 1'b0;
      end

      outstanding_q <= outstanding_q + WritesW'(cache_load) - WritesW'(busy_o && cache_rsp_valid_i);

      if (start) begin
        inval_sent_q <= 1'b0;
      end else if (inval_load) begin
        inval_sent_q <= 1'b1;
      end

      if (start) begin
        cache_err_q <= 1'b0;
      end else if (busy_o && cache_rsp_valid_i && cache_rsp_i.status != CacheOk) begin
        cache_err_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_gated) begin
    if (cache_load) begin
      cache_op_q      <= CacheRead;
      cache_id_q      <= IdWrite;
      cache_line_q    <= zero_line;
      cache_byte_en_q <= '0;
      cache_entry_q   <= '0;
      if (inval_load) begin
        cache_op_q <= CacheInvalAll;
        cache_id_q <= IdInval;
      end else if (zero_load) begin
        cache_op_q      <= zero_tail ? CacheWriteMask : CacheWriteFull;
        cache_byte_en_q <= zero_tail ? zero_byte_en : '1;
      end else if (place_load) begin
        cache_op_q      <= CacheWriteMask;
        cache_line_q    <= place_line;
        cache_byte_en_q <= place_byte_en;
        cache_entry_q   <= place_entry;
      end else begin
        cache_id_q   <= CacheReqIdW'(read_stream);
        cache_line_q <= read_line;
      end
    end
  end

  always_comb begin
    cache_req_o         = '0;
    cache_req_o.op      = cache_op_q;
    cache_req_o.id      = cache_id_q;
    cache_req_o.line    = cache_line_q;
    cache_req_o.byte_en = cache_byte_en_q;
    cache_req_o.data    = {LineWords{cache_entry_q}};
  end

  assign cache_req_valid_o = cache_valid_q;
  assign inval_done = inval_sent_q && !cache_valid_q && outstanding_q == '0;

  // ---------------------------------------------------------------------------
  // Zeroing, scan and placement
  // ---------------------------------------------------------------------------
  logic [NumStreams-1:0][    AddrW-1:0] base;
  logic                                 place_done;
  logic                                 scan_seq_valid;
  logic [      SeqW-1:0]                scan_seq_high;
  logic                                 erased_valid;
  logic [      PbnW-1:0]                erased_pbn;
  logic                                 erased_bad;
  logic [NumStreams-1:0]                empty;
  logic [NumStreams-1:0][LineAddrW-1:0] first_line;
  logic [NumStreams-1:0][LineWordW-1:0] first_word;
  logic [NumStreams-1:0][LineAddrW-1:0] last_line;
  logic [NumStreams-1:0][LineWordW-1:0] last_word;

  assign base = {base2_q, base1_q, cfg_i.ckpt_base};

  thb_recover_place #(
      .EntriesW(EntriesW)
  ) u_place (
      .clk_i          (clk_gated),
      .rst_ni,
      .pb_count_i     (cfg_i.pb_count),
      .ckpt_line_i    (cfg_i.ckpt_base[AddrW-1:LineOffW]),
      .entries_i      (entries_q),
      .base_i         (base),
      .floor_i        (floor),
      .gen_i          (record_gen),
      .load_i         (state_q == StLoad),
      .scan_i         (state_q == StScan),
      .bounds_i       (state_q == StBounds),
      .bounds_step_i  (step_q),
      .cmd_free_i     (cmd_free),
      .req_valid_o    (scan_req_valid),
      .req_op_o       (scan_req_op),
      .req_pua_o      (scan_req_pua),
      .req_tag_o      (scan_req_tag),
      .cpl_valid_i    (flash_cpl_valid_i),
      .cpl_ready_o    (scan_cpl_ready),
      .cpl_i          (flash_cpl_i),
      .zero_valid_o   (zero_valid),
      .zero_line_o    (zero_line),
      .zero_tail_o    (zero_tail),
      .zero_byte_en_o (zero_byte_en),
      .zero_take_i    (zero_load),
      .write_valid_o  (place_valid),
      .write_line_o   (place_line),
      .write_byte_en_o(place_byte_en),
      .write_entry_o  (place_entry),
      .write_take_i   (place_load),
      .rebuilt_i      (rebuilt_q),
      .erased_valid_o (erased_valid),
      .erased_pbn_o   (erased_pbn),
      .erased_bad_o   (erased_bad),
      .blk_op_ready_i,
      .empty_o        (empty),
      .first_line_o   (first_line),
      .first_word_o   (first_word),
      .last_line_o    (last_line),
      .last_word_o    (last_word),
      .done_o         (place_done),
      .seq_valid_o    (scan_seq_valid),
      .seq_high_o     (scan_seq_high),
      .unreadable_o   (scan_unreadable),
      .work_o         (scan_work)
  );

  assign scan_done = place_done && !cmd_valid_q && !cache_valid_q && outstanding_q == '0;

  // ---------------------------------------------------------------------------
  // Replay and close walk
  // ---------------------------------------------------------------------------
  logic                   replay_seq_valid;
  logic        [SeqW-1:0] replay_seq_high;
  logic                   replay_unreadable;
  logic        [SeqW-1:0] seq_load_q;
  logic                   replay_blk_valid;
  thb_blk_op_t            replay_blk;

  thb_recover_replay u_replay (
      .clk_i            (clk_gated),
      .rst_ni,
      .begin_i          (replay_begin),
      .close_i          (close_begin),
      .empty_i          (empty),
      .first_line_i     (first_line),
      .first_word_i     (first_word),
      .last_line_i      (last_line),
      .last_word_i      (last_word),
      .start_seq_i      (start_seq),
      .start_slot_i     (start_slot),
      .seq_next_i       (seq_next),
      .line_req_valid_o (read_valid),
      .line_req_line_o  (read_line),
      .line_req_stream_o(read_stream),
      .line_req_take_i  (line_load),
      .line_rsp_valid_i (state_q inside {StReplay, StClose} && cache_rsp_valid_i),
      .line_rsp_stream_i(cache_rsp_i.id[1:0]),
      .line_rsp_data_i  (cache_rsp_i.data),
      .flash_req_valid_o(replay_req_valid),
      .flash_req_pua_o  (replay_req_pua),
      .flash_req_tag_o  (replay_req_tag),
      .flash_req_take_i (replay_take),
      .cpl_valid_i      (state_q == StReplay && flash_cpl_valid_i),
      .cpl_tag_i        (flash_cpl_i.id[FlashLocalW-1:0]),
      .cpl_status_i     (flash_cpl_i.status),
      .cpl_oob_i        (flash_cpl_i.oob),
      .blk_op_valid_o   (replay_blk_valid),
      .blk_op_ready_i,
      .blk_op_o         (replay_blk),
      .upd_lu_valid_o,
      .upd_lu_ready_i,
      .upd_lu_o,
      .replay_done_o    (replay_done),
      .close_done_o     (close_done),
      .seq_valid_o      (replay_seq_valid),
      .seq_high_o       (replay_seq_high),
      .unreadable_o     (replay_unreadable),
      .work_o           (replay_work)
  );

  // The packer must never reuse a sequence number. We load the largest of
  // seq_next from the record and one past every unit seen in flash. The
  // 64-bit compare and the increment take a cycle each.
  logic [SeqW-1:0] seq_found_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_raise_q <= 1'b0;
    end else begin
      seq_raise_q <= (state_q == StBounds && step_q == 2'd0 && scan_seq_valid && scan_seq_high >= seq_load_q) ||
          (close_begin && replay_seq_valid && replay_seq_high >= seq_load_q);
    end
  end

  always_ff @(posedge clk_gated) begin
    if (state_q == StBounds && step_q == 2'd0) begin
      seq_found_q <= scan_seq_high;
    end else if (close_begin) begin
      seq_found_q <= replay_seq_high;
    end
    if (state_q == StLoad) begin
      seq_load_q <= seq_next;
    end else if (seq_raise_q) begin
      seq_load_q <= seq_found_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic done_q;
  logic fail_q;
  logic load_valid_q;
  logic unreadable_q;

  always_ff @(posedge clk_gated or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= 1'b0;
      fail_q       <= 1'b0;
      load_valid_q <= 1'b0;
      unreadable_q <= 1'b0;
    end else begin
      unreadable_q <= scan_unreadable || (state_q == StReplay && replay_unreadable);
      done_q       <= state_q == StFinish;
      fail_q       <= state_q == StFail;
      load_valid_q <= state_q == StLoad;
    end
  end

  assign pulses = done_q || fail_q || load_valid_q || rebuild_q || unreadable_q;

  assign done_o = done_q;
  assign load_valid_o = load_valid_q;
  assign load_gen_o = record_gen;
  assign load_floor_o = floor;
  assign rebuild_o = rebuild_q;
  assign rebuild_serial_o = serial_next;
  assign seq_load_valid_o = done_q;
  assign seq_load_o = seq_load_q;
  assign commit_ready_o = 1'b1;

  always_comb begin
    blk_op_valid_o = erased_valid || replay_blk_valid;
    blk_op_o       = replay_blk;
    if (erased_valid) begin
      blk_op_o     = '0;
      blk_op_o.op  = erased_bad ? BlkBad : BlkErased;
      blk_op_o.pbn = erased_pbn;
    end
  end

  always_comb begin
    events_o                    = '0;
    events_o.recover_done       = done_q;
    events_o.recover_fail       = fail_q;
    events_o.read_uncorrectable = unreadable_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_KNOWN(start_known, start_i)
  `THB_ASSERT_KNOWN(ready_known, {blk_op_ready_i, flash_cmd_ready_i, cache_req_ready_i,
                                  upd_lu_ready_i})
  `THB_ASSERT_KNOWN(valid_known, {flash_cpl_valid_i, cache_rsp_valid_i})
  `THB_ASSERT_KNOWN(clk_en_known, clk_en)
  `THB_ASSERT(clock_for_work, work |-> clk_en)
  `THB_ASSERT_HANDSHAKE(cache_req_stable, cache_req_valid_o, cache_req_ready_i, cache_req_o)
  `THB_ASSERT_HANDSHAKE(flash_cmd_stable, flash_cmd_valid_o, flash_cmd_ready_i, flash_cmd_o)
  `THB_ASSERT_HANDSHAKE(flash_cpl_stable, flash_cpl_valid_i, flash_cpl_ready_o, flash_cpl_i)
  `THB_ASSERT(
      idle_is_quiet,
      !busy_o |-> !cache_req_valid_o && !flash_cmd_valid_o && !blk_op_valid_o && !upd_lu_valid_o)
  `THB_ASSERT(rsp_expected, busy_o && cache_rsp_valid_i |-> outstanding_q != '0)
  `THB_ASSERT(scan_drained, state_q == StScan && state_d != StScan |-> place_done && !cmd_valid_q)
  `THB_ASSERT_PAST(rebuild_one_cycle, rebuild_q |=> !rebuild_q)
  `THB_ASSERT(done_or_fail, !(done_q && fail_q))
  `THB_ASSERT(erased_before_replay, !(erased_valid && replay_blk_valid))
  `THB_COVER(rebuild_still_busy, state_q == StWaitBlk && armed_q && !blk_idle_i)

endmodule
