// Two-entry output queue of the update engine
//
// The entries are written on the gated clock, which runs whenever something is
// pushed, and the pointers run on the free clock, so the port can take an entry
// while the engine's clock is off. The engine sees a freed entry a cycle later,
// and with two entries the port still has the next one in that cycle.
module thb_update_queue #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    input logic clk_free_i,
    input logic clk_en_i,
    input logic rst_ni,

    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    output logic             full_o,

    output logic             valid_o,
    input  logic             ready_i,
    output logic [Width-1:0] data_o
);

  `include "thb_assert.svh"

  logic [1:0][Width-1:0] entry_q;
  logic wr_ptr_q;
  logic rd_ptr_q;
  logic [1:0] count_q;
  logic push;
  logic pop;

  assign push = push_i && clk_en_i && (count_q != 2'd2);
  assign pop  = (count_q != '0) && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else if (push_i && (count_q != 2'd2)) begin
      if (wr_ptr_q) begin
        entry_q[1] <= data_i;
      end else begin
        entry_q[0] <= data_i;
      end
    end
  end

  always_ff @(posedge clk_free_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= !wr_ptr_q;
      end
      if (pop) begin
        rd_ptr_q <= !rd_ptr_q;
      end
      count_q <= count_q + 2'(push) - 2'(pop);
    end
  end

  assign full_o  = (count_q == 2'd2);
  assign valid_o = (count_q != '0);
  assign data_o  = rd_ptr_q ? entry_q[1] : entry_q[0];

  `THB_ASSERT_CLK(push_enabled, push_i |-> clk_en_i, clk_free_i, rst_ni)
  `THB_ASSERT_CLK(push_has_room, push_i |-> count_q != 2'd2, clk_free_i, rst_ni)
  `THB_ASSERT_PAST_CLK(head_stable, valid_o && !ready_i |=> valid_o && $stable(data_o), clk_free_i,
                       rst_ni)

endmodule
