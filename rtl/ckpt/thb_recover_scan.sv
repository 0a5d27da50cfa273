// Recovery, placement of the first-unit scan
//
// Each unit-0 OOB of a data PB (or the OOB of the unit that stands for an
// unreadable unit 0) goes through three stages: the serial is taken relative
// to its stream's floor, checked against PB_COUNT, and the PB lands in a small
// FIFO as (stream, index, PBN). The FIFO drains into masked cache writes
// of one array entry each. A PB whose unit 0 reads erased, one that was
// erased here, and one without any unit that reads OK go to a second FIFO
// instead, which drains into BlkErased or BlkBad operations once the block
// table has rebuilt. Completions are throttled by a ready flop that leaves
// room for everything already in the stages.
module thb_recover_scan
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                               clear_i,
    input logic [      PbnW-1:0]              pb_count_i,
    input logic [NumStreams-1:0][SerialW-1:0] floor_i,
    input logic [NumStreams-1:0][  AddrW-1:0] base_i,

    // Unit-0 OOB reads
    input  logic                            cpl_valid_i,
    output logic                            cpl_ready_o,
    input  thb_flash_status_e               cpl_status_i,
    input  thb_stream_e                     cpl_stream_i,
    input  logic              [SerialW-1:0] cpl_serial_i,
    input  logic              [   SeqW-1:0] cpl_seq_i,
    input  logic                            cpl_first_i,
    input  logic                            cpl_last_i,
    input  logic                            cpl_erase_i,
    // PB n reads with tag n mod 64 and only the last 64 issued can be in
    // flight. The tag and the next PBN to issue therefore give the PB.
    input  logic              [   TagW-1:0] cpl_tag_i,
    input  logic              [   PbnW-1:0] issue_next_i,

    // Entry writes
    output logic                 write_valid_o,
    output logic [LineAddrW-1:0] write_line_o,
    output logic [LineBytes-1:0] write_byte_en_o,
    output logic [DirEntryW-1:0] write_entry_o,
    input  logic                 write_take_i,

    // PBs for BlkErased, or for BlkBad with bad set
    output logic            erased_valid_o,
    output logic [PbnW-1:0] erased_pbn_o,
    output logic            erased_bad_o,
    input  logic            erased_take_i,

    // Entries per stream up to the highest placed index, and the newest unit
    output logic [NumStreams-1:0][PbnW:0] count_o,
    output logic                          seq_valid_o,
    output logic [      SeqW-1:0]         seq_high_o,

    output logic empty_o,
    output logic work_o
);

  `include "thb_assert.svh"

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned LevelW = $clog2(FifoDepth + 1);
  localparam int unsigned IndexW = PbnW;
  localparam int unsigned StreamW = 2;
  localparam int unsigned EntryBytes = 4;
  localparam int unsigned StreamCodes = 1 << StreamW;

  // The serial minus the floor is split: the low LowW bits are subtracted in
  // one stage, and the high bits only have to equal the floor's, or the
  // floor's plus the borrow
  localparam int unsigned LowW = PbnW + 1;
  localparam int unsigned HighW = SerialW - LowW;

  typedef struct packed {
    logic [LineAddrW-1:0] line;
    logic [LineWordW-1:0] word;
    logic [PbnW-1:0]      pbn;
  } place_t;

  typedef struct packed {
    logic            bad;
    logic [PbnW-1:0] pbn;
  } pb_op_t;

  logic                                take;
  logic                                a_take_q;
  logic                                a_ok_q;
  logic                                a_erased_status_q;
  logic                                a_ckpt_q;
  logic                                a_first_q;
  logic                                a_last_q;
  logic                                a_erase_q;
  logic                                a_valid;
  logic                                a_erased;
  logic                                a_bad;
  logic   [    StreamW-1:0]            a_stream_q;
  logic   [       LowW-1:0]            a_serial_q;
  logic   [       LowW-1:0]            a_floor_q;
  logic                                a_high_same_q;
  logic                                a_high_next_q;
  logic   [       SeqW-1:0]            a_seq_q;
  logic   [       TagW-1:0]            a_tag_q;
  logic   [       PbnW-1:0]            a_next_q;
  logic   [       TagW-1:0]            a_back;
  logic                                b_valid_q;
  logic                                b_erased_q;
  logic                                b_bad_q;
  pb_op_t                              op_out;
  logic   [    StreamW-1:0]            b_stream_q;
  logic   [         LowW:0]            b_diff_q;
  logic                                b_high_same_q;
  logic                                b_high_next_q;
  logic                                b_in_range;
  logic   [       PbnW-1:0]            b_pbn_q;
  logic                                c_valid_q;
  place_t                              c_q;
  logic   [    StreamW-1:0]            c_stream_q;
  logic   [     IndexW-1:0]            c_index_q;
  logic                                fifo_ready;
  logic                                fifo_valid;
  place_t                              fifo_out;
  logic   [     LevelW-1:0]            level;
  logic                                pop;
  logic                                out_valid_q;
  place_t                              out_q;
  logic   [     LevelW-1:0]            erased_level;
  logic   [           31:0]            in_stages;
  logic                                erased_ready;
  logic                                ready_q;
  logic                                ready_d;
  logic   [StreamCodes-1:0][   PbnW:0] count_q;
  logic   [StreamCodes-1:0][ LowW-1:0] floor_low_all;
  logic   [StreamCodes-1:0][HighW-1:0] floor_high_all;
  logic   [StreamCodes-1:0][HighW-1:0] floor_next_all;
  logic   [StreamCodes-1:0][AddrW-1:0] base_all;
  logic                                seq_valid_q;
  logic   [       SeqW-1:0]            seq_high_q;

  assign take   = cpl_valid_i && cpl_ready_o;

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  assign a_back = a_next_q[TagW-1:0] - a_tag_q - 1'b1;

  // Stream code 3 never gets this far, and reads the last stream's values
  for (genvar s = 0; s < StreamCodes; s++) begin : g_stream_code
    localparam int unsigned Source = s < NumStreams ? s : NumStreams - 1;
    assign floor_low_all[s]  = floor_i[Source][LowW-1:0];
    assign floor_high_all[s] = floor_i[Source][SerialW-1:LowW];
    assign floor_next_all[s] = floor_i[Source][SerialW-1:LowW] + 1'b1;
    assign base_all[s]       = base_i[Source];
  end

  // The completion is classified from its registers. An erase's completion,
  // an erased unit, and an unreadable unit 1,023 end a PB that is not placed.
  assign a_valid = a_take_q && !a_erase_q && a_ok_q && !a_ckpt_q;
  assign a_erased = a_take_q && (a_erase_q || a_erased_status_q || (!a_ok_q && a_last_q));
  assign a_bad = a_erase_q ? !a_ok_q : !(a_erased_status_q && a_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_take_q   <= 1'b0;
      b_valid_q  <= 1'b0;
      b_erased_q <= 1'b0;
      c_valid_q  <= 1'b0;
    end else begin
      a_take_q   <= take;
      b_valid_q  <= a_valid;
      b_erased_q <= a_erased;
      c_valid_q  <= b_valid_q && b_in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      a_stream_q <= cpl_stream_i;
      a_floor_q <= floor_low_all[cpl_stream_i];
      a_serial_q <= cpl_serial_i[LowW-1:0];
      a_high_same_q <= cpl_serial_i[SerialW-1:LowW] == floor_high_all[cpl_stream_i];
      a_high_next_q <= cpl_serial_i[SerialW-1:LowW] == floor_next_all[cpl_stream_i];
      a_seq_q <= cpl_seq_i;
      a_tag_q <= cpl_tag_i;
      a_next_q <= issue_next_i;
      a_ok_q <= cpl_status_i == FlashOk;
      a_erased_status_q <= cpl_status_i == FlashErased;
      a_ckpt_q <= cpl_stream_i == StreamCkpt;
      a_first_q <= cpl_first_i;
      a_last_q <= cpl_last_i;
      a_erase_q <= cpl_erase_i;
    end
    if (a_take_q) begin
      b_stream_q <= a_stream_q;
      b_diff_q   <= {1'b0, a_serial_q} - {1'b0, a_floor_q};
      b_high_same_q <= a_high_same_q;
      b_high_next_q <= a_high_next_q;
      b_pbn_q    <= a_next_q - PbnW'(a_back) - 1'b1;
      b_bad_q    <= a_bad;
    end
    if (b_valid_q) begin
      c_stream_q <= b_stream_q;
      c_index_q <= b_diff_q[PbnW-1:0];
      {c_q.line, c_q.word} <= (LineAddrW + LineWordW)'((base_all[b_stream_q] +
          AddrW'({b_diff_q[PbnW-1:0], 2'b00})) >> 2);
      c_q.pbn <= b_pbn_q;
    end
  end

  // In range when the whole difference lies in 0 to PB_COUNT - 1: the high
  // bits must cancel against the borrow out of the low ones
  assign b_in_range = (b_diff_q[LowW] ? b_high_next_q : b_high_same_q) && b_diff_q[LowW-1:PbnW] == '0 &&
      b_diff_q[PbnW-1:0] < pb_count_i;

  // Highest placed index per stream, and the newest unit seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      seq_valid_q <= 1'b0;
      seq_high_q  <= '0;
    end else begin
      if (clear_i) begin
        count_q     <= '0;
        seq_valid_q <= 1'b0;
      end else begin
        if (c_valid_q && (PbnW + 1)'(c_index_q) >= count_q[c_stream_q]) begin
          count_q[c_stream_q] <= (PbnW + 1)'(c_index_q) + 1'b1;
        end
        if (a_valid && (!seq_valid_q || a_seq_q > seq_high_q)) begin
          seq_valid_q <= 1'b1;
          seq_high_q  <= a_seq_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO and entry writes
  // ---------------------------------------------------------------------------
  thb_fifo #(
      .T    (place_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i,
      .rst_ni,
      .push_valid_i(c_valid_q),
      .push_ready_o(fifo_ready),
      .push_i      (c_q),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (pop),
      .pop_o       (fifo_out),
      .level_o     (level)
  );

  // PBs for BlkErased and BlkBad
  thb_fifo #(
      .T    (pb_op_t),
      .Depth(FifoDepth)
  ) u_erased_fifo (
      .clk_i,
      .rst_ni,
      .push_valid_i(b_erased_q),
      .push_ready_o(erased_ready),
      .push_i      ('{bad: b_bad_q, pbn: b_pbn_q}),
      .pop_valid_o (erased_valid_o),
      .pop_ready_i (erased_take_i),
      .pop_o       (op_out),
      .level_o     (erased_level)
  );

  assign erased_pbn_o = op_out.pbn;
  assign erased_bad_o = op_out.bad;

  assign pop = fifo_valid && (!out_valid_q || write_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (pop) begin
      out_valid_q <= 1'b1;
    end else if (write_take_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_q <= fifo_out;
    end
  end

  assign write_valid_o = out_valid_q;
  assign write_line_o = out_q.line;
  assign write_byte_en_o = LineBytes'({EntryBytes{1'b1}}) << {out_q.word, 2'b00};
  assign write_entry_o = {1'b1, 1'b0, out_q.pbn};

  // ---------------------------------------------------------------------------
  // Completion flow control
  // ---------------------------------------------------------------------------
  // A completion taken now reaches a FIFO up to three cycles later, and one
  // more may be taken before the flop falls. The flop leaves room for both in
  // either FIFO, whichever kind the completions turn out to be.
  assign in_stages = 32'(a_take_q) + 32'(b_valid_q || b_erased_q) + 32'(c_valid_q) + 32'(take);
  assign ready_d = 32'(level) + in_stages <= FifoDepth - 2 &&
      32'(erased_level) + in_stages <= FifoDepth - 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d && !clear_i;
    end
  end

  assign cpl_ready_o = ready_q;
  assign count_o = count_q[NumStreams-1:0];
  assign seq_valid_o = seq_valid_q;
  assign seq_high_o = seq_high_q;
  assign empty_o = !a_take_q && !b_valid_q && !c_valid_q && !fifo_valid && !out_valid_q &&
      !b_erased_q && !erased_valid_o;
  assign work_o = clear_i || take || a_take_q || b_valid_q || c_valid_q || pop || ready_q != ready_d ||
      b_erased_q || erased_take_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `THB_ASSERT(fifo_never_full, c_valid_q |-> fifo_ready)
  `THB_ASSERT(erased_fifo_never_full, b_erased_q |-> erased_ready)
  `THB_ASSERT_PAST(write_stable, write_valid_o && !write_take_i |=> write_valid_o && $stable(out_q))
  `THB_ASSERT(index_in_range, c_valid_q |-> c_index_q < pb_count_i)
  `THB_ASSERT(stream_is_data, c_valid_q |-> c_stream_q < StreamW'(NumStreams))
  `THB_COVER(completions_throttled, cpl_valid_i && !cpl_ready_o)
  `THB_COVER(below_floor, b_valid_q && !b_in_range)
  `THB_COVER(borrow_into_high, b_valid_q && b_in_range && b_diff_q[LowW])
  `THB_COVER(erased_throttled, cpl_valid_i && !cpl_ready_o && erased_valid_o && !erased_take_i)
  `THB_COVER(pb_sent_bad, b_erased_q && b_bad_q)

endmodule
