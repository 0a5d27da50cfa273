// Position of the lowest or highest one of a vector, as a tree of 2:1 picks
module thb_update_prio #(
    parameter int unsigned Width  = 64,
    parameter bit          Lowest = 1'b1,

    localparam int unsigned IdxW = $clog2(Width)
) (
    input  logic [Width-1:0] bits_i,
    output logic             found_o,
    output logic [ IdxW-1:0] index_o
);

  `include "thb_assert.svh"

  localparam int unsigned Levels = IdxW;

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Width >> level;
    logic [Nodes-1:0] found;
    logic [Nodes-1:0][IdxW-1:0] index;

    if (level == 0) begin : g_leaf
      assign found = bits_i;
      for (genvar node = 0; node < Nodes; node++) begin : g_zero
        assign index[node] = '0;
      end
    end else begin : g_node
      for (genvar node = 0; node < Nodes; node++) begin : g_pick
        logic low_found;
        logic high_found;
        logic take_high;
        logic [IdxW-1:0] pick_index;
        assign low_found   = g_level[level-1].found[2*node];
        assign high_found  = g_level[level-1].found[2*node+1];
        assign take_high   = Lowest ? !low_found : high_found;
        assign found[node] = low_found || high_found;
        always_comb begin
          pick_index = take_high ? g_level[level-1].index[2*node+1] :
              g_level[level-1].index[2*node];
          pick_index[level-1] = take_high;
        end
        assign index[node] = pick_index;
      end
    end
  end

  assign found_o = g_level[Levels].found[0];
  assign index_o = g_level[Levels].index[0];

  `THB_ASSERT_INIT(width_power_of_two, (1 << IdxW) == Width)

endmodule
