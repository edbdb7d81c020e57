// Error stage of the observation model: the accumulator queue credits and the outputs in flight
module lbg_obs_model_chk
  import lbg_adapt_pkg::*;
#(
    parameter  int unsigned XeDepth      = 32,
    localparam int unsigned XeCountWidth = $clog2(XeDepth + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            err_take,
    input logic                            err_output_beat,
    input logic                            xe_push,
    input logic         [XeCountWidth-1:0] xe_count_q,
    input logic         [XeCountWidth-1:0] xe_level,
    input logic                            model_align_beat_ready,
    input lbg_ml_beat_t                    model_quality_beat
);

  localparam int unsigned FlightWidth = $clog2(ErrorLatency + 2);

  // Outputs credited at the take and not yet in the queue
  logic [FlightWidth-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightWidth'(err_take && err_output_beat) - FlightWidth'(xe_push);
    end
  end

  controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {err_take, err_output_beat, xe_push, xe_count_q, model_align_beat_ready}
  ))
  else $error("lbg_obs_model: unknown take, push or credit count");

  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) xe_count_q <= XeCountWidth'(XeDepth))
  else $error("lbg_obs_model: %0d credits used of %0d", xe_count_q, XeDepth);

  // Every credited output reaches the queue within the stage's latency, and nothing else does
  flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q <= FlightWidth'(ErrorLatency))
  else $error("lbg_obs_model: %0d outputs in flight", flight_q);

  credits_cover_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      XeCountWidth'(flight_q) + xe_level == xe_count_q)
  else
    $error(
        "lbg_obs_model: credits %0d for %0d in flight and %0d queued",
        xe_count_q,
        flight_q,
        xe_level
    );

  push_with_quality :
  assert property (@(posedge clk) disable iff (!rst_n) xe_push == model_quality_beat.valid)
  else $error("lbg_obs_model: accumulator and quality outputs differ");

endmodule
