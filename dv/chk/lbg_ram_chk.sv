// Address range of one RAM port
module lbg_ram_chk #(
    parameter int unsigned Depth     = 256,
    parameter int unsigned AddrWidth = 8
) (
    input logic                 clk,
    input logic                 en,
    input logic [AddrWidth-1:0] addr
);

  logic armed_q;

  // The RAM has no reset, so the check starts on the first idle clock of the port, which the
  // reset of every user gives
  initial armed_q = 1'b0;

  always @(posedge clk) begin
    if (!en) begin
      armed_q <= 1'b1;
    end
  end

  // Words past Depth exist in a macro tile but not in the flop version
  addr_in_range :
  assert property (@(posedge clk) disable iff (!armed_q) en |-> 32'(addr) < Depth)
  else $error("lbg_ram: address %0d outside depth %0d", addr, Depth);

endmodule
