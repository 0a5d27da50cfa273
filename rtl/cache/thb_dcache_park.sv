// Park buffer of requests waiting on an MSHR
//
// A parked request keeps its whole payload in a small RAM and its MSHR number
// and age in flops. Entries turn ready when their MSHR enters replay and leave
// oldest first, which keeps the requests of one line in arrival order. The
// oldest ready entry is read one cycle ahead and offered as the replay
// candidate until S0 takes it.
module thb_dcache_park
  import thb_pkg::*;
  import thb_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Park from S2, and a client operation in S2 that may park
    input logic                       park_i,
    input logic                       park_early_i,
    input logic         [MshrIdW-1:0] park_mshr_i,
    input logic                       park_ready_i,
    input thb_dc_park_t               park_payload_i,

    // MSHR entering replay
    input logic               wake_i,
    input logic [MshrIdW-1:0] wake_mshr_i,

    // Replay candidate
    output logic                       cand_valid_o,
    output logic         [MshrIdW-1:0] cand_mshr_o,
    output thb_dc_park_t               cand_o,
    input  logic                       cand_take_i,

    output logic [ParkCountW-1:0] free_count_o,
    output logic                  empty_o,
    output logic                  ready_any_o
);

  `include "thb_assert.svh"

  localparam int unsigned PayloadW = $bits(thb_dc_park_t);

  logic [NumParkEntries-1:0]                     valid_q;
  logic [NumParkEntries-1:0]                     ready_q;
  logic [NumParkEntries-1:0][       MshrIdW-1:0] mshr_q;
  logic [NumParkEntries-1:0][NumParkEntries-1:0] older_q;
  logic [    ParkCountW-1:0]                     free_count_q;
  logic                                          cand_valid_q;
  logic [      ParkIdxW-1:0]                     cand_idx_q;

  logic [NumParkEntries-1:0]                     eligible;
  logic [NumParkEntries-1:0]                     oldest;
  logic [      ParkIdxW-1:0]                     oldest_idx;
  logic [      ParkIdxW-1:0]                     free_idx;
  logic                                          keep;
  logic                                          taken;
  logic                                          read_en;
  logic                                          room;
  logic                                          write_en;
  logic [      ParkIdxW-1:0]                     read_idx;
  logic [      PayloadW-1:0]                     read_data;

  assign taken = cand_valid_q && cand_take_i;

  // The free entry is written ahead of the late park, which only sets its valid
  // bit. Nothing reads an entry that is not valid.
  assign room = valid_q != '1;
  assign write_en = park_early_i && room;
  assign keep = cand_valid_q && !cand_take_i;

  // First free entry
  always_comb begin
    free_idx = '0;
    for (int entry = NumParkEntries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_idx = ParkIdxW'(entry);
      end
    end
  end

  // Oldest ready entry other than the one leaving now
  always_comb begin
    for (int entry = 0; entry < NumParkEntries; entry++) begin
      eligible[entry] = valid_q[entry] && ready_q[entry] &&
          !(cand_valid_q && (cand_idx_q == ParkIdxW'(entry)));
    end
    oldest_idx = '0;
    for (int entry = 0; entry < NumParkEntries; entry++) begin
      oldest[entry] = eligible[entry];
      for (int other = 0; other < NumParkEntries; other++) begin
        if (eligible[other] && older_q[other][entry]) begin
          oldest[entry] = 1'b0;
        end
      end
      if (oldest[entry]) begin
        oldest_idx = oldest_idx | ParkIdxW'(entry);
      end
    end
  end

  assign read_en  = keep || (eligible != '0);
  assign read_idx = keep ? cand_idx_q : oldest_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      ready_q      <= '0;
      mshr_q       <= '0;
      older_q      <= '0;
      free_count_q <= ParkCountW'(NumParkEntries);
      cand_valid_q <= 1'b0;
      cand_idx_q   <= '0;
    end else begin
      for (int entry = 0; entry < NumParkEntries; entry++) begin
        if (wake_i && valid_q[entry] && (mshr_q[entry] == wake_mshr_i)) begin
          ready_q[entry] <= 1'b1;
        end
      end

      if (taken) begin
        valid_q[cand_idx_q] <= 1'b0;
        ready_q[cand_idx_q] <= 1'b0;
      end

      if (park_i) begin
        valid_q[free_idx] <= 1'b1;
        ready_q[free_idx] <= park_ready_i;
      end
      if (room) begin
        mshr_q[free_idx] <= park_mshr_i;
        for (int other = 0; other < NumParkEntries; other++) begin
          older_q[free_idx][other] <= 1'b0;
          older_q[other][free_idx] <= valid_q[other];
        end
      end

      // Both neighbours come from the flops, the late park only selects
      if (park_i && !taken) begin
        free_count_q <= free_count_q - ParkCountW'(1);
      end else if (taken && !park_i) begin
        free_count_q <= free_count_q + ParkCountW'(1);
      end
      cand_valid_q <= read_en;
      cand_idx_q   <= read_idx;
    end
  end

  thb_ram_1r1w #(
      .Depth(NumParkEntries),
      .Width(PayloadW)
  ) u_payload (
      .clk_i,
      .re_i   (read_en),
      .raddr_i(read_idx),
      .rdata_o(read_data),
      .we_i   (write_en),
      .waddr_i(free_idx),
      .wdata_i(park_payload_i)
  );

  assign cand_valid_o = cand_valid_q;
  assign cand_mshr_o  = mshr_q[cand_idx_q];
  assign cand_o       = thb_dc_park_t'(read_data);
  assign free_count_o = free_count_q;
  assign empty_o      = valid_q == '0;
  assign ready_any_o  = (valid_q & ready_q) != '0;

  // Assertions
  `THB_ASSERT(park_has_room, park_i |-> !valid_q[free_idx])
  `THB_ASSERT(park_written_early, park_i |-> write_en)
  `THB_ASSERT(oldest_onehot, $onehot0(oldest))
  `THB_ASSERT(candidate_is_parked, cand_valid_q |-> valid_q[cand_idx_q] && ready_q[cand_idx_q])
  `THB_ASSERT(free_count_matches, free_count_q == ParkCountW'(NumParkEntries - $countones(valid_q)))
  `THB_ASSERT_HANDSHAKE(candidate_stable, cand_valid_o, cand_take_i, {cand_mshr_o, cand_o})
  `THB_ASSERT(candidate_known, !cand_valid_o || !$isunknown(cand_o))

endmodule
