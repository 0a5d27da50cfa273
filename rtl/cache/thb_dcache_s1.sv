// S1 and the operation register of S2
//
// One three-entry queue holds the operation in S2 at its head and the two of
// S1 behind it. Entries are addressed by one-hot pointers, so that the late S2
// decision moves only the pointers and the count, while the entry at the tail
// loads the S0 operation in every cycle where the queue has room. S2 reads its
// operation from the head, and the tag row is read for the entry behind it.
module thb_dcache_s1
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // From S0
    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  thb_dc_op_t in_i,

    // S2
    output logic       s2_valid_o,
    output logic       s2_first_o,
    output thb_dc_op_t s2_op_o,
    input  logic       s2_ready_i,

    // Operation that S2 takes next when it moves on
    output logic         s1_valid_o,
    output thb_dc_set_t  next_set_o,
    output thb_dc_kind_e next_kind_o
);

  `include "thb_assert.svh"

  localparam int unsigned Entries = 3;
  localparam int unsigned LevelW = 2;

  thb_dc_op_t [Entries-1:0] entry_q;
  logic       [Entries-1:0] head_q;
  logic       [Entries-1:0] tail_q;
  logic       [ LevelW-1:0] count_q;
  logic                     first_q;

  logic       [Entries-1:0] second;
  logic                     push;
  logic                     pop;
  logic                     full;
  logic       [ LevelW-1:0] count_next;
  thb_dc_op_t               next_op;

  assign full       = count_q == LevelW'(Entries);
  assign in_ready_o = !full;
  assign s2_valid_o = count_q != '0;
  assign s1_valid_o = count_q > LevelW'(1);
  assign s2_first_o = first_q;

  assign push       = in_valid_i && !full;
  assign pop        = s2_valid_o && s2_ready_i;

  assign second     = {head_q[Entries-2:0], head_q[Entries-1]};

  // One-hot reads
  always_comb begin
    s2_op_o = '0;
    next_op = in_i;
    for (int entry = 0; entry < Entries; entry++) begin
      s2_op_o = s2_op_o | (entry_q[entry] & {$bits(thb_dc_op_t) {head_q[entry]}});
    end
    if (s1_valid_o) begin
      next_op = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        next_op = next_op | (entry_q[entry] & {$bits(thb_dc_op_t) {second[entry]}});
      end
    end
  end

  assign next_set_o  = next_op.req.line[SetW-1:0];
  assign next_kind_o = next_op.kind;

  // The tail entry is free whenever the queue has room
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (tail_q[entry] && !full) begin
        entry_q[entry] <= in_i;
      end
    end
  end

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + LevelW'(1);
    end else if (pop && !push) begin
      count_next = count_q - LevelW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= Entries'(1);
      tail_q  <= Entries'(1);
      count_q <= '0;
      first_q <= 1'b0;
    end else begin
      if (push) begin
        tail_q <= {tail_q[Entries-2:0], tail_q[Entries-1]};
      end
      if (pop) begin
        head_q <= second;
      end
      count_q <= count_next;
      first_q <= (pop || !s2_valid_o) && (count_next != '0);
    end
  end

  // Assertions
  `THB_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `THB_ASSERT_KNOWN(s2_ready_known, s2_ready_i)
  `THB_ASSERT(head_onehot, $onehot(head_q))
  `THB_ASSERT(tail_onehot, $onehot(tail_q))
  `THB_ASSERT_PAST(stalled_op_stays, s2_valid_o && !s2_ready_i |=> $stable(s2_op_o))
  `THB_ASSERT_PAST(stalled_op_not_first, s2_valid_o && !s2_ready_i |=> !s2_first_o)
  `THB_COVER(queue_full, full)

endmodule
