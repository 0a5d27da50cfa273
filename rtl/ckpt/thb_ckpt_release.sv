// Checkpoint release
//
// Walks a list of image PBs, one entry at a time: a PB with a failed program
// is retired at once, every other one is erased, and each erase completion
// becomes BlkErased or BlkBad on the block-table port. Completions wait while
// the last operation has not been taken. GC's released victims are erased the
// same way after the list, and each take is reported to GC from a flop in the
// next cycle.
module thb_ckpt_release
  import thb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // The list: its length, and whether it is a failed attempt's, whose PBs
    // with a failed program are retired unerased
    input logic            active_i,
    input logic [PbnW-1:0] count_i,
    input logic            attempt_i,
    input logic [     1:0] bad_pb_valid_i,
    input logic [PbnW-1:0] bad_pb_i      [2],

    // List reads, answered the cycle after
    output logic            list_re_o,
    output logic [PbnW-1:0] idx_o,
    input  logic [PbnW-1:0] list_rdata_i,

    // GC's released victims, one at a time
    input  logic aside_valid_i,
    output logic aside_erase_o,
    output logic aside_take_o,
    input  logic cpl_aside_i,
    output logic op_aside_o,

    // Erases and their completions
    input  logic            cmd_free_i,
    output logic            erase_o,
    input  logic            tags_idle_i,
    input  logic            cpl_valid_i,
    input  logic            cpl_take_i,
    input  logic            cpl_ok_i,
    input  logic [PbnW-1:0] cpl_pbn_i,
    output logic            work_o,
    output logic            end_o,

    // Block-table operations
    output logic        op_valid_o,
    input  logic        op_ready_i,
    output thb_blk_op_t op_o
);

  `include "thb_assert.svh"

  logic        [PbnW-1:0] idx_q;
  logic                   read_q;
  logic                   have_q;
  logic                   bad_now;
  logic                   direct;
  logic                   walk_done;
  logic                   op_valid_q;
  thb_blk_op_t            op_q;
  logic                   op_from_cpl;
  logic                   op_aside_q;
  logic                   started_q;
  logic                   settled_q;
  logic                   take_q;
  logic                   taken_q;
  logic                   aside_erase;
  logic                   list_idle;
  logic                   image_erase;

  // GC's offer comes from a flop and shows the end of a checkpoint two cycles
  // after the release starts. After an erase its offer stays up until the take
  // reaches GC and is low in the cycle after, so we look at it from the third
  // cycle of the release and skip the two cycles after each erase.
  assign walk_done = idx_q == count_i;
  assign list_idle = active_i && walk_done && !read_q && !have_q && settled_q && !take_q &&
      !taken_q;
  assign list_re_o = active_i && !read_q && !have_q && !walk_done;
  assign idx_o = idx_q;
  assign bad_now = active_i && have_q && attempt_i &&
      ((bad_pb_valid_i[0] && bad_pb_i[0] == idx_q) || (bad_pb_valid_i[1] && bad_pb_i[1] == idx_q));
  assign direct = bad_now && !op_valid_q && !cpl_valid_i;
  assign aside_erase = list_idle && aside_valid_i && cmd_free_i;
  assign aside_erase_o = aside_erase;
  assign aside_take_o = take_q;
  assign image_erase = active_i && have_q && !bad_now && cmd_free_i;
  assign erase_o = image_erase || aside_erase;
  assign op_from_cpl = cpl_take_i && active_i;
  assign end_o = list_idle && !aside_valid_i && tags_idle_i && !op_valid_q;
  assign work_o = read_q || bad_now || erase_o || list_re_o || (op_valid_o && op_ready_i) || end_o ||
      (active_i && !settled_q) || take_q || taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      settled_q <= 1'b0;
      take_q    <= 1'b0;
      taken_q   <= 1'b0;
    end else begin
      started_q <= active_i;
      settled_q <= active_i && started_q;
      take_q    <= aside_erase;
      taken_q   <= take_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_q      <= '0;
      read_q     <= 1'b0;
      have_q     <= 1'b0;
      op_valid_q <= 1'b0;
    end else begin
      if (!active_i) begin
        idx_q  <= '0;
        read_q <= 1'b0;
        have_q <= 1'b0;
      end else begin
        read_q <= list_re_o;
        if (read_q) begin
          have_q <= 1'b1;
        end else if (image_erase || direct) begin
          have_q <= 1'b0;
          idx_q  <= idx_q + 1'b1;
        end
      end

      if (op_from_cpl || direct) begin
        op_valid_q <= 1'b1;
      end else if (op_ready_i) begin
        op_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_from_cpl) begin
      op_q.op    <= cpl_ok_i ? BlkErased : BlkBad;
      op_q.pbn   <= cpl_pbn_i;
      op_aside_q <= cpl_aside_i;
    end else if (direct) begin
      op_q.op    <= BlkBad;
      op_q.pbn   <= list_rdata_i;
      op_aside_q <= 1'b0;
    end
    op_q.serial <= '0;
    op_q.count  <= '0;
  end

  assign op_valid_o = op_valid_q;
  assign op_o = op_valid_q ? op_q : '0;
  assign op_aside_o = op_valid_q && op_aside_q;

  // Assertions
  `THB_ASSERT_KNOWN(active_known, active_i)
  `THB_ASSERT(one_step, !(erase_o && direct))
  `THB_ASSERT(aside_after_list, aside_erase |-> !have_q && !read_q)
  // GC drops one entry per take pulse, so a take must never repeat
  `THB_ASSERT(take_once, aside_take_o |-> !aside_erase)
  `THB_ASSERT(no_cpl_with_op, op_from_cpl |-> !op_valid_q)
  `THB_ASSERT_HANDSHAKE(op_stable, op_valid_o, op_ready_i, op_o)
  `THB_COVER(retired_unerased, direct)
  `THB_COVER(op_waits, op_valid_q && !op_ready_i)

endmodule
