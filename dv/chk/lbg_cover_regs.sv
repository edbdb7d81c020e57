// Cover points of the APB slave: an error answer and a reset inside a transfer
module lbg_cover_regs (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr
);

  cov_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && pready && pslverr);

  // A transfer open at one edge and reset by the next. No disable here, because the point is
  // the reset itself, and it lands between edges.
  cov_apb_reset_in_transfer :
  cover property (@(posedge clk) (rst_n && psel && !(penable && pready)) ##1 !rst_n);

endmodule
