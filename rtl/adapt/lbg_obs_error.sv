// Error stage of the observation model, from the apply pass to the raw error
//
// Each aligned beat of the apply pass loses the coupler gain through 1/g, keeps its distortion
// against u and has it weighted onto the main lobe, in a fixed pipeline of ModelStages clocks
// toward the error low-pass. We form u - x beside the weight products and add the weighted
// distortion to it, so the raw error ml - x saturates once and ml is never saturated on its
// own. A beat is taken only while the accumulator queue has a credit for it, and the stage
// numbers the beats of a pass so that the first LowpassTaps - 1 of them take none.
module lbg_obs_error
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
  import lbg_error_lowpass_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings of the capture
    input lbg_iq_t    model_error_weight,
    input logic       model_error_gain_load,
    input lbg_cgain_t model_error_gain_inv,

    // Apply pass and the accumulator queue credit
    input  lbg_pass_beat_t model_error_beat,
    input  logic           model_error_ready,
    output logic           error_model_credit,

    // Raw error toward the low-pass
    output logic         error_model_valid,
    output lbg_iq_t      error_model_raw,
    output lbg_iq_t      error_model_x,
    output lbg_obs_tag_t error_model_tag
);

  localparam int unsigned WideWidth = 40;
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned GainProductWidth = SampleWidth + GainMantWidth;
  localparam int unsigned SumWidth = 32;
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

  localparam int unsigned ShiftCalcWidth = GainExpWidth + 2;
  localparam logic signed [ShiftCalcWidth-1:0] MaxRight = ShiftCalcWidth'(MaxRightShift);
  localparam logic signed [ShiftCalcWidth-1:0] MaxLeft = ShiftCalcWidth'(MaxLeftShift);
  localparam logic signed [SumWidth-1:0] WeightRound = SumWidth'(1) <<< (WeightDrop - 1);

  // Beats of a pass before the first one that completes a filter span
  localparam int unsigned LeadBeats = LowpassTaps - 1;
  localparam int unsigned BeatCountWidth = $clog2(LowpassTaps + 1);
  localparam logic [BeatCountWidth-1:0] LeadCount = BeatCountWidth'(LeadBeats);
  localparam logic [BeatCountWidth-1:0] BeatCountFull = BeatCountWidth'(LowpassTaps);
  // Stages from the take to the raw error, the last of them feeding the low-pass
  localparam int unsigned ModelStages = 10;

  typedef logic signed [WideWidth-1:0] wide_t;

  // Beat of the error stage: whether it completes a filter span, and whether that span is the
  // pass's first
  typedef struct packed {
    logic    output_beat;
    logic    output_first;
    logic    last;
    lbg_iq_t x;
    lbg_iq_t u;
  } err_side_t;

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

  logic signed [GainMantWidth-1:0] gain_i_q;
  logic signed [GainMantWidth-1:0] gain_q_q;
  logic gain_right_q;
  logic [ExpShiftWidth-1:0] gain_shift_q;
  logic signed [ShiftCalcWidth-1:0] gain_exp;
  logic signed [ShiftCalcWidth-1:0] gain_right_shift;
  logic signed [ShiftCalcWidth-1:0] gain_left_shift;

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
  assign gain_exp = ShiftCalcWidth'(model_error_gain_inv.exp);
  assign gain_right_shift = -(gain_exp + ShiftCalcWidth'(GainDrop + 1));
  assign gain_left_shift = gain_exp + ShiftCalcWidth'(GainDrop);

  always_ff @(posedge clk) begin
    if (model_error_gain_load) begin
      gain_i_q <= model_error_gain_inv.re;
      gain_q_q <= model_error_gain_inv.im;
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

  // Take and beat count
  assign err_take = model_error_beat.valid && model_error_ready;
  assign err_output_beat = !model_error_beat.first && err_beats_q >= LeadCount;
  assign err_output_first = !model_error_beat.first && err_beats_q == LeadCount;
  assign error_model_credit = err_take && err_output_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_beats_q <= '0;
    end else if (err_take) begin
      if (model_error_beat.first) begin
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
      err_side_q[0].last <= model_error_beat.last;
      err_side_q[0].x <= model_error_beat.x;
      err_side_q[0].u <= model_error_beat.u;
      err_o_s0_q <= model_error_beat.o;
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
  assign err_raw_i  = RawWidth'(err_ux_i_s8_q) + RawWidth'(err_r_i_s8_q);
  assign err_raw_q  = RawWidth'(err_ux_q_s8_q) + RawWidth'(err_r_q_s8_q);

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
    err_wii_s6_q <= err_d_s5_q.i * model_error_weight.i;
    err_wqq_s6_q <= err_d_s5_q.q * model_error_weight.q;
    err_wiq_s6_q <= err_d_s5_q.i * model_error_weight.q;
    err_wqi_s6_q <= err_d_s5_q.q * model_error_weight.i;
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

  assign error_model_valid = err_valid_q[ModelStages-1];
  assign error_model_raw = err_raw_s9_q;
  assign error_model_x = err_side_q[ModelStages-1].x;
  assign error_model_tag.output_beat = err_side_q[ModelStages-1].output_beat;
  assign error_model_tag.output_first = err_side_q[ModelStages-1].output_first;
  assign error_model_tag.last = err_side_q[ModelStages-1].last;

endmodule
