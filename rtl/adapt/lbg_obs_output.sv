// Outputs of the observation model toward the quality monitor and the accumulator
//
// The filtered error of each processed sample is registered with x and the main-lobe signal
// x + e for the quality monitor, and the same beat is queued for the accumulator stream. The
// stream sends seven history beats of x ahead of the processed samples of a pass. Its queue
// is credited, so the error stage takes a beat only while a place is left for the output that
// the beat will give, and a slow accumulator only slows the apply pass.
module lbg_obs_output
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
#(
    parameter int unsigned XeDepth = 32
) (
    input logic clk,
    input logic rst_n,

    // Filtered error and the queue credit
    input  logic         model_output_valid,
    input  lbg_iq_t      model_output_error,
    input  lbg_iq_t      model_output_x,
    input  lbg_obs_tag_t model_output_tag,
    input  logic         model_output_credit,
    output logic         output_model_ready,

    // Quality monitor
    output lbg_ml_beat_t output_model_quality,

    // Accumulator stream and its x history
    input  logic         model_output_hist_valid,
    input  lbg_iq_t      model_output_hist_x,
    output lbg_xe_beat_t output_model_accum,
    input  logic         model_output_accum_ready
);

  localparam int unsigned WideWidth = 40;
  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned HistDepth = 8;
  localparam int unsigned XeCountWidth = $clog2(XeDepth + 1);
  localparam int unsigned HistCountWidth = $clog2(HistSamples + 1);
  localparam logic [XeCountWidth-1:0] XeCredits = XeCountWidth'(XeDepth);
  localparam logic [HistCountWidth-1:0] HistLast = HistCountWidth'(HistSamples);

  typedef logic signed [WideWidth-1:0] wide_t;

  typedef struct packed {
    logic    last;
    lbg_iq_t x;
    lbg_iq_t e;
  } xe_body_t;

  function automatic logic signed [SampleWidth-1:0] sat_sample(input wide_t value);
    if (value > wide_t'(32767)) return 16'sh7FFF;
    if (value < -wide_t'(32768)) return 16'sh8000;
    return value[SampleWidth-1:0];
  endfunction

  // Main-lobe signal of the processed samples
  logic signed [DiffWidth-1:0] err_main_i;
  logic signed [DiffWidth-1:0] err_main_q;
  logic err_valid_s18_q;
  logic err_first_s18_q;
  logic err_last_s18_q;
  lbg_iq_t err_x_s18_q;
  lbg_iq_t err_ml_s18_q;
  lbg_iq_t err_e_s18_q;

  assign err_main_i = DiffWidth'(model_output_x.i) + DiffWidth'(model_output_error.i);
  assign err_main_q = DiffWidth'(model_output_x.q) + DiffWidth'(model_output_error.q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_s18_q <= 1'b0;
    end else begin
      err_valid_s18_q <= model_output_valid && model_output_tag.output_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (model_output_valid) begin
      err_first_s18_q <= model_output_tag.output_first;
      err_last_s18_q <= model_output_tag.last;
      err_x_s18_q <= model_output_x;
      err_ml_s18_q.i <= sat_sample(wide_t'(err_main_i));
      err_ml_s18_q.q <= sat_sample(wide_t'(err_main_q));
      err_e_s18_q <= model_output_error;
    end
  end

  always_comb begin
    output_model_quality.valid = err_valid_s18_q;
    output_model_quality.first = err_first_s18_q;
    output_model_quality.last = err_last_s18_q;
    output_model_quality.x = err_x_s18_q;
    output_model_quality.ml = err_ml_s18_q;
    output_model_quality.e = err_e_s18_q;
  end

  // Accumulator queue and history queue
  xe_body_t xe_push_body;
  xe_body_t xe_pop_body;
  logic xe_push;
  logic xe_pop;
  logic xe_empty;
  logic xe_full;
  logic [$clog2(XeDepth+1)-1:0] xe_level;
  logic [XeCountWidth-1:0] xe_count_q;
  lbg_iq_t hist_pop_x;
  logic hist_pop;
  logic hist_empty;
  logic hist_full;
  logic [$clog2(HistDepth+1)-1:0] hist_level;
  logic [HistCountWidth-1:0] hist_sent_q;
  logic hist_phase;

  assign xe_push = err_valid_s18_q;
  assign xe_push_body.last = err_last_s18_q;
  assign xe_push_body.x = err_x_s18_q;
  assign xe_push_body.e = err_e_s18_q;

  lbg_fifo #(
      .Depth(XeDepth),
      .Width($bits(xe_body_t))
  ) u_xe_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (xe_push),
      .push_data(xe_push_body),
      .full     (xe_full),
      .pop      (xe_pop),
      .pop_data (xe_pop_body),
      .empty    (xe_empty),
      .level    (xe_level)
  );

  lbg_fifo #(
      .Depth(HistDepth),
      .Width(IqWidth)
  ) u_hist_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (model_output_hist_valid),
      .push_data(model_output_hist_x),
      .full     (hist_full),
      .pop      (hist_pop),
      .pop_data (hist_pop_x),
      .empty    (hist_empty),
      .level    (hist_level)
  );

  // Seven history beats, then the processed samples up to the last one
  assign hist_phase = hist_sent_q != HistLast;
  assign hist_pop = hist_phase && !hist_empty && model_output_accum_ready;
  assign xe_pop = !hist_phase && !xe_empty && model_output_accum_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_sent_q <= '0;
    end else if (hist_pop) begin
      hist_sent_q <= hist_sent_q + 1'b1;
    end else if (xe_pop && xe_pop_body.last) begin
      hist_sent_q <= '0;
    end
  end

  // Credits of the outputs in flight and queued
  assign output_model_ready = xe_count_q != XeCredits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xe_count_q <= '0;
    end else if (model_output_credit != xe_pop) begin
      xe_count_q <= xe_pop ? xe_count_q - 1'b1 : xe_count_q + 1'b1;
    end
  end

  always_comb begin
    output_model_accum.valid = hist_phase ? !hist_empty : !xe_empty;
    output_model_accum.hist = hist_phase;
    output_model_accum.last = !hist_phase && xe_pop_body.last;
    output_model_accum.x = hist_phase ? hist_pop_x : xe_pop_body.x;
    output_model_accum.e = hist_phase ? '0 : xe_pop_body.e;
  end

  // Queue flags are covered by the credits and checked by the binds
  logic unused_flags;
  assign unused_flags = ^{xe_full, xe_level, hist_full, hist_level};

endmodule
