// Simulation model of the fakeram7_128x64 macro
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[128];

`ifndef SYNTHESIS
  // Random bits for power-up and undefined read data
  function automatic logic [63:0] noise();
    logic [63:0] bits;
    for (int word = 0; word < 2; word++) begin
      bits[word*32+:32] = $urandom();
    end
    return bits;
  endfunction

  initial begin
    for (int row = 0; row < 128; row++) begin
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
