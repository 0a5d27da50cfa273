// Recovery, zeroing and unit-0 scan
//
// While the block table rebuilds, the placement array is zeroed with full-line
// writes and the OOB of unit 0 of every data PB is read, up to 64 in flight. A
// unit 0 that reads neither OK nor erased is followed by reads of the next
// units of its PB under the same tag, until one answers. A PB that holds image
// units of another checkpoint is erased under the same tag. The scan stage
// turns the answers into array entries and BlkErased or BlkBad operations,
// and once the scan has ended the bounds of each stream's part of the array
// are formed.
module thb_recover_place
  import thb_pkg::*;
#(
    parameter int unsigned EntriesW = PbnW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [      PbnW-1:0]              pb_count_i,
    input logic [ LineAddrW-1:0]              ckpt_line_i,
    input logic [  EntriesW-1:0]              entries_i,
    input logic [NumStreams-1:0][  AddrW-1:0] base_i,
    input logic [NumStreams-1:0][SerialW-1:0] floor_i,
    input logic [  CkptGenW-1:0]              gen_i,

    // Phases: a load pulse before the scan, and the three bounds steps after
    input logic       load_i,
    input logic       scan_i,
    input logic       bounds_i,
    input logic [1:0] bounds_step_i,

    // OOB reads, loaded into the shared command register when it is free
    input  logic                             cmd_free_i,
    output logic                             req_valid_o,
    output thb_flash_op_e                    req_op_o,
    output logic           [       PuaW-1:0] req_pua_o,
    output logic           [FlashLocalW-1:0] req_tag_o,
    input  logic                             cpl_valid_i,
    output logic                             cpl_ready_o,
    // Only the status, the ID and the fields the placement needs are read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_flash_cpl_t                   cpl_i,
    // verilator lint_on UNUSEDSIGNAL

    // Zeroing and entry writes
    output logic                 zero_valid_o,
    output logic [LineAddrW-1:0] zero_line_o,
    output logic                 zero_tail_o,
    output logic [LineBytes-1:0] zero_byte_en_o,
    input  logic                 zero_take_i,
    output logic                 write_valid_o,
    output logic [LineAddrW-1:0] write_line_o,
    output logic [LineBytes-1:0] write_byte_en_o,
    output logic [DirEntryW-1:0] write_entry_o,
    input  logic                 write_take_i,

    // BlkErased and BlkBad, only once the block table has rebuilt
    input  logic            rebuilt_i,
    output logic            erased_valid_o,
    output logic [PbnW-1:0] erased_pbn_o,
    output logic            erased_bad_o,
    input  logic            blk_op_ready_i,

    // Array bounds per stream
    output logic [NumStreams-1:0]                empty_o,
    output logic [NumStreams-1:0][LineAddrW-1:0] first_line_o,
    output logic [NumStreams-1:0][LineWordW-1:0] first_word_o,
    output logic [NumStreams-1:0][LineAddrW-1:0] last_line_o,
    output logic [NumStreams-1:0][LineWordW-1:0] last_word_o,

    output logic            done_o,
    output logic            seq_valid_o,
    output logic [SeqW-1:0] seq_high_o,
    output logic            unreadable_o,
    output logic            work_o
);

  `include "thb_assert.svh"

  localparam int unsigned NumFlashTags = 64;
  localparam int unsigned TagIdxW = $clog2(NumFlashTags);
  localparam int unsigned EntriesPerLineW = LineOffW - 2;
  localparam int unsigned ZeroLinesW = EntriesW - EntriesPerLineW + 1;
  localparam int unsigned HalfW = AddrW / 2;

  // ---------------------------------------------------------------------------
  // Zeroing
  // ---------------------------------------------------------------------------
  logic [      LineAddrW-1:0] zero_line_q;
  logic [     ZeroLinesW-1:0] zero_left_q;
  logic [EntriesPerLineW-1:0] zero_tail_q;

  assign zero_valid_o = scan_i && zero_left_q != '0;
  assign zero_line_o  = zero_line_q;
  assign zero_tail_o  = zero_left_q == ZeroLinesW'(1) && zero_tail_q != '0;

  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      zero_byte_en_o[i] = (i / 4) < 32'(zero_tail_q);
    end
  end

  // Whole lines first, then one masked line for a partial tail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_left_q <= '0;
      zero_line_q <= '0;
      zero_tail_q <= '0;
    end else if (load_i) begin
      zero_line_q <= ckpt_line_i;
      zero_left_q <= ZeroLinesW'(entries_i >> EntriesPerLineW) +
          ZeroLinesW'(entries_i[EntriesPerLineW-1:0] != '0);
      zero_tail_q <= entries_i[EntriesPerLineW-1:0];
    end else if (zero_take_i) begin
      zero_line_q <= zero_line_q + 1'b1;
      zero_left_q <= zero_left_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit-0 reads, and reads of the next unit after an unreadable one
  // ---------------------------------------------------------------------------
  logic              [        PbnW-1:0] scan_pbn_q;
  logic              [        PbnW-1:0] scan_left_q;
  logic              [NumFlashTags-1:0] tag_busy_q;
  logic              [NumFlashTags-1:0] tag_busy_d;
  logic              [        PosW-1:0] scan_unit_q     [NumFlashTags];
  logic              [NumFlashTags-1:0] unit_zero_q;
  logic              [NumFlashTags-1:0] reread_q;
  logic              [NumFlashTags-1:0] erase_want_q;
  logic              [NumFlashTags-1:0] erasing_q;
  logic                                 erase_any;
  logic              [     TagIdxW-1:0] erase_tag;
  logic              [        PbnW-1:0] erase_pbn;
  logic                                 erase_issue;
  logic                                 cpl_erase;
  thb_flash_status_e                    done_status_q;
  logic                                 done_ckpt_q;
  logic              [    CkptGenW-1:0] done_gen_q;
  logic                                 done_image;
  logic                                 done_erase;
  logic                                 reread_any;
  logic              [     TagIdxW-1:0] reread_tag;
  logic              [        PbnW-1:0] reread_pbn;
  logic                                 reread_issue;
  logic                                 main_issue;
  logic              [     TagIdxW-1:0] cpl_tag;
  logic                                 cpl_take;
  logic                                 cpl_first;
  logic                                 scan_ready;
  logic                                 done_valid_q;
  logic              [     TagIdxW-1:0] done_tag_q;
  logic                                 done_unreadable;
  logic                                 done_again;

  assign cpl_tag   = cpl_i.id[TagIdxW-1:0];
  assign cpl_take  = scan_i && cpl_valid_i && scan_ready;
  assign cpl_first = unit_zero_q[cpl_tag];
  assign cpl_erase = erasing_q[cpl_tag];

  // A completion is registered before its tag is freed or read again, which
  // keeps the completion port off the tag state. The tag stays busy meanwhile,
  // so no other read takes it. It is classified from the registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_tag_q   <= '0;
    end else begin
      done_valid_q <= cpl_take;
      done_tag_q   <= cpl_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_take) begin
      done_status_q <= cpl_i.status;
      done_ckpt_q   <= cpl_i.oob.stream == StreamCkpt;
      done_gen_q    <= CkptGenW'(cpl_i.oob.seq);
    end
  end

  assign done_erase = erasing_q[done_tag_q];
  assign done_unreadable = done_valid_q && !done_erase && done_status_q != FlashOk &&
      done_status_q != FlashErased;
  // Image units of another generation belong to an older image or to an
  // attempt that failed or was cut, and their PB is erased
  assign done_image = done_valid_q && !done_erase && done_status_q == FlashOk && done_ckpt_q &&
      done_gen_q != gen_i;

  assign done_again = done_valid_q && done_unreadable && scan_unit_q[done_tag_q] != '1;

  always_comb begin
    reread_any = 1'b0;
    reread_tag = '0;
    for (int tag = NumFlashTags - 1; tag >= 0; tag--) begin
      if (reread_q[tag]) begin
        reread_any = 1'b1;
        reread_tag = TagIdxW'(tag);
      end
    end
  end

  always_comb begin
    erase_any = 1'b0;
    erase_tag = '0;
    for (int tag = NumFlashTags - 1; tag >= 0; tag--) begin
      if (erase_want_q[tag]) begin
        erase_any = 1'b1;
        erase_tag = TagIdxW'(tag);
      end
    end
  end

  // PB n reads with tag n mod 64 and only the last 64 issued can be in
  // flight, so a tag and the next PB to issue give the PB of a reread
  assign reread_pbn = scan_pbn_q - PbnW'(TagIdxW'(scan_pbn_q[TagIdxW-1:0] - reread_tag - 1'b1)) - 1'b1;
  assign erase_pbn = scan_pbn_q - PbnW'(TagIdxW'(scan_pbn_q[TagIdxW-1:0] - erase_tag - 1'b1)) - 1'b1;

  assign req_valid_o = scan_i && (erase_any || reread_any ||
      (scan_left_q != '0 && !tag_busy_q[scan_pbn_q[TagIdxW-1:0]]));
  assign erase_issue = req_valid_o && cmd_free_i && erase_any;
  assign reread_issue = req_valid_o && cmd_free_i && !erase_any && reread_any;
  assign main_issue = req_valid_o && cmd_free_i && !erase_any && !reread_any;

  always_comb begin
    req_op_o  = FlashReadOob;
    req_pua_o = {scan_pbn_q, {PosW{1'b0}}};
    req_tag_o = FlashLocalW'(scan_pbn_q[TagIdxW-1:0]);
    if (erase_any) begin
      req_op_o  = FlashErase;
      req_pua_o = {erase_pbn, {PosW{1'b0}}};
      req_tag_o = FlashLocalW'(erase_tag);
    end else if (reread_any) begin
      req_pua_o = {reread_pbn, scan_unit_q[reread_tag] + 1'b1};
      req_tag_o = FlashLocalW'(reread_tag);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_pbn_q  <= '0;
      scan_left_q <= '0;
    end else if (load_i) begin
      scan_pbn_q  <= '0;
      scan_left_q <= pb_count_i;
    end else if (main_issue) begin
      scan_pbn_q  <= scan_pbn_q + 1'b1;
      scan_left_q <= scan_left_q - 1'b1;
    end
  end

  // A unit that reads neither OK nor erased keeps its tag busy for the read of
  // the next unit of the same PB
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reread_q     <= '0;
      erase_want_q <= '0;
      erasing_q    <= '0;
    end else begin
      if (reread_issue) begin
        reread_q[reread_tag] <= 1'b0;
      end
      if (done_again) begin
        reread_q[done_tag_q] <= 1'b1;
      end
      if (erase_issue) begin
        erase_want_q[erase_tag] <= 1'b0;
        erasing_q[erase_tag]    <= 1'b1;
      end
      if (done_image) begin
        erase_want_q[done_tag_q] <= 1'b1;
      end
      // Cleared from the registered completion, which is also when the tag
      // is freed
      if (done_valid_q && done_erase) begin
        erasing_q[done_tag_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_issue) begin
      scan_unit_q[scan_pbn_q[TagIdxW-1:0]] <= '0;
      unit_zero_q[scan_pbn_q[TagIdxW-1:0]] <= 1'b1;
    end
    if (reread_issue) begin
      scan_unit_q[reread_tag] <= scan_unit_q[reread_tag] + 1'b1;
      unit_zero_q[reread_tag] <= 1'b0;
    end
  end

  always_comb begin
    tag_busy_d = tag_busy_q;
    if (done_valid_q && !done_again && !done_image) begin
      tag_busy_d[done_tag_q] = 1'b0;
    end
    if (main_issue) begin
      tag_busy_d[scan_pbn_q[TagIdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
    end else begin
      tag_busy_q <= tag_busy_d;
    end
  end

  assign cpl_ready_o  = scan_i && scan_ready;
  assign unreadable_o = done_unreadable;

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------
  logic [NumStreams-1:0][PbnW:0] count;
  logic                          scan_empty;
  logic                          scan_work;
  logic                          erased_valid;
  logic [      PbnW-1:0]         erased_pbn;
  logic                          erased_bad;
  logic                          erased_load;
  logic                          erased_valid_q;
  logic [      PbnW-1:0]         erased_pbn_q;
  logic                          erased_bad_q;

  thb_recover_scan u_scan (
      .clk_i,
      .rst_ni,
      .clear_i       (load_i),
      .pb_count_i,
      .floor_i,
      .base_i,
      .cpl_valid_i   (scan_i && cpl_valid_i),
      .cpl_ready_o   (scan_ready),
      .cpl_status_i  (cpl_i.status),
      .cpl_stream_i  (cpl_i.oob.stream),
      .cpl_serial_i  (cpl_i.oob.open_serial),
      .cpl_seq_i     (cpl_i.oob.seq),
      .cpl_first_i   (cpl_first),
      .cpl_last_i    (scan_unit_q[cpl_tag] == '1),
      .cpl_erase_i   (cpl_erase),
      .cpl_tag_i     (cpl_tag),
      .issue_next_i  (scan_pbn_q),
      .write_valid_o,
      .write_line_o,
      .write_byte_en_o,
      .write_entry_o,
      .write_take_i,
      .erased_valid_o(erased_valid),
      .erased_pbn_o  (erased_pbn),
      .erased_bad_o  (erased_bad),
      .erased_take_i (erased_load),
      .count_o       (count),
      .seq_valid_o,
      .seq_high_o,
      .empty_o       (scan_empty),
      .work_o        (scan_work)
  );

  // The block table takes no operation during its rebuild walk, and the walk
  // would undo an earlier BlkErased, so these wait for rebuilt_i. The replay
  // starts only after the last one has been taken.
  assign erased_load = scan_i && rebuilt_i && erased_valid && (!erased_valid_q || blk_op_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erased_valid_q <= 1'b0;
    end else if (erased_load) begin
      erased_valid_q <= 1'b1;
    end else if (blk_op_ready_i) begin
      erased_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (erased_load) begin
      erased_pbn_q <= erased_pbn;
      erased_bad_q <= erased_bad;
    end
  end

  assign erased_valid_o = erased_valid_q;
  assign erased_pbn_o = erased_pbn_q;
  assign erased_bad_o = erased_bad_q;

  assign done_o = scan_left_q == '0 && tag_busy_q == '0 && scan_empty && zero_left_q == '0 && !erased_valid_q;

  // ---------------------------------------------------------------------------
  // Array bounds
  // ---------------------------------------------------------------------------
  logic [NumStreams-1:0][AddrW-1:0] last_offset_q;
  logic [NumStreams-1:0][AddrW-1:0] last_addr_q;
  logic [NumStreams-1:0]            empty_q;
  logic [NumStreams-1:0]            last_carry_q;

  // The 40-bit sum is split over two cycles
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (bounds_i && bounds_step_i == 2'd0) begin
        last_offset_q[s] <= AddrW'({count[s] - 1'b1, 2'b00});
        empty_q[s]       <= count[s] == '0;
      end
      if (bounds_i && bounds_step_i == 2'd1) begin
        {last_carry_q[s], last_addr_q[s][HalfW-1:0]} <= (HalfW + 1)'(base_i[s][HalfW-1:0]) +
            (HalfW + 1)'(last_offset_q[s][HalfW-1:0]);
      end
      if (bounds_i && bounds_step_i == 2'd2) begin
        last_addr_q[s][AddrW-1:HalfW] <= base_i[s][AddrW-1:HalfW] + last_offset_q[s][AddrW-1:HalfW] +
            (AddrW - HalfW)'(last_carry_q[s]);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      first_line_o[s] = base_i[s][AddrW-1:LineOffW];
      first_word_o[s] = base_i[s][LineOffW-1:2];
      last_line_o[s]  = last_addr_q[s][AddrW-1:LineOffW];
      last_word_o[s]  = last_addr_q[s][LineOffW-1:2];
    end
  end

  assign empty_o = empty_q;

  assign work_o = load_i || scan_work || zero_take_i || main_issue || reread_issue || erase_issue ||
      cpl_take || done_valid_q ||
      erased_load || (erased_valid_q && blk_op_ready_i);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT(cpl_outstanding, cpl_take |-> tag_busy_q[cpl_tag])
  `THB_ASSERT(drained_when_done,
              done_o && scan_i |-> reread_q == '0 && erase_want_q == '0 && erasing_q == '0)
  `THB_ASSERT(erase_on_busy_tag, done_image |-> tag_busy_q[done_tag_q])
  `THB_ASSERT(erased_after_rebuild, erased_valid_q |-> rebuilt_i)
  `THB_COVER(unit0_reread, reread_issue)
  `THB_COVER(reread_found, cpl_take && !cpl_first && cpl_i.status == FlashOk)
  `THB_COVER(zero_tail_line, zero_take_i && zero_tail_o)
  `THB_COVER(image_pb_erased, erase_issue)

endmodule
