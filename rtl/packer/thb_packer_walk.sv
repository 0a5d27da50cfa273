// Packing walk of one stream
//
// The walk reads the closed batch two LUs per cycle in LPN order and gives
// each its PU, slot and byte offset by the packing rule. Both decisions of a
// pair are formed in one cycle from registers, and they are registered before
// they fan out to the placement and PU tables, which the stream writes.
module thb_packer_walk
  import thb_pkg::*;
  import thb_packer_pkg::*;
#(
    parameter thb_stream_e Stream = StreamHost
) (
    input logic clk_i,
    input logic rst_ni,

    // The bank being packed, and the keys at the two read positions
    input  logic                              busy_i,
    input  logic            [BatchCountW-1:0] count_i,
    output logic            [  BatchIdxW-1:0] pos_o,
    output logic            [  BatchIdxW-1:0] next_o,
    // Only the size and the LB end of a key are read
    // verilator lint_off UNUSEDSIGNAL
    input  thb_packer_key_t                   key_a_i,
    input  thb_packer_key_t                   key_b_i,
    // verilator lint_on UNUSEDSIGNAL

    // Write stage: placements of one or two LUs and the PU table entries
    output logic                                write_valid_o,
    output logic                                write_end_o,
    output logic              [BatchCountW-1:0] write_assigned_o,
    output logic              [  BatchIdxW-1:0] write_pos_o,
    output logic                                write_b_valid_o,
    output thb_packer_place_t                   write_place_o,
    output thb_packer_place_t                   write_place_b_o,
    output logic              [   BatchLus-1:0] write_pu_a_o,
    output logic              [   BatchLus-1:0] write_pu_b_o,
    output logic                                write_new_a_o,
    output logic              [  OobCountW-1:0] write_count_a_o,

    output logic busy_o
);

  `include "thb_assert.svh"

  logic              [BatchCountW-1:0] walk_pos_q;
  logic                                walk_read;
  logic                                pack_valid_q;
  logic              [  BatchIdxW-1:0] pack_pos_q;
  logic              [  CompSizeW-1:0] pack_size_q;
  logic                                pack_lb_last_q;
  logic                                pack_end_q;
  logic              [      FillW-1:0] fill_q;
  logic              [  OobCountW-1:0] fill_count_q;
  logic              [  BatchIdxW-1:0] fill_pu_q;
  logic              [  BatchIdxW-1:0] fill_pu_next_q;
  logic              [BatchCountW-1:0] assigned_now;
  logic              [  BatchIdxW-1:0] fill_pu_next2_q;
  logic              [  CompSizeW-1:0] walk_size;
  logic              [  CompSizeW-1:0] walk_size_b;
  logic                                pack_b_valid_q;
  logic              [  CompSizeW-1:0] pack_b_size_q;
  logic                                pack_b_lb_last_q;
  logic              [        FillW:0] pack_pair_sum_q;
  logic                                pack_first;
  logic              [        FillW:0] fill_sum_b;
  logic                                new_pu_b;
  logic                                join_b;
  logic                                start_b;
  logic              [BatchCountW-1:0] pu_base;
  logic              [BatchCountW-1:0] pu_step          [4];
  logic              [BatchCountW-1:0] pu_step1         [4];
  logic              [BatchCountW-1:0] pu_step2         [4];
  logic              [            1:0] step_a;
  logic              [            1:0] step_b;
  logic              [            1:0] step_open;
  logic              [  BatchIdxW-1:0] pack_pu_b;
  logic              [      FillW-1:0] fill_a;
  logic              [  OobCountW-1:0] count_a;
  logic              [   BatchLus-1:0] pu_write_a;
  logic              [   BatchLus-1:0] pu_write_b;
  logic                                prev_lb_last_q;
  logic                                new_pu;
  logic              [        FillW:0] fill_sum;
  logic              [  BatchIdxW-1:0] pack_pu;

  logic              [  BatchIdxW-1:0] walk_pos;
  logic              [  BatchIdxW-1:0] walk_next;
  logic                                write_valid_q;
  logic                                write_end_q;
  logic              [BatchCountW-1:0] write_assigned_q;
  logic              [  BatchIdxW-1:0] write_pos_q;
  logic                                write_b_valid_q;
  thb_packer_place_t                   write_place_q;
  thb_packer_place_t                   write_place_b_q;
  logic              [   BatchLus-1:0] write_pu_a_q;
  logic              [   BatchLus-1:0] write_pu_b_q;
  logic                                write_new_a_q;
  logic              [  OobCountW-1:0] write_count_a_q;

  // Read stage: two LUs per cycle
  assign walk_read = busy_i && (walk_pos_q < count_i);
  assign walk_pos = BatchIdxW'(walk_pos_q);
  assign walk_next = walk_pos + 1'b1;
  assign walk_size = key_a_i.size;
  assign walk_size_b = key_b_i.size;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pos_q   <= '0;
      pack_valid_q <= 1'b0;
    end else begin
      pack_valid_q <= walk_read;
      if (write_valid_q && write_end_q) begin
        walk_pos_q <= '0;
      end else if (walk_read) begin
        walk_pos_q <= walk_pos_q + BatchCountW'(2);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_read) begin
      pack_pos_q <= walk_pos;
      pack_size_q <= walk_size;
      pack_lb_last_q <= key_a_i.lb_last;
      pack_b_valid_q <= (walk_pos_q + 1'b1 < count_i);
      pack_b_size_q <= walk_size_b;
      pack_pair_sum_q <= (FillW + 1)'(walk_size) + (FillW + 1)'(walk_size_b);
      pack_end_q <= (walk_pos_q + BatchCountW'(2) >= count_i);
      pack_b_lb_last_q <= key_b_i.lb_last;
    end
  end

  // Packing rule: an LU joins the open PU when it fits whole. The second LU of
  // a pair is judged against both outcomes of the first, whose sizes were
  // summed in the read stage. Sums are one bit wider than a fill, since a full
  // PU plus a whole LU reaches 8,192.
  assign pack_first = (pack_pos_q == '0);
  assign fill_sum = {1'b0, fill_q} + (FillW + 1)'(pack_size_q);
  assign fill_sum_b = {1'b0, fill_q} + pack_pair_sum_q;
  assign new_pu     = pack_first || (fill_sum > {1'b0, PuFill}) ||
                      (fill_count_q == OobCountW'(MaxLusPerPu)) ||
                      ((Stream == StreamScrub) && prev_lb_last_q);
  assign new_pu_b   = ((Stream == StreamScrub) && pack_lb_last_q) ||
                      (new_pu ? (pack_pair_sum_q > {1'b0, PuFill}) :
                                ((fill_sum_b > {1'b0, PuFill}) ||
                                 (fill_count_q == OobCountW'(MaxLusPerPu - 1))));
  assign join_b = pack_b_valid_q && !new_pu_b;
  assign start_b = pack_b_valid_q && new_pu_b;

  // PU numbers: every number a pair can reach is formed from registers, and
  // the two packing decisions only pick among them. The first pair starts
  // below PU 0.
  assign pu_base = pack_first ? '1 : {1'b0, fill_pu_q};
  for (genvar k = 0; k < 4; k++) begin : g_pu_step
    assign pu_step[k]  = pu_base + BatchCountW'(k);
    assign pu_step1[k] = pu_base + BatchCountW'(k + 1);
    assign pu_step2[k] = pu_base + BatchCountW'(k + 2);
  end

  assign step_a    = new_pu ? 2'd1 : 2'd0;
  assign step_b    = step_a + 2'(new_pu_b);
  assign step_open = pack_b_valid_q ? step_b : step_a;
  assign pack_pu   = BatchIdxW'(pu_step[step_a]);
  assign pack_pu_b = BatchIdxW'(pu_step[step_b]);
  assign fill_a    = new_pu ? FillW'(pack_size_q) : FillW'(fill_sum);
  assign count_a   = new_pu ? OobCountW'(1) : fill_count_q + 1'b1;

  // Final PU count: every PU below the open one, and the open one at the end
  assign assigned_now = pack_end_q ? pu_step1[step_open] : pu_step[step_open];

  // PU table writes, decoded from the open PU and the two after it
  for (genvar j = 0; j < BatchLus; j++) begin : g_pu_write
    logic at_base;
    logic at_next;
    logic at_next2;
    assign at_base       = !pack_first && (fill_pu_q == BatchIdxW'(j));
    assign at_next       = pack_first ? (j == 0) : (fill_pu_next_q == BatchIdxW'(j));
    assign at_next2      = pack_first ? (j == 1) : (fill_pu_next2_q == BatchIdxW'(j));
    assign pu_write_a[j] = new_pu ? at_next : at_base;
    assign pu_write_b[j] = new_pu ? at_next2 : at_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q          <= '0;
      fill_count_q    <= '0;
      fill_pu_q       <= '0;
      fill_pu_next_q  <= '0;
      fill_pu_next2_q <= '0;
      prev_lb_last_q  <= 1'b0;
    end else if (pack_valid_q) begin
      if (!pack_b_valid_q) begin
        fill_q         <= fill_a;
        fill_count_q   <= count_a;
        prev_lb_last_q <= pack_lb_last_q;
      end else begin
        fill_q         <= new_pu_b ? FillW'(pack_b_size_q) :
                          (new_pu ? FillW'(pack_pair_sum_q) : FillW'(fill_sum_b));
        fill_count_q <= new_pu_b ? OobCountW'(1) : count_a + 1'b1;
        prev_lb_last_q <= pack_b_lb_last_q;
      end
      fill_pu_q       <= BatchIdxW'(pu_step[step_open]);
      fill_pu_next_q  <= BatchIdxW'(pu_step1[step_open]);
      fill_pu_next2_q <= BatchIdxW'(pu_step2[step_open]);
    end
  end

  // Write stage: the decisions are registered first, so that their fan-out to
  // the placement and PU tables starts from flops. Packed PUs become visible to
  // the issue step in the same cycle as their table entries.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= pack_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_valid_q) begin
      write_end_q <= pack_end_q;
      write_assigned_q <= assigned_now;
      write_pos_q <= pack_pos_q;
      write_b_valid_q <= pack_b_valid_q;
      write_place_q <= '{
          pu: pack_pu,
          slot: new_pu ? '0 : SlotW'(fill_count_q),
          offset: new_pu ? '0 : OobOffsetW'(fill_q)
      };
      write_place_b_q <= '{
          pu: pack_pu_b,
          slot: new_pu_b ? '0 : SlotW'(count_a),
          offset: new_pu_b ? '0 : OobOffsetW'(fill_a)
      };
      write_pu_a_q <= pu_write_a;
      write_pu_b_q <= start_b ? pu_write_b : '0;
      write_new_a_q <= new_pu;
      write_count_a_q <= join_b ? count_a + 1'b1 : count_a;
    end
  end

  assign pos_o            = walk_pos;
  assign next_o           = walk_next;
  assign write_valid_o    = write_valid_q;
  assign write_end_o      = write_end_q;
  assign write_assigned_o = write_assigned_q;
  assign write_pos_o      = write_pos_q;
  assign write_b_valid_o  = write_b_valid_q;
  assign write_place_o    = write_place_q;
  assign write_place_b_o  = write_place_b_q;
  assign write_pu_a_o     = write_pu_a_q;
  assign write_pu_b_o     = write_pu_b_q;
  assign write_new_a_o    = write_new_a_q;
  assign write_count_a_o  = write_count_a_q;
  assign busy_o           = walk_read || pack_valid_q || write_valid_q;

  // Assertions
  `THB_ASSERT(pu_fill, pack_valid_q |-> 32'(fill_a) <= PuBytes)
  `THB_ASSERT(pu_fill_b, pack_valid_q && join_b |-> 32'(fill_a) + 32'(pack_b_size_q) <= PuBytes)
  `THB_ASSERT(pu_count, pack_valid_q |-> new_pu || (fill_count_q < OobCountW'(MaxLusPerPu)))
  `THB_ASSERT(pu_count_b, pack_valid_q && join_b |-> count_a < OobCountW'(MaxLusPerPu))
  `THB_ASSERT(whole_pu_alone, pack_valid_q && (pack_size_q == CompSizeW'(PuBytes)) |-> new_pu)
  `THB_ASSERT(whole_pu_alone_b,
              pack_valid_q && pack_b_valid_q && (pack_b_size_q == CompSizeW'(PuBytes)) |-> new_pu_b)

endmodule
