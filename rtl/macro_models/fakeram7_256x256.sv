// Behavioural simulation model of the ASAP7 fakeram7_256x256 macro
module fakeram7_256x256 #(
    localparam int unsigned Words     = 256,
    localparam int unsigned Bits      = 256,
    localparam int unsigned AddrWidth = 8
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [     Bits-1:0] wd_in,
    output logic [     Bits-1:0] rd_out
);

  logic [Bits-1:0] mem_q[Words];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // rd_out changes only on a read
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule
