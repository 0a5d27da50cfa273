// Quiet point and write-path snapshot for the checkpoint
//
// Every program taken by the command port writes its sequence number and the
// serial of its PB into a RAM addressed by {bank, PU}. While hold_i is high the
// shared ports stop, and once no program is out, no group is under way and no
// block-table operation waits, the snapshot is read from that RAM one stream
// per cycle. quiet_o rises when the last stream's start is in place.
module thb_packer_snap
  import thb_pkg::*;
  import thb_packer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,

    // Checkpoint
    input  logic             hold_i,
    output logic             stop_o,
    output logic             quiet_o,
    output thb_wr_snapshot_t snapshot_o,

    // Programs taken by the command port, and the flash ports
    input logic                               stamp_i,
    input logic              [StampAddrW-1:0] stamp_addr_i,
    input thb_packer_stamp_t                  stamp_data_i,
    input logic                               issue_i,
    input logic                               complete_i,
    input logic              [      SeqW-1:0] seq_next_i,

    // Shared registers busy, PB grants, and the streams
    input logic                              busy_i,
    input logic                              grant_i,
    input logic             [NumStreams-1:0] stream_quiet_i,
    input thb_packer_view_t                  view_i        [NumStreams]
);

  `include "thb_assert.svh"

  localparam int unsigned OutstandingW = $clog2(NumTags + 1);
  localparam int unsigned StepW = $clog2(NumStreams + 1);
  localparam int unsigned StreamW = $clog2(NumStreams);

  logic                                 hold_q;
  logic              [OutstandingW-1:0] outstanding_q;
  logic                                 settled;
  logic              [       StepW-1:0] step_q;
  logic                                 quiet_q;
  logic                                 read;
  logic                                 write;
  logic              [     StreamW-1:0] read_stream;
  logic              [     StreamW-1:0] write_stream;
  logic                                 write_issued;
  logic              [       SlotW-1:0] write_slot;
  logic                                 write_held;
  logic              [     SerialW-1:0] write_serial;
  logic              [  StampAddrW-1:0] raddr;
  thb_packer_stamp_t                    rdata;
  logic                                 ram_clk;
  logic                                 start_clk;
  logic                                 ram_en;
  logic                                 start_en;
  thb_stream_start_t                    start_q       [NumStreams];
  thb_stream_start_t                    start_new;

  // Hold and programs out at the flash
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= 1'b0;
      outstanding_q <= '0;
    end else begin
      hold_q        <= hold_i;
      outstanding_q <= outstanding_q + OutstandingW'(issue_i) - OutstandingW'(complete_i);
    end
  end

  assign stop_o = hold_q;

  // A grant can change a stream's lowest serial, so it starts the reads over.
  // The same edge that samples hold_i low drops quiet_o.
  assign settled = hold_q && hold_i && (outstanding_q == '0) && !busy_i && (stream_quiet_i == '1) &&
                   !grant_i;

  // One stream read per cycle, its start written one cycle later
  assign read = settled && (32'(step_q) < NumStreams);
  assign write = settled && (step_q != '0) && !quiet_q;
  assign read_stream = StreamW'(step_q);
  assign write_stream = StreamW'(step_q - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q  <= '0;
      quiet_q <= 1'b0;
    end else if (!settled) begin
      step_q  <= '0;
      quiet_q <= 1'b0;
    end else if (32'(step_q) < NumStreams) begin
      step_q <= step_q + 1'b1;
    end else begin
      quiet_q <= 1'b1;
    end
  end

  // Sequence number and serial per PU
  always_comb begin
    raddr        = {view_i[0].bank, view_i[0].pu};
    write_issued = view_i[0].issued;
    write_slot   = view_i[0].slot;
    write_held   = view_i[0].held;
    write_serial = view_i[0].serial;
    for (int s = 1; s < NumStreams; s++) begin
      if (read_stream == StreamW'(s)) begin
        raddr = {view_i[s].bank, view_i[s].pu};
      end
      if (write_stream == StreamW'(s)) begin
        write_issued = view_i[s].issued;
        write_slot   = view_i[s].slot;
        write_held   = view_i[s].held;
        write_serial = view_i[s].serial;
      end
    end
  end

  // The gates take shallow supersets of read and write, which leave out the
  // streams' quiet flags, the shared registers' busy and the grants, because
  // those arrive deep from the rest of the packer. The RAM and the start
  // registers have enables of their own, so the extra edges change nothing.
  assign ram_en = stamp_i || (hold_q && hold_i && outstanding_q == '0 && 32'(step_q) < NumStreams);
  assign start_en = hold_q && step_q != '0 && !quiet_q;

  thb_clock_gate u_ram_gate (
      .clk_i,
      .en_i     (ram_en),
      .test_en_i(test_en_i),
      .clk_o    (ram_clk)
  );

  thb_ram_1r1w #(
      .Depth(2 ** StampAddrW),
      .Width($bits(thb_packer_stamp_t))
  ) u_stamps (
      .clk_i  (ram_clk),
      .re_i   (read),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (stamp_i),
      .waddr_i(stamp_addr_i),
      .wdata_i(stamp_data_i)
  );

  // Start of each stream: the PU of its next LU to send, else its next unit
  always_comb begin
    start_new = '0;
    if (write_issued) begin
      start_new.valid  = 1'b1;
      start_new.serial = rdata.serial;
      start_new.seq    = rdata.seq;
      start_new.slot   = write_slot;
    end else begin
      start_new.valid  = write_held;
      start_new.serial = write_held ? write_serial : '0;
      start_new.seq    = seq_next_i;
    end
  end

  thb_clock_gate u_start_gate (
      .clk_i,
      .en_i     (start_en),
      .test_en_i(test_en_i),
      .clk_o    (start_clk)
  );

  always_ff @(posedge start_clk) begin
    for (int s = 0; s < NumStreams; s++) begin
      if (write && (write_stream == StreamW'(s))) begin
        start_q[s] <= start_new;
      end
    end
  end

  assign quiet_o = quiet_q;

  always_comb begin
    snapshot_o          = '0;
    snapshot_o.seq_next = seq_next_i;
    for (int s = 0; s < NumStreams; s++) begin
      snapshot_o.start[s] = start_q[s];
    end
  end

  // Assertions
  `THB_ASSERT(outstanding_bound, 32'(outstanding_q) <= NumTags)
  `THB_ASSERT(complete_outstanding, complete_i |-> (outstanding_q != '0) || issue_i)
  `THB_ASSERT(quiet_with_hold, quiet_o |-> hold_q)
  `THB_ASSERT(quiet_no_issue, quiet_o |-> !issue_i && !stamp_i)
  `THB_ASSERT_PAST(quiet_stable, quiet_o && settled |=> $stable(snapshot_o))
  `THB_ASSERT(no_stamp_in_hold, hold_q |-> !stamp_i)
  `THB_ASSERT_KNOWN(known_quiet, quiet_o)
  `THB_ASSERT(clock_for_ram, stamp_i || read |-> ram_en)
  `THB_ASSERT(clock_for_start, write |-> start_en)

endmodule
