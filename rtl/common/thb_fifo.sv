// Synchronous FIFO in flops
//
// Entries sit in a circular buffer addressed by read and write pointers, and
// pop_o reads the storage at the read pointer. A push lands one cycle before it
// can pop, so valid never passes through combinationally. When the FIFO is full
// a push is still taken in a cycle that pops, which makes push_ready_o depend on
// pop_ready_i.
module thb_fifo #(
    parameter type         T     = logic [7:0],
    parameter int unsigned Depth = 4,

    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_o,

    output logic [LevelW-1:0] level_o
);

  `include "thb_assert.svh"

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  T mem_q[Depth];

  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] write_ptr_d;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] read_ptr_d;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;

  logic full;
  logic push;
  logic pop;

  // Handshakes
  assign full = (level_q == FullLevel);
  assign pop_valid_o = (level_q != '0);
  assign push_ready_o = !full || pop_ready_i;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign pop_o = mem_q[read_ptr_q];
  assign level_o = level_q;

  // Pointers and level
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    level_d     = level_q;

    if (push) begin
      write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
    end

    if (push && !pop) begin
      level_d = level_q + 1'b1;
    end else if (pop && !push) begin
      level_d = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      level_q     <= level_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_ptr_q] <= push_i;
    end
  end

  // Assertions
  `THB_ASSERT_INIT(depth_nonzero, Depth >= 1)
  `THB_ASSERT_KNOWN(push_valid_known, push_valid_i)
  `THB_ASSERT_KNOWN(pop_ready_known, pop_ready_i)
  `THB_ASSERT_HANDSHAKE(pop_stable, pop_valid_o, pop_ready_i, pop_o)
  `THB_ASSERT(level_in_range, 32'(level_q) <= Depth)
  `THB_ASSERT(push_into_full_pops, push && full |-> pop)
  `THB_ASSERT(pointers_meet_at_ends, (level_q == '0) || full |-> write_ptr_q == read_ptr_q)
  `THB_COVER(full_push_pop, push && pop && full)

endmodule
