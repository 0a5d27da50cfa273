// Recovery replay
//
// Three stream cursors read ahead through their PBs, and the merge takes the
// oldest waiting unit of the three once every stream that is not finished
// has one, except that an open host group takes the host stream's next unit
// first when the group goes on into it. Each unit goes out as its block-table
// operations followed by its LUs in slot order, with its last LU held back
// until the next unit shows whether that LU ends its group. The close walk
// then reads the array again and closes every PB in it.
module thb_recover_replay
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic begin_i,
    input logic close_i,

    // Array bounds and replay starts per stream
    input logic [NumStreams-1:0]                empty_i,
    input logic [NumStreams-1:0][LineAddrW-1:0] first_line_i,
    input logic [NumStreams-1:0][LineWordW-1:0] first_word_i,
    input logic [NumStreams-1:0][LineAddrW-1:0] last_line_i,
    input logic [NumStreams-1:0][LineWordW-1:0] last_word_i,
    input logic [NumStreams-1:0][     SeqW-1:0] start_seq_i,
    input logic [NumStreams-1:0][    SlotW-1:0] start_slot_i,
    input logic [      SeqW-1:0]                seq_next_i,

    // Array line reads through the cache
    output logic                 line_req_valid_o,
    output logic [LineAddrW-1:0] line_req_line_o,
    output logic [          1:0] line_req_stream_o,
    input  logic                 line_req_take_i,
    input  logic                 line_rsp_valid_i,
    input  logic [          1:0] line_rsp_stream_i,
    input  logic [    LineW-1:0] line_rsp_data_i,

    // OOB reads
    output logic                                flash_req_valid_o,
    output logic              [       PuaW-1:0] flash_req_pua_o,
    output logic              [FlashLocalW-1:0] flash_req_tag_o,
    input  logic                                flash_req_take_i,
    input  logic                                cpl_valid_i,
    input  logic              [FlashLocalW-1:0] cpl_tag_i,
    input  thb_flash_status_e                   cpl_status_i,
    // Offsets past slot 1 and the timestamp are not used
    // verilator lint_off UNUSEDSIGNAL
    input  thb_oob_t                            cpl_oob_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic        blk_op_valid_o,
    input  logic        blk_op_ready_i,
    output thb_blk_op_t blk_op_o,

    output logic        upd_lu_valid_o,
    input  logic        upd_lu_ready_i,
    output thb_upd_lu_t upd_lu_o,

    output logic            replay_done_o,
    output logic            close_done_o,
    output logic            seq_valid_o,
    output logic [SeqW-1:0] seq_high_o,
    output logic            unreadable_o,
    output logic            work_o
);

  `include "thb_assert.svh"

  localparam int unsigned RingDepth = 8;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned StreamW = 2;
  localparam int unsigned StreamCodes = 1 << StreamW;
  localparam int unsigned RamDepth = 4 * RingDepth;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  // The update engine takes groups of at most 64 LUs
  localparam int unsigned GroupMaxLus = 64;
  localparam int unsigned GroupW = $clog2(GroupMaxLus);
  localparam logic [GroupW-1:0] GroupLast = GroupW'(GroupMaxLus - 1);
  localparam logic [OobEndW:0] PuFill = (OobEndW + 1)'(PuBytes);

  typedef struct packed {
    logic [LpnW-1:0]  lpn;
    logic [PuaW-1:0]  src_pua;
    logic [SlotW-1:0] src_slot;
  } slot_t;

  typedef slot_t [MaxLusPerPu-1:0] slots_t;

  typedef enum logic [1:0] {
    EmIdle,
    EmTail,
    EmOps,
    EmLus
  } emit_e;

  // ---------------------------------------------------------------------------
  // Stream cursors
  // ---------------------------------------------------------------------------
  logic                                  active_q;
  logic                                  close_q;
  logic [ NumStreams-1:0]                stream_begin;
  logic [ NumStreams-1:0]                line_valid;
  logic [ NumStreams-1:0][LineAddrW-1:0] line_addr;
  logic [ NumStreams-1:0]                line_take;
  logic [ NumStreams-1:0]                line_rsp;
  logic [ NumStreams-1:0]                flash_valid;
  logic [StreamCodes-1:0][     PuaW-1:0] flash_pua;
  logic [StreamCodes-1:0][    RingW-1:0] flash_entry;
  logic [ NumStreams-1:0]                flash_take;
  logic [ NumStreams-1:0]                cpl_stream;
  logic [ NumStreams-1:0]                pb_valid;
  logic [ NumStreams-1:0][     PbnW-1:0] pb;
  logic [ NumStreams-1:0]                pb_pop;
  logic [ NumStreams-1:0]                head_valid;
  logic [StreamCodes-1:0][    RingW-1:0] head_entry;
  logic [StreamCodes-1:0][     SeqW-1:0] head_seq;
  logic [StreamCodes-1:0][     PuaW-1:0] head_pua;
  logic [StreamCodes-1:0][OobCountW-1:0] head_count;
  logic [StreamCodes-1:0][  SerialW-1:0] head_serial;
  logic [StreamCodes-1:0][    SlotW-1:0] head_first_slot;
  logic [StreamCodes-1:0]                head_post;
  logic [StreamCodes-1:0]                head_first_ok;
  logic [StreamCodes-1:0]                head_has_lus;
  logic [StreamCodes-1:0][     LpnW-1:0] head_first_lpn;
  logic [StreamCodes-1:0][  OobEndW-1:0] head_size0;
  logic [StreamCodes-1:0][  OobEndW-1:0] head_end;
  logic [ NumStreams-1:0]                stream_seq_valid;
  logic [ NumStreams-1:0][     SeqW-1:0] stream_seq_high;
  logic [ NumStreams-1:0]                stream_unreadable;
  logic [ NumStreams-1:0]                head_pop;
  logic [ NumStreams-1:0]                finished;
  logic [ NumStreams-1:0]                stream_work;

  assign stream_begin = {NumStreams{begin_i || close_i}};

  // Completions are registered before the cursors see them, while the slots
  // go straight into the slot store. A unit is thus stored a cycle before
  // its cursor marks it done.
  logic                             cpl_valid_q;
  logic [   RamAddrW-1:0]           cpl_tag_q;
  logic                             cpl_ok_q;
  logic                             cpl_erased_q;
  logic [       SeqW-1:0]           cpl_seq_q;
  logic [       SeqW-1:0]           cpl_first_seq_q;
  logic [  OobCountW-1:0]           cpl_count_q;
  logic [    SerialW-1:0]           cpl_serial_q;
  logic [MaxLusPerPu-1:0][LpnW-1:0] cpl_lpns_q;
  logic [       LpnW-1:0]           cpl_lpn_start;
  logic [    OobEndW-1:0]           cpl_size0_q;
  logic [    OobEndW-1:0]           cpl_end_q;
  logic [      SlotW-1:0]           cpl_start_slot;
  logic [    StreamW-1:0]           cpl_stream_code;

  // The start slot only matters for a unit at its stream's start
  assign cpl_stream_code = cpl_tag_q[RingW+:StreamW];
  assign cpl_start_slot = cpl_stream_code < StreamW'(NumStreams) ?
      start_slot_i[cpl_stream_code[1:0]] : '0;
  assign cpl_lpn_start = cpl_lpns_q[cpl_start_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= cpl_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_valid_i) begin
      cpl_tag_q <= cpl_tag_i[RamAddrW-1:0];
      cpl_ok_q <= cpl_status_i == FlashOk;
      cpl_erased_q <= cpl_status_i == FlashErased;
      cpl_seq_q <= cpl_oob_i.seq;
      cpl_first_seq_q <= cpl_oob_i.first_seq;
      cpl_count_q <= cpl_oob_i.count;
      cpl_serial_q <= cpl_oob_i.open_serial;
      for (int slot = 0; slot < MaxLusPerPu; slot++) begin
        cpl_lpns_q[slot] <= cpl_oob_i.slots[slot].lpn;
      end
      cpl_size0_q  <= cpl_oob_i.count >= OobCountW'(2) ? OobEndW'(cpl_oob_i.slots[1].offset) :
          cpl_oob_i.end_offset;
      cpl_end_q <= cpl_oob_i.end_offset;
    end
  end

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    assign line_rsp[s]   = line_rsp_valid_i && line_rsp_stream_i == StreamW'(s);
    assign cpl_stream[s] = cpl_valid_q && cpl_tag_q[RingW+:StreamW] == StreamW'(s);

    thb_recover_stream #(
        .RingDepth(RingDepth)
    ) u_stream (
        .clk_i,
        .rst_ni,
        .begin_i          (stream_begin[s]),
        .close_mode_i     (close_q || close_i),
        .empty_i          (empty_i[s]),
        .first_line_i     (first_line_i[s]),
        .first_word_i     (first_word_i[s]),
        .last_line_i      (last_line_i[s]),
        .last_word_i      (last_word_i[s]),
        .start_seq_i      (start_seq_i[s]),
        .start_slot_i     (start_slot_i[s]),
        .seq_next_i,
        .line_req_valid_o (line_valid[s]),
        .line_req_line_o  (line_addr[s]),
        .line_req_take_i  (line_take[s]),
        .line_rsp_valid_i (line_rsp[s]),
        .line_rsp_data_i,
        .flash_req_valid_o(flash_valid[s]),
        .flash_req_pua_o  (flash_pua[s]),
        .flash_req_entry_o(flash_entry[s]),
        .flash_req_take_i (flash_take[s]),
        .cpl_valid_i      (cpl_stream[s]),
        .cpl_entry_i      (cpl_tag_q[RingW-1:0]),
        .cpl_ok_i         (cpl_ok_q),
        .cpl_erased_i     (cpl_erased_q),
        .cpl_seq_i        (cpl_seq_q),
        .cpl_first_seq_i  (cpl_first_seq_q),
        .cpl_count_i      (cpl_count_q),
        .cpl_serial_i     (cpl_serial_q),
        .cpl_lpn0_i       (cpl_lpns_q[0]),
        .cpl_lpn_start_i  (cpl_lpn_start),
        .cpl_size0_i      (cpl_size0_q),
        .cpl_end_i        (cpl_end_q),
        .pb_valid_o       (pb_valid[s]),
        .pb_o             (pb[s]),
        .pb_pop_i         (pb_pop[s]),
        .head_valid_o     (head_valid[s]),
        .head_entry_o     (head_entry[s]),
        .head_seq_o       (head_seq[s]),
        .head_pua_o       (head_pua[s]),
        .head_count_o     (head_count[s]),
        .head_serial_o    (head_serial[s]),
        .head_first_slot_o(head_first_slot[s]),
        .head_post_o      (head_post[s]),
        .head_first_ok_o  (head_first_ok[s]),
        .head_has_lus_o   (head_has_lus[s]),
        .head_first_lpn_o (head_first_lpn[s]),
        .head_size0_o     (head_size0[s]),
        .head_end_o       (head_end[s]),
        .head_pop_i       (head_pop[s]),
        .seq_valid_o      (stream_seq_valid[s]),
        .seq_high_o       (stream_seq_high[s]),
        .unreadable_o     (stream_unreadable[s]),
        .finished_o       (finished[s]),
        .work_o           (stream_work[s])
    );
  end

  // Stream code 3 never selects anything, but reads of it stay defined
  for (genvar s = NumStreams; s < StreamCodes; s++) begin : g_no_stream
    assign flash_pua[s]       = '0;
    assign flash_entry[s]     = '0;
    assign head_entry[s]      = '0;
    assign head_seq[s]        = '0;
    assign head_pua[s]        = '0;
    assign head_count[s]      = '0;
    assign head_serial[s]     = '0;
    assign head_first_slot[s] = '0;
    assign head_post[s]       = 1'b0;
    assign head_first_ok[s]   = 1'b0;
    assign head_has_lus[s]    = 1'b0;
    assign head_first_lpn[s]  = '0;
    assign head_size0[s]      = '0;
    assign head_end[s]        = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      close_q  <= 1'b0;
    end else begin
      if (begin_i) begin
        active_q <= 1'b1;
        close_q  <= 1'b0;
      end else if (close_i) begin
        close_q <= 1'b1;
      end else if (close_done_o) begin
        active_q <= 1'b0;
        close_q  <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line reads, lowest stream first
  // ---------------------------------------------------------------------------
  // A fixed order is enough, because each stream has at most one line read
  // out and waits for it.
  always_comb begin
    line_take         = '0;
    line_req_stream_o = '0;
    line_req_line_o   = line_addr[0];
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (line_valid[s]) begin
        line_req_stream_o = StreamW'(s);
        line_req_line_o   = line_addr[s];
      end
    end
    line_take[line_req_stream_o] = line_req_take_i;
  end

  assign line_req_valid_o = line_valid != '0;

  // ---------------------------------------------------------------------------
  // OOB reads, round robin
  // ---------------------------------------------------------------------------
  logic [StreamW-1:0] flash_last_q;
  logic [StreamW-1:0] flash_pick;

  always_comb begin
    flash_pick = '0;
    for (int step = NumStreams; step >= 1; step--) begin
      if (flash_valid[(32'(flash_last_q)+step)%NumStreams]) begin
        flash_pick = StreamW'((32'(flash_last_q) + step) % NumStreams);
      end
    end
  end

  assign flash_req_valid_o = flash_valid != '0;
  assign flash_req_pua_o   = flash_pua[flash_pick];
  assign flash_req_tag_o   = FlashLocalW'({flash_pick, flash_entry[flash_pick]});

  always_comb begin
    flash_take = '0;
    flash_take[flash_pick] = flash_req_take_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flash_last_q <= StreamW'(NumStreams - 1);
    end else if (flash_req_take_i) begin
      flash_last_q <= flash_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot store
  // ---------------------------------------------------------------------------
  logic                  fire;
  logic                  read_q;
  logic   [ StreamW-1:0] pick;
  logic   [RamAddrW-1:0] ram_raddr_q;
  slots_t                ram_wdata;
  slots_t                ram_rdata;

  always_comb begin
    for (int slot = 0; slot < MaxLusPerPu; slot++) begin
      ram_wdata[slot].lpn      = cpl_oob_i.slots[slot].lpn;
      ram_wdata[slot].src_pua  = cpl_oob_i.slots[slot].src_pua;
      ram_wdata[slot].src_slot = cpl_oob_i.slots[slot].src_slot;
    end
  end

  // The row is read the cycle after the merge picks it, from a register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      ram_raddr_q <= {pick, head_entry[pick]};
    end
  end

  thb_ram_1r1w #(
      .Depth(RamDepth),
      .Width($bits(slots_t))
  ) u_slots (
      .clk_i,
      .re_i   (read_q),
      .raddr_i(ram_raddr_q),
      .rdata_o(ram_rdata),
      .we_i   (cpl_valid_i),
      .waddr_i(cpl_tag_i[RamAddrW-1:0]),
      .wdata_i(ram_wdata)
  );

  // ---------------------------------------------------------------------------
  // Open group
  // ---------------------------------------------------------------------------
  // The last LU of each unit waits here until the next unit is picked, since
  // only that unit tells whether the group goes on. The group goes on when
  // the unit is of the same stream, starts in the same LB above the held LU,
  // the held LU's unit was full for the new unit's slot 0, and the group is
  // below 64 LUs.
  logic                          tail_valid_q;
  thb_upd_lu_t                   tail_q;
  logic                          tail_full_q;
  logic        [    OobEndW-1:0] tail_end_q;
  logic                          tail_last_q;
  logic        [     GroupW-1:0] group_len_q;
  logic        [StreamCodes-1:0] joins;
  logic                          host_open;
  logic                          host_first;
  logic                          host_wait;

  always_comb begin
    joins = '0;
    for (int s = 0; s < NumStreams; s++) begin
      joins[s] = tail_valid_q && tail_q.stream == thb_stream_e'(s) && head_valid[s] &&
          head_has_lus[s] && head_first_lpn[s][LpnW-1:PosW] == tail_q.lpn[LpnW-1:PosW] &&
          head_first_lpn[s][PosW-1:0] > tail_q.lpn[PosW-1:0] && group_len_q != GroupLast &&
          (tail_full_q || {1'b0, tail_end_q} + {1'b0, head_size0[s]} > PuFill);
    end
  end

  // Host LUs apply whatever the order, so an open host group waits for the
  // host stream and takes its next unit ahead of the others when it joins
  assign host_open  = tail_valid_q && tail_q.stream == StreamHost;
  assign host_first = host_open && joins[StreamHost];
  assign host_wait  = host_open && !head_valid[StreamHost] && !finished[StreamHost];

  // ---------------------------------------------------------------------------
  // Merge by sequence number
  // ---------------------------------------------------------------------------
  logic [NumStreams-1:0] pick_onehot;
  logic [NumStreams-1:0] oldest;
  logic                  all_heads;
  logic                  emit_free;
  logic                  seq01;
  logic                  seq02;
  logic                  seq12;

  assign seq01 = head_seq[0] <= head_seq[1];
  assign seq02 = head_seq[0] <= head_seq[2];
  assign seq12 = head_seq[1] <= head_seq[2];

  always_comb begin
    oldest[0] = head_valid[0] && (!head_valid[1] || seq01) && (!head_valid[2] || seq02);
    oldest[1] = head_valid[1] && !oldest[0] && (!head_valid[2] || seq12);
    oldest[2] = head_valid[2] && !oldest[0] && !oldest[1];
    pick_onehot = host_first ? NumStreams'(1 << StreamHost) : oldest;
    pick = pick_onehot[1] ? StreamW'(1) : pick_onehot[2] ? StreamW'(2) : StreamW'(0);
  end

  // A stream with no unit in hand may still produce an older one
  assign all_heads = (head_valid | finished) == '1;
  assign fire = active_q && !close_q && emit_free &&
      (host_first || (!host_wait && all_heads && head_valid != '0));
  assign head_pop = fire ? pick_onehot : '0;

  // ---------------------------------------------------------------------------
  // Emitter
  // ---------------------------------------------------------------------------
  emit_e                                   emit_q;
  logic        [    StreamW-1:0]           em_stream_q;
  logic        [       PuaW-1:0]           em_pua_q;
  logic        [  OobCountW-1:0]           em_count_q;
  logic        [    SerialW-1:0]           em_serial_q;
  logic        [    OobEndW-1:0]           em_end_q;
  logic        [        SlotW:0]           em_slot_q;
  logic                                    em_recover_q;
  logic                                    em_programmed_q;
  logic                                    capture_q;
  logic                                    slots_valid_q;
  slots_t                                  slots_q;
  logic        [MaxLusPerPu-1:0]           last_q;
  logic        [MaxLusPerPu-1:0]           last_d;
  logic        [        SlotW:0]           count_clamped;
  logic        [ NumStreams-1:0]           seq_valid_q;
  logic        [ NumStreams-1:0][SeqW-1:0] seq_last_q;

  logic                                    blk_valid_q;
  thb_blk_op_t                             blk_q;
  logic                                    blk_free;
  logic                                    blk_load;
  thb_blk_op_t                             blk_d;
  logic                                    upd_valid_q;
  thb_upd_lu_t                             upd_q;
  thb_upd_lu_t                             upd_d;
  thb_upd_lu_t                             lu_d;
  logic                                    upd_free;
  logic                                    upd_load;
  logic                                    lu_load;
  logic                                    tail_load;
  logic                                    flush_load;
  logic                                    tail_capture;
  logic                                    final_slot;
  logic                                    lus_left;
  logic                                    ops_done;
  logic        [ NumStreams-1:0]           close_pick;
  logic                                    close_load;
  slot_t                                   lu_slot;

  assign emit_free = emit_q == EmIdle;
  assign blk_free = !blk_valid_q || blk_op_ready_i;
  assign upd_free = !upd_valid_q || upd_lu_ready_i;
  assign count_clamped = (em_count_q > OobCountW'(MaxLusPerPu)) ? (SlotW + 1)'(MaxLusPerPu) :
      (SlotW + 1)'(em_count_q);
  assign lus_left = em_slot_q < count_clamped;
  assign final_slot = em_slot_q + 1'b1 == count_clamped;
  assign ops_done = !em_recover_q && !em_programmed_q && !blk_valid_q;

  // An LB group ends where the LB changes or the unit ends
  always_comb begin
    for (int slot = 0; slot < MaxLusPerPu; slot++) begin
      if (slot == MaxLusPerPu - 1) begin
        last_d[slot] = 1'b1;
      end else begin
        last_d[slot] = (SlotW + 1)'(slot + 1) == count_clamped ||
            ram_rdata[slot+1].lpn[LpnW-1:PosW] != ram_rdata[slot].lpn[LpnW-1:PosW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_q          <= EmIdle;
      em_recover_q    <= 1'b0;
      em_programmed_q <= 1'b0;
      em_slot_q       <= '0;
      capture_q       <= 1'b0;
      slots_valid_q   <= 1'b0;
      seq_valid_q     <= '0;
      seq_last_q      <= '0;
    end else begin
      capture_q <= read_q;
      if (begin_i) begin
        seq_valid_q <= '0;
      end else if (fire) begin
        seq_valid_q[pick] <= 1'b1;
        seq_last_q[pick]  <= head_seq[pick];
      end

      unique case (emit_q)
        EmIdle: begin
          if (fire) begin
            emit_q          <= tail_valid_q ? EmTail : EmOps;
            em_recover_q    <= head_post[pick] && head_first_ok[pick];
            em_programmed_q <= head_post[pick];
            em_slot_q       <= (SlotW + 1)'(head_first_slot[pick]);
            slots_valid_q   <= 1'b0;
          end
        end
        EmTail: begin
          if (tail_load) begin
            emit_q <= EmOps;
          end
        end
        EmOps: begin
          if (blk_load) begin
            if (em_recover_q) begin
              em_recover_q <= 1'b0;
            end else begin
              em_programmed_q <= 1'b0;
            end
          end
          if (ops_done && slots_valid_q) begin
            emit_q <= EmLus;
          end
        end
        EmLus: begin
          if (lu_load) begin
            em_slot_q <= em_slot_q + 1'b1;
          end
          if (!lus_left || tail_capture) begin
            emit_q <= EmIdle;
          end
        end
        default: begin
          emit_q <= EmIdle;
        end
      endcase

      if (capture_q) begin
        slots_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      em_stream_q <= pick;
      em_pua_q    <= head_pua[pick];
      em_count_q  <= head_count[pick];
      em_serial_q <= head_serial[pick];
      em_end_q    <= head_end[pick];
    end
    if (capture_q) begin
      slots_q <= ram_rdata;
      last_q  <= last_d;
    end
  end

  // Block-table operations: recover and programmed in replay, close after it
  always_comb begin
    close_pick = '0;
    for (int s = NumStreams - 1; s >= 0; s--) begin
      if (pb_valid[s]) begin
        close_pick = '0;
        close_pick[s] = 1'b1;
      end
    end
  end

  // A unit's operations leave only after the held LU of the unit before, so
  // they never pass it on the other port
  assign close_load = close_q && pb_valid != '0 && blk_free;
  assign pb_pop = close_load ? close_pick : '0;
  assign blk_load = close_load ||
      (emit_q == EmOps && (em_recover_q || em_programmed_q) && blk_free && upd_free);

  always_comb begin
    blk_d = '0;
    blk_d.pbn = em_pua_q[PuaW-1:PosW];
    if (close_q) begin
      blk_d.op  = BlkClose;
      blk_d.pbn = pb[0];
      for (int s = NumStreams - 1; s >= 0; s--) begin
        if (close_pick[s]) begin
          blk_d.pbn = pb[s];
        end
      end
    end else if (em_recover_q) begin
      blk_d.op     = BlkRecover;
      blk_d.serial = em_serial_q;
    end else begin
      blk_d.op    = BlkProgrammed;
      blk_d.count = PbLuCountW'(em_count_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blk_valid_q <= 1'b0;
    end else if (blk_load) begin
      blk_valid_q <= 1'b1;
    end else if (blk_op_ready_i) begin
      blk_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (blk_load) begin
      blk_q <= blk_d;
    end
  end

  assign blk_op_valid_o = blk_valid_q;
  assign blk_op_o = blk_q;

  // LUs in slot order. The last LU of a unit goes to the tail register, and
  // leaves when the next unit is picked or the replay has no unit left.
  assign lu_slot = slots_q[em_slot_q[SlotW-1:0]];
  assign tail_capture = emit_q == EmLus && lus_left && final_slot;
  assign lu_load = emit_q == EmLus && lus_left && !final_slot && upd_free;
  assign tail_load = emit_q == EmTail && upd_free;
  assign flush_load = emit_q == EmIdle && tail_valid_q && active_q && !close_q && finished == '1 &&
      upd_free;
  assign upd_load = lu_load || tail_load || flush_load;

  always_comb begin
    lu_d          = '0;
    lu_d.stream   = thb_stream_e'(em_stream_q);
    lu_d.last     = last_q[em_slot_q[SlotW-1:0]] || group_len_q == GroupLast;
    lu_d.lpn      = lu_slot.lpn;
    lu_d.pua      = em_pua_q;
    lu_d.slot     = em_slot_q[SlotW-1:0];
    lu_d.src_pua  = em_stream_q == StreamW'(StreamHost) ? PuaNull : lu_slot.src_pua;
    lu_d.src_slot = em_stream_q == StreamW'(StreamHost) ? '0 : lu_slot.src_slot;
  end

  always_comb begin
    upd_d = lu_d;
    if (tail_load || flush_load) begin
      upd_d      = tail_q;
      upd_d.last = flush_load || tail_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q  <= 1'b0;
      tail_valid_q <= 1'b0;
      group_len_q  <= '0;
    end else begin
      if (upd_load) begin
        upd_valid_q <= 1'b1;
      end else if (upd_lu_ready_i) begin
        upd_valid_q <= 1'b0;
      end

      if (begin_i) begin
        tail_valid_q <= 1'b0;
        group_len_q  <= '0;
      end else begin
        if (tail_capture) begin
          tail_valid_q <= 1'b1;
        end else if (tail_load || flush_load) begin
          tail_valid_q <= 1'b0;
        end
        if (upd_load) begin
          group_len_q <= upd_d.last ? '0 : group_len_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_load) begin
      upd_q <= upd_d;
    end
    if (tail_capture) begin
      tail_q      <= lu_d;
      tail_full_q <= count_clamped == (SlotW + 1)'(MaxLusPerPu);
      tail_end_q  <= em_end_q;
    end
    if (fire) begin
      tail_last_q <= !joins[pick];
    end
  end

  assign upd_lu_valid_o = upd_valid_q;
  assign upd_lu_o = upd_q;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  // Newest unit of the three walks, registered because two 64-bit compares
  // in a row would lengthen recovery's sequence-counter path
  logic            high_valid;
  logic [SeqW-1:0] high;
  logic            high_valid_q;
  logic [SeqW-1:0] high_q;
  logic [     3:0] unreadable_count_q;

  always_comb begin
    high_valid = 1'b0;
    high       = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (stream_seq_valid[s] && (!high_valid || stream_seq_high[s] > high)) begin
        high_valid = 1'b1;
        high       = stream_seq_high[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_valid_q <= 1'b0;
      high_q       <= '0;
    end else begin
      high_valid_q <= high_valid;
      high_q       <= high;
    end
  end

  assign seq_valid_o = high_valid_q;
  assign seq_high_o  = high_q;

  // Units stepped over, one event per cycle, since streams can step over
  // units in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreadable_count_q <= '0;
    end else if (begin_i) begin
      unreadable_count_q <= '0;
    end else begin
      unreadable_count_q <= unreadable_count_q + 4'($countones(stream_unreadable)) -
          4'(unreadable_count_q != '0);
    end
  end

  assign unreadable_o = unreadable_count_q != '0;

  assign replay_done_o = active_q && !close_q && finished == '1 && emit_q == EmIdle && !blk_valid_q &&
      !upd_valid_q && !tail_valid_q && unreadable_count_q == '0 && stream_unreadable == '0 && high_valid_q == high_valid &&
      high_q == high;
  assign close_done_o = active_q && close_q && finished == '1 && !blk_valid_q;

  assign work_o = begin_i || close_i || cpl_valid_i || cpl_valid_q || stream_work != '0 || fire || read_q || capture_q || blk_load || upd_load || tail_capture ||
      (blk_valid_q && blk_op_ready_i) || (upd_valid_q && upd_lu_ready_i) ||
      (emit_q == EmOps && ops_done && slots_valid_q) || (emit_q == EmLus && !lus_left) ||
      (active_q && close_q && close_done_o) || unreadable_count_q != '0 || stream_unreadable != '0 ||
      high_valid_q != high_valid || high_q != high;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT_HANDSHAKE(blk_op_stable, blk_op_valid_o, blk_op_ready_i, blk_op_o)
  `THB_ASSERT_HANDSHAKE(upd_lu_stable, upd_lu_valid_o, upd_lu_ready_i, upd_lu_o)
  `THB_ASSERT(stream_in_order, fire && seq_valid_q[pick] |-> head_seq[pick] > seq_last_q[pick])
  `THB_ASSERT(
      group_rises,
      upd_load && group_len_q != '0 |-> upd_d.stream == upd_q.stream && upd_d.lpn[LpnW-1:PosW] == upd_q.lpn[LpnW-1:PosW] && upd_d.lpn > upd_q.lpn)
  `THB_ASSERT(one_tail, tail_capture |-> !tail_valid_q)
  `THB_ASSERT(tail_before_unit, lu_load |-> !tail_valid_q)
  `THB_ASSERT(one_pick, fire |-> $onehot(pick_onehot))
  `THB_ASSERT(row_not_rewritten,
              read_q |-> !(cpl_valid_i && cpl_tag_i[RamAddrW-1:0] == ram_raddr_q))
  `THB_ASSERT(
      cpl_in_ring,
      cpl_valid_i |-> cpl_tag_i < FlashLocalW'(RamDepth) && cpl_tag_i[RingW+:StreamW] < StreamW'(NumStreams))
  `THB_ASSERT(lu_after_ops, lu_load |-> !em_recover_q && !em_programmed_q && !blk_valid_q)
  `THB_ASSERT(unit_lus_in_order,
              lu_load && upd_valid_q && upd_q.pua == em_pua_q |-> upd_q.slot < em_slot_q[SlotW-1:0])
  `THB_ASSERT(unreadable_bounded, unreadable_count_q <= 4'd12)
  `THB_COVER(merge_three, fire && head_valid == '1)
  `THB_COVER(group_across_units, tail_load && !tail_last_q)
  `THB_COVER(host_ahead, fire && host_first && !oldest[StreamHost])
  `THB_COVER(group_of_64, upd_load && upd_d.last && group_len_q == GroupLast)
  `THB_COVER(recover_then_programmed, blk_load && blk_d.op == BlkRecover)
  `THB_COVER(
      lb_split_in_unit,
      lu_load && last_q[em_slot_q[SlotW-1:0]] && lus_left && em_slot_q + 1'b1 != count_clamped)

endmodule
