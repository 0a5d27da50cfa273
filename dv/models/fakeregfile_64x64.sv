// Simulation model of the fakeregfile_64x64 macro
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[64];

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
    for (int row = 0; row < 64; row++) begin
      mem[row] = noise();
    end
    rdata_out = noise();
  end
`endif

  // A read of the row written on the same edge sees the old data
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
