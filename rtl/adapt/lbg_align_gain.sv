// Complex gain g = G / E and its inverse E / G in block floating point
//
// A fixed schedule of about 36 clocks normalizes G and E, takes 1/E and 1/|G|^2 from one
// lbg_recip, and forms both quotients on two 18 x 18 multipliers. Magnitudes of the 36-bit
// products are taken over two stages, and each result is truncated toward zero so that its
// larger component lands in [2^16, 2^17).
module lbg_align_gain
  import lbg_pkg::*;
  import lbg_adapt_pkg::*;
#(
    parameter int unsigned ValueWidth = 45
) (
    input logic clk,
    input logic rst_n,

    input logic                         align_gain_clear,
    input logic                         align_gain_start,
    input logic signed [ValueWidth-1:0] align_gain_re,
    input logic signed [ValueWidth-1:0] align_gain_im,
    input logic        [ValueWidth-1:0] align_gain_energy,

    output logic       gain_align_done,
    output lbg_cgain_t gain_align_gain,
    output lbg_cgain_t gain_align_gain_inv,
    output logic       gain_align_zero
);

  localparam int unsigned OperandWidth = 32;
  localparam int unsigned FactorWidth = 18;
  localparam int unsigned ProductWidth = 2 * FactorWidth;
  localparam int unsigned HalfWidth = ProductWidth / 2;
  localparam int unsigned ScaleWidth = 17;
  localparam int unsigned LengthWidth = $clog2(ValueWidth + 1);
  localparam int unsigned PowerLengthWidth = $clog2(ProductWidth + 1);
  localparam int unsigned ScaleShiftWidth = 5;
  localparam int unsigned ExpWidth = 10;
  localparam int unsigned StepWidth = 6;
  localparam int unsigned MantMagWidth = GainMantWidth - 1;

  // Schedule, in clocks after the start
  localparam logic [StepWidth-1:0] StepScales = 0;
  localparam logic [StepWidth-1:0] StepOperands = 1;
  localparam logic [StepWidth-1:0] StepRecipEnergy = 2;
  localparam logic [StepWidth-1:0] StepPowerSplit = 4;
  localparam logic [StepWidth-1:0] StepPower = 5;
  localparam logic [StepWidth-1:0] StepPowerScale = 6;
  localparam logic [StepWidth-1:0] StepPowerOperand = 7;
  localparam logic [StepWidth-1:0] StepRecipPower = 8;
  localparam logic [StepWidth-1:0] StepEnergyRecipOut = StepRecipEnergy + StepWidth'(RecipLatency);
  localparam logic [StepWidth-1:0] StepGainFactors = StepEnergyRecipOut + 1;
  localparam logic [StepWidth-1:0] StepGainNorm = StepGainFactors + 2;
  localparam logic [StepWidth-1:0] StepPowerRecipOut = StepRecipPower + StepWidth'(RecipLatency);
  localparam logic [StepWidth-1:0] StepScaleFactors = StepPowerRecipOut + 1;
  localparam logic [StepWidth-1:0] StepScaleLength = StepScaleFactors + 2;
  localparam logic [StepWidth-1:0] StepScaleValue = StepScaleLength + 1;
  localparam logic [StepWidth-1:0] StepInverseFactors = StepScaleValue + 1;
  localparam logic [StepWidth-1:0] StepInverseNorm = StepInverseFactors + 2;
  localparam int unsigned NormLatency = 5;
  localparam logic [StepWidth-1:0] StepGainOut = StepGainNorm + StepWidth'(NormLatency);
  localparam logic [StepWidth-1:0] StepInverseOut = StepInverseNorm + StepWidth'(NormLatency);
  localparam logic [StepWidth-1:0] StepDone = StepInverseOut + 1;

  localparam logic signed [ExpWidth-1:0] ExpBias = ExpWidth'(16);
  localparam logic signed [GainExpWidth-1:0] InverseExpMax = GainExpWidth'(127);
  localparam logic signed [GainMantWidth-1:0] InverseMantMax = GainMantWidth'((1 << 17) - 1);

  typedef logic signed [FactorWidth-1:0] factor_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  function automatic logic [LengthWidth-1:0] bit_length(input logic [ValueWidth-1:0] value);
    bit_length = '0;
    for (int b = 0; b < ValueWidth; b++) begin
      if (value[b]) begin
        bit_length = LengthWidth'(b + 1);
      end
    end
  endfunction

  function automatic logic [PowerLengthWidth-1:0] product_length(
      input logic [ProductWidth-1:0] value);
    product_length = '0;
    for (int b = 0; b < ProductWidth; b++) begin
      if (value[b]) begin
        product_length = PowerLengthWidth'(b + 1);
      end
    end
  endfunction

  // Shift that keeps the given number of bits, never negative
  function automatic logic [ScaleShiftWidth-1:0] excess(input logic [LengthWidth-1:0] length,
                                                        input logic [LengthWidth-1:0] kept);
    return (length > kept) ? ScaleShiftWidth'(length - kept) : '0;
  endfunction

  logic                              busy_q;
  logic        [      StepWidth-1:0] step_q;
  logic signed [     ValueWidth-1:0] g_re_q;
  logic signed [     ValueWidth-1:0] g_im_q;
  logic        [     ValueWidth-1:0] energy_q;
  logic                              zero_q;
  logic        [ScaleShiftWidth-1:0] g_shift_q;
  logic        [ScaleShiftWidth-1:0] energy_shift_q;
  logic        [ScaleShiftWidth-1:0] scale_shift_q;
  factor_t                           g_re_scaled_q;
  factor_t                           g_im_scaled_q;
  logic        [   OperandWidth-1:0] energy_operand_q;
  logic        [     ScaleWidth-1:0] energy_scaled_q;
  logic        [        HalfWidth:0] power_low_q;
  logic        [      HalfWidth-1:0] power_high_q;
  logic        [   ProductWidth-1:0] power_q;
  logic        [ScaleShiftWidth-1:0] power_shift_q;
  logic        [   OperandWidth-1:0] power_operand_q;
  logic        [ RecipMantWidth-2:0] energy_half_q;
  logic        [RecipShiftWidth-1:0] energy_exp_q;
  logic        [ RecipMantWidth-2:0] power_half_q;
  logic        [RecipShiftWidth-1:0] power_exp_q;
  logic        [ScaleShiftWidth-1:0] product_shift_q;
  logic        [     ScaleWidth-1:0] inverse_scale_q;

  factor_t                           factor_a0_q;
  factor_t                           factor_b0_q;
  factor_t                           factor_a1_q;
  factor_t                           factor_b1_q;
  product_t                          product_0_q;
  product_t                          product_1_q;

  logic        [   OperandWidth-1:0] recip_operand;
  logic        [ RecipMantWidth-1:0] recip_mant;
  logic        [RecipShiftWidth-1:0] recip_exp;

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (align_gain_clear) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (align_gain_start) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      busy_q <= (step_q != StepDone);
      step_q <= step_q + 1'b1;
    end
  end

  // Operands and scales
  always_ff @(posedge clk) begin
    if (align_gain_start) begin
      g_re_q   <= align_gain_re;
      g_im_q   <= align_gain_im;
      energy_q <= align_gain_energy;
    end
    if (busy_q && step_q == StepScales) begin
      zero_q <= (energy_q == '0) || ((g_re_q == '0) && (g_im_q == '0));
      g_shift_q <= excess(
          bit_length(
              (g_re_q ^ {ValueWidth{g_re_q[ValueWidth-1]}}) |
                                     (g_im_q ^ {ValueWidth{g_im_q[ValueWidth-1]}})
          ),
          LengthWidth'(FactorWidth - 1)
      );
      energy_shift_q <= excess(bit_length(energy_q), LengthWidth'(OperandWidth));
      scale_shift_q <= excess(bit_length(energy_q), LengthWidth'(ScaleWidth));
    end
    if (busy_q && step_q == StepOperands) begin
      g_re_scaled_q    <= FactorWidth'(g_re_q >>> g_shift_q);
      g_im_scaled_q    <= FactorWidth'(g_im_q >>> g_shift_q);
      energy_operand_q <= OperandWidth'(energy_q >> energy_shift_q);
      energy_scaled_q  <= ScaleWidth'(energy_q >> scale_shift_q);
    end
  end

  // |Gr + j Gi|^2 as two halves with a registered carry
  always_ff @(posedge clk) begin
    if (busy_q && step_q == StepPowerSplit) begin
      power_low_q <= (HalfWidth + 1)'(product_0_q[HalfWidth-1:0]) +
          (HalfWidth + 1)'(product_1_q[HalfWidth-1:0]);
      power_high_q <= product_0_q[ProductWidth-1:HalfWidth] + product_1_q[ProductWidth-1:HalfWidth];
    end
    if (busy_q && step_q == StepPower) begin
      power_q <= {power_high_q + HalfWidth'(power_low_q[HalfWidth]), power_low_q[HalfWidth-1:0]};
    end
    if (busy_q && step_q == StepPowerScale) begin
      power_shift_q <=
          ScaleShiftWidth'((product_length(power_q) > PowerLengthWidth'(OperandWidth)) ?
                           product_length(power_q) - PowerLengthWidth'(OperandWidth) : '0);
    end
    if (busy_q && step_q == StepPowerOperand) begin
      power_operand_q <= OperandWidth'(power_q >> power_shift_q);
    end
  end

  // Reciprocals of E and of |G|^2
  assign recip_operand = (step_q == StepRecipPower) ? power_operand_q : energy_operand_q;

  lbg_recip #(
      .Rsqrt(1'b0)
  ) u_recip (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (1'b1),
      .operand (recip_operand),
      .mantissa(recip_mant),
      .shift   (recip_exp)
  );

  always_ff @(posedge clk) begin
    if (busy_q && step_q == StepEnergyRecipOut) begin
      energy_half_q <= recip_mant[RecipMantWidth-1:1];
      energy_exp_q  <= recip_exp;
    end
    if (busy_q && step_q == StepPowerRecipOut) begin
      power_half_q <= recip_mant[RecipMantWidth-1:1];
      power_exp_q  <= recip_exp;
    end
  end

  // Scale E / |G|^2 from the product F * floor(yQ / 2)
  always_ff @(posedge clk) begin
    if (busy_q && step_q == StepScaleLength) begin
      product_shift_q <=
          ScaleShiftWidth'((product_length(product_0_q) > PowerLengthWidth'(ScaleWidth)) ?
                           product_length(product_0_q) - PowerLengthWidth'(ScaleWidth) : '0);
    end
    if (busy_q && step_q == StepScaleValue) begin
      inverse_scale_q <= ScaleWidth'(product_0_q >> product_shift_q);
    end
  end

  // Two multipliers, loaded by the schedule
  always_ff @(posedge clk) begin
    if (busy_q) begin
      if (step_q == StepRecipEnergy) begin
        factor_a0_q <= g_re_scaled_q;
        factor_b0_q <= g_re_scaled_q;
        factor_a1_q <= g_im_scaled_q;
        factor_b1_q <= g_im_scaled_q;
      end else if (step_q == StepGainFactors) begin
        factor_a0_q <= g_re_scaled_q;
        factor_b0_q <= $signed({1'b0, energy_half_q});
        factor_a1_q <= g_im_scaled_q;
        factor_b1_q <= $signed({1'b0, energy_half_q});
      end else if (step_q == StepScaleFactors) begin
        factor_a0_q <= $signed({1'b0, energy_scaled_q});
        factor_b0_q <= $signed({1'b0, power_half_q});
      end else if (step_q == StepInverseFactors) begin
        factor_a0_q <= g_re_scaled_q;
        factor_b0_q <= $signed({1'b0, inverse_scale_q});
        factor_a1_q <= g_im_scaled_q;
        factor_b1_q <= $signed({1'b0, inverse_scale_q});
      end
    end
  end

  always_ff @(posedge clk) begin
    product_0_q <= factor_a0_q * factor_b0_q;
    product_1_q <= factor_a1_q * factor_b1_q;
  end

  // Truncation toward zero of a product pair
  logic                              norm_negate_im;
  logic        [                1:0] norm_sign_s1;
  logic        [      HalfWidth-1:0] norm_re_high_s1;
  logic        [        HalfWidth:0] norm_re_low_s1;
  logic        [      HalfWidth-1:0] norm_im_high_s1;
  logic        [        HalfWidth:0] norm_im_low_s1;
  logic        [                1:0] norm_sign_s2;
  logic        [   ProductWidth-1:0] norm_re_mag_s2;
  logic        [   ProductWidth-1:0] norm_im_mag_s2;
  logic        [                1:0] norm_sign_s3;
  logic        [   ProductWidth-1:0] norm_re_mag_s3;
  logic        [   ProductWidth-1:0] norm_im_mag_s3;
  logic        [ScaleShiftWidth-1:0] norm_shift_s3;
  logic        [                1:0] norm_sign_s4;
  logic        [   MantMagWidth-1:0] norm_re_s4;
  logic        [   MantMagWidth-1:0] norm_im_s4;
  logic        [ScaleShiftWidth-1:0] norm_shift_s4;
  logic signed [  GainMantWidth-1:0] norm_re_s5;
  logic signed [  GainMantWidth-1:0] norm_im_s5;
  logic        [ScaleShiftWidth-1:0] norm_shift_s5;

  assign norm_negate_im = (step_q == StepInverseNorm);

  always_ff @(posedge clk) begin
    // Magnitudes, low halves first
    norm_sign_s1 <= {product_1_q[ProductWidth-1] ^ norm_negate_im, product_0_q[ProductWidth-1]};
    norm_re_low_s1 <= (HalfWidth + 1)'(product_0_q[HalfWidth-1:0] ^ {HalfWidth{product_0_q[ProductWidth-1]}}) +
        (HalfWidth + 1)'(product_0_q[ProductWidth-1]);
    norm_re_high_s1 <= product_0_q[ProductWidth-1:HalfWidth] ^ {HalfWidth{product_0_q[ProductWidth-1]}};
    norm_im_low_s1 <= (HalfWidth + 1)'(product_1_q[HalfWidth-1:0] ^ {HalfWidth{product_1_q[ProductWidth-1]}}) +
        (HalfWidth + 1)'(product_1_q[ProductWidth-1]);
    norm_im_high_s1 <= product_1_q[ProductWidth-1:HalfWidth] ^ {HalfWidth{product_1_q[ProductWidth-1]}};

    norm_sign_s2 <= norm_sign_s1;
    norm_re_mag_s2 <= {
      norm_re_high_s1 + HalfWidth'(norm_re_low_s1[HalfWidth]), norm_re_low_s1[HalfWidth-1:0]
    };
    norm_im_mag_s2 <= {
      norm_im_high_s1 + HalfWidth'(norm_im_low_s1[HalfWidth]), norm_im_low_s1[HalfWidth-1:0]
    };

    // Shift that leaves the larger magnitude 17 bits long
    norm_sign_s3 <= norm_sign_s2;
    norm_re_mag_s3 <= norm_re_mag_s2;
    norm_im_mag_s3 <= norm_im_mag_s2;
    norm_shift_s3 <= ScaleShiftWidth'((product_length(
        norm_re_mag_s2 | norm_im_mag_s2
    ) > PowerLengthWidth'(MantMagWidth)) ? product_length(
        norm_re_mag_s2 | norm_im_mag_s2
    ) - PowerLengthWidth'(MantMagWidth) : '0);

    norm_sign_s4 <= norm_sign_s3;
    norm_re_s4 <= MantMagWidth'(norm_re_mag_s3 >> norm_shift_s3);
    norm_im_s4 <= MantMagWidth'(norm_im_mag_s3 >> norm_shift_s3);
    norm_shift_s4 <= norm_shift_s3;

    norm_re_s5 <= norm_sign_s4[0] ? -$signed({1'b0, norm_re_s4}) : $signed({1'b0, norm_re_s4});
    norm_im_s5 <= norm_sign_s4[1] ? -$signed({1'b0, norm_im_s4}) : $signed({1'b0, norm_im_s4});
    norm_shift_s5 <= norm_shift_s4;
  end

  // Exponents and results
  logic signed [ExpWidth-1:0] gain_exp;
  logic signed [ExpWidth-1:0] inverse_exp;
  lbg_cgain_t                 gain_q;
  lbg_cgain_t                 gain_inv_q;
  logic                       done_q;

  assign gain_exp = ExpWidth'(g_shift_q) - ExpWidth'(energy_shift_q) - ExpWidth'(energy_exp_q) -
      ExpBias + ExpWidth'(norm_shift_s5);
  assign inverse_exp = ExpWidth'(scale_shift_q) + ExpWidth'(product_shift_q) -
      ExpWidth'(power_shift_q) - ExpWidth'(power_exp_q) - ExpBias - ExpWidth'(g_shift_q) +
      ExpWidth'(norm_shift_s5);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= '0;
      gain_inv_q <= '0;
      done_q <= 1'b0;
    end else if (align_gain_clear) begin
      done_q <= 1'b0;
    end else begin
      if (busy_q && step_q == StepGainOut) begin
        gain_q <= '{exp: GainExpWidth'(gain_exp), im: norm_im_s5, re: norm_re_s5};
      end
      if (busy_q && step_q == StepInverseOut) begin
        gain_inv_q <= '{exp: GainExpWidth'(inverse_exp), im: norm_im_s5, re: norm_re_s5};
      end
      if (busy_q && step_q == StepDone && zero_q) begin
        gain_q <= '0;
        gain_inv_q <= '{exp: InverseExpMax, im: '0, re: InverseMantMax};
      end
      done_q <= busy_q && (step_q == StepDone);
    end
  end

  // The exponents always fit the field, and only floor(y / 2) of a reciprocal is used
  logic unused_bits;

  assign unused_bits = ^{gain_exp[ExpWidth-1:GainExpWidth], inverse_exp[ExpWidth-1:GainExpWidth],
                         recip_mant[0]};

  assign gain_align_done = done_q;
  assign gain_align_gain = gain_q;
  assign gain_align_gain_inv = gain_inv_q;
  assign gain_align_zero = zero_q;

endmodule
