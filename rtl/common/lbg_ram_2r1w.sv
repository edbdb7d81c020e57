// Two-read one-write RAM wrapper
//
// Two lbg_ram_1r1w copies take every write, and each serves one read port, so the tiling and
// the macros are those of lbg_ram_1r1w. Each read port shows its word one clock after its read
// enable and holds it until its next read. The user must never read a word in the clock that
// writes it. The flops and the macro models would return the old word, but the register-file
// macros promise nothing for that case, and the bound checker flags it.
module lbg_ram_2r1w #(
    parameter  int unsigned Depth     = 64,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 write_en,
    input  logic [AddrWidth-1:0] write_addr,
    input  logic [    Width-1:0] write_data,
    input  logic                 read_a_en,
    input  logic [AddrWidth-1:0] read_a_addr,
    output logic [    Width-1:0] read_a_data,
    input  logic                 read_b_en,
    input  logic [AddrWidth-1:0] read_b_addr,
    output logic [    Width-1:0] read_b_data
);

  lbg_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_copy_a (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_a_en),
      .read_addr (read_a_addr),
      .read_data (read_a_data)
  );

  lbg_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_copy_b (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_b_en),
      .read_addr (read_b_addr),
      .read_data (read_b_data)
  );

endmodule
