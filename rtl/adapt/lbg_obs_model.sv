// Main-lobe observation model
//
// The equalizer filters the observation of every reader beat with the taps of the capture's
// chain and port. The error stage takes the aligned beats of the apply pass and forms the raw
// error ml - x, which the error low-pass filters, and the output stage sends e with x and the
// main-lobe signal x + e to the quality monitor and, behind seven history beats of x, to the
// accumulator stream. The output queue credits the error stage, so a slow accumulator only
// slows the apply pass.
module lbg_obs_model
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Equalizer in the reader's path
    input  lbg_eq_taps_t   adapt_model_eq_taps,
    input  lbg_eq_in_t     reader_model_eq,
    output lbg_pass_beat_t model_reader_eq,

    // Error stage settings
    input lbg_iq_t    adapt_model_weight,
    input logic       align_model_done,
    input lbg_cgain_t align_model_gain_inv,

    // Apply pass
    input  lbg_pass_beat_t align_model_beat,
    output logic           model_align_beat_ready,

    // Quality monitor
    output lbg_ml_beat_t model_quality_beat,

    // Accumulator stream and its x history
    input  logic         adapt_model_hist_valid,
    input  lbg_iq_t      adapt_model_hist_x,
    output lbg_xe_beat_t model_accum_beat,
    input  logic         accum_model_beat_ready
);

  // Accumulator queue entries, each a credit of the error stage
  localparam int unsigned XeDepth = 32;

  // Equalizer
  lbg_obs_equalizer u_equalizer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .model_equalizer_taps(adapt_model_eq_taps),
      .model_equalizer_beat(reader_model_eq),
      .equalizer_model_beat(model_reader_eq)
  );

  // Error stage
  logic         error_output_credit;
  logic         output_error_ready;
  logic         error_lowpass_valid_s9;
  lbg_iq_t      error_lowpass_raw_s9;
  lbg_iq_t      error_lowpass_x_s9;
  lbg_obs_tag_t error_lowpass_tag_s9;

  assign model_align_beat_ready = output_error_ready;

  lbg_obs_error u_error (
      .clk                  (clk),
      .rst_n                (rst_n),
      .model_error_weight   (adapt_model_weight),
      .model_error_gain_load(align_model_done),
      .model_error_gain_inv (align_model_gain_inv),
      .model_error_beat     (align_model_beat),
      .model_error_ready    (output_error_ready),
      .error_model_credit   (error_output_credit),
      .error_model_valid    (error_lowpass_valid_s9),
      .error_model_raw      (error_lowpass_raw_s9),
      .error_model_x        (error_lowpass_x_s9),
      .error_model_tag      (error_lowpass_tag_s9)
  );

  // Low-pass, with x taken to the filter centre beside it
  logic         lowpass_output_valid_s17;
  lbg_iq_t      lowpass_output_error_s17;
  lbg_iq_t      lowpass_output_x_s17;
  lbg_obs_tag_t lowpass_output_tag_s17;

  lbg_obs_lowpass #(
      .TagWidth($bits(lbg_obs_tag_t))
  ) u_lowpass (
      .clk                (clk),
      .rst_n              (rst_n),
      .model_lowpass_valid(error_lowpass_valid_s9),
      .model_lowpass_error(error_lowpass_raw_s9),
      .model_lowpass_x    (error_lowpass_x_s9),
      .model_lowpass_tag  (error_lowpass_tag_s9),
      .lowpass_model_valid(lowpass_output_valid_s17),
      .lowpass_model_error(lowpass_output_error_s17),
      .lowpass_model_x    (lowpass_output_x_s17),
      .lowpass_model_tag  (lowpass_output_tag_s17)
  );

  // Quality and accumulator outputs
  lbg_obs_output #(
      .XeDepth(XeDepth)
  ) u_output (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .model_output_valid      (lowpass_output_valid_s17),
      .model_output_error      (lowpass_output_error_s17),
      .model_output_x          (lowpass_output_x_s17),
      .model_output_tag        (lowpass_output_tag_s17),
      .model_output_credit     (error_output_credit),
      .output_model_ready      (output_error_ready),
      .output_model_quality    (model_quality_beat),
      .model_output_hist_valid (adapt_model_hist_valid),
      .model_output_hist_x     (adapt_model_hist_x),
      .output_model_accum      (model_accum_beat),
      .model_output_accum_ready(accum_model_beat_ready)
  );

endmodule
