// Register file macro model, 128 x 64

module fakeregfile_128x64 (
  input             rclk,
  input             ren_in,
  input      [ 6:0] raddr_in,
  output reg [63:0] rdata_out,
  input             wclk,
  input             wen_in,
  input      [ 6:0] waddr_in,
  input      [63:0] wdata_in,
  input      [63:0] wmask_in
);

  // Enables and mask bits are taken as active high, because the Liberty view
  // gives no polarity. A read and a write of one row on the same edge return
  // the old word.
  reg [63:0] mem[0:127];

  // Read, output held while ren_in is low
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Write the bits selected by the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
