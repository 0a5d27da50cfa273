// Next state of one PB after its entry was read and its bucket list computed
module thb_blocks_decide
  import thb_pkg::*;
  import thb_blocks_pkg::*;
(
    input  logic                          valid_i,
    input  thb_blk_calc_t                 calc_i,
    input  logic            [BucketW-1:0] list_i,
    input  thb_blk_action_t               slot_action_i,
    output thb_blk_action_t               action_o,
    output logic                          write_o,
    output logic                          list_o,
    output logic                          drop_o,
    output logic                          free_drop_o,
    output logic                          bad_o
);

  thb_blk_calc_t c;
  logic          write;
  logic          to_list;
  logic          drop;
  logic          free_drop;

  assign c = calc_i;

  // The slot number only travels with the entry
  logic unused_slot;
  assign unused_slot = ^c.slot;

  always_comb begin
    action_o            = slot_action_i;
    action_o.unlink     = 1'b0;
    action_o.pool       = 1'b0;
    action_o.link       = 1'b0;
    action_o.push       = 1'b0;
    action_o.fresh      = 1'b0;
    action_o.reopen     = 1'b0;
    action_o.prev       = c.prev;
    action_o.next       = c.next;
    action_o.old_bucket = c.bucket;
    action_o.new_bucket = list_i;
    action_o.counts     = counts_word(c.maxpgs, c.curpgs);
    action_o.status     = status_word(c.bucket, c.state, c.pending);
    write               = 1'b0;
    to_list             = 1'b0;
    drop                = 1'b0;
    free_drop           = 1'b0;

    unique case (c.cls)
      // Counts change in every state that can hold LUs. A closed PB joins the
      // lists when nothing is pending, and a listed one moves when its list
      // changes. A bad PB keeps following its LUs but stays off every list.
      ClassCount: begin
        unique case (c.state)
          PbOpen, PbVictim, PbBad: write = 1'b1;
          PbClosed: begin
            if (c.pending == '0) begin
              to_list         = 1'b1;
              action_o.link   = 1'b1;
              action_o.status = status_word(list_i, PbListed, c.pending);
            end else begin
              write = 1'b1;
            end
          end
          PbListed: begin
            if (list_i != c.bucket) begin
              to_list         = 1'b1;
              action_o.unlink = 1'b1;
              action_o.link   = 1'b1;
              action_o.status = status_word(list_i, PbListed, c.pending);
            end else begin
              write = 1'b1;
            end
          end
          default:                 drop = 1'b1;
        endcase
      end

      // A victim that GC parks goes to list 1,023, where no victim request
      // looks, until its next count operation moves it
      ClassClose: begin
        if (c.state == PbVictim) begin
          to_list             = 1'b1;
          action_o.link       = 1'b1;
          action_o.new_bucket = ParkBucket;
          action_o.status     = status_word(ParkBucket, PbListed, c.pending);
        end else if (c.state != PbOpen) begin
          drop = 1'b1;
        end else if (c.pending == '0) begin
          to_list         = 1'b1;
          action_o.link   = 1'b1;
          action_o.status = status_word(list_i, PbListed, c.pending);
        end else begin
          write           = 1'b1;
          action_o.status = status_word(c.bucket, PbClosed, c.pending);
        end
      end

      ClassBad: begin
        action_o.status = status_word(c.bucket, PbBad, c.pending);
        unique case (c.state)
          // Stays linked in the pool and is dropped when it reaches the head
          PbFree: begin
            write     = 1'b1;
            free_drop = 1'b1;
          end
          PbOpen, PbClosed, PbVictim, PbImage, PbAside: write = 1'b1;
          PbListed: begin
            to_list         = 1'b1;
            action_o.unlink = 1'b1;
          end
          default:                                      drop = 1'b1;
        endcase
      end

      ClassErased: begin
        action_o.counts = '0;
        action_o.status = status_word('0, PbFree, '0);
        unique case (c.state)
          PbOpen, PbClosed, PbVictim, PbImage, PbAside: begin
            to_list       = 1'b1;
            action_o.push = 1'b1;
          end
          PbListed: begin
            to_list         = 1'b1;
            action_o.unlink = 1'b1;
            action_o.push   = 1'b1;
          end
          default: drop = 1'b1;
        endcase
      end

      // Reopened by recovery: off every list and the pool, counts cleared. A PB
      // already open with the same serial keeps its counts, because the image
      // counted its units from before the checkpoint.
      ClassRecover: begin
        action_o.counts = '0;
        action_o.status = status_word(c.bucket, PbOpen, '0);
        action_o.reopen = 1'b1;
        unique case (c.state)
          PbOpen: begin
            if (c.same_serial) begin
              drop = 1'b1;
            end else begin
              to_list = 1'b1;
            end
          end
          PbFree: begin
            to_list         = 1'b1;
            free_drop       = 1'b1;
            action_o.unlink = 1'b1;
            action_o.pool   = 1'b1;
          end
          PbClosed, PbVictim, PbImage: to_list = 1'b1;
          PbListed: begin
            to_list         = 1'b1;
            action_o.unlink = 1'b1;
          end
          default:                     drop = 1'b1;
        endcase
      end

      // An emptied victim waits off every list for a checkpoint
      ClassAside: begin
        if (c.state == PbVictim) begin
          write           = 1'b1;
          action_o.status = status_word('0, PbAside, c.pending);
        end else begin
          drop = 1'b1;
        end
      end

      // Rebuild walk: the image's links are stale, so every entry joins its
      // list or the pool afresh. A victim's counts kept following its LUs
      // after it left its bucket, so it joins the list of its counts. A
      // listed PB keeps its bucket, because a parked victim sits on 1,023
      // above its counts. An aside PB was emptied before the image's quiet
      // point, so it goes to list 0 and GC sets it aside again.
      ClassRebuild: begin
        unique case (c.state)
          PbFree: begin
            to_list         = 1'b1;
            action_o.push   = 1'b1;
            action_o.counts = '0;
            action_o.status = status_word('0, PbFree, '0);
          end
          PbOpen: begin
            if (c.maxpgs == '0) begin
              to_list         = 1'b1;
              action_o.push   = 1'b1;
              action_o.counts = '0;
              action_o.status = status_word('0, PbFree, '0);
            end else begin
              drop = 1'b1;
            end
          end
          PbListed: begin
            to_list             = 1'b1;
            action_o.link       = 1'b1;
            action_o.new_bucket = c.bucket;
            action_o.status     = status_word(c.bucket, PbListed, c.pending);
          end
          PbVictim: begin
            to_list         = 1'b1;
            action_o.link   = 1'b1;
            action_o.status = status_word(list_i, PbListed, c.pending);
          end
          PbAside: begin
            to_list             = 1'b1;
            action_o.link       = 1'b1;
            action_o.new_bucket = '0;
            action_o.status     = status_word('0, PbListed, c.pending);
          end
          default: drop = 1'b1;
        endcase
      end

      default: drop = 1'b1;
    endcase
  end

  assign write_o     = valid_i && write;
  assign list_o      = valid_i && to_list;
  assign drop_o      = valid_i && drop;
  assign free_drop_o = valid_i && free_drop;
  assign bad_o       = valid_i && c.cls == ClassBad && c.state != PbBad;

endmodule
