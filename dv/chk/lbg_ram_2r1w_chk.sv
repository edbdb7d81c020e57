// Usage rule of lbg_ram_2r1w: no port reads the word that the same clock writes
module lbg_ram_2r1w_chk #(
    parameter int unsigned AddrWidth = 8
) (
    input logic                 clk,
    input logic                 write_en,
    input logic [AddrWidth-1:0] write_addr,
    input logic                 read_a_en,
    input logic [AddrWidth-1:0] read_a_addr,
    input logic                 read_b_en,
    input logic [AddrWidth-1:0] read_b_addr
);

  // The RAM has no reset, so the check starts on the first clock without a write, which the
  // reset of every user gives
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk) begin
    if (!write_en) begin
      armed_q <= 1'b1;
    end
  end

  read_a_meets_write :
  assert property (@(posedge clk) disable iff (!armed_q)
      write_en && read_a_en |-> read_a_addr != write_addr)
  else $error("lbg_ram_2r1w: port A reads word %0d in the clock that writes it", read_a_addr);

  read_b_meets_write :
  assert property (@(posedge clk) disable iff (!armed_q)
      write_en && read_b_en |-> read_b_addr != write_addr)
  else $error("lbg_ram_2r1w: port B reads word %0d in the clock that writes it", read_b_addr);

endmodule
