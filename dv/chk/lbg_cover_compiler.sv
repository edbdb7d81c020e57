// Cover points of the LUT compiler: a saturated entry and a compile held above the data
module lbg_cover_compiler (
    input logic clk,
    input logic rst_n,
    input logic saturated,
    input logic held
);

  cov_compiler_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) saturated);

  cov_compiler_held :
  cover property (@(posedge clk) disable iff (!rst_n) held);

endmodule
