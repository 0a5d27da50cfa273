// Heap allocator head caches
//
// One small stack of free offsets per size class. The foreground pops for an
// allocation and pushes a freed block; the background sequencer pops to spill,
// pushes a refilled block, or pushes both halves of a split. The sequencer
// never touches a class that the foreground touches in the same cycle.
module thb_heap_stacks
  import thb_pkg::*;
  import thb_heap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input logic              fg_pop_i,
    input logic [ClassW-1:0] fg_pop_class_i,

    input logic                 fg_push_i,
    input logic [   ClassW-1:0] fg_push_class_i,
    input logic [DirEntryW-1:0] fg_push_offset_i,

    input logic              bg_pop_i,
    input logic [ClassW-1:0] bg_pop_class_i,

    input logic                 bg_push_i,
    input logic                 bg_push_two_i,
    input logic [   ClassW-1:0] bg_push_class_i,
    input logic [DirEntryW-1:0] bg_push_offset_i,

    output logic [NumSizeClasses-1:0][HeadCountW-1:0] count_o,
    output logic [NumSizeClasses-1:0][ DirEntryW-1:0] top_o
);

  `include "thb_assert.svh"

  localparam logic [HeadCountW-1:0] FullCount = HeadCountW'(HeadDepth);

  logic [NumSizeClasses-1:0][HeadCountW-1:0] count_q;
  logic [NumSizeClasses-1:0][HeadCountW-1:0] count_d;
  logic [DirEntryW-1:0] entry_q[NumSizeClasses][HeadDepth];

  logic [NumSizeClasses-1:0] pop;
  logic [NumSizeClasses-1:0] push;
  logic [NumSizeClasses-1:0] push_two;
  logic [NumSizeClasses-1:0] fg_push;
  logic [NumSizeClasses-1:0] bg_touch;
  logic [NumSizeClasses-1:0] fg_touch;
  logic [DirEntryW-1:0] bg_second;

  // The halves of a split lie in one aligned parent, so the second is an OR
  assign bg_second = bg_push_offset_i | class_granules(bg_push_class_i);

  for (genvar c = 0; c < NumSizeClasses; c++) begin : g_class
    logic [HeadCountW-1:0] slot;
    logic [HeadCountW-1:0] top_slot;
    logic [ DirEntryW-1:0] value;

    assign fg_push[c] = fg_push_i && (fg_push_class_i == ClassW'(c));
    assign pop[c] = (fg_pop_i && (fg_pop_class_i == ClassW'(c))) ||
        (bg_pop_i && (bg_pop_class_i == ClassW'(c)));
    assign push[c] = fg_push[c] || (bg_push_i && (bg_push_class_i == ClassW'(c)));
    assign push_two[c] = bg_push_i && bg_push_two_i && (bg_push_class_i == ClassW'(c));
    assign fg_touch[c] = fg_push[c] || (fg_pop_i && (fg_pop_class_i == ClassW'(c)));
    assign bg_touch[c] = (bg_pop_i && (bg_pop_class_i == ClassW'(c))) ||
        (bg_push_i && (bg_push_class_i == ClassW'(c)));

    // A push in a cycle that pops replaces the top
    assign top_slot = count_q[c] - 1'b1;
    assign slot = pop[c] ? top_slot : count_q[c];
    assign value = fg_push[c] ? fg_push_offset_i : bg_push_offset_i;
    assign top_o[c] = entry_q[c][top_slot[HeadPtrW-1:0]];
    assign count_o[c] = count_q[c];

    always_comb begin
      count_d[c] = count_q[c];
      if (pop[c] && !push[c]) begin
        count_d[c] = count_q[c] - 1'b1;
      end else if (push[c] && !pop[c]) begin
        count_d[c] = count_q[c] + (push_two[c] ? HeadCountW'(2) : HeadCountW'(1));
      end
      if (clear_i) begin
        count_d[c] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push[c]) begin
        entry_q[c][slot[HeadPtrW-1:0]] <= value;
      end
      if (push_two[c]) begin
        entry_q[c][HeadPtrW'(slot+1'b1)] <= bg_second;
      end
    end

    `THB_ASSERT(StackNoUnderflow, pop[c] |-> count_q[c] != '0)
    `THB_ASSERT(StackNoOverflow,
                push[c] && !pop[c] |-> count_q[c] + (push_two[c] ? HeadCountW'(2) : HeadCountW'(1)) <= FullCount)
    `THB_ASSERT(StackCountInRange, count_q[c] <= FullCount)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Assertions
  `THB_ASSERT(BackgroundAvoidsForeground, (bg_touch & fg_touch) == '0)
  `THB_ASSERT(PopPushOnlyForeground, bg_pop_i && bg_push_i |-> bg_pop_class_i != bg_push_class_i)
  `THB_ASSERT(PairOnlyFromBackground, bg_push_two_i |-> bg_push_i)
  `THB_ASSERT_KNOWN(ForegroundKnown, {fg_pop_i, fg_push_i})
  `THB_ASSERT_KNOWN(BackgroundKnown, {bg_pop_i, bg_push_i})

endmodule
