// Cover point of the LUT compiler: a saturated entry
module lbg_cover_compiler (
    input logic clk,
    input logic rst_n,
    input logic saturated
);

  cov_compiler_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) saturated);

endmodule
