// Cover points of the solver: a pivot failure and a non-finite result
module lbg_cover_solver (
    input logic clk,
    input logic rst_n,
    input logic pivot_fail,
    input logic nonfinite
);

  cov_solver_pivot_fail :
  cover property (@(posedge clk) disable iff (!rst_n) pivot_fail);

  cov_solver_nonfinite :
  cover property (@(posedge clk) disable iff (!rst_n) nonfinite);

endmodule
