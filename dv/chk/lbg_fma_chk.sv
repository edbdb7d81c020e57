// Timing and result rules of lbg_fp32_fma
module lbg_fma_chk
  import lbg_adapt_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input lbg_fma_req_t req,
    input lbg_fma_rsp_t rsp
);

  localparam logic [Fp32Width-1:0] DefaultNan = 32'h7FC0_0000;

  // Requests and their tags delayed by the stated latency. The reset is sampled here because
  // the properties below are disabled by the same signal.
  logic [FmaLatency:1]                  sent_q;
  logic [FmaLatency:1][FmaTagWidth-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q <= {sent_q[FmaLatency-1:1], req.valid};
    end
    tag_q <= {tag_q[FmaLatency-1:1], req.tag};
  end

  request_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req.valid))
  else $error("lbg_fp32_fma: unknown request valid");

  request_known :
  assert property (@(posedge clk) disable iff (!rst_n) req.valid |-> !$isunknown(req))
  else $error("lbg_fp32_fma: unknown operand or tag in a request");

  response_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rsp.valid))
  else $error("lbg_fp32_fma: unknown response valid");

  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.valid |-> !$isunknown(rsp))
  else $error("lbg_fp32_fma: unknown result or tag in a response");

  response_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.valid == sent_q[FmaLatency])
  else $error("lbg_fp32_fma: response not exactly %0d clocks after its request", FmaLatency);

  response_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.valid |-> rsp.tag == tag_q[FmaLatency])
  else $error("lbg_fp32_fma: response tag is not its request's");

  // Every NaN that leaves the unit is the default NaN
  default_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp.valid && rsp.result[30:23] == '1 && rsp.result[22:0] != '0 |->
                   rsp.result == DefaultNan)
  else $error("lbg_fp32_fma: NaN result %08h is not the default NaN", rsp.result);

endmodule
