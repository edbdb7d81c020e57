// Cover point of the normal-equation accumulator: a saturated accumulator
module lbg_cover_accum (
    input logic clk,
    input logic rst_n,
    input logic saturated
);

  cov_accum_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) saturated);

endmodule
