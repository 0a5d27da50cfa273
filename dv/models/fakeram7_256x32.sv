// Simulation model of the fakeram7_256x32 macro
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem[256];

`ifndef SYNTHESIS
  // Random bits for power-up and undefined read data
  function automatic logic [31:0] noise();
    logic [31:0] bits;
    bits[31:0] = $urandom();
    return bits;
  endfunction

  initial begin
    for (int row = 0; row < 256; row++) begin
      mem[row] = noise();
    end
    rd_out = noise();
  end
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
`ifndef SYNTHESIS
        // Read data is undefined after a write
        rd_out <= noise();
`endif
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
