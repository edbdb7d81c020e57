// Beat and result rules of lbg_quality
module lbg_quality_chk
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input lbg_ml_beat_t model_quality_beat,
    input logic         quality_adapt_done,
    input lbg_quality_t quality_adapt_result
);

  localparam int unsigned DoneDelay = 25;

  // Last beats delayed to their done, and whether a capture is open. The reset is sampled
  // here because the properties below are disabled by the same signal.
  logic [DoneDelay:1] last_q;
  logic               open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= '0;
      open_q <= 1'b0;
    end else begin
      last_q <= {last_q[DoneDelay-1:1], model_quality_beat.valid && model_quality_beat.last};
      if (model_quality_beat.valid) begin
        open_q <= !model_quality_beat.last;
      end
    end
  end

  beat_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(model_quality_beat.valid))
  else $error("lbg_quality: unknown beat valid");

  beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) model_quality_beat.valid |-> !$isunknown(
      model_quality_beat
  ))
  else $error("lbg_quality: unknown beat");

  // A capture opens with a first beat
  capture_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   model_quality_beat.valid && !open_q |-> model_quality_beat.first)
  else $error("lbg_quality: capture without a first beat");

  done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {quality_adapt_done, quality_adapt_result}
  ))
  else $error("lbg_quality: unknown done or result");

  done_timing :
  assert property (@(posedge clk) disable iff (!rst_n) quality_adapt_done == last_q[DoneDelay])
  else $error("lbg_quality: done not exactly %0d clocks after a last beat", DoneDelay);

  result_held :
  assert property (@(posedge clk) disable iff (!rst_n) !quality_adapt_done |-> $stable(
      quality_adapt_result
  ))
  else $error("lbg_quality: result changed without done");

endmodule
