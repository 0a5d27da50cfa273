// Simulation model of the fakeram7_64x21 macro
module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  logic [20:0] mem[64];

`ifndef SYNTHESIS
  // Random bits for power-up and undefined read data
  function automatic logic [20:0] noise();
    logic [20:0] bits;
    bits[20:0] = 21'($urandom());
    return bits;
  endfunction

  initial begin
    for (int row = 0; row < 64; row++) begin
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
