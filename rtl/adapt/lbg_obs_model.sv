// Main-lobe observation model
//
// The equalizer filters the observation of every reader beat with the five complex taps of the
// capture's chain and port, in a fixed seven-clock pipeline that the reader credits. The error
// stage takes the aligned beats of the apply pass, removes the coupler gain with 1/g, keeps the
// port distortion against u and weights it onto the main lobe. The raw error ml - x passes the
// error low-pass, so the pass carries LowpassHalf extra samples at either end, and only the
// processed samples go on to the quality monitor as e and the main-lobe signal x + e. We form
// u - x beside the weight products and add the weighted distortion to it, so the raw error
// saturates once and ml is never saturated on its own. The same samples, behind
// seven history beats of x, go to the accumulator stream, whose queue is credited so that a slow
// accumulator only slows the apply pass.
module lbg_obs_model
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_error_lowpass_pkg::*;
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

  localparam int unsigned WideWidth = 40;
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned GainProductWidth = SampleWidth + GainMantWidth;
  localparam int unsigned SumWidth = 32;
  localparam int unsigned EqDrop = 3;
  localparam int unsigned EqRoundDrop = 11;
  localparam int unsigned EqRoundWidth = SumWidth - EqRoundDrop;
  localparam int unsigned GainDrop = 2;
  localparam int unsigned ExpShiftWidth = 6;
  localparam int unsigned MaxRightShift = 32;
  localparam int unsigned MaxLeftShift = 17;
  localparam int unsigned ScaledWidth = 18;
  localparam int unsigned DistWidth = 17;
  localparam int unsigned WeightDrop = 14;
  localparam int unsigned WeightRoundWidth = SumWidth - WeightDrop;
  // Adds after the products are kept to the width of their operands
  localparam int unsigned RoundWidth = ScaledWidth + 1;
  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned RawWidth = WeightRoundWidth + 1;
  localparam int unsigned XeDepth = 32;
  localparam int unsigned HistDepth = 8;
  localparam int unsigned XeCountWidth = $clog2(XeDepth + 1);
  localparam int unsigned HistCountWidth = $clog2(HistSamples + 1);

  localparam int unsigned ShiftCalcWidth = GainExpWidth + 2;
  localparam logic signed [ShiftCalcWidth-1:0] MaxRight = ShiftCalcWidth'(MaxRightShift);
  localparam logic signed [ShiftCalcWidth-1:0] MaxLeft = ShiftCalcWidth'(MaxLeftShift);
  localparam logic signed [SumWidth-1:0] EqRound = SumWidth'(1) <<< (EqRoundDrop - 1);
  localparam logic signed [SumWidth-1:0] WeightRound = SumWidth'(1) <<< (WeightDrop - 1);
  localparam logic [XeCountWidth-1:0] XeCredits = XeCountWidth'(XeDepth);
  localparam logic [HistCountWidth-1:0] HistLast = HistCountWidth'(HistSamples);

  // Beats of a pass before the first one that completes a filter span
  localparam int unsigned LeadBeats = LowpassTaps - 1;
  localparam int unsigned BeatCountWidth = $clog2(LowpassTaps + 1);
  localparam logic [BeatCountWidth-1:0] LeadCount = BeatCountWidth'(LeadBeats);
  localparam logic [BeatCountWidth-1:0] BeatCountFull = BeatCountWidth'(LowpassTaps);
  // Stages from the take to the raw error, the last of them feeding the low-pass
  localparam int unsigned ModelStages = 10;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [WideWidth-1:0] wide_t;

  typedef struct packed {
    logic    first;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t u;
  } side_t;

  typedef struct packed {
    logic    last;
    lbg_iq_t x;
    lbg_iq_t e;
  } xe_body_t;

  // Beat of the error stage: whether it completes a filter span, and whether that span is the
  // pass's first
  typedef struct packed {
    logic    output_beat;
    logic    output_first;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t u;
  } err_side_t;

  typedef struct packed {
    logic output_beat;
    logic output_first;
    logic last;
  } err_tag_t;

  function automatic logic signed [SampleWidth-1:0] sat_sample(input wide_t value);
    if (value > wide_t'(32767)) return 16'sh7FFF;
    if (value < -wide_t'(32768)) return 16'sh8000;
    return value[SampleWidth-1:0];
  endfunction

  // Distortion limit, symmetric so that the weight products sum within 32 bits
  function automatic logic signed [SampleWidth-1:0] sat_symmetric(input wide_t value);
    if (value > wide_t'(32767)) return 16'sh7FFF;
    if (value < -wide_t'(32767)) return -16'sh7FFF;
    return value[SampleWidth-1:0];
  endfunction

  function automatic logic signed [DistWidth-1:0] sat_dist(input wide_t value);
    if (value > wide_t'(65535)) return 17'sh0FFFF;
    if (value < -wide_t'(65536)) return 17'sh10000;
    return value[DistWidth-1:0];
  endfunction

  function automatic logic signed [ScaledWidth-1:0] sat_scaled(input wide_t value);
    if (value > wide_t'(131071)) return 18'sh1FFFF;
    if (value < -wide_t'(131072)) return 18'sh20000;
    return value[ScaledWidth-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Equalizer

  // Unpacked, because an element of a packed array would lose its sign
  logic signed [ProductWidth-1:0] eq_ii_s1_q[EqTaps];
  logic signed [ProductWidth-1:0] eq_qq_s1_q[EqTaps];
  logic signed [ProductWidth-1:0] eq_iq_s1_q[EqTaps];
  logic signed [ProductWidth-1:0] eq_qi_s1_q[EqTaps];
  logic signed [SumWidth-1:0] eq_tap_i_s2_q[EqTaps];
  logic signed [SumWidth-1:0] eq_tap_q_s2_q[EqTaps];
  logic signed [SumWidth-1:0] eq_part_i_s3_q[3];
  logic signed [SumWidth-1:0] eq_part_q_s3_q[3];
  logic signed [SumWidth-1:0] eq_part_i_s4_q[2];
  logic signed [SumWidth-1:0] eq_part_q_s4_q[2];
  logic signed [SumWidth-1:0] eq_sum_i_s5_q;
  logic signed [SumWidth-1:0] eq_sum_q_s5_q;
  logic signed [EqRoundWidth-1:0] eq_round_i_s6_q;
  logic signed [EqRoundWidth-1:0] eq_round_q_s6_q;
  lbg_iq_t eq_out_s7_q;
  logic [EqLatency:1] eq_valid_q;
  side_t [EqLatency:1] eq_side_q;

  // Products
  always_ff @(posedge clk) begin
    for (int k = 0; k < EqTaps; k++) begin
      eq_ii_s1_q[k] <= reader_model_eq.o[k].i * adapt_model_eq_taps[k].i;
      eq_qq_s1_q[k] <= reader_model_eq.o[k].q * adapt_model_eq_taps[k].q;
      eq_iq_s1_q[k] <= reader_model_eq.o[k].i * adapt_model_eq_taps[k].q;
      eq_qi_s1_q[k] <= reader_model_eq.o[k].q * adapt_model_eq_taps[k].i;
    end
  end

  // Complex tap products, each term cut to 28 bits
  always_ff @(posedge clk) begin
    for (int k = 0; k < EqTaps; k++) begin
      eq_tap_i_s2_q[k] <= SumWidth'(eq_ii_s1_q[k] >>> EqDrop) - SumWidth'(eq_qq_s1_q[k] >>> EqDrop);
      eq_tap_q_s2_q[k] <= SumWidth'(eq_iq_s1_q[k] >>> EqDrop) + SumWidth'(eq_qi_s1_q[k] >>> EqDrop);
    end
  end

  // Adder tree
  always_ff @(posedge clk) begin
    eq_part_i_s3_q[0] <= eq_tap_i_s2_q[0] + eq_tap_i_s2_q[1];
    eq_part_i_s3_q[1] <= eq_tap_i_s2_q[2] + eq_tap_i_s2_q[3];
    eq_part_i_s3_q[2] <= eq_tap_i_s2_q[4];
    eq_part_q_s3_q[0] <= eq_tap_q_s2_q[0] + eq_tap_q_s2_q[1];
    eq_part_q_s3_q[1] <= eq_tap_q_s2_q[2] + eq_tap_q_s2_q[3];
    eq_part_q_s3_q[2] <= eq_tap_q_s2_q[4];

    eq_part_i_s4_q[0] <= eq_part_i_s3_q[0] + eq_part_i_s3_q[1];
    eq_part_i_s4_q[1] <= eq_part_i_s3_q[2];
    eq_part_q_s4_q[0] <= eq_part_q_s3_q[0] + eq_part_q_s3_q[1];
    eq_part_q_s4_q[1] <= eq_part_q_s3_q[2];

    eq_sum_i_s5_q <= eq_part_i_s4_q[0] + eq_part_i_s4_q[1];
    eq_sum_q_s5_q <= eq_part_q_s4_q[0] + eq_part_q_s4_q[1];
  end

  // Round and saturate
  always_ff @(posedge clk) begin
    eq_round_i_s6_q <= EqRoundWidth'((eq_sum_i_s5_q + EqRound) >>> EqRoundDrop);
    eq_round_q_s6_q <= EqRoundWidth'((eq_sum_q_s5_q + EqRound) >>> EqRoundDrop);
    eq_out_s7_q.i   <= sat_sample(wide_t'(eq_round_i_s6_q));
    eq_out_s7_q.q   <= sat_sample(wide_t'(eq_round_q_s6_q));
  end

  // Beat flags and reference samples alongside
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid_q <= '0;
    end else begin
      eq_valid_q <= {eq_valid_q[EqLatency-1:1], reader_model_eq.valid};
    end
  end

  always_ff @(posedge clk) begin
    eq_side_q[1].first <= reader_model_eq.first;
    eq_side_q[1].last <= reader_model_eq.last;
    eq_side_q[1].x <= reader_model_eq.x;
    eq_side_q[1].u <= reader_model_eq.u;
    for (int s = 2; s <= EqLatency; s++) begin
      eq_side_q[s] <= eq_side_q[s-1];
    end
  end

  always_comb begin
    model_reader_eq.valid = eq_valid_q[EqLatency];
    model_reader_eq.first = eq_side_q[EqLatency].first;
    model_reader_eq.last = eq_side_q[EqLatency].last;
    model_reader_eq.x = eq_side_q[EqLatency].x;
    model_reader_eq.u = eq_side_q[EqLatency].u;
    model_reader_eq.o = eq_out_s7_q;
  end

  // ---------------------------------------------------------------------------------------
  // Error stage

  logic signed [GainMantWidth-1:0] gain_i_q;
  logic signed [GainMantWidth-1:0] gain_q_q;
  logic gain_right_q;
  logic [ExpShiftWidth-1:0] gain_shift_q;
  logic signed [ShiftCalcWidth-1:0] gain_exp;
  logic signed [ShiftCalcWidth-1:0] gain_right_shift;
  logic signed [ShiftCalcWidth-1:0] gain_left_shift;

  logic [XeCountWidth-1:0] xe_count_q;
  logic err_take;
  lbg_iq_t err_o_s0_q;
  logic signed [GainProductWidth-1:0] err_ii_s1_q;
  logic signed [GainProductWidth-1:0] err_qq_s1_q;
  logic signed [GainProductWidth-1:0] err_iq_s1_q;
  logic signed [GainProductWidth-1:0] err_qi_s1_q;
  logic signed [SumWidth-1:0] err_p_i_s2_q;
  logic signed [SumWidth-1:0] err_p_q_s2_q;
  logic signed [ScaledWidth-1:0] err_scaled_i_s3_q;
  logic signed [ScaledWidth-1:0] err_scaled_q_s3_q;
  logic signed [DistWidth-1:0] err_y_i_s4_q;
  logic signed [DistWidth-1:0] err_y_q_s4_q;
  lbg_iq_t err_d_s5_q;
  logic signed [ProductWidth-1:0] err_wii_s6_q;
  logic signed [ProductWidth-1:0] err_wqq_s6_q;
  logic signed [ProductWidth-1:0] err_wiq_s6_q;
  logic signed [ProductWidth-1:0] err_wqi_s6_q;
  logic signed [SumWidth-1:0] err_t_i_s7_q;
  logic signed [SumWidth-1:0] err_t_q_s7_q;
  logic signed [WeightRoundWidth-1:0] err_r_i_s8_q;
  logic signed [WeightRoundWidth-1:0] err_r_q_s8_q;
  logic signed [DiffWidth-1:0] err_ux_i_s8_q;
  logic signed [DiffWidth-1:0] err_ux_q_s8_q;
  lbg_iq_t err_raw_s9_q;
  logic [ModelStages-1:0] err_valid_q;
  err_side_t [ModelStages-1:0] err_side_q;
  logic [BeatCountWidth-1:0] err_beats_q;
  logic err_output_beat;
  logic err_output_first;
  logic signed [RoundWidth-1:0] err_half_i;
  logic signed [RoundWidth-1:0] err_half_q;
  logic signed [RoundWidth-1:0] err_dist_i;
  logic signed [RoundWidth-1:0] err_dist_q;
  logic signed [RawWidth-1:0] err_raw_i;
  logic signed [RawWidth-1:0] err_raw_q;

  // The scale 2^(E+2) of g_inv becomes a right shift by s-1 with a final halving for the
  // rounding, or a left shift by -s. Shifts past the clamps give the same result.
  assign gain_exp = ShiftCalcWidth'(align_model_gain_inv.exp);
  assign gain_right_shift = -(gain_exp + ShiftCalcWidth'(GainDrop + 1));
  assign gain_left_shift = gain_exp + ShiftCalcWidth'(GainDrop);

  always_ff @(posedge clk) begin
    if (align_model_done) begin
      gain_i_q <= align_model_gain_inv.re;
      gain_q_q <= align_model_gain_inv.im;
      gain_right_q <= !gain_right_shift[GainExpWidth+1];
      if (!gain_right_shift[GainExpWidth+1]) begin
        gain_shift_q <= gain_right_shift > MaxRight ? ExpShiftWidth'(MaxRightShift) :
            ExpShiftWidth'(gain_right_shift);
      end else begin
        gain_shift_q <= gain_left_shift > MaxLeft ? ExpShiftWidth'(MaxLeftShift) :
            ExpShiftWidth'(gain_left_shift);
      end
    end
  end

  // A beat is taken only when the accumulator queue has a place for the output it will give.
  // The first LeadBeats beats of a pass give none.
  assign model_align_beat_ready = xe_count_q != XeCredits;
  assign err_take = align_model_beat.valid && model_align_beat_ready;
  assign err_output_beat = !align_model_beat.first && err_beats_q >= LeadCount;
  assign err_output_first = !align_model_beat.first && err_beats_q == LeadCount;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_beats_q <= '0;
    end else if (err_take) begin
      if (align_model_beat.first) begin
        err_beats_q <= BeatCountWidth'(1);
      end else if (err_beats_q != BeatCountFull) begin
        err_beats_q <= err_beats_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q <= {err_valid_q[ModelStages-2:0], err_take};
    end
  end

  always_ff @(posedge clk) begin
    if (err_take) begin
      err_side_q[0].output_beat <= err_output_beat;
      err_side_q[0].output_first <= err_output_first;
      err_side_q[0].last <= align_model_beat.last;
      err_side_q[0].x <= align_model_beat.x;
      err_side_q[0].u <= align_model_beat.u;
      err_o_s0_q <= align_model_beat.o;
    end
    for (int s = 1; s < ModelStages; s++) begin
      if (err_valid_q[s-1]) begin
        err_side_q[s] <= err_side_q[s-1];
      end
    end
  end

  // o_d * g_inv
  always_ff @(posedge clk) begin
    err_ii_s1_q <= err_o_s0_q.i * gain_i_q;
    err_qq_s1_q <= err_o_s0_q.q * gain_q_q;
    err_iq_s1_q <= err_o_s0_q.i * gain_q_q;
    err_qi_s1_q <= err_o_s0_q.q * gain_i_q;
  end

  always_ff @(posedge clk) begin
    err_p_i_s2_q <= SumWidth'(err_ii_s1_q >>> GainDrop) - SumWidth'(err_qq_s1_q >>> GainDrop);
    err_p_q_s2_q <= SumWidth'(err_iq_s1_q >>> GainDrop) + SumWidth'(err_qi_s1_q >>> GainDrop);
  end

  // Exponent
  always_ff @(posedge clk) begin
    if (gain_right_q) begin
      err_scaled_i_s3_q <= sat_scaled(wide_t'(err_p_i_s2_q) >>> gain_shift_q);
      err_scaled_q_s3_q <= sat_scaled(wide_t'(err_p_q_s2_q) >>> gain_shift_q);
    end else begin
      err_scaled_i_s3_q <= ScaledWidth'(sat_dist(wide_t'(err_p_i_s2_q)));
      err_scaled_q_s3_q <= ScaledWidth'(sat_dist(wide_t'(err_p_q_s2_q)));
    end
  end

  // Narrow adds after the products, each into its own width
  assign err_half_i = RoundWidth'(err_scaled_i_s3_q) + RoundWidth'(1);
  assign err_half_q = RoundWidth'(err_scaled_q_s3_q) + RoundWidth'(1);
  assign err_dist_i = RoundWidth'(err_y_i_s4_q) - RoundWidth'(err_side_q[4].u.i);
  assign err_dist_q = RoundWidth'(err_y_q_s4_q) - RoundWidth'(err_side_q[4].u.q);
  assign err_raw_i = RawWidth'(err_ux_i_s8_q) + RawWidth'(err_r_i_s8_q);
  assign err_raw_q = RawWidth'(err_ux_q_s8_q) + RawWidth'(err_r_q_s8_q);

  always_ff @(posedge clk) begin
    if (gain_right_q) begin
      err_y_i_s4_q <= sat_dist(wide_t'(err_half_i) >>> 1);
      err_y_q_s4_q <= sat_dist(wide_t'(err_half_q) >>> 1);
    end else begin
      err_y_i_s4_q <= sat_dist(wide_t'(err_scaled_i_s3_q) <<< gain_shift_q);
      err_y_q_s4_q <= sat_dist(wide_t'(err_scaled_q_s3_q) <<< gain_shift_q);
    end
  end

  // Distortion against u
  always_ff @(posedge clk) begin
    err_d_s5_q.i <= sat_symmetric(wide_t'(err_dist_i));
    err_d_s5_q.q <= sat_symmetric(wide_t'(err_dist_q));
  end

  // Weight onto the main lobe
  always_ff @(posedge clk) begin
    err_wii_s6_q <= err_d_s5_q.i * adapt_model_weight.i;
    err_wqq_s6_q <= err_d_s5_q.q * adapt_model_weight.q;
    err_wiq_s6_q <= err_d_s5_q.i * adapt_model_weight.q;
    err_wqi_s6_q <= err_d_s5_q.q * adapt_model_weight.i;
  end

  always_ff @(posedge clk) begin
    err_t_i_s7_q <= err_wii_s6_q - err_wqq_s6_q;
    err_t_q_s7_q <= err_wiq_s6_q + err_wqi_s6_q;
    err_r_i_s8_q <= WeightRoundWidth'((err_t_i_s7_q + WeightRound) >>> WeightDrop);
    err_r_q_s8_q <= WeightRoundWidth'((err_t_q_s7_q + WeightRound) >>> WeightDrop);
  end

  // u - x beside the weight products
  always_ff @(posedge clk) begin
    err_ux_i_s8_q <= DiffWidth'(err_side_q[7].u.i) - DiffWidth'(err_side_q[7].x.i);
    err_ux_q_s8_q <= DiffWidth'(err_side_q[7].u.q) - DiffWidth'(err_side_q[7].x.q);
  end

  // Raw error ml - x
  always_ff @(posedge clk) begin
    err_raw_s9_q.i <= sat_sample(wide_t'(err_raw_i));
    err_raw_s9_q.q <= sat_sample(wide_t'(err_raw_q));
  end

  // Low-pass, with x taken to the filter centre beside it
  err_tag_t lowpass_tag_s9;
  err_tag_t lowpass_tag_s17;
  logic lowpass_valid_s17;
  lbg_iq_t lowpass_e_s17;
  lbg_iq_t lowpass_x_s17;

  assign lowpass_tag_s9.output_beat = err_side_q[ModelStages-1].output_beat;
  assign lowpass_tag_s9.output_first = err_side_q[ModelStages-1].output_first;
  assign lowpass_tag_s9.last = err_side_q[ModelStages-1].last;

  lbg_obs_lowpass #(
      .TagWidth($bits(err_tag_t))
  ) u_lowpass (
      .clk                (clk),
      .rst_n              (rst_n),
      .model_lowpass_valid(err_valid_q[ModelStages-1]),
      .model_lowpass_error(err_raw_s9_q),
      .model_lowpass_x    (err_side_q[ModelStages-1].x),
      .model_lowpass_tag  (lowpass_tag_s9),
      .lowpass_model_valid(lowpass_valid_s17),
      .lowpass_model_error(lowpass_e_s17),
      .lowpass_model_x    (lowpass_x_s17),
      .lowpass_model_tag  (lowpass_tag_s17)
  );

  // Main-lobe signal of the processed samples
  logic signed [DiffWidth-1:0] err_main_i;
  logic signed [DiffWidth-1:0] err_main_q;
  logic err_valid_s18_q;
  logic err_first_s18_q;
  logic err_last_s18_q;
  lbg_iq_t err_x_s18_q;
  lbg_iq_t err_ml_s18_q;
  lbg_iq_t err_e_s18_q;

  assign err_main_i = DiffWidth'(lowpass_x_s17.i) + DiffWidth'(lowpass_e_s17.i);
  assign err_main_q = DiffWidth'(lowpass_x_s17.q) + DiffWidth'(lowpass_e_s17.q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_s18_q <= 1'b0;
    end else begin
      err_valid_s18_q <= lowpass_valid_s17 && lowpass_tag_s17.output_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (lowpass_valid_s17) begin
      err_first_s18_q <= lowpass_tag_s17.output_first;
      err_last_s18_q <= lowpass_tag_s17.last;
      err_x_s18_q <= lowpass_x_s17;
      err_ml_s18_q.i <= sat_sample(wide_t'(err_main_i));
      err_ml_s18_q.q <= sat_sample(wide_t'(err_main_q));
      err_e_s18_q <= lowpass_e_s17;
    end
  end

  always_comb begin
    model_quality_beat.valid = err_valid_s18_q;
    model_quality_beat.first = err_first_s18_q;
    model_quality_beat.last = err_last_s18_q;
    model_quality_beat.x = err_x_s18_q;
    model_quality_beat.ml = err_ml_s18_q;
    model_quality_beat.e = err_e_s18_q;
  end

  // ---------------------------------------------------------------------------------------
  // Accumulator stream

  xe_body_t xe_push_body;
  xe_body_t xe_pop_body;
  logic xe_push;
  logic xe_pop;
  logic xe_empty;
  logic xe_full;
  logic [$clog2(XeDepth+1)-1:0] xe_level;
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
      .push     (adapt_model_hist_valid),
      .push_data(adapt_model_hist_x),
      .full     (hist_full),
      .pop      (hist_pop),
      .pop_data (hist_pop_x),
      .empty    (hist_empty),
      .level    (hist_level)
  );

  // Seven history beats, then the processed samples up to the last one
  assign hist_phase = hist_sent_q != HistLast;
  assign hist_pop = hist_phase && !hist_empty && accum_model_beat_ready;
  assign xe_pop = !hist_phase && !xe_empty && accum_model_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_sent_q <= '0;
    end else if (hist_pop) begin
      hist_sent_q <= hist_sent_q + 1'b1;
    end else if (xe_pop && xe_pop_body.last) begin
      hist_sent_q <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xe_count_q <= '0;
    end else if ((err_take && err_output_beat) != xe_pop) begin
      xe_count_q <= xe_pop ? xe_count_q - 1'b1 : xe_count_q + 1'b1;
    end
  end

  always_comb begin
    model_accum_beat.valid = hist_phase ? !hist_empty : !xe_empty;
    model_accum_beat.hist = hist_phase;
    model_accum_beat.last = !hist_phase && xe_pop_body.last;
    model_accum_beat.x = hist_phase ? hist_pop_x : xe_pop_body.x;
    model_accum_beat.e = hist_phase ? '0 : xe_pop_body.e;
  end

  // Queue flags are covered by the credits and checked by the binds
  logic unused_flags;
  assign unused_flags = ^{xe_full, xe_level, hist_full, hist_level};

endmodule
