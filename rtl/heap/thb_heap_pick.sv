// Heap allocator: warm classes and the sequencer's next operation
//
// A class is warm once an allocation of it arrives, or once a warm class below
// must split and finds it empty. Each cycle this unit picks the lowest class
// that must spill and the lowest warm class that can refill, from its list,
// by splitting the class above, or (class 9) from the bump region.
module thb_heap_pick
  import thb_pkg::*;
  import thb_heap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              clear_i,
    input logic              spill_mode_i,
    input logic              reclaim_i,
    input logic [ClassW-1:0] reclaim_class_i,
    input logic              want_valid_i,
    input logic [ClassW-1:0] want_class_i,

    input logic [NumSizeClasses-1:0][HeadCountW-1:0] count_i,
    input logic [NumSizeClasses-1:0]                 fg_claim_i,
    input logic [NumSizeClasses-1:0]                 listed_i,
    input logic                                      bump_avail_i,

    output logic                  spill_any_o,
    output logic [    ClassW-1:0] spill_class_o,
    output logic                  refill_any_o,
    output logic [    ClassW-1:0] refill_class_o,
    output logic [ClassSlots-1:0] refill_list_o,
    output logic [ClassSlots-1:0] refill_split_o,
    output logic                  all_empty_o,
    output logic                  warm_change_o
);

  `include "thb_assert.svh"

  logic [NumSizeClasses-1:0] warm_q;
  logic [NumSizeClasses-1:0] warm_d;

  logic [NumSizeClasses-1:0] below_reclaim;
  logic [NumSizeClasses-1:0] spill_want;
  logic [NumSizeClasses-1:0] refill_want;
  logic [NumSizeClasses-1:0] refill_list;
  logic [NumSizeClasses-1:0] refill_split;
  logic                      refill_bump;
  logic [NumSizeClasses-1:0] grow_warm;
  logic [NumSizeClasses-1:0] empty;

  // Wants per class
  for (genvar c = 0; c < NumSizeClasses; c++) begin : g_want
    assign below_reclaim[c] = reclaim_i && (ClassW'(c) < reclaim_class_i);
    assign empty[c] = count_i[c] == '0;
    assign spill_want[c] = !fg_claim_i[c] && !empty[c] &&
        ((count_i[c] > HeadCountW'(SpillAbove)) || spill_mode_i || below_reclaim[c]);
    assign refill_want[c] = warm_q[c] && (count_i[c] < HeadCountW'(RefillBelow)) && !spill_mode_i &&
        !below_reclaim[c] && !fg_claim_i[c];
    assign refill_list[c] = refill_want[c] && listed_i[c];
    if (c < TopClass) begin : g_split
      assign refill_split[c] = refill_want[c] && !listed_i[c] && !empty[c+1] && !fg_claim_i[c+1];
      assign grow_warm[c+1] = warm_q[c] && (count_i[c] < HeadCountW'(RefillBelow)) &&
          !listed_i[c] && empty[c+1] && !spill_mode_i && !below_reclaim[c];
    end else begin : g_top
      assign refill_split[c] = 1'b0;
    end
  end
  assign grow_warm[0] = 1'b0;
  assign refill_bump  = refill_want[TopClass] && !listed_i[TopClass] && bump_avail_i;
  assign all_empty_o  = &empty;

  // Lowest class first
  logic [NumSizeClasses-1:0] refill_go;

  assign refill_go = refill_list | refill_split | {refill_bump, {(NumSizeClasses - 1) {1'b0}}};
  assign refill_list_o = {{SpareSlots{1'b0}}, refill_list};
  assign refill_split_o = {{SpareSlots{1'b0}}, refill_split};

  always_comb begin
    spill_any_o    = 1'b0;
    spill_class_o  = '0;
    refill_any_o   = 1'b0;
    refill_class_o = '0;
    for (int c = NumSizeClasses - 1; c >= 0; c--) begin
      if (spill_want[c]) begin
        spill_any_o   = 1'b1;
        spill_class_o = ClassW'(c);
      end
      if (refill_go[c]) begin
        refill_any_o   = 1'b1;
        refill_class_o = ClassW'(c);
      end
    end
  end

  // Warm classes
  always_comb begin
    warm_d = warm_q | grow_warm;
    if (want_valid_i) begin
      warm_d[want_class_i] = 1'b1;
    end
    if (spill_mode_i || clear_i) begin
      warm_d = '0;
    end
    warm_d = warm_d & ~below_reclaim;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else begin
      warm_q <= warm_d;
    end
  end

  assign warm_change_o = warm_d != warm_q;

  `THB_ASSERT(RefillOneWay,
              refill_any_o |-> !(refill_list_o[refill_class_o] && refill_split_o[refill_class_o]))

endmodule
