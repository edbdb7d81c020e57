// Behavioural simulation model of the ASAP7 fakeregfile_128x64 macro
module fakeregfile_128x64 #(
    localparam int unsigned Words     = 128,
    localparam int unsigned Bits      = 64,
    localparam int unsigned AddrWidth = 7
) (
    input  logic                 rclk,
    input  logic                 wclk,
    input  logic                 ren_in,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] raddr_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [     Bits-1:0] wdata_in,
    input  logic [     Bits-1:0] wmask_in,
    output logic [     Bits-1:0] rdata_out
);

  logic [Bits-1:0] mem_q[Words];

  // Bits with a mask of one are written
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the word written on the same edge returns the old word, and rdata_out changes
  // only on a read
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
