// GC's set-aside victims
//
// With checkpoints on, a victim that GC has emptied is not erased but kept
// here until a checkpoint whose quiet point came after it commits, so that no
// record recovery can load still maps an LPN to it. A commit releases every
// entry held in the cycle before it, and a failed checkpoint releases those
// that were below their floors when they were taken. Released entries are
// handed out one at a time for their erase, and we ask for a checkpoint when a
// batch is ready, the list is full, the host waits with no victim left, or the
// pool has no PB left for the streams. The entry offered to the checkpoint
// unit is held in flops until it is taken.
module thb_gc_aside
  import thb_pkg::*;
#(
    parameter int unsigned Depth = 32,
    parameter int unsigned Batch = 16,
    // Failed checkpoints in a row after which the drive-full rule stops
    // waiting for the list
    parameter int unsigned FailLimit = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic ckpt_on_i,
    input logic clear_i,

    // An entry joins when the block table takes its BlkAside
    input logic            push_i,
    input logic [PbnW-1:0] push_pbn_i,
    input logic            push_low_i,

    // The lowest released entry, and its removal after the erase was issued
    output logic            released_o,
    output logic [PbnW-1:0] released_pbn_o,
    input  logic            pop_i,

    // Registered offer to the checkpoint unit, and its take
    input  logic            offer_en_i,
    output logic            offer_valid_o,
    output logic [PbnW-1:0] offer_pbn_o,
    input  logic            take_i,

    // Checkpoint ends and the request for one
    input  logic hold_i,
    input  logic done_i,
    input  logic commit_i,
    input  logic fail_i,
    input  logic host_stall_i,
    input  logic starved_i,
    input  logic pool_dry_i,
    output logic ckpt_req_o,

    output logic full_o,
    output logic holds_o,
    output logic work_o
);

  `include "thb_assert.svh"

  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned WaitingW = $clog2(Depth + 1);
  localparam int unsigned FailsW = $clog2(FailLimit + 1);

  logic [   Depth-1:0] valid_q;
  logic [   Depth-1:0] released_q;
  logic [   Depth-1:0] low_q;
  logic [    PbnW-1:0] pbn_q         [Depth];
  logic                asked_q;
  logic [  FailsW-1:0] fails_q;
  logic                lasting;
  logic                req_q;
  logic                offer_valid_q;
  logic [  IndexW-1:0] offer_index_q;
  logic [    PbnW-1:0] offer_pbn_q;
  logic                offer_change;

  logic [   Depth-1:0] waiting;
  logic [WaitingW-1:0] waiting_count;
  logic [  IndexW-1:0] free_index;
  logic [  IndexW-1:0] head_index;
  logic                head_found;
  logic                want;

  assign waiting = valid_q & ~released_q;

  always_comb begin
    waiting_count = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      waiting_count = waiting_count + WaitingW'(waiting[entry]);
    end
  end

  // Lowest free slot and lowest released entry
  always_comb begin
    free_index = '0;
    for (int entry = Depth - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) free_index = IndexW'(entry);
    end
  end

  always_comb begin
    head_index = '0;
    head_found = 1'b0;
    for (int entry = Depth - 1; entry >= 0; entry--) begin
      if (valid_q[entry] && released_q[entry]) begin
        head_index = IndexW'(entry);
        head_found = 1'b1;
      end
    end
  end

  assign full_o         = valid_q == '1;
  assign released_o     = head_found;
  assign released_pbn_o = pbn_q[head_index];

  // A commit releases what was held in the cycle before, never an entry taken
  // in the commit cycle itself
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      released_q <= '0;
      low_q      <= '0;
    end else if (clear_i) begin
      valid_q    <= '0;
      released_q <= '0;
    end else begin
      if (!ckpt_on_i || commit_i) begin
        released_q <= valid_q;
      end else if (fail_i) begin
        released_q <= released_q | (valid_q & low_q);
      end
      if (pop_i) begin
        valid_q[head_index] <= 1'b0;
      end
      if (take_i) begin
        valid_q[offer_index_q] <= 1'b0;
      end
      if (push_i) begin
        valid_q[free_index]    <= 1'b1;
        released_q[free_index] <= 1'b0;
        low_q[free_index]      <= push_low_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      pbn_q[free_index] <= push_pbn_i;
    end
  end

  // Offer to the checkpoint unit. An offer stays on its entry until it is
  // taken, even if a lower entry is released meanwhile, because the take
  // arrives a cycle after the unit saw the offer and must remove that entry.
  // The offer is low in the cycle after a take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
    end else if (clear_i || take_i || !offer_en_i) begin
      offer_valid_q <= 1'b0;
    end else if (!offer_valid_q) begin
      offer_valid_q <= head_found && !pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!offer_valid_q && !take_i) begin
      offer_index_q <= head_index;
      offer_pbn_q   <= pbn_q[head_index];
    end
  end

  assign offer_valid_o = offer_valid_q;
  assign offer_pbn_o = offer_pbn_q;
  assign offer_change = offer_valid_q ? !offer_en_i : head_found && offer_en_i;

  // One request per checkpoint: asked again only after an end. Never in hold,
  // so the checkpoint asked for takes its quiet point after every entry held.
  assign want = ckpt_on_i && !clear_i && !asked_q && !hold_i && !done_i && waiting != '0 &&
      (waiting_count >= WaitingW'(Batch) || full_o || (host_stall_i && starved_i) || pool_dry_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= 1'b0;
      fails_q <= '0;
      req_q   <= 1'b0;
    end else begin
      req_q <= want;
      if (want) begin
        asked_q <= 1'b1;
      end else if (done_i || !ckpt_on_i || clear_i) begin
        asked_q <= 1'b0;
      end
      if (commit_i || clear_i || valid_q == '0) begin
        fails_q <= '0;
      end else if (fail_i && !lasting) begin
        fails_q <= fails_q + 1'b1;
      end
    end
  end

  assign ckpt_req_o = req_q;

  // A failed checkpoint is retried and will return the list, so the drive-full
  // rule keeps waiting for it. A fault that fails FailLimit attempts in a row
  // (a DRAM that fails every flush, a record log at its end) is taken as
  // lasting until the next commit, and the host is answered instead.
  assign lasting = fails_q == FailsW'(FailLimit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_o <= 1'b0;
    end else begin
      holds_o <= valid_q != '0 && !lasting && !clear_i;
    end
  end

  assign work_o = want || req_q || done_i || commit_i || fail_i || clear_i || pop_i || push_i ||
      take_i || offer_change ||
      (!ckpt_on_i && (released_q != valid_q || asked_q)) || (holds_o != (valid_q != '0 && !lasting));

  `THB_ASSERT_INIT(depth_range, Depth >= 2 && Batch >= 1 && Batch <= Depth && FailLimit >= 1)
  // GC takes no victim while the list is full, and one victim ends in one push
  `THB_ASSERT(push_into_room, push_i |-> !full_o)
  `THB_ASSERT(pop_released, pop_i |-> head_found)
  // A take removes the entry offered, once. A second take of the same offer
  // finds its entry gone.
  `THB_ASSERT(take_offered, take_i |-> valid_q[offer_index_q] && released_q[offer_index_q])
  `THB_ASSERT(take_or_pop, !(take_i && pop_i))
  `THB_ASSERT(fails_bounded, fails_q <= FailsW'(FailLimit))
  `THB_ASSERT_KNOWN(ends_known, {done_i, commit_i, fail_i, clear_i})

endmodule
