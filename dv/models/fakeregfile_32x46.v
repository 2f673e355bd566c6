// Simulation model of the fakeregfile_32x46 register file macro

module fakeregfile_32x46 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out
);

  reg [45:0] mem[0:31];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read one word, old data on a same-address collision. The output is unknown in every cycle
  // without a read.
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
    else rdata_out <= 'x;
  end

endmodule
