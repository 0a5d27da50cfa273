// Scrub OOB reads and the in-order walk of the window
//
// Lookup answers land in a 64-entry window indexed by position. A resolver walks
// the window in position order and starts a FlashReadOob for every mapped LU
// whose PU differs from the previous mapped LU's, so LUs sharing a PU share one
// read. The hand-off side walks the window behind it, reads each LU's record row
// and checks that the OOB slot still names the LU.
module thb_scrub_reads
  import thb_pkg::*;
  import thb_scrub_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    input logic            start_i,
    input logic [LbnW-1:0] lbn_i,

    input logic            fence_i,
    input logic [PbnW-1:0] fence_pbn_i,

    // Lookup answers
    input logic             win_we_i,
    input logic [ WinW-1:0] win_idx_i,
    input logic             win_mapped_i,
    input logic [ PuaW-1:0] win_pua_i,
    input logic [SlotW-1:0] win_slot_i,

    output logic [PosCountW-1:0] head_o,

    // Flash command unit, client FlashClientScrub
    output logic           flash_cmd_valid_o,
    input  logic           flash_cmd_ready_i,
    output thb_flash_cmd_t flash_cmd_o,
    input  logic           flash_cpl_valid_i,
    output logic           flash_cpl_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  thb_flash_cpl_t flash_cpl_i,
    // verilator lint_on UNUSEDSIGNAL

    // Checked LUs in position order
    output logic          item_valid_o,
    input  logic          item_ready_i,
    output logic          item_lu_o,
    output logic          item_dropped_o,
    output thb_reloc_lu_t item_o,
    output logic          drained_o,

    output logic uncorrectable_o,
    output logic quiet_o,
    output logic work_o
);

  `include "thb_assert.svh"

  // Window
  logic [WinDepth-1:0] done_q;
  logic [WinDepth-1:0] mapped_q;
  logic [WinDepth-1:0] drop_q;
  logic [PuaW-1:0] pua_q[WinDepth];
  logic [SlotW-1:0] slot_q[WinDepth];
  logic [ReadTagW-1:0] tag_q[WinDepth];
  logic [WinDepth-1:0] fenced;

  // Resolver
  logic [PosCountW-1:0] res_q;
  logic [WinW-1:0] res_idx;
  logic [PosCountW-1:0] res_ahead;
  logic res_ready;
  logic res_dropped;
  logic res_shares;
  logic res_needs_read;
  logic res_advance;
  logic last_valid_q;
  logic [PuaW-1:0] last_pua_q;
  logic [ReadTagW-1:0] last_tag_q;
  logic [ReadTagW-1:0] tag_next_q;
  logic read_issue;

  // Command register and tags
  logic cmd_valid_q;
  logic [PuaW-1:0] cmd_pua_q;
  logic [ReadTagW-1:0] cmd_tag_q;
  logic [NumReadTags-1:0] inflight_q;
  logic [NumReadTags-1:0] loaded_q;
  logic [NumReadTags-1:0] ok_q;

  // Completion intake
  logic cpl_take;
  logic cpl_valid_q;
  logic [ReadTagW-1:0] cpl_tag_q;
  thb_flash_status_e cpl_status_q;
  logic [OobCountW-1:0] cpl_count_q;
  logic [MaxLusPerPu-1:0][LpnW-1:0] cpl_lpn_q;
  logic [MaxLusPerPu-1:0][OobOffsetW-1:0] cpl_offset_q;
  logic [OobEndW-1:0] cpl_end_q;
  thb_scrub_record_t record;

  // Hand-off walk
  logic [PosCountW-1:0] head_q;
  logic [WinW-1:0] head_idx;
  logic head_ready;
  logic head_dropped;
  logic head_record;
  logic head_advance;
  logic item_valid_q;
  thb_scrub_item_t item_q;
  logic item_fenced;
  thb_scrub_record_t rd_record;
  thb_scrub_slot_t rd_slot;

  function automatic logic in_fence(input logic [PbnW-1:0] src_pbn, input logic fence,
                                    input logic [PbnW-1:0] pbn);
    return fence && (src_pbn == pbn);
  endfunction

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int idx = 0; idx < WinDepth; idx++) begin
      fenced[idx] = in_fence(pua_q[idx][PuaW-1:UnitW], fence_i, fence_pbn_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= '0;
      mapped_q <= '0;
      drop_q   <= '0;
    end else begin
      // Every held LU of the fenced PB is marked, so it stays dropped after the fence
      drop_q <= drop_q | (fenced & done_q & mapped_q);
      if (head_advance) begin
        done_q[head_idx] <= 1'b0;
        drop_q[head_idx] <= 1'b0;
      end
      if (win_we_i) begin
        done_q[win_idx_i] <= 1'b1;
        mapped_q[win_idx_i] <= win_mapped_i;
        drop_q[win_idx_i] <= win_mapped_i && in_fence(
            win_pua_i[PuaW-1:UnitW], fence_i, fence_pbn_i
        );
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_we_i) begin
      pua_q[win_idx_i]  <= win_pua_i;
      slot_q[win_idx_i] <= win_slot_i;
    end
    if (res_advance) begin
      tag_q[res_idx] <= res_needs_read ? tag_next_q : last_tag_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Resolver
  // ---------------------------------------------------------------------------
  assign res_idx = res_q[WinW-1:0];

  // With the window full, the resolver's entry is still the head's, whose done
  // bit belongs to a position 64 lower
  assign res_ahead = res_q - head_q;
  assign res_ready = ready_i && !res_q[PosW] && (res_ahead < PosCountW'(WinDepth)) && done_q[res_idx];
  assign res_dropped = drop_q[res_idx] || fenced[res_idx];
  assign res_shares = last_valid_q && (pua_q[res_idx] == last_pua_q);
  assign res_needs_read = mapped_q[res_idx] && !res_dropped && !res_shares;

  // A tag comes round again only after 64 further reads, by which time the
  // hand-off has passed every LU of its last read. The in-flight check stands
  // guard for LUs the fence dropped before their read came back.
  assign read_issue = res_ready && res_needs_read && !fence_i && !inflight_q[tag_next_q] &&
      (!cmd_valid_q || flash_cmd_ready_i);
  assign res_advance = res_ready && (!res_needs_read || read_issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q        <= PosCountW'(LusPerLb);
      last_valid_q <= 1'b0;
      last_pua_q   <= '0;
      last_tag_q   <= '0;
      tag_next_q   <= '0;
    end else if (start_i) begin
      res_q        <= '0;
      last_valid_q <= 1'b0;
    end else begin
      if (res_advance) begin
        res_q <= res_q + 1'b1;
      end
      if (read_issue) begin
        last_valid_q <= 1'b1;
        last_pua_q   <= pua_q[res_idx];
        last_tag_q   <= tag_next_q;
        tag_next_q   <= tag_next_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_pua_q   <= '0;
      cmd_tag_q   <= '0;
    end else if (read_issue) begin
      cmd_valid_q <= 1'b1;
      cmd_pua_q   <= pua_q[res_idx];
      cmd_tag_q   <= tag_next_q;
    end else if (flash_cmd_ready_i) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_comb begin
    flash_cmd_o     = '0;
    flash_cmd_o.pua = cmd_pua_q;
    flash_cmd_o.op  = FlashReadOob;
    flash_cmd_o.id  = {FlashClientScrub, cmd_tag_q};
  end

  assign flash_cmd_valid_o = cmd_valid_q;

  // ---------------------------------------------------------------------------
  // Completion intake
  // ---------------------------------------------------------------------------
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

  always_comb begin
    logic [OobEndW-1:0] next_start;
    for (int slot = 0; slot < MaxLusPerPu; slot++) begin
      if (slot + 1 < MaxLusPerPu && OobCountW'(slot + 1) < cpl_count_q) begin
        next_start = OobEndW'(cpl_offset_q[(slot+1)%MaxLusPerPu]);
      end else begin
        next_start = cpl_end_q;
      end
      record[slot].in_lb = (OobCountW'(slot) < cpl_count_q) &&
          (cpl_lpn_q[slot][LpnW-1:PosW] == lbn_i);
      record[slot].pos = cpl_lpn_q[slot][PosW-1:0];
      record[slot].size = CompSizeW'(next_start - OobEndW'(cpl_offset_q[slot]));
    end
  end

  thb_ram_1r1w #(
      .Depth(NumReadTags),
      .Width($bits(thb_scrub_record_t))
  ) u_records (
      .clk_i,
      .re_i   (head_advance && head_record),
      .raddr_i(tag_q[head_idx]),
      .rdata_o(rd_record),
      .we_i   (cpl_valid_q),
      .waddr_i(cpl_tag_q),
      .wdata_i(record)
  );

  assign uncorrectable_o = cpl_valid_q && (cpl_status_q == FlashUncorrectable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      loaded_q   <= '0;
      ok_q       <= '0;
    end else begin
      if (cpl_valid_q) begin
        inflight_q[cpl_tag_q] <= 1'b0;
        loaded_q[cpl_tag_q]   <= 1'b1;
        ok_q[cpl_tag_q]       <= (cpl_status_q == FlashOk);
      end
      if (read_issue) begin
        inflight_q[tag_next_q] <= 1'b1;
        loaded_q[tag_next_q]   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-off walk
  // ---------------------------------------------------------------------------
  assign head_idx = head_q[WinW-1:0];
  assign head_ready = ready_i && (head_q < res_q);
  // A fence that starts in this cycle is not looked at here, because the path
  // through the 64 PBN compares and the head mux misses the clock. The LU is
  // then caught in item_q by item_fenced, since a fence lasts several cycles.
  assign head_dropped = mapped_q[head_idx] && drop_q[head_idx];
  assign head_record = mapped_q[head_idx] && !head_dropped;
  assign head_advance = head_ready && (!head_record || loaded_q[tag_q[head_idx]]) &&
      (!item_valid_q || item_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= PosCountW'(LusPerLb);
      item_valid_q <= 1'b0;
      item_q       <= '0;
    end else begin
      if (start_i) begin
        head_q <= '0;
      end else if (head_advance) begin
        head_q <= head_q + 1'b1;
      end
      if (head_advance) begin
        item_valid_q   <= head_record || head_dropped;
        item_q.record  <= head_record;
        item_q.dropped <= head_dropped;
        item_q.pos     <= head_q[PosW-1:0];
        item_q.pua     <= pua_q[head_idx];
        item_q.slot    <= slot_q[head_idx];
        item_q.read_ok <= ok_q[tag_q[head_idx]];
      end else begin
        if (item_ready_i) begin
          item_valid_q <= 1'b0;
        end
        if (item_fenced) begin
          item_q.dropped <= 1'b1;
          item_q.record  <= 1'b0;
        end
      end
    end
  end

  assign head_o = head_q;

  // The record row stays on the RAM output until the next read, which waits
  // for this item to leave
  assign item_fenced = item_valid_q && item_q.record && in_fence(
      item_q.pua[PuaW-1:UnitW], fence_i, fence_pbn_i
  );
  assign rd_slot = rd_record[item_q.slot];

  always_comb begin
    item_o          = '0;
    item_o.lpn      = {lbn_i, item_q.pos};
    item_o.size     = rd_slot.size;
    item_o.src_pua  = item_q.pua;
    item_o.src_slot = item_q.slot;
  end

  assign item_valid_o = item_valid_q;
  assign item_dropped_o = item_q.dropped || item_fenced;
  assign item_lu_o = item_q.record && !item_fenced && item_q.read_ok && rd_slot.in_lb &&
      (rd_slot.pos == item_q.pos);
  assign drained_o = head_q[PosW] && !item_valid_q;

  assign quiet_o = (inflight_q == '0) && !cpl_valid_q;

  assign work_o = res_advance || (cmd_valid_q && flash_cmd_ready_i) || flash_cpl_valid_i ||
      cpl_valid_q || head_advance || (item_valid_q && item_ready_i) || item_fenced;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Tags outstanding at the flash command unit, kept apart from inflight_q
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
  `THB_ASSERT(cpl_client, cpl_take |-> flash_cpl_i.id[FlashCmdIdW-1:ReadTagW] == FlashClientScrub)
`endif

  `THB_ASSERT_KNOWN(flash_cmd_ready_known, flash_cmd_ready_i)
  `THB_ASSERT_KNOWN(flash_cpl_valid_known, flash_cpl_valid_i)
  `THB_ASSERT_KNOWN(item_ready_known, item_ready_i)
  `THB_ASSERT_HANDSHAKE(flash_cmd_stable, flash_cmd_valid_o, flash_cmd_ready_i, flash_cmd_o)
  `THB_ASSERT(window_write_free, win_we_i |-> !done_q[win_idx_i])
  `THB_ASSERT(pointers_ordered, head_q <= res_q)
  `THB_ASSERT(record_loaded, head_advance && head_record |-> !inflight_q[tag_q[head_idx]])
  `THB_ASSERT(start_when_empty, start_i |-> done_q == '0 && !item_valid_q && quiet_o)
  `THB_ASSERT(read_only_unfenced, read_issue |-> !fence_i)

endmodule
