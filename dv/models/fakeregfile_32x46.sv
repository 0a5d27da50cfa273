// Simulation model of the fakeregfile_32x46 macro
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  logic [45:0] mem[32];

`ifndef SYNTHESIS
  // Random bits for power-up and undefined read data
  function automatic logic [45:0] noise();
    logic [45:0] bits;
    bits[31:0]  = $urandom();
    bits[45:32] = 14'($urandom());
    return bits;
  endfunction

  initial begin
    for (int row = 0; row < 32; row++) begin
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
