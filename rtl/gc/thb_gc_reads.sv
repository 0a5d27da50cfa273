// GC OOB reads and the victim's erase
//
// The victim's units are read with FlashReadOob from unit 0 on, up to 64 at
// once, one local tag per read, and the scan ends at unit 1,023 or once the
// records have shown all of the victim's maxpgs LUs. A completed record has
// its LU sizes worked out and is written to the buffer row of its tag, and
// buffered records are read out and offered to the lookup stage one at a time.
// The erase of a resolved victim leaves through the same command register once
// every read has completed.
module thb_gc_reads
  import thb_pkg::*;
  import thb_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    // Scan of one victim
    input logic                  start_i,
    input logic                  stop_i,
    input logic [      PbnW-1:0] pbn_i,
    input logic [PbLuCountW-1:0] maxpgs_i,

    // Erase of the victim
    input  logic erase_req_i,
    output logic erase_taken_o,
    output logic erase_done_o,
    output logic erase_ok_o,

    // Flash command unit, client FlashClientGc
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    input  thb_flash_cpl_t flash_cpl_i,

    // Records to the lookup stage
    output logic       rec_valid_o,
    input  logic       rec_ready_i,
    output thb_gc_pu_t rec_o,

    output logic uncorrectable_o,
    output logic idle_o,
    output logic work_o
);

  `include "thb_assert.svh"

  // Read issue
  logic [UnitCountW-1:0] unit_q;
  logic [NumReadTags-1:0] free_q;
  logic [NumReadTags-1:0] free_d;
  logic free_any;
  logic [ReadTagW-1:0] free_tag;
  logic [UnitW-1:0] tag_unit_q[NumReadTags];
  logic cmd_room;
  logic read_issue;
  logic erase_issue;
  logic erase_busy_q;

  // LUs still to be found
  logic [PbLuCountW-1:0] left_q;
  logic [ReadTagW:0] inflight_q;
  logic [PbLuCountW-1:0] inflight_lus;
  logic cpl_read;
  logic room;
  logic found_all;

  // Command register
  logic cmd_valid_q;
  thb_flash_op_e cmd_op_q;
  logic [PuaW-1:0] cmd_pua_q;
  logic [ReadTagW-1:0] cmd_tag_q;

  // Completion intake
  logic cpl_take;
  logic cpl_valid_q;
  logic [ReadTagW-1:0] cpl_tag_q;
  thb_flash_status_e cpl_status_q;
  logic [OobCountW-1:0] cpl_count_q;
  logic [MaxLusPerPu-1:0][LpnW-1:0] cpl_lpn_q;
  logic [MaxLusPerPu-1:0][OobOffsetW-1:0] cpl_offset_q;
  logic [OobEndW-1:0] cpl_end_q;

  // Record write
  logic cpl_erase;
  logic record_ok;
  logic tag_done;
  logic [OobCountW-1:0] count_clamped;
  thb_gc_record_t record;

  // Record read
  logic [NumReadTags-1:0] loaded_q;
  logic [NumReadTags-1:0] loaded_d;
  logic loaded_any;
  logic [ReadTagW-1:0] loaded_tag;
  logic read_record;
  logic rd_valid_q;
  logic [UnitW-1:0] rd_unit_q;
  thb_gc_record_t rd_record;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  always_comb begin
    free_any = 1'b0;
    free_tag = '0;
    for (int tag = NumReadTags - 1; tag >= 0; tag--) begin
      if (free_q[tag]) begin
        free_any = 1'b1;
        free_tag = ReadTagW'(tag);
      end
    end
  end

  assign cmd_room = !cmd_valid_q || flash_cmd_ready_i;
  assign read_issue = ready_i && !unit_q[UnitW] && !stop_i && !erase_req_i && free_any &&
      cmd_room && room;

  // The erase waits for every read tag, so it takes its fixed tag
  assign erase_issue = ready_i && erase_req_i && !erase_busy_q && (free_q == '1) && cmd_room;
  assign erase_taken_o = erase_issue;

  // A stopped scan is ended for good, so that the next victim, which may be
  // erased without a scan, never reads on from where this one stopped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q <= UnitCountW'(2 ** UnitW);
    end else if (start_i) begin
      unit_q <= '0;
    end else if (stop_i || found_all) begin
      unit_q <= UnitCountW'(2 ** UnitW);
    end else if (read_issue) begin
      unit_q <= unit_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      tag_unit_q[free_tag] <= unit_q[UnitW-1:0];
    end
  end

  // Scan end by maxpgs
  //
  // After recovery a victim can be a PB that was open at the power loss, with
  // erased units behind its last program, and those must not be read. Every
  // programmed unit holds one to eight LUs, so we read a further unit only
  // while the LUs not yet found exceed eight per read in flight.
  assign cpl_read = cpl_valid_q && !erase_busy_q;
  assign inflight_lus = PbLuCountW'(inflight_q) << $clog2(MaxLusPerPu);
  assign room = left_q > inflight_lus;
  assign found_all = !unit_q[UnitW] && (inflight_q == '0) && (left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q     <= '0;
      inflight_q <= '0;
    end else begin
      if (start_i) begin
        left_q <= maxpgs_i;
      end else if (cpl_read && cpl_status_q == FlashOk) begin
        left_q <= (PbLuCountW'(count_clamped) > left_q) ? '0 : left_q - PbLuCountW'(count_clamped);
      end
      inflight_q <= inflight_q + (ReadTagW + 1)'(read_issue) - (ReadTagW + 1)'(cpl_read);
    end
  end

  // ---------------------------------------------------------------------------
  // Command register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_op_q    <= FlashReadOob;
      cmd_pua_q   <= '0;
      cmd_tag_q   <= '0;
    end else if (read_issue) begin
      cmd_valid_q <= 1'b1;
      cmd_op_q    <= FlashReadOob;
      cmd_pua_q   <= {pbn_i, unit_q[UnitW-1:0]};
      cmd_tag_q   <= free_tag;
    end else if (erase_issue) begin
      cmd_valid_q <= 1'b1;
      cmd_op_q    <= FlashErase;
      cmd_pua_q   <= {pbn_i, UnitW'(0)};
      cmd_tag_q   <= EraseTag;
    end else if (flash_cmd_ready_i) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_comb begin
    flash_cmd_o     = '0;
    flash_cmd_o.pua = cmd_pua_q;
    flash_cmd_o.op  = cmd_op_q;
    flash_cmd_o.id  = {FlashClientGc, cmd_tag_q};
  end

  assign flash_cmd_valid_o = cmd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_busy_q <= 1'b0;
    end else if (erase_issue) begin
      erase_busy_q <= 1'b1;
    end else if (erase_done_o) begin
      erase_busy_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion intake
  // ---------------------------------------------------------------------------
  // Every completion has a buffer row or is a status only, so the port is
  // always ready and the flash command unit never waits on GC.
  assign flash_cpl_ready_o = ready_i;
  assign cpl_take = flash_cpl_valid_i && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= cpl_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_take) begin
      cpl_tag_q    <= flash_cpl_i.id[ReadTagW-1:0];
      cpl_status_q <= flash_cpl_i.status;
      cpl_count_q  <= flash_cpl_i.oob.count;
      cpl_end_q    <= flash_cpl_i.oob.end_offset;
      for (int slot = 0; slot < MaxLusPerPu; slot++) begin
        cpl_lpn_q[slot]    <= flash_cpl_i.oob.slots[slot].lpn;
        cpl_offset_q[slot] <= flash_cpl_i.oob.slots[slot].offset;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record write
  // ---------------------------------------------------------------------------
  assign cpl_erase = cpl_valid_q && erase_busy_q;
  assign erase_done_o = cpl_erase;
  assign erase_ok_o = (cpl_status_q == FlashOk);

  assign record_ok = cpl_valid_q && !erase_busy_q && (cpl_status_q == FlashOk) && (cpl_count_q != '0);
  assign tag_done = cpl_valid_q && !record_ok;

  // Erased units hold nothing; any other failed read leaves its LUs in place
  assign uncorrectable_o = cpl_valid_q && !erase_busy_q &&
      !(cpl_status_q inside {FlashOk, FlashErased});

  // A count past eight is taken as eight, so a corrupt record cannot overrun
  assign count_clamped = (cpl_count_q > OobCountW'(MaxLusPerPu)) ?
      OobCountW'(MaxLusPerPu) : cpl_count_q;

  // LU sizes from the start offsets, the last one from the end offset
  always_comb begin
    logic [OobEndW-1:0] next_start;
    record.count = count_clamped;
    for (int slot = 0; slot < MaxLusPerPu; slot++) begin
      if (slot + 1 < MaxLusPerPu && OobCountW'(slot + 1) < count_clamped) begin
        next_start = OobEndW'(cpl_offset_q[(slot+1)%MaxLusPerPu]);
      end else begin
        next_start = cpl_end_q;
      end
      record.lus[slot].lpn  = cpl_lpn_q[slot];
      record.lus[slot].size = CompSizeW'(next_start - OobEndW'(cpl_offset_q[slot]));
    end
  end

  thb_ram_1r1w #(
      .Depth(NumReadTags),
      .Width($bits(thb_gc_record_t))
  ) u_records (
      .clk_i,
      .re_i   (read_record),
      .raddr_i(loaded_tag),
      .rdata_o(rd_record),
      .we_i   (record_ok),
      .waddr_i(cpl_tag_q),
      .wdata_i(record)
  );

  // ---------------------------------------------------------------------------
  // Record read
  // ---------------------------------------------------------------------------
  always_comb begin
    loaded_any = 1'b0;
    loaded_tag = '0;
    for (int tag = NumReadTags - 1; tag >= 0; tag--) begin
      if (loaded_q[tag]) begin
        loaded_any = 1'b1;
        loaded_tag = ReadTagW'(tag);
      end
    end
  end

  // The buffer's read port holds its data until the next read, so the row read
  // waits there until the lookup stage takes it. A new read starts only once
  // it has been taken, which keeps the lookup stage's ready off this path.
  assign read_record = ready_i && loaded_any && !rd_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_unit_q  <= '0;
    end else begin
      if (read_record) begin
        rd_valid_q <= 1'b1;
        rd_unit_q  <= tag_unit_q[loaded_tag];
      end else if (rec_ready_i) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  assign rec_valid_o  = rd_valid_q;
  assign rec_o.record = rd_record;
  assign rec_o.unit   = rd_unit_q;

  // ---------------------------------------------------------------------------
  // Tag state
  // ---------------------------------------------------------------------------
  // A tag is free again once its row has been read or its completion carried
  // no record. The row read and the intake never name the same tag.
  always_comb begin
    free_d   = free_q;
    loaded_d = loaded_q;
    if (read_issue) begin
      free_d[free_tag] = 1'b0;
    end
    if (erase_issue) begin
      free_d[EraseTag] = 1'b0;
    end
    if (tag_done) begin
      free_d[cpl_tag_q] = 1'b1;
    end
    if (record_ok) begin
      loaded_d[cpl_tag_q] = 1'b1;
    end
    if (read_record) begin
      loaded_d[loaded_tag] = 1'b0;
      free_d[loaded_tag]   = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q   <= '1;
      loaded_q <= '0;
    end else begin
      free_q   <= free_d;
      loaded_q <= loaded_d;
    end
  end

  assign idle_o = (unit_q[UnitW] || stop_i) && (free_q == '1) && (loaded_q == '0) &&
      !cpl_valid_q && !rd_valid_q && !cmd_valid_q;

  assign work_o = read_issue || erase_issue || found_all || (cmd_valid_q && flash_cmd_ready_i) ||
      flash_cpl_valid_i || cpl_valid_q || (rd_valid_q && rec_ready_i) || read_record;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Tags outstanding at the flash command unit, kept apart from free_q
  logic [NumReadTags-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      if (cpl_take) begin
        outstanding_q[flash_cpl_i.id[ReadTagW-1:0]] <= 1'b0;
      end
      if (flash_cmd_valid_o && flash_cmd_ready_i) begin
        outstanding_q[cmd_tag_q] <= 1'b1;
      end
    end
  end

  `THB_ASSERT(tag_not_reused, flash_cmd_valid_o && flash_cmd_ready_i |-> !outstanding_q[cmd_tag_q])
  `THB_ASSERT(cpl_tag_outstanding, cpl_take |-> outstanding_q[flash_cpl_i.id[ReadTagW-1:0]])
`endif

  `THB_ASSERT_KNOWN(flash_cmd_ready_known, flash_cmd_ready_i)
  `THB_ASSERT_KNOWN(flash_cpl_valid_known, flash_cpl_valid_i)
  `THB_ASSERT_HANDSHAKE(flash_cmd_stable, flash_cmd_valid_o, flash_cmd_ready_i, flash_cmd_o)
  `THB_ASSERT(loaded_tags_busy, (loaded_q & free_q) == '0)
  `THB_ASSERT_PAST(record_stable, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `THB_ASSERT(one_issue, !(read_issue && erase_issue))
  `THB_ASSERT(start_when_idle, start_i |-> idle_o && !erase_busy_q)
  `THB_ASSERT(erase_after_reads, erase_issue |-> unit_q[UnitW] || stop_i)
  `THB_ASSERT_PAST(stop_ends_scan, stop_i && !start_i |=> unit_q[UnitW])
  `THB_ASSERT(erase_cpl_tag, cpl_erase |-> cpl_tag_q == EraseTag)
  `THB_ASSERT(inflight_in_range, inflight_q <= (ReadTagW + 1)'(NumReadTags))
  `THB_ASSERT(inflight_empty_at_start, start_i |-> inflight_q == '0)

endmodule
