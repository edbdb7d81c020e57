// Pipelined binary32 fused multiply-add, rsp.result = req.a * req.b + req.c rounded once to
// nearest even, one operation per clock and a fixed latency of FmaLatency clocks. Subnormal a
// and b are normalized first, so the product always has its leading one in its top two bits.
// The addend is aligned in a 75-bit window against the product, the sum is formed by three
// 25-bit chunks with both carry-ins, and a marker bit at the subnormal boundary limits the
// normalization shift. Every NaN result is the default NaN.
module lbg_fp32_fma
  import lbg_adapt_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  lbg_fma_req_t req,
    output lbg_fma_rsp_t rsp
);

  localparam int unsigned WindowWidth = 75;
  localparam int unsigned NormWidth = 80;
  localparam int unsigned ExpCalcWidth = 12;
  localparam int unsigned Stages = 13;

  if (Stages != FmaLatency) begin : g_latency_check
    $error("lbg_fp32_fma pipeline depth differs from FmaLatency");
  end

  logic                           sum_round_valid;
  logic        [ FmaTagWidth-1:0] sum_round_tag;
  logic        [ WindowWidth-1:0] sum_round_magnitude;
  logic        [   NormWidth-1:0] sum_round_marker;
  logic                           sum_round_sticky;
  logic signed [ExpCalcWidth-1:0] sum_round_window_exp;
  logic                           sum_round_sign;
  logic                           sum_round_special;
  lbg_fp32_t                      sum_round_special_value;

  lbg_fp32_fma_sum #(
      .WindowWidth (WindowWidth),
      .NormWidth   (NormWidth),
      .ExpCalcWidth(ExpCalcWidth)
  ) u_sum (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .req                    (req),
      .sum_round_valid        (sum_round_valid),
      .sum_round_tag          (sum_round_tag),
      .sum_round_magnitude    (sum_round_magnitude),
      .sum_round_marker       (sum_round_marker),
      .sum_round_sticky       (sum_round_sticky),
      .sum_round_window_exp   (sum_round_window_exp),
      .sum_round_sign         (sum_round_sign),
      .sum_round_special      (sum_round_special),
      .sum_round_special_value(sum_round_special_value)
  );

  lbg_fp32_fma_round #(
      .WindowWidth (WindowWidth),
      .NormWidth   (NormWidth),
      .ExpCalcWidth(ExpCalcWidth)
  ) u_round (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sum_round_valid        (sum_round_valid),
      .sum_round_tag          (sum_round_tag),
      .sum_round_magnitude    (sum_round_magnitude),
      .sum_round_marker       (sum_round_marker),
      .sum_round_sticky       (sum_round_sticky),
      .sum_round_window_exp   (sum_round_window_exp),
      .sum_round_sign         (sum_round_sign),
      .sum_round_special      (sum_round_special),
      .sum_round_special_value(sum_round_special_value),
      .rsp                    (rsp)
  );

endmodule
