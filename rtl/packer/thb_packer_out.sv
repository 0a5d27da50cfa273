// Group output of one stream
//
// Once every PU of the oldest closed batch has been programmed, its LUs are
// read out in LPN order, one per cycle, with the PUA of their PU and their slot.
// The last LU of each LB carries last. The pipeline reads the key and placement,
// then the payload RAM and the PU table, into the output register. While
// stop_i is high no new LB group is read, and a group already begun finishes.
// A group's first beat that the shared port may not start yet is parked in the
// output register with the clock off. With Drop (scrub), LUs of dropped PUs are
// read past without a beat, and the LU before a dropped tail carries last.
module thb_packer_out
  import thb_pkg::*;
  import thb_packer_pkg::*;
#(
    parameter int unsigned Banks    = 1,
    parameter thb_stream_e Stream   = StreamHost,
    parameter int unsigned PayloadW = TagW,
    parameter bit          Drop     = 1'b0,

    localparam int unsigned RegionW  = $clog2(Banks + 1),
    localparam int unsigned PayAddrW = $clog2((Banks + 1) * BatchLus),
    localparam int unsigned PuAddrW  = $clog2(Banks * BatchLus)
) (
    input logic clk_i,
    input logic rst_ni,

    // Oldest batch and whether all its programs completed
    input  logic              [      BankW-1:0] bank_i,
    input  logic                                ready_i,
    input  logic              [BatchCountW-1:0] count_i,
    input  logic              [    RegionW-1:0] region_i,
    input  thb_packer_key_t                     keys_i   [Banks][BatchLus],
    input  thb_packer_place_t                   place_i  [Banks][BatchLus],
    input  logic              [   BatchLus-1:0] dropped_i[Banks],
    output logic                                done_o,

    // Payload RAM read port
    output logic                re_o,
    output logic [PayAddrW-1:0] raddr_o,
    input  logic [PayloadW-1:0] rdata_i,

    // PU table read port, with the same timing
    output logic [PuAddrW-1:0] pua_raddr_o,
    input  logic [   PuaW-1:0] pua_rdata_i,

    output logic        upd_valid_o,
    input  logic        upd_ready_i,
    output thb_upd_lu_t upd_o,

    // Hold at the next group boundary, and the first LU not yet sent
    input  logic                 stop_i,
    input  logic                 park_i,
    output logic                 beat_o,
    output logic [    BankW-1:0] next_bank_o,
    output logic [BatchIdxW-1:0] next_pu_o,
    output logic [    SlotW-1:0] next_slot_o,
    output logic [    Banks-1:0] pipe_banks_o,
    // A dropped LU waits to be read past
    output logic                 skip_o,

    output logic busy_o
);

  `include "thb_assert.svh"

  logic              [BatchCountW-1:0] pos_q;
  logic              [       LbnW-1:0] next_lbn;
  logic                                read;
  logic              [  BatchIdxW-1:0] pos;
  logic              [  BatchIdxW-1:0] next_pos;
  logic                                batch_end;
  logic                                group_end;
  logic                                group_open_q;
  logic                                allowed;

  logic                                mid_valid_q;
  logic              [       LpnW-1:0] mid_lpn_q;
  logic              [      SlotW-1:0] mid_slot_q;
  logic                                mid_last_q;
  logic                                mid_first_q;
  logic              [      BankW-1:0] mid_bank_q;
  logic              [  BatchIdxW-1:0] mid_pu_q;
  logic                                mid_move;

  logic                                out_valid_q;
  thb_upd_lu_t                         out_q;
  logic                                out_free;
  thb_upd_lu_t                         out_d;
  thb_packer_reloc_t                   reloc;
  logic                                out_first_q;
  logic              [      BankW-1:0] out_bank_q;
  logic              [  BatchIdxW-1:0] out_pu_q;
  logic                                parked;
  logic                                pos_dropped;
  logic                                rest_dropped;
  logic                                kept;
  logic              [   BatchLus-1:0] later_pus;

  // Bank of an array index; with one bank every index is 0
  function automatic logic [BankW-1:0] bank_at(logic [BankW-1:0] bank);
    return (Banks > 1) ? bank : '0;
  endfunction

  assign out_free = !out_valid_q || upd_ready_i;
  assign mid_move = mid_valid_q && out_free;

  assign next_lbn = keys_i[bank_at(bank_i)][next_pos].lpn[LpnW-1:PosW];

  // Read stage
  assign pos = BatchIdxW'(pos_q);
  assign next_pos = pos + 1'b1;
  assign batch_end = (pos_q + 1'b1 == count_i);
  // PU indices grow with the position, so the rest of the batch is dropped
  // when this LU ends its PU and every PU after it, up to the batch's last,
  // is dropped
  assign later_pus = ({BatchLus{1'b1}} << (32'(place_i[bank_at(
      bank_i
  )][pos].pu) + 1)) & ~({BatchLus{1'b1}} << (32'(place_i[bank_at(
      bank_i
  )][BatchIdxW'(count_i-1'b1)].pu) + 1));
  assign pos_dropped = Drop && dropped_i[bank_at(bank_i)][place_i[bank_at(bank_i)][pos].pu];
  assign rest_dropped = Drop && ((later_pus & ~dropped_i[bank_at(
      bank_i
  )]) == '0) && (place_i[bank_at(
      bank_i
  )][next_pos].pu != place_i[bank_at(
      bank_i
  )][pos].pu);
  assign kept = !pos_dropped;
  assign group_end = batch_end || (next_lbn != keys_i[bank_at(
      bank_i
  )][pos].lpn[LpnW-1:PosW]) || rest_dropped;
  // A dropped LU sends nothing, so it is read past even at a group boundary
  // while the checkpoint stops the output. The snapshot then never names a PU
  // that was dropped without a program.
  assign allowed = group_open_q || !stop_i || pos_dropped;
  assign read      = ready_i && allowed && (pos_q < count_i) &&
      (pos_dropped || !mid_valid_q || out_free);
  assign skip_o = ready_i && (pos_q < count_i) && pos_dropped;
  assign re_o = read && kept;
  assign done_o = read && batch_end;

  always_comb begin
    logic [RegionW+BatchIdxW-1:0] wide;
    wide    = {region_i, keys_i[bank_at(bank_i)][pos].idx};
    raddr_o = PayAddrW'(wide);
  end

  // The bank is the top address bit, dropped by the cast when there is one bank
  assign pua_raddr_o = PuAddrW'({bank_i, place_i[bank_at(bank_i)][pos].pu});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (done_o) begin
      pos_q <= '0;
    end else if (read) begin
      pos_q <= pos_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_open_q <= 1'b0;
    end else if (read && kept) begin
      group_open_q <= !group_end;
    end
  end

  // First LU not yet sent: the output register, the placement stage, or the
  // read position
  always_comb begin
    beat_o      = out_valid_q || mid_valid_q;
    next_bank_o = bank_i;
    next_pu_o   = place_i[bank_at(bank_i)][pos].pu;
    next_slot_o = place_i[bank_at(bank_i)][pos].slot;
    if (out_valid_q) begin
      next_bank_o = out_bank_q;
      next_pu_o   = out_pu_q;
      next_slot_o = out_q.slot;
    end else if (mid_valid_q) begin
      next_bank_o = mid_bank_q;
      next_pu_o   = mid_pu_q;
      next_slot_o = mid_slot_q;
    end
  end

  // Banks with an LU in the placement stage or the output register
  always_comb begin
    pipe_banks_o = '0;
    if (mid_valid_q) begin
      pipe_banks_o[bank_at(mid_bank_q)] = 1'b1;
    end
    if (out_valid_q) begin
      pipe_banks_o[bank_at(out_bank_q)] = 1'b1;
    end
  end

  // Placement stage; the LB ends where the next LU's LBN differs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_valid_q <= 1'b0;
    end else if (read && kept) begin
      mid_valid_q <= 1'b1;
    end else if (mid_move) begin
      mid_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read && kept) begin
      mid_lpn_q <= keys_i[bank_at(bank_i)][pos].lpn;
      mid_slot_q <= place_i[bank_at(bank_i)][pos].slot;
      mid_last_q <= group_end;
      mid_first_q <= !group_open_q;
      mid_bank_q <= bank_i;
      mid_pu_q <= place_i[bank_at(bank_i)][pos].pu;
    end
  end

  // Output register
  assign reloc = thb_packer_reloc_t'(RelocPayloadW'(rdata_i));

  always_comb begin
    out_d        = '0;
    out_d.stream = Stream;
    out_d.last   = mid_last_q;
    out_d.lpn    = mid_lpn_q;
    out_d.pua    = pua_rdata_i;
    out_d.slot   = mid_slot_q;
    if (Stream == StreamHost) begin
      out_d.tag      = TagW'(rdata_i);
      out_d.src_pua  = PuaNull;
      out_d.src_slot = '0;
    end else begin
      out_d.src_pua  = reloc.src_pua;
      out_d.src_slot = reloc.src_slot;
      if (Stream == StreamScrub) begin
        out_d.scrub_dir = reloc.scrub_dir;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= mid_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mid_move) begin
      out_q       <= out_d;
      out_first_q <= mid_first_q;
      out_bank_q  <= mid_bank_q;
      out_pu_q    <= mid_pu_q;
    end
  end

  assign upd_valid_o = out_valid_q;
  assign upd_o = out_q;

  // A parked first beat cannot move, and nothing behind it can either once the
  // placement stage is full
  assign parked = park_i && out_valid_q && out_first_q;
  assign busy_o      = parked ? (ready_i && allowed && !mid_valid_q) :
                                ((ready_i && allowed) || mid_valid_q || out_valid_q);


  // Assertions
  `THB_ASSERT_HANDSHAKE(upd_handshake, upd_valid_o, upd_ready_i, upd_o)
  `THB_ASSERT(pos_bound, pos_q <= BatchCountW'(BatchLus))
  `THB_ASSERT(ready_in_batch, ready_i |-> pos_q < count_i)
  `THB_ASSERT(group_open_in_batch, group_open_q |-> ready_i)
  `THB_ASSERT(parked_still, parked |-> !upd_ready_i)
  `THB_ASSERT(ordered, read && mid_valid_q && (pos_q != '0) |-> mid_lpn_q <= keys_i[bank_at(bank_i
                       )][pos].lpn)

endmodule
