// Open PB of one stream
//
// The stream programs its open PB unit by unit and asks the block table for
// the next PB as soon as one is open, so the switch at 1,024 units does not
// wait. A PB that is full or had a program fail is retired into a short queue
// and gets its BlkClose once none of its programs is still in flight. The
// first request after a failure in the open PB is marked as a replacement,
// which the block table serves from the reserve; a stream built without
// replacements (scrub) drops what it cannot program instead. The stream runs
// this module on the free clock, so that grants, failures and closes need no
// engine cycle.
module thb_packer_pb
  import thb_pkg::*;
  import thb_packer_pkg::*;
#(
    parameter int unsigned Tags = 16,
    parameter bit Replace = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // The stream has LUs to place
    input logic work_i,

    // Format or recovery runs
    input logic clear_i,

    // Block table
    output logic          req_valid_o,
    output logic          req_repl_o,
    input  logic          req_ready_i,
    input  logic          gnt_valid_i,
    input  thb_pb_grant_t gnt_i,

    // Program issue
    output logic               ok_o,
    output logic [   PuaW-1:0] pua_o,
    output logic [SerialW-1:0] serial_o,
    input  logic               take_i,

    // Program failure in PB fail_pbn_i; new_bad_o asks for its BlkBad
    input  logic            fail_i,
    input  logic [PbnW-1:0] fail_pbn_i,
    output logic            new_bad_o,

    // Programs in flight
    input logic [Tags-1:0] flight_i,
    input logic [PbnW-1:0] flight_pbn_i[Tags],

    // BlkClose of the oldest retired PB
    output logic            close_valid_o,
    input  logic            close_take_i,
    output logic [PbnW-1:0] close_pbn_o,

    // Open PB held, spare held, fewer than LowUnits units left, and a BlkClose
    // due or about to be
    output logic held_o,
    output logic spare_o,
    output logic low_o,
    output logic close_due_o,
    output logic retired_o,

    // No PB to program into since a program failure, and the units left in
    // the open PB and the spare
    output logic                 none_o,
    output logic [GcUnitsW-1:0] units_o,

    output logic empty_o
);

  `include "thb_assert.svh"

  localparam logic [UnitW-1:0] LastUnit = '1;
  localparam int unsigned LowUnits = 128;
  localparam logic [UnitW-1:0] LowUnit = UnitW'((1 << UnitW) - LowUnits);
  localparam int unsigned RetirePtrW = $clog2(RetireDepth);

  // Open and next PB
  logic                   cur_valid_q;
  logic                   cur_bad_q;
  logic [       PbnW-1:0] cur_pbn_q;
  logic [    SerialW-1:0] cur_serial_q;
  logic [      UnitW-1:0] unit_q;
  logic                   next_valid_q;
  logic [       PbnW-1:0] next_pbn_q;
  logic [    SerialW-1:0] next_serial_q;
  logic                   req_valid_q;
  logic                   req_wait_q;
  logic                   repl_q;
  logic                   req_start;
  logic                   cur_valid_d;
  logic                   cur_bad_d;
  logic [       PbnW-1:0] cur_pbn_d;
  logic [    SerialW-1:0] cur_serial_d;
  logic [      UnitW-1:0] unit_d;
  logic                   next_valid_d;
  logic [       PbnW-1:0] next_pbn_d;
  logic [    SerialW-1:0] next_serial_d;
  logic                   req_valid_d;
  logic                   req_wait_d;

  // Retired PBs, oldest first
  logic [       PbnW-1:0] retire_pbn_q    [RetireDepth];
  logic [RetireDepth-1:0] retire_bad_q;
  logic [ RetirePtrW-1:0] retire_head_q;
  logic [ RetirePtrW-1:0] retire_tail_q;
  logic [    RetireW-1:0] retire_level_q;
  logic                   retire_space;
  logic                   retire;
  logic                   retire_full_pb;
  logic                   retire_bad_pb;
  logic                   pop;
  logic [       Tags-1:0] head_match;
  logic                   head_drained_q;
  logic [RetireDepth-1:0] fail_in_retired;
  logic [RetireDepth-1:0] retired_live;
  logic                   fail_in_cur;
  logic [       Tags-1:0] first_flight;
  logic                   first_wait_q;

  assign retire_space   = (retire_level_q != RetireW'(RetireDepth));

  // Programs may use the open PB unless it must retire and cannot
  assign ok_o           = cur_valid_q && !cur_bad_q && !first_wait_q &&
                          ((unit_q != LastUnit) || retire_space);
  assign pua_o          = {cur_pbn_q, unit_q};
  assign serial_o       = cur_serial_q;

  assign retire_full_pb = take_i && (unit_q == LastUnit);
  assign retire_bad_pb  = cur_valid_q && cur_bad_q && retire_space;
  assign retire         = retire_full_pb || retire_bad_pb;

  // Failures: BlkBad once per PB
  for (genvar e = 0; e < RetireDepth; e++) begin : g_retired
    logic [RetirePtrW-1:0] offset;
    assign offset             = RetirePtrW'(e) - retire_head_q;
    assign retired_live[e]    = (RetireW'(offset) < retire_level_q);
    assign fail_in_retired[e] = retired_live[e] && (retire_pbn_q[e] == fail_pbn_i);
  end

  assign fail_in_cur = cur_valid_q && (cur_pbn_q == fail_pbn_i);
  assign new_bad_o   = fail_i &&
      (fail_in_cur ? !cur_bad_q : ((fail_in_retired & ~retire_bad_q) != '0));

  // Open, next and request
  assign req_start = !req_valid_q && !req_wait_q && !(cur_valid_q && next_valid_q) &&
                     (cur_valid_q || work_i);

  always_comb begin
    cur_valid_d   = cur_valid_q;
    cur_bad_d     = cur_bad_q || (fail_i && fail_in_cur);
    cur_pbn_d     = cur_pbn_q;
    cur_serial_d  = cur_serial_q;
    unit_d        = take_i ? unit_q + 1'b1 : unit_q;
    next_valid_d  = next_valid_q;
    next_pbn_d    = next_pbn_q;
    next_serial_d = next_serial_q;

    // Leave the open PB for the spare
    if (retire) begin
      cur_valid_d  = next_valid_q;
      cur_bad_d    = 1'b0;
      cur_pbn_d    = next_pbn_q;
      cur_serial_d = next_serial_q;
      unit_d       = '0;
      next_valid_d = 1'b0;
    end

    // Drop the open PB and the spare. The block table serves no request
    // while format or recovery runs, and a grant already under way then came
    // from the old table, so it is dropped as well.
    if (clear_i) begin
      cur_valid_d  = 1'b0;
      cur_bad_d    = 1'b0;
      unit_d       = '0;
      next_valid_d = 1'b0;
    end

    // Grants fill the open PB first
    if (gnt_valid_i && !clear_i) begin
      if (!cur_valid_d) begin
        cur_valid_d  = 1'b1;
        cur_bad_d    = 1'b0;
        cur_pbn_d    = gnt_i.pbn;
        cur_serial_d = gnt_i.serial;
        unit_d       = '0;
      end else begin
        next_valid_d  = 1'b1;
        next_pbn_d    = gnt_i.pbn;
        next_serial_d = gnt_i.serial;
      end
    end

    // One request at a time
    req_valid_d = req_valid_q;
    req_wait_d  = req_wait_q;
    if (req_valid_q && req_ready_i) begin
      req_valid_d = 1'b0;
      req_wait_d  = 1'b1;
    end else if (req_start) begin
      req_valid_d = 1'b1;
    end
    if (gnt_valid_i) begin
      req_wait_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q   <= 1'b0;
      cur_bad_q     <= 1'b0;
      cur_pbn_q     <= '0;
      cur_serial_q  <= '0;
      unit_q        <= '0;
      next_valid_q  <= 1'b0;
      next_pbn_q    <= '0;
      next_serial_q <= '0;
      req_valid_q   <= 1'b0;
      req_wait_q    <= 1'b0;
      repl_q        <= 1'b0;
    end else begin
      cur_valid_q   <= cur_valid_d;
      cur_bad_q     <= cur_bad_d;
      cur_pbn_q     <= cur_pbn_d;
      cur_serial_q  <= cur_serial_d;
      unit_q        <= unit_d;
      next_valid_q  <= next_valid_d;
      next_pbn_q    <= next_pbn_d;
      next_serial_q <= next_serial_d;
      req_valid_q   <= req_valid_d;
      req_wait_q    <= req_wait_d;
      if (gnt_valid_i) begin
        repl_q <= 1'b0;
      end else if (fail_i && fail_in_cur && !cur_bad_q) begin
        repl_q <= 1'b1;
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_repl_o  = req_valid_q && repl_q && Replace;

  // Unit 1 of a PB waits until unit 0 has completed. A reset could otherwise
  // cut unit 0 after unit 1 completed, and recovery takes a PB whose unit 0
  // reads erased for an erased PB. The flight bit of unit 0 shows from the
  // cycle after its take, when the flag is already set.
  for (genvar t = 0; t < Tags; t++) begin : g_first
    assign first_flight[t] = flight_i[t] && (flight_pbn_i[t] == cur_pbn_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_wait_q <= 1'b0;
    end else if (clear_i) begin
      first_wait_q <= 1'b0;
    end else if (take_i && unit_q == '0) begin
      first_wait_q <= 1'b1;
    end else if (first_flight == '0) begin
      first_wait_q <= 1'b0;
    end
  end

  // Retire queue
  for (genvar t = 0; t < Tags; t++) begin : g_head
    assign head_match[t] = flight_i[t] && (flight_pbn_i[t] == retire_pbn_q[retire_head_q]);
  end

  // The head's programs only complete once it is retired, so a drained flag one
  // cycle old is safe. It is cleared when the head changes, since it was
  // computed for the previous head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_drained_q <= 1'b0;
    end else begin
      head_drained_q <= (head_match == '0) && !pop && !(retire && (retire_level_q == '0));
    end
  end

  assign close_valid_o = (retire_level_q != '0) && head_drained_q;
  assign close_pbn_o   = retire_pbn_q[retire_head_q];
  assign pop           = close_valid_o && close_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_head_q  <= '0;
      retire_tail_q  <= '0;
      retire_level_q <= '0;
      retire_bad_q   <= '0;
    end else begin
      if (fail_i && !fail_in_cur) begin
        retire_bad_q <= retire_bad_q | fail_in_retired;
      end
      if (retire) begin
        retire_tail_q <= retire_tail_q + 1'b1;
        retire_bad_q[retire_tail_q] <= cur_bad_q || (fail_i && fail_in_cur);
      end
      if (pop) begin
        retire_head_q <= retire_head_q + 1'b1;
      end
      retire_level_q <= retire_level_q + RetireW'(retire) - RetireW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      retire_pbn_q[retire_tail_q] <= cur_pbn_q;
    end
  end

  assign empty_o     = (retire_level_q == '0) && !req_valid_q;
  assign retired_o   = (retire_level_q != '0);

  // The drained flag lags by a cycle, so a due close is seen from the live match
  assign held_o      = cur_valid_q;
  assign spare_o     = next_valid_q;
  assign low_o       = !next_valid_q && (!cur_valid_q || cur_bad_q || unit_q >= LowUnit);
  assign close_due_o = (retire_level_q != '0) && (head_match == '0);

  // A failure in the open PB leaves the stream short until its next grant
  logic lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if (gnt_valid_i || clear_i) begin
      lost_q <= 1'b0;
    end else if (fail_i && fail_in_cur) begin
      lost_q <= 1'b1;
    end
  end

  assign none_o  = lost_q && !(cur_valid_q && !cur_bad_q) && !next_valid_q;
  assign units_o = ((cur_valid_q && !cur_bad_q) ? GcUnitsW'((1 << UnitW) - 32'(unit_q)) : '0) +
      (next_valid_q ? GcUnitsW'(1 << UnitW) : '0);

  // Assertions
  `THB_ASSERT_HANDSHAKE(req_handshake, req_valid_o, req_ready_i, 1'b1)
  `THB_ASSERT(grant_expected, gnt_valid_i |-> req_wait_q || (req_valid_q && req_ready_i))
  `THB_ASSERT(take_needs_pb, take_i |-> ok_o)
  `THB_ASSERT(retire_level, retire_level_q <= RetireW'(RetireDepth))
  `THB_ASSERT(no_pb_overflow, gnt_valid_i |-> !(cur_valid_q && next_valid_q && !retire))
  `THB_ASSERT(spare_behind_open, next_valid_q |-> cur_valid_q)
  `THB_ASSERT(clear_when_quiet, clear_i |-> !take_i && !fail_i && flight_i == '0)

endmodule
