// Old ppa RAM in two banks of even and odd rows
//
// Every read returns the addressed row and the one after it, so the writer can
// copy sixteen entries a cycle. The walk and the canonical-form step use the
// first row only. The decoder writes an even row and the odd one after it in
// the same cycle.
module thb_update_ppa
  import thb_pkg::*;
  import thb_update_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             re_i,
    input  logic              [ PpaRowW-1:0] raddr_i,
    output thb_upd_ppa_row_t                 rdata_o,
    output thb_upd_ppa_row_t                 rdata_next_o,
    input  logic              [         1:0] we_i,
    input  logic              [PpaPairW-1:0] waddr_i,
    input  thb_upd_ppa_pair_t                wdata_i
);

  `include "thb_assert.svh"

  localparam int unsigned BankRows = PpaRows / 2;
  localparam int unsigned BankAddrW = PpaRowW - 1;

  // The odd bank holds row raddr or raddr + 1 at the same index. The even
  // bank's index steps on when raddr is odd, and wraps past the last row,
  // whose next row is never used.
  logic [BankAddrW-1:0] even_raddr;
  logic [BankAddrW-1:0] odd_raddr;
  thb_upd_ppa_row_t even_rdata;
  thb_upd_ppa_row_t odd_rdata;
  logic odd_first_q;

  assign even_raddr = raddr_i[PpaRowW-1:1] + BankAddrW'(raddr_i[0]);
  assign odd_raddr  = raddr_i[PpaRowW-1:1];

  thb_ram_1r1w #(
      .Depth(BankRows),
      .Width($bits(thb_upd_ppa_row_t))
  ) u_even (
      .clk_i,
      .re_i,
      .raddr_i(even_raddr),
      .rdata_o(even_rdata),
      .we_i   (we_i[0]),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i[0])
  );

  thb_ram_1r1w #(
      .Depth(BankRows),
      .Width($bits(thb_upd_ppa_row_t))
  ) u_odd (
      .clk_i,
      .re_i,
      .raddr_i(odd_raddr),
      .rdata_o(odd_rdata),
      .we_i   (we_i[1]),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i[1])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_first_q <= 1'b0;
    end else if (re_i) begin
      odd_first_q <= raddr_i[0];
    end
  end

  assign rdata_o      = odd_first_q ? odd_rdata : even_rdata;
  assign rdata_next_o = odd_first_q ? even_rdata : odd_rdata;

  `THB_ASSERT_KNOWN(read_known, re_i)
  `THB_ASSERT(write_addr_known, (we_i != '0) |-> !$isunknown(waddr_i))

endmodule
