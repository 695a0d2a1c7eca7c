// Register file macro model
module fakeregfile_64x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out
);
  reg [63:0] mem[0:63];
  integer word;

  // Write the masked bits, and lose the whole array on an unknown enable or address
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < 64; word = word + 1) mem[word] <= 64'bx;
    end
  end

  // Register the read, which returns the old word when the same address is written
  always @(posedge rclk) begin
    if (ren_in === 1'b1) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= 64'bx;
  end
endmodule
