// Simulation model of the fakeram7_2048x39 macro
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

`ifndef SYNTHESIS
  // Random bits for power-up and undefined read data
  function automatic logic [38:0] noise();
    logic [38:0] bits;
    bits[31:0]  = $urandom();
    bits[38:32] = 7'($urandom());
    return bits;
  endfunction

  initial begin
    for (int row = 0; row < 2048; row++) begin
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
