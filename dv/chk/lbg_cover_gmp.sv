// Cover point of the GMP actuator: a saturated output sample
module lbg_cover_gmp (
    input logic clk,
    input logic rst_n,
    input logic saturated
);

  cov_actuator_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) saturated);

endmodule
