// Sequencer of the update engine
//
// The next state of a group and the start pulses of the steps. Each state
// waits for its own condition, and a failure sends the group to the free step
// with its result. The walk starts once the old maps are decoded, and the ppa
// lines go on arriving through the steps up to the write, so a memory error on
// one of them can end any of those steps. The group then drains its cache
// requests and fails.
module thb_update_seq
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    // For the assertions only
    input logic clk_i,
    input logic rst_ni,

    input thb_upd_state_e state_i,

    input logic take_first_i,
    input logic take_last_i,
    input logic granted_i,
    input logic creq_take_i,
    input logic creq_empty_i,
    input logic quiet_i,
    input logic rsp_dir_i,
    input logic rsp_cas_i,
    input logic rsp_err_i,
    input logic scrub_stale_i,
    input logic old_zero_i,
    input logic old_beyond_i,
    input logic fetch_err_i,
    input logic dec_corrupt_i,
    input logic dec_maps_done_i,
    input logic walk_done_i,
    input logic walk_corrupt_i,
    input logic fin_done_i,
    input logic size_done_i,
    input logic alloc_rsp_valid_i,
    input logic alloc_ok_i,
    input logic emit_done_i,
    input logic write_err_i,
    input logic free_done_i,
    input logic fin_pass_done_i,

    output thb_upd_state_e  state_o,
    output logic            dir_read_o,
    output logic            cas_send_o,
    output logic            alloc_raise_o,
    output logic            release_o,
    output logic            dec_start_o,
    output logic            dec_empty_o,
    output logic            dec_abort_o,
    output logic            walk_start_o,
    output logic            fin_start_o,
    output logic            size_start_o,
    output logic            emit_start_o,
    output logic            fin_pass_start_o,
    output logic            fail_set_o,
    output thb_upd_result_e fail_result_o
);

  `include "thb_assert.svh"

  always_comb begin
    state_o          = state_i;
    dir_read_o       = 1'b0;
    cas_send_o       = 1'b0;
    alloc_raise_o    = 1'b0;
    release_o        = 1'b0;
    dec_start_o      = 1'b0;
    dec_empty_o      = 1'b0;
    dec_abort_o      = 1'b0;
    walk_start_o     = 1'b0;
    fin_start_o      = 1'b0;
    size_start_o     = 1'b0;
    emit_start_o     = 1'b0;
    fin_pass_start_o = 1'b0;
    fail_set_o       = 1'b0;
    fail_result_o    = GroupOk;

    unique case (state_i)
      StIdle: begin
        if (take_first_i) begin
          state_o = take_last_i ? StLock : StTake;
        end
      end
      StTake: begin
        if (take_last_i) begin
          state_o = StLock;
        end
      end
      StLock: begin
        dir_read_o = granted_i;
        if (granted_i && creq_take_i) begin
          state_o = StDirWait;
        end
      end
      StDirWait: begin
        if (rsp_dir_i) begin
          if (rsp_err_i) begin
            fail_set_o    = 1'b1;
            fail_result_o = GroupErrMem;
            state_o       = StFree;
          end else begin
            state_o = StDirGo;
          end
        end
      end
      StDirGo: begin
        if (scrub_stale_i) begin
          state_o = StFree;
        end else if (old_zero_i) begin
          dec_start_o = 1'b1;
          dec_empty_o = 1'b1;
          state_o = StFetch;
        end else if (old_beyond_i) begin
          fail_set_o    = 1'b1;
          fail_result_o = GroupErrDesc;
          state_o       = StFree;
        end else begin
          dec_start_o = 1'b1;
          state_o = StFetch;
        end
      end
      StFetch: begin
        if (fetch_err_i || dec_corrupt_i) begin
          dec_abort_o = quiet_i;
          if (quiet_i) begin
            fail_set_o    = 1'b1;
            fail_result_o = fetch_err_i ? GroupErrMem : GroupErrDesc;
            state_o       = StFree;
          end
        end else if (dec_maps_done_i) begin
          walk_start_o = 1'b1;
          state_o    = StWalk;
        end
      end
      StWalk: begin
        if (fetch_err_i) begin
          state_o = StDrain;
        end else if (walk_done_i) begin
          if (walk_corrupt_i) begin
            fail_set_o    = 1'b1;
            fail_result_o = GroupErrDesc;
            state_o       = StFree;
          end else begin
            fin_start_o  = 1'b1;
            size_start_o = 1'b1;
            state_o      = StFinal;
          end
        end
      end
      StFinal: begin
        if (fetch_err_i) begin
          state_o = StDrain;
        end else if (fin_done_i) begin
          state_o = StSize;
        end
      end
      StSize: begin
        if (fetch_err_i) begin
          state_o = StDrain;
        end else if (size_done_i) begin
          alloc_raise_o = 1'b1;
          state_o       = StAllocWait;
        end
      end
      StAllocWait: begin
        if (alloc_rsp_valid_i) begin
          if (!alloc_ok_i) begin
            state_o = StAllocFail;
          end else if (fetch_err_i) begin
            state_o = StDrain;
          end else begin
            emit_start_o = 1'b1;
            state_o      = StEmit;
          end
        end
      end
      StAllocFail: begin
        fail_set_o    = 1'b1;
        fail_result_o = GroupErrHeap;
        state_o       = StFree;
      end
      StEmit: begin
        if (fetch_err_i) begin
          state_o = StDrain;
        end else if (emit_done_i) begin
          state_o = StWriteWait;
        end
      end
      StDrain: begin
        if (quiet_i && creq_empty_i) begin
          dec_abort_o   = 1'b1;
          fail_set_o    = 1'b1;
          fail_result_o = GroupErrMem;
          state_o       = StFree;
        end
      end
      StWriteWait: begin
        if (quiet_i && creq_empty_i) begin
          if (write_err_i || fetch_err_i) begin
            fail_set_o    = 1'b1;
            fail_result_o = GroupErrMem;
            state_o       = StFree;
          end else begin
            cas_send_o = 1'b1;
            if (creq_take_i) begin
              state_o = StCasWait;
            end
          end
        end
      end
      StCasWait: begin
        if (rsp_cas_i) begin
          if (rsp_err_i) begin
            fail_set_o    = 1'b1;
            fail_result_o = GroupErrMem;
          end
          if (free_done_i) begin
            fin_pass_start_o = 1'b1;
            state_o          = StFinish;
          end else begin
            state_o = StFree;
          end
        end
      end
      StFree: begin
        if (free_done_i) begin
          fin_pass_start_o = 1'b1;
          state_o          = StFinish;
        end
      end
      StFinish: begin
        if (fin_pass_done_i) begin
          release_o = 1'b1;
          state_o   = StIdle;
        end
      end
      default: state_o = StIdle;
    endcase
  end

  `THB_ASSERT_KNOWN(state_known, state_o)

endmodule
