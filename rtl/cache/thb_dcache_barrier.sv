// Flush-all and invalidate-all engine
//
// A barrier taken from a client first waits until the cache is empty, while no
// other request is taken. Invalidate-all then clears the line state in one
// cycle. Flush-all sends one flush step per set into S0, repeating a set while
// S2 reports more dirty lines there, then waits until no write-back is in
// flight before it answers.
module thb_dcache_barrier
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Barrier request taken from a client
    input logic                   accept_i,
    input logic                   inval_i,
    input logic [    ClientW-1:0] client_i,
    input logic [CacheReqIdW-1:0] id_i,
    input logic                   empty_i,
    input logic                   cut_i,

    // Flush steps
    input  logic        room_i,
    output logic        step_valid_o,
    output thb_dc_set_t step_set_o,
    input  logic        step_taken_i,
    input  logic        step_done_i,
    input  logic        step_again_i,
    input  logic        step_wait_i,

    // Write-backs and the pipeline
    input logic wb_release_i,
    input logic wb_error_i,
    input logic wb_idle_i,
    input logic flush_loss_i,
    input logic pipe_busy_i,
    input logic wb_stall_i,

    output logic idle_o,
    output logic busy_o,
    output logic inval_all_o,
    output logic flush_start_o,

    // Response
    output logic                                rsp_o,
    output logic              [    ClientW-1:0] rsp_client_o,
    output logic              [CacheReqIdW-1:0] rsp_id_o,
    output thb_cache_status_e                   rsp_status_o
);

  `include "thb_assert.svh"

  typedef enum logic [2:0] {
    BarrierIdle  = 3'd0,
    BarrierInval = 3'd1,
    BarrierFlush = 3'd2,
    BarrierDrain = 3'd3,
    BarrierWait  = 3'd4
  } barrier_state_e;

  barrier_state_e                   state_q;
  logic                             inval_q;
  logic                             start;
  logic                             start_inval;
  logic           [    ClientW-1:0] client_q;
  logic           [CacheReqIdW-1:0] id_q;
  thb_dc_set_t                      set_q;
  logic                             busy_q;
  logic                             hold_q;
  logic                             loss_q;
  logic                             axi_err_q;
  logic                             stop;
  logic                             cut;

  assign idle_o = state_q == BarrierIdle;
  assign inval_all_o = state_q == BarrierInval;

  // Start at once when the cache is already empty
  assign start = (accept_i || (state_q == BarrierWait)) && empty_i;
  assign start_inval = accept_i ? inval_i : inval_q;
  assign flush_start_o = start && !start_inval;
  assign step_valid_o = (state_q == BarrierFlush) && !busy_q && !hold_q && room_i;
  assign step_set_o = set_q;

  // A write-back stall ends a flush at once. Its own writes are all answered
  // by then, because a flushed line whose write fails is released, not refused.
  assign stop = wb_stall_i && !pipe_busy_i &&
      (((state_q == BarrierFlush) && !busy_q) || (state_q == BarrierDrain));

  // A block-table request that waits for a slot in the stall would keep the
  // cache from draining for as long as the stall lasts, and every client
  // would wait behind the barrier. So once nothing else is left, a flush-all
  // answers its error at once and an invalidate-all runs, both ahead of it.
  assign cut = (state_q == BarrierWait) && !empty_i && cut_i;

  assign rsp_o = inval_all_o || ((state_q == BarrierDrain) && wb_idle_i && !pipe_busy_i) || stop ||
      (cut && !inval_q);
  // The clock is needed only where something can change. A flush waiting for a
  // slot, and the drain, go on when a write-back response arrives.
  assign busy_o = rsp_o || ((state_q == BarrierWait) && (empty_i || cut)) || step_valid_o ||
      ((state_q == BarrierFlush) && busy_q);

  assign rsp_client_o = client_q;
  assign rsp_id_o = id_q;

  always_comb begin
    rsp_status_o = CacheOk;
    if ((state_q == BarrierDrain) || stop || cut) begin
      if (loss_q) begin
        rsp_status_o = CacheErrEcc;
      end else if (axi_err_q || stop || cut) begin
        rsp_status_o = CacheErrAxi;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= BarrierIdle;
      inval_q   <= 1'b0;
      client_q  <= '0;
      id_q      <= '0;
      set_q     <= '0;
      busy_q    <= 1'b0;
      hold_q    <= 1'b0;
      loss_q    <= 1'b0;
      axi_err_q <= 1'b0;
    end else begin
      case (state_q)
        BarrierIdle: begin
          if (accept_i) begin
            state_q   <= BarrierWait;
            inval_q   <= inval_i;
            client_q  <= client_i;
            id_q      <= id_i;
            set_q     <= '0;
            busy_q    <= 1'b0;
            hold_q    <= 1'b0;
            loss_q    <= 1'b0;
            axi_err_q <= 1'b0;
          end
        end
        BarrierInval: begin
          state_q <= BarrierIdle;
        end
        BarrierWait: begin
          if (cut) begin
            state_q <= inval_q ? BarrierInval : BarrierIdle;
          end
        end
        BarrierFlush: begin
          if (stop) begin
            state_q <= BarrierIdle;
          end
          if (step_taken_i) begin
            busy_q <= 1'b1;
          end
          // A slot released in the same cycle may have freed the held line
          if (step_done_i) begin
            busy_q <= 1'b0;
            hold_q <= step_wait_i && !wb_release_i;
            if (!step_again_i && !step_wait_i) begin
              set_q <= set_q + 1'b1;
              if (set_q == thb_dc_set_t'(NumSets - 1)) begin
                state_q <= BarrierDrain;
              end
            end
          end else if (wb_release_i) begin
            hold_q <= 1'b0;
          end
        end
        default: begin
          if (rsp_o) begin
            state_q <= BarrierIdle;
          end
        end
      endcase

      if (start) begin
        state_q <= start_inval ? BarrierInval : BarrierFlush;
      end

      // Errors count from the start, as before acceptance
      if ((state_q != BarrierIdle) && (state_q != BarrierWait)) begin
        if (flush_loss_i) begin
          loss_q <= 1'b1;
        end
        if (wb_error_i) begin
          axi_err_q <= 1'b1;
        end
      end
    end
  end

  // Assertions
  `THB_ASSERT(accept_only_when_idle, accept_i |-> idle_o)
  `THB_ASSERT(inval_on_empty_cache, inval_all_o |-> empty_i || cut_i)
  `THB_ASSERT(one_step_at_a_time, step_taken_i |-> step_valid_o)
  `THB_ASSERT(step_done_while_flushing, step_done_i |-> (state_q == BarrierFlush) && busy_q)
  `THB_COVER(barrier_ahead_of_waiting_block_request, cut)

endmodule
