// Simulation model of the fakeram7_64x256 macro
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[64];

`ifndef SYNTHESIS
  // Random bits for power-up and undefined read data
  function automatic logic [255:0] noise();
    logic [255:0] bits;
    for (int word = 0; word < 8; word++) begin
      bits[word*32+:32] = $urandom();
    end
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
