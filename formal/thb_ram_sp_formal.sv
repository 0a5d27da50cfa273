// Stand-in single-port RAM for the cache proof: two rows, selected by the
// lowest address bit. The harness keeps every address below 2, where this is
// exact, and the proof then needs no arrays.
module thb_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,

    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AddrW-1:0] addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] row0_q;
  logic [Width-1:0] row1_q;
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i && !addr_i[0]) row0_q <= wdata_i;
    if (en_i && we_i && addr_i[0]) row1_q <= wdata_i;
    if (en_i && !we_i) rdata_q <= addr_i[0] ? row1_q : row0_q;
  end

  assign rdata_o = rdata_q;

endmodule
