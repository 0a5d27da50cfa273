// Program issue of one stream
//
// A picker chooses the next PU to program, a retry of a failed program first,
// and a sequencer then reads that PU's LUs one per cycle from the closed
// batch and the payload RAM into the OOB record. The record leaves through a
// command register with the PUA of the stream's open PB. The local tag of a
// program is {bank, PU index modulo 16}, so PU n + 16 of a batch waits until
// PU n has completed, and every tag's PB and LU count are kept for its
// completion. A stream built with Drop (scrub) programs no PU twice: a failed
// one is dropped, and so is a PU that finds no PB, with the rest of its batch.
module thb_packer_issue
  import thb_pkg::*;
  import thb_packer_pkg::*;
#(
    parameter int unsigned Banks    = 1,
    parameter int unsigned BankBase = 0,
    parameter thb_stream_e Stream   = StreamHost,
    parameter int unsigned PayloadW = TagW,
    parameter bit          Drop     = 1'b0,

    localparam int unsigned RegionW = $clog2(Banks + 1),
    localparam int unsigned PayAddrW = $clog2((Banks + 1) * BatchLus),
    localparam int unsigned Tags = Banks * Window
) (
    input logic clk_i,
    input logic clk_free_i,
    input logic rst_ni,
    input logic test_en_i,

    // Closed batches
    input logic                                close_i,
    input logic              [      BankW-1:0] close_bank_i,
    input logic              [      Banks-1:0] bank_busy_i,
    input logic              [      Banks-1:0] assign_done_i,
    input logic              [BatchCountW-1:0] assigned_i   [Banks],
    input logic              [    RegionW-1:0] region_i     [Banks],
    input thb_packer_key_t                     keys_i       [Banks][BatchLus],
    input thb_packer_place_t                   place_i      [Banks][BatchLus],
    input thb_packer_pu_t                      pus_i        [Banks][BatchLus],

    // Payload RAM read port
    output logic                re_o,
    output logic [PayAddrW-1:0] raddr_o,
    input  logic [PayloadW-1:0] rdata_i,

    // Open PB
    input  logic               pb_ok_i,
    input  logic               pb_none_i,
    input  logic [   PuaW-1:0] pb_pua_i,
    input  logic [SerialW-1:0] pb_serial_i,
    output logic               pb_take_o,

    // PUA of a programmed PU, kept in the PU table
    output logic                 pua_we_o,
    output logic [    BankW-1:0] pua_bank_o,
    output logic [BatchIdxW-1:0] pua_pu_o,

    // Program out; while stop_i is high the port takes nothing
    output logic             cmd_valid_o,
    input  logic             cmd_ready_i,
    output thb_packer_prog_t cmd_o,
    input  logic             stop_i,

    // Completion in; the stream takes it when it can send the block op
    input  logic                            cpl_valid_i,
    input  thb_packer_cpl_t                 cpl_i,
    input  logic                            cpl_take_i,
    output logic            [     PbnW-1:0] cpl_pbn_o,
    output logic            [OobCountW-1:0] cpl_count_o,
    output logic            [    BankW-1:0] cpl_bank_o,
    output logic            [BatchIdxW-1:0] cpl_pu_o,

    // PU dropped without a program for want of a PB
    output logic                 drop_o,
    output logic [    BankW-1:0] drop_bank_o,
    output logic [BatchIdxW-1:0] drop_pu_o,

    // Programs in flight and their PBs
    output logic [Tags-1:0] flight_o,
    output logic [PbnW-1:0] flight_pbn_o[Tags],

    // Work this cycle, for the clock enable
    output logic busy_o
);

  `include "thb_assert.svh"

  localparam int unsigned TagIdxW = $clog2(Tags);
  localparam logic [FlashLocalW-1:0] BankTag = FlashLocalW'(BankBase << WindowW);

  // Tag state
  logic              [       Tags-1:0]           tag_busy_q;
  logic              [       Tags-1:0]           tag_retry_q;
  logic              [       Tags-1:0]           tag_flight_q;
  logic              [       PbnW-1:0]           tag_pbn_q         [ Tags];
  logic              [  OobCountW-1:0]           tag_count_q       [ Tags];
  logic              [    PuHighW-1:0]           tag_pu_high_q     [ Tags];

  // Picker and sequencer
  logic              [BatchCountW-1:0]           issued_q          [Banks];
  logic              [      BankW-1:0]           issue_bank_q;
  logic                                          issue_bank_done;
  logic                                          issue_bank_busy;
  logic                                          issue_bank_packed;
  logic              [BatchCountW-1:0]           issue_issued;
  logic              [BatchCountW-1:0]           issue_assigned;
  logic                                          retry_any;
  logic              [    TagIdxW-1:0]           retry_idx;
  logic              [    TagIdxW-1:0]           new_idx;
  logic                                          new_ok;
  logic                                          pick;
  logic                                          pick_retry;
  logic              [      BankW-1:0]           pick_bank;
  logic              [  BatchIdxW-1:0]           pick_pu;
  thb_packer_pu_t                                pick_entry;

  logic                                          seq_valid_q;
  logic              [      BankW-1:0]           seq_bank_q;
  logic              [  BatchIdxW-1:0]           seq_pu_q;
  logic                                          seq_retry_q;
  logic              [  BatchIdxW-1:0]           seq_pos_q;
  logic              [      SlotW-1:0]           seq_slot_q;
  logic              [  OobCountW-1:0]           seq_left_q;
  logic                                          seq_end;

  // Slot stage
  logic                                          slot_valid_q;
  logic              [      BankW-1:0]           slot_bank_q;
  logic              [  BatchIdxW-1:0]           slot_pu_q;
  logic                                          slot_retry_q;
  logic              [      SlotW-1:0]           slot_index_q;
  logic                                          slot_last_q;
  logic              [       LpnW-1:0]           slot_lpn_q;
  logic              [ OobOffsetW-1:0]           slot_offset_q;
  logic              [  CompSizeW-1:0]           slot_size_q;
  logic                                          advance;
  logic                                          load;
  thb_oob_slot_t                                 slot_entry;
  logic              [       TagW-1:0]           slot_host_tag;

  // The directory entry of a scrub LU is not part of the OOB record
  /* verilator lint_off UNUSEDSIGNAL */
  thb_packer_reloc_t                             reloc;
  /* verilator lint_on UNUSEDSIGNAL */

  // OOB record being built
  thb_oob_slot_t     [MaxLusPerPu-1:0]           acc_slots_q;
  thb_oob_slot_t     [MaxLusPerPu-1:0]           acc_slots_d;
  logic              [MaxLusPerPu-1:0][TagW-1:0] acc_tags_q;
  logic              [MaxLusPerPu-1:0][TagW-1:0] acc_tags_d;

  logic                                          cmd_valid_q;
  thb_packer_prog_t                              cmd_q;
  logic                                          cmd_free;
  logic                                          cmd_clk;
  logic                                          pb_wait;
  logic                                          cmd_wait;
  logic                                          drop_now;
  logic                                          drop_rest_q;

  logic              [    TagIdxW-1:0]           cpl_idx;
  logic              [    TagIdxW-1:0]           load_idx;

  // Bank of an array index; with one bank every index is 0
  function automatic logic [BankW-1:0] bank_at(logic [BankW-1:0] bank);
    return (Banks > 1) ? bank : '0;
  endfunction

  function automatic logic [BankW-1:0] next_bank(logic [BankW-1:0] bank);
    return (32'(bank) == Banks - 1) ? '0 : bank + 1'b1;
  endfunction

  function automatic logic [TagIdxW-1:0] tag_index(logic [BankW-1:0] bank,
                                                   logic [BatchIdxW-1:0] pu);
    return TagIdxW'(32'(bank) * Window + (32'(pu) % Window));
  endfunction

  assign issue_bank_done = issue_bank_busy && issue_bank_packed && (issue_issued == issue_assigned);

  // State of the batch being issued
  assign issue_bank_busy = bank_busy_i[bank_at(issue_bank_q)];
  assign issue_bank_packed = assign_done_i[bank_at(issue_bank_q)];
  assign issue_issued = issued_q[bank_at(issue_bank_q)];
  assign issue_assigned = assigned_i[bank_at(issue_bank_q)];

  // Retry pick: lowest waiting tag
  always_comb begin
    retry_any = 1'b0;
    retry_idx = '0;
    for (int t = Tags - 1; t >= 0; t--) begin
      if (tag_retry_q[t]) begin
        retry_any = 1'b1;
        retry_idx = TagIdxW'(t);
      end
    end
  end

  // New pick: next PU of the oldest batch still issuing
  assign new_idx = tag_index(issue_bank_q, BatchIdxW'(issued_q[bank_at(issue_bank_q)]));
  assign new_ok = issue_bank_busy && (issue_issued < issue_assigned) && !tag_busy_q[new_idx];

  assign seq_end = seq_valid_q && (seq_left_q == OobCountW'(1));
  assign pick = (retry_any || new_ok) && (!seq_valid_q || (seq_end && advance));
  assign pick_retry = retry_any;

  always_comb begin
    if (retry_any) begin
      pick_bank = (Banks > 1) ? BankW'(retry_idx >> WindowW) : '0;
      pick_pu   = {tag_pu_high_q[retry_idx], retry_idx[WindowW-1:0]};
    end else begin
      pick_bank = issue_bank_q;
      pick_pu   = BatchIdxW'(issued_q[bank_at(issue_bank_q)]);
    end
  end

  assign pick_entry = pus_i[bank_at(pick_bank)][pick_pu];

  // Picker and sequencer run on the free clock, so that a PU freed by a
  // completion is picked without an engine cycle. The sequencer only moves
  // in engine cycles, because a valid sequencer keeps the enable high.
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_q <= 1'b0;
      seq_bank_q  <= '0;
      seq_pu_q    <= '0;
      seq_retry_q <= 1'b0;
      seq_pos_q   <= '0;
      seq_slot_q  <= '0;
      seq_left_q  <= '0;
    end else if (pick) begin
      seq_valid_q <= 1'b1;
      seq_bank_q  <= pick_bank;
      seq_pu_q    <= pick_pu;
      seq_retry_q <= pick_retry;
      seq_pos_q   <= pick_entry.first;
      seq_slot_q  <= '0;
      seq_left_q  <= pick_entry.count;
    end else if (seq_valid_q && advance) begin
      seq_valid_q <= !seq_end;
      seq_pos_q   <= seq_pos_q + 1'b1;
      seq_slot_q  <= seq_slot_q + 1'b1;
      seq_left_q  <= seq_left_q - 1'b1;
    end
  end

  // Issue pointer and per-batch pick count
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_bank_q <= '0;
      for (int b = 0; b < Banks; b++) begin
        issued_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (close_i && (32'(close_bank_i) == b)) begin
          issued_q[b] <= '0;
        end else if (pick && !pick_retry && (32'(issue_bank_q) == b)) begin
          issued_q[b] <= issued_q[b] + 1'b1;
        end
      end
      if (issue_bank_done && !(close_i && close_bank_i == issue_bank_q)) begin
        issue_bank_q <= next_bank(issue_bank_q);
      end
    end
  end

  // Slot read: key, place and payload. A dropped PU leaves the slot stage
  // without a load.
  assign advance = !(slot_valid_q && slot_last_q && !(cmd_free && pb_ok_i)) || drop_now;
  assign re_o    = seq_valid_q && advance;

  always_comb begin
    logic [RegionW+BatchIdxW-1:0] wide;
    wide    = {region_i[bank_at(seq_bank_q)], keys_i[bank_at(seq_bank_q)][seq_pos_q].idx};
    raddr_o = PayAddrW'(wide);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else if (advance) begin
      slot_valid_q <= seq_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && seq_valid_q) begin
      slot_bank_q   <= seq_bank_q;
      slot_pu_q     <= seq_pu_q;
      slot_retry_q  <= seq_retry_q;
      slot_index_q  <= seq_slot_q;
      slot_last_q   <= seq_end;
      slot_lpn_q    <= keys_i[bank_at(seq_bank_q)][seq_pos_q].lpn;
      slot_size_q   <= keys_i[bank_at(seq_bank_q)][seq_pos_q].size;
      slot_offset_q <= place_i[bank_at(seq_bank_q)][seq_pos_q].offset;
    end
  end

  // OOB slot from the payload
  assign reloc = thb_packer_reloc_t'(RelocPayloadW'(rdata_i));

  always_comb begin
    slot_entry        = '0;
    slot_entry.lpn    = slot_lpn_q;
    slot_entry.offset = slot_offset_q;
    slot_host_tag     = '0;
    if (Stream == StreamHost) begin
      slot_entry.src_pua  = PuaNull;
      slot_entry.src_slot = '0;
      slot_host_tag       = TagW'(rdata_i);
    end else begin
      slot_entry.src_pua  = reloc.src_pua;
      slot_entry.src_slot = reloc.src_slot;
    end
  end

  always_comb begin
    acc_slots_d = acc_slots_q;
    acc_tags_d  = acc_tags_q;
    if (slot_index_q == '0) begin
      acc_slots_d = '0;
      acc_tags_d  = '0;
    end
    acc_slots_d[slot_index_q] = slot_entry;
    acc_tags_d[slot_index_q]  = slot_host_tag;
  end

  always_ff @(posedge clk_i) begin
    if (slot_valid_q && advance) begin
      acc_slots_q <= acc_slots_d;
      acc_tags_q  <= acc_tags_d;
    end
  end

  // Command register
  assign cmd_free = !cmd_valid_q || cmd_ready_i;
  assign load     = slot_valid_q && slot_last_q && cmd_free && pb_ok_i && !drop_now;
  assign load_idx = tag_index(slot_bank_q, slot_pu_q);

  // The command register runs on the free clock, so that a program waiting for
  // the port costs no engine cycle. A load only happens in an engine cycle,
  // since a slot in the slot stage keeps the enable high.
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_free) begin
      cmd_valid_q <= load;
    end
  end

  // The command itself has a clock gate of its own, opened by a load
  thb_clock_gate u_cmd_gate (
      .clk_i    (clk_free_i),
      .en_i     (load),
      .test_en_i(test_en_i),
      .clk_o    (cmd_clk)
  );

  always_ff @(posedge cmd_clk) begin
    if (load) begin
      cmd_q                 <= '0;
      cmd_q.oob.slots       <= acc_slots_d;
      cmd_q.oob.end_offset  <= OobEndW'(slot_offset_q) + OobEndW'(slot_size_q);
      cmd_q.oob.count       <= OobCountW'(slot_index_q) + 1'b1;
      cmd_q.oob.open_serial <= pb_serial_i;
      cmd_q.oob.stream      <= Stream;
      cmd_q.host_tag        <= acc_tags_d;
      cmd_q.pua             <= pb_pua_i;
      cmd_q.tag             <= BankTag | FlashLocalW'(load_idx);
      cmd_q.pu              <= slot_pu_q;
      cmd_q.retry           <= slot_retry_q;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;
  assign pb_take_o = load;
  assign pua_we_o = load;
  assign pua_bank_o = slot_bank_q;
  assign pua_pu_o = slot_pu_q;

  // Completion lookup
  assign cpl_idx = TagIdxW'(cpl_i.tag - BankTag);
  assign cpl_pbn_o = tag_pbn_q[cpl_idx];
  assign cpl_count_o = tag_count_q[cpl_idx];
  assign cpl_bank_o = (Banks > 1) ? BankW'(cpl_idx >> WindowW) : '0;
  assign cpl_pu_o = {tag_pu_high_q[cpl_idx], cpl_idx[WindowW-1:0]};

  // Drops for want of a PB wait out the checkpoint's stop, so that the
  // snapshot does not move. Once a batch has dropped a PU this way, its later
  // PUs are dropped too, so a batch with a program out has programmed its first
  // PU.
  assign drop_now = Drop && slot_valid_q && slot_last_q && !stop_i &&
      (drop_rest_q || (!pb_ok_i && pb_none_i));
  assign drop_o = drop_now;
  assign drop_bank_o = slot_bank_q;
  assign drop_pu_o = slot_pu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_rest_q <= 1'b0;
    end else if (close_i) begin
      drop_rest_q <= 1'b0;
    end else if (drop_now) begin
      drop_rest_q <= 1'b1;
    end
  end

  // Tag state, on the free clock since completions change it
  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q   <= '0;
      tag_retry_q  <= '0;
      tag_flight_q <= '0;
    end else begin
      if (pick && pick_retry) begin
        tag_retry_q[retry_idx] <= 1'b0;
      end
      if (pick && !pick_retry) begin
        tag_busy_q[new_idx] <= 1'b1;
      end
      if (load) begin
        tag_flight_q[load_idx] <= 1'b1;
      end
      if (drop_now) begin
        tag_busy_q[load_idx] <= 1'b0;
      end
      if (cpl_take_i) begin
        tag_flight_q[cpl_idx] <= 1'b0;
        if (cpl_i.status == FlashOk || Drop) begin
          tag_busy_q[cpl_idx] <= 1'b0;
        end else begin
          tag_retry_q[cpl_idx] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_free_i) begin
    if (pick && !pick_retry) begin
      tag_pu_high_q[new_idx] <= PuHighW'(issued_q[bank_at(issue_bank_q)] >> WindowW);
    end
    if (load) begin
      tag_pbn_q[load_idx]   <= pb_pua_i[PuaW-1-:PbnW];
      tag_count_q[load_idx] <= OobCountW'(slot_index_q) + 1'b1;
    end
  end

  assign flight_o = tag_flight_q;
  assign flight_pbn_o = tag_pbn_q;

  // Work this cycle, written without the command ready so that no input
  // reaches the clock enable through it. A wait on the open PB is no work, and
  // neither is a full command register while the port is stopped, since the
  // port then cannot take it.
  assign pb_wait = slot_valid_q && slot_last_q && !pb_ok_i && !drop_now;
  assign cmd_wait = slot_valid_q && slot_last_q && cmd_valid_q && stop_i;
  assign busy_o = (seq_valid_q || slot_valid_q) && !pb_wait && !cmd_wait;


  // Assertions
  `THB_ASSERT_PAST_CLK(cmd_handshake, cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(cmd_o),
                       clk_free_i, rst_ni)
  `THB_ASSERT_CLK(load_in_engine_cycle, load |-> busy_o, clk_free_i, rst_ni)
  `THB_ASSERT_CLK(move_in_engine_cycle, seq_valid_q && advance |-> busy_o, clk_free_i, rst_ni)
  `THB_ASSERT_CLK(cpl_outstanding, cpl_take_i |-> tag_flight_q[cpl_idx] && tag_busy_q[cpl_idx],
                  clk_free_i, rst_ni)
  `THB_ASSERT_CLK(cpl_own_tag, cpl_valid_i |-> (32'(cpl_i.tag >> WindowW) - BankBase) < Banks,
                  clk_free_i, rst_ni)
  `THB_ASSERT(load_tag_free,
              load |-> tag_busy_q[load_idx] && !tag_flight_q[load_idx] && !tag_retry_q[load_idx])
  `THB_ASSERT_CLK(flight_is_busy, (tag_flight_q & ~tag_busy_q) == '0, clk_free_i, rst_ni)
  `THB_ASSERT_CLK(retry_is_busy, (tag_retry_q & ~tag_busy_q) == '0, clk_free_i, rst_ni)
  `THB_ASSERT_CLK(retry_not_flight, (tag_retry_q & tag_flight_q) == '0, clk_free_i, rst_ni)
  `THB_ASSERT(pu_fill, load |-> (32'(slot_offset_q) + 32'(slot_size_q)) <= PuBytes)
  `THB_ASSERT(pu_count, seq_valid_q |-> seq_left_q != '0 && 32'(seq_left_q) <= MaxLusPerPu)
  `THB_ASSERT(pua_in_pb, load |-> pb_pua_i != PuaNull)
  `THB_ASSERT_CLK(stopped_port, stop_i |-> !cmd_ready_i, clk_free_i, rst_ni)
  `THB_ASSERT_CLK(no_retry_when_dropping, Drop |-> tag_retry_q == '0, clk_free_i, rst_ni)
  `THB_ASSERT(drop_in_engine_cycle, drop_now |-> busy_o)

endmodule
